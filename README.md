# Seine-GNSS

Seine-GNSS is a dual-band (L1/E1, L5/E5a), 60-channel GNSS baseband in
SystemVerilog. It takes two complex 4-bit sample streams at 61.38 MSa/s and
correlates them in ten engines of six channels on a 368.28 MHz processing
clock, six cycles per sample. The reference flow is ASAP7.

This version contains the tracking path from the sample pins to correlator
and measurement records in system memory, with the carrier and code loops
closed in hardware, the L1/E1 acquisition engine, which searches code phase
and Doppler with one FFT and arms a channel at the code epoch it finds, and
the lock monitor with its recovery sequencer, which detect lost lock and false
lock and drop, re-center, requeue or restart a channel without firmware. The
carrier re-center, the cross-correlation test of pilot channels and interrupt
coalescing are not built yet (see Known issues).

## Block diagram

```
 i_fe_clk domain            i_clk domain
 +----------------+   +-----------+   +-------------+   +---------------+
 | sgn_fe_capture |-->| CDC FIFO  |-->| conditioner |-->| block         |
 | drop count     |   | 16 x Gray |   | DC, blank,  |   | sequencer     |
 +----------------+   +-----------+   | AGC         |   | index, gaps,  |
                                      +-------------+   | epoch mark    |
                                                        +-------+-------+
                                                                | slot bus
 AXI4-Lite  +----------+   +-------------+   +------------------v--------+
 ---------->| sgn_regs |-->| command     |-->| 10 x sgn_corr_engine      |
            +----------+   | arbiter     |   | 6 channels, 6 complex taps|
                 |         +------^------+   | state in RAM macros       |
                 |                | rates    +-----+------------+--------+
                 |         +------+------+         | dumps      | snapshots
                 |         | loop        |<--------+            |
                 |         | processor   |   +-----------+  +---v---------+
                 |         | CORDIC      |   | dump queue|  | measurement |
                 |         +--+---+------+   +-----------+  | latch       |
                 |   reports  |   | records                 +---^---+-----+
                 |   +--------v---------+  lock array           |   |
                 |   | lock monitor     |-----------------------+   |
                 |   | C/N0, sync, loss,|--> edges to the loop      |
                 |   | side peak, xcorr |    processor              |
                 |   +--------+---------+                           |
                 |            | actions                             |
                 |   +--------v---------+  stop, arm, offset        |
                 |   | recovery         |--> command arbiter        |
                 |   | sequencer        |--> narrow requests, events|
                 |   +------------------+                           |
                 |                |                                 |
                 |         +------v---------+                   |
  o_irq <--------+---------| record writer  |<------------------+
  AXI4 master <------------| AXI4 64-bit    |<-- gap, time-lost, stall events
                 |         +------^---------+
                 |                | results            L1 words from the
                 |         +------+---------------+    block sequencer
                 +-------->| acquisition engine   |<-------------------
              jobs         | resampler, 64K ring, |
                           | radix-2^2 FFT 16K,   |--> arms to the
                           | accumulator, peaks   |    recovery sequencer
                           +----------------------+
```
## Features

- Source-synchronous 4-bit I/Q input for both bands, a 16-entry asynchronous
  FIFO with Gray pointers and a reset handshake, so a reset of either clock
  domain never replays a sample.
- Saturating drop count, restart flag and a stall watchdog. Every gap becomes
  a marker inside a 64-sample block, so the 48-bit sample index counts every
  sample period and no dump spans a gap unflagged.
- DC-offset removal, pulse blanking on saturation runs, and double-buffered
  AGC statistics per band.
- 60 channels with 32-bit carrier and code NCOs, a programmable LFSR pair or a
  memory code, BOC(1,1), secondary codes up to 128 bits, very-early, early,
  prompt, late, very-late and noise correlators, dumps at the code epoch at
  any sample of a slot, and exact advance over gaps.
- Channel contexts and command groups held in the platform's register-file
  macros and swapped in each slot, behind RAM wrappers that map every array
  above 4,096 bits to macros; simulation runs the same macro path.
- Arm at a sample index, rate updates and one-epoch code offsets tagged by
  epoch, and 8-bit generation tags.
- A tracking loop processor with one pipelined CORDIC: coherent sums of 1 to
  20 epochs aligned to a bit edge, Costas or four-quadrant PLL, cross-dot FLL,
  normalized early-minus-late DLL, second- and third-order PLL and first- and
  second-order DLL filters with carrier aiding, the FLL to PLL pull-in, and
  eight loop profiles. About 80 cycles per dump.
- A measurement latch with a periodic and a one-shot common epoch, snapshots of
  all channels at one sample index, a double-buffered measurement RAM and
  measurement records.
- An L1/E1 acquisition engine: IF mix and integrate-and-dump resampler to
  4.096 MSa/s, a 65,536-sample capture ring with capture numbers and an
  unbroken-sample count, one radix-2^2 single-path delay-feedback FFT of
  4,096 or 16,384 points shared by the forward and inverse transforms, the
  stored code spectrum, up to 64 Doppler bins, 24-bit non-coherent sums of up
  to 16 frames, a streaming peak, second peak and noise floor, an eight-job
  host queue and a narrow-request map, and arming of a channel from the
  result.
- A lock monitor that processes every loop report in a 54-cycle schedule with
  its state in RAM: C/N0 by narrowband-wideband power ratio, phase-lock flag,
  a fast outage detector against the noise correlator with a hold-off after
  starts, bit sync by transition histogram, secondary sync one code rotation
  per cycle, half-cycle slip counts, BOC side-peak detection, and a
  cross-correlation test against a table of strong channels per band. Its
  register array of C/N0 and lock flags is copied by the measurement latch.
- A recovery sequencer with request maps tagged by generation: index
  correction and half-chip re-center through the one-epoch code offset,
  requeue as a narrow acquisition that widens to a warm search and then
  drops, L5/E5a starts from the L1/E1 partner with the Doppler scaled by
  115/154, and event records with two interrupt causes.
- AXI4-Lite registers, and a 64-bit AXI4 record writer into a ring that
  publishes a record only after every write of it has an OKAY response.
  Every event source holds its events until the writer takes them, so an
  event is lost only in a full queue of its own, and each such loss is
  counted.

The port and register behaviour is specified in `doc/interface.rst`, the unit
boundaries in `doc/microarchitecture.rst`, and the C register header is
`sw/sgn_regs.h`.

## Build and test

```
make lint elab test
```

`.ci/run` installs what the flow needs (Python packages numpy and galois in a
virtual environment under `build/`) and runs that command, then
`make mutants`. The EDA tools (Verilator, Yosys with slang, Verible, Icarus
Verilog) are expected on the machine.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on `rtl/sgn_top.f`; waivers in `rtl/lint_waivers.vlt` |
| `elab` | Yosys `read_slang` on the whole design, fails on any latch, loop, undriven or multiply driven net |
| `test` | unit and top-level testbenches with assertions on and random initial state; ends with `N passed, M failed` |
| `mutants` | the planted-fault runs of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies only) |
| `synth`, `timing` | ASAP7 synthesis of the whole block at full size with `syn/config.mk` and `syn/constraint.sdc`, then static timing of its netlist at the slow corner, with the sample FIFO crossing reported on its own line under its one-period max delay, outside CI |
| `gls` | after `make synth`, runs one top-level test on the RTL with a port trace (`GLS_TEST`, default `ev_seq_hold`), replays it on the netlist in Icarus started from X, and checks that every control output is known from the first cycle after both resets and that the outputs equal the RTL's; outside CI |
| `timing-engine`, `timing-tlp`, `timing-acq`, `timing-lock`, `timing-recovery` | the same for one engine, the loop processor, the acquisition engine, the lock monitor or the recovery sequencer alone (`STAGE=place` adds placement, which does not complete for the acquisition engine) |
| `pnr` | the unit-by-unit ASAP7 layout of the block described under Layout, each unit checked by `syn/signoff_check.py`; outside CI |

## Layout

The flow has one configuration, `syn/config.mk`, and one constraint file,
`syn/constraint.sdc`, for the whole block and for each of its units.
`SGN_UNIT` names what is built, `sgn_top` by default. `make synth` and
`make timing` synthesize and time the whole block at full size. At about a
million cells the block is far above the 40,000 cells up to which it would be
laid out whole, so `make pnr` lays it out unit by unit. Each unit is taken
alone through the stock OpenROAD flow and then checked by
`syn/signoff_check.py`: no router DRC error, every signal net routed, `clk`
at 2,715 ps and `fe_clk` at 16,292 ps on the unit's clock ports and no other
clock, a minimum and a maximum delay on every other port, and no negative
setup or hold slack at the WC or the BC corner, each corner reported on its
own by `syn/signoff_report.tcl`, with no untimed logic and every port delay
at its budget. `make pnr`
fails if any unit fails. It runs one unit at a time (`PNR_JOBS`), because the
detailed router of a large unit took 12 to 16 GB.

| block | units laid out |
|---|---|
| sample interface | `sgn_fe_capture`, `sgn_cdc_fifo`, `sgn_sample_cond`, `sgn_block_seq` |
| correlator array | `sgn_cmd_arbiter`, `sgn_corr_engine` (one of the ten identical engines), `sgn_code_ram`, `sgn_corr_array` (its own registers, with the code RAM and ten engines as hard macros), `sgn_dump_collect` |
| loop processor | `sgn_tlp`, with one engine's six channels |
| acquisition engine | `sgn_acq_capture`, `sgn_acq_resampler`, `sgn_acq_codegen`, the seven FFT stages (`sgn_fft_stage_N` for block length 2^N), `sgn_acq_xcorr`, `sgn_acq_accum`, `sgn_acq_peak`, `sgn_acq_ctrl` |
| lock monitor | `sgn_lock_xcorr`, `sgn_lock_array`, `sgn_lock_track`, `sgn_lock_cn0`, `sgn_lock_secsync`, `sgn_tlp_mul`, `sgn_lock_mon` (its own logic, with those six as hard macros) |
| recovery sequencer | `sgn_recovery_seq`, with one engine's six channels |
| host interface | `sgn_regs`, `sgn_meas_latch`, `sgn_rec_writer` |

The loop processor and the recovery sequencer are built with one engine
(`SGN_LAYOUT_ENGINES`), because their channel registers make them 111,669 and
88,960 cells at full size. Their datapaths keep their full width. Reduced
sizes do not help the lock monitor, whose small channel RAMs then fall below
the macro threshold and turn into flip-flops. The lock monitor and the
correlator array are therefore laid out as parents: each sub-unit is laid out
first, routed on M6 at most, and its abstract (LEF and one timing model per
corner, written from its final layout) is placed as a hard macro in the
parent, whose power grid reaches the sub-unit's M6 pins with M7 stripes
(`syn/pdn_blocks.tcl`). `syn/pnr.sh` lays out a parent only after each of its
sub-units has passed. The parent `sgn_corr_array` does not yet synthesize and
`sgn_lock_mon` has not been run, and the connecting logic of `sgn_top`,
`sgn_acq` and `sgn_fft_r22` is in no layout, see Known issues.

The port delays of a unit are the block's budgets: 30 % of the port's clock
period as the maximum input and output delay, and 5 % of the processing period
as the minimum input delay and -5 % as the minimum output delay, on both
clocks. A unit input that another unit drives is therefore credited exactly
the hold to which that output is held. An input from a pin of the block is
credited the same 5 %, which the interface specification does not state as a
requirement on the front end or the host. The maximum delays do not add up in
this way, see Known issues. The delays are given against the clock at a
register of the unit (`-reference_pin`), because every unit sits on the
block's one balanced clock tree. Hold is repaired to a 30 ps margin, with the
platform's hold buffers `HB1xp67` to `HB4xp67`, which the platform keeps out
of use with its other weak cells.

## Measured results

Figures from the last runs on this machine (8 cores), seed 1.

| result | figure | make target |
|---|---|---|
| correlator records against the bit-exact reference model | every record of the run equal, several satellites on both bands with DC removal and blanking on | `make test-top_corr` |
| closed loops at the top level, C/A and L5 armed 0.3 chip and 200 Hz off | FLL, FLL-assisted PLL, then PLL; every correlator and measurement record equal to the closed-loop model | `make test-top_loop_ca`, `make test-top_loop_l5` |
| code jitter against the coherent DLL bound (1.3 at most) | 0.989 at 35 dB-Hz, 1.021 at 40 dB-Hz, 0.935 at 45 dB-Hz | `make test-tlp_jitter` |
| carrier-phase jitter against the Costas PLL bound (1.3 at most) | 0.938 at 35 dB-Hz, 0.943 at 40 dB-Hz, 1.059 at 45 dB-Hz | `make test-tlp_jitter` |
| loop processor, burst of 60 dumps | 4,801 cycles (budget 15,360) | `make test-tlp` |
| loss with the processing clock 2,000 ppm slow | 486 of 245,603 sample periods in 9 gaps (1,979 ppm) | `make test-top_slow_clock` |
| loss with the processing clock 10 ppm slow | 54 of 9,820,884 sample periods in 1 gap (5.5 ppm) | `make test-top_slow_clock_10ppm` (outside the default suite) |
| one transient FIFO overflow | one gap, then no further loss | `make test-top_overflow` |
| one engine after synthesis, slow corner, 2,715 ps clock | 39,967 cells, 5,469 flip-flops, 13 macros, worst slack +665.6 ps | `make timing-engine` |
| loop processor after synthesis, slow corner, edge inputs constrained | 111,669 cells, worst slack +333.0 ps (register to register +1,342.9 ps) | `make timing-tlp` |
| GPS C/A search, 21 bins, K = 10, N = 4,096, 10 ms already in the ring | 1,733,884 cycles from the push to the record (target under 2,000,000) | `make test-acq_target` |
| acquisition surfaces against the bit-exact model | every lag of every bin equal for N = 4,096 with K = 1, 2, 10 and N = 16,384 with K = 1, 2 | `make test-acq_surface` |
| FFT against the bit-exact model | every output equal, both sizes, back to back and with bubbles; 40 cycles from an input to the output it pushes out | `make test-fft` |
| cold search at the top level, three C/A satellites and one E1 BOC satellite (16,384 points), two absent C/A codes | present satellites found within a quarter chip and one bin, absent codes not detected, every record equal to the model | `make test-top_acq_cold` |
| arming from a search result | the armed C/A channel pulls in to PLL and tracks | `make test-top_acq_arm` |
| acquisition engine after synthesis, slow corner | 177,722 cells, 22,061 flip-flops, 61 macros, worst slack +386.1 ps | `make timing-acq` |
| loss of lock at 40 dB-Hz (target within 40 ms) | 120 of 120 outages declared, worst 39.33 ms, mean 33.30 ms | `make test-lock_outage` |
| false loss at 35 dB-Hz (target under 1 per 100,000 epochs) | 2 in 419,232 code-locked epochs (0.48 per 100,000) | `make test-lock_false` |
| BOC side-peak lock at 40 dB-Hz (target 95% of 200 trials within 100 ms) | 200 of 200 detected and corrected, each at 26.0 ms | `make test-lock_boc` |
| lock monitor against its bit-exact model | every action, edge, register-array change and peek equal in 25 cases | `make test-lock_mon` |
| lock monitor after synthesis, slow corner | 118,075 cells, 18,356 flip-flops, 14 macros, worst slack +1,012.9 ps | `make timing-lock` |
| recovery sequencer after synthesis, slow corner | 88,960 cells, 12,717 flip-flops, 1 macro, worst slack +583.1 ps | `make timing-recovery` |
| whole block after synthesis, slow corner, data pins only | 1,010,274 cells, 151,821 flip-flops, 219 macros; worst setup slack +122.4 ps at 368.28 MHz and +11,388 ps at 61.38 MHz | `make synth`, then `make timing` |
| unit layouts through sign-off, slow and fast corners | `sgn_corr_engine` (40,579 cells, 13 macros) setup +539.6 ps at WC and hold +15.9 ps at BC, `sgn_tlp` at reduced size +415.4 ps and +0.6 ps, `sgn_lock_cn0` +498.3 ps and +19.1 ps, `sgn_fft_stage_4` +564.9 ps and +30.4 ps, `sgn_cdc_fifo` +752.2 ps and +23.3 ps, and `sgn_fft_stage_2`, `sgn_tlp_mul` and `sgn_fe_capture`, each with no DRC error and no unrouted net; most other units not through with the final configuration, and `make pnr` fails, see Known issues | `make pnr` (these units alone) |
| sample FIFO crossing after synthesis, ideal clocks, 2,715 ps max delay | +2,355.3 ps over 32 endpoints from `fe_clk` to `clk`, +2,558.2 ps over 6 endpoints from `clk` to `fe_clk` | `make timing` |
| event records, held writer and lost dumps | every event written or counted in its own queue's counter, no `REC_DROP` and no sequence gap: 32 stall and time-lost events under a held memory side, every lost dump raising its own `EV_DUMP_LOST` with one or two losses per engine at a time, and the 18 events of a lock stall on eight channels | `make test-top_ev_seq_hold`, `test-top_ev_dump_lost`, `test-top_ev_dump_pair`, `test-top_ev_recovery`, `test-top_ev_recovery_slow` |
| sample FIFO gate netlist from X in Icarus | every control output known after each reset alone and both together, no entry replayed | `make test-cdc_fifo_x` |
| top-level lock and recovery, shortened lock settings | outage to loss, requeues and reacquisition; side-peak start corrected; a genuine satellite 20 dB down at the same Doppler kept while a true cross-correlation lock is dropped and requeued; L5 started from its partner 0.8 chip late pulls in; reassigns racing a requeue and a narrow job | `make test-top_lock_outage`, `test-top_lock_boc`, `test-top_lock_xcorr`, `test-top_lock_partner`, `test-top_lock_race` |
| lint, elaboration, the 67 tests and the mutants in a clean clone with an empty HOME | lint and elab clean, 67 passed and 0 failed, 29 of 30 mutants killed and M07 waived, 51 minutes in all | `bash .ci/run` (calls `make lint elab test`, then `make mutants`) |
| planted faults (deliberate test bugs on copies) | all 30 run on the final RTL: 29 killed, one waived (M07, reasoning only) | `make mutants` |

## Known issues

The one list of missing features, failing tests and missed targets is
`doc/known_issues.rst`.
