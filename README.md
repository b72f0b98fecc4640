# Seine-GNSS

Seine-GNSS is a dual-band (L1/E1, L5/E5a), 60-channel GNSS baseband in
SystemVerilog. It takes two complex 4-bit sample streams at 61.38 MSa/s and
correlates them in ten engines of six channels on a 368.28 MHz processing
clock, six cycles per sample. The reference flow is ASAP7.

This version contains the tracking path from the sample pins to correlator
records in system memory. The acquisition engine, the tracking loop processor,
the lock monitor with recovery, and the measurement latch are specified in
`doc/architecture.rst` but not built yet (see Known issues).

## Block diagram

```
 i_fe_clk domain            i_clk domain
 +----------------+   +-----------+   +-------------+   +---------------+
 | sgn_fe_capture |-->| CDC FIFO  |-->| conditioner |-->| block         |
 | drop count     |   | 16 x Gray |   | DC, blank,  |   | sequencer     |
 +----------------+   +-----------+   | AGC         |   | index, gaps   |
                                      +-------------+   +-------+-------+
                                                                | slot bus
 AXI4-Lite  +----------+   +-------------+   +------------------v--------+
 ---------->| sgn_regs |-->| command     |-->| 10 x sgn_corr_engine      |
            +----------+   | arbiter     |   | 6 channels, 6 complex taps|
                 |         +-------------+   | code RAM 2048 x 64        |
                 |                           +------------------+--------+
                 |                                              | dumps
                 |         +----------------+   +---------------v--------+
  o_irq <--------+---------| record writer  |<--| dump collector, queue  |
                           | AXI4 64-bit    |   +------------------------+
  AXI4 master <------------| ring, WR_PTR   |<-- gap, time-lost, stall events
                           +----------------+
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
- Arm at a sample index, rate updates and one-epoch code offsets tagged by
  epoch, and 8-bit generation tags. The engines capture a snapshot of every
  channel at a common epoch sample, but the latch that records it is not
  built yet.
- AXI4-Lite registers, and a 64-bit AXI4 record writer into a ring that
  publishes a record only after every write of it has an OKAY response.

The port and register behaviour is specified in `doc/interface.rst`, the unit
boundaries in `doc/microarchitecture.rst`, and the C register header is
`sw/sgn_regs.h`.

## Build and test

```
make lint elab test
```

`.ci/run` installs what the flow needs (Python packages numpy and galois in a
virtual environment under `build/`) and runs that command, then
`make mutants`. The EDA tools (Verilator, Yosys with slang, Verible) are
expected on the machine.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on `rtl/sgn_top.f`; waivers in `rtl/lint_waivers.vlt` |
| `elab` | Yosys `read_slang` on the whole design, fails on any latch, loop, undriven or multiply driven net |
| `test` | unit and top-level testbenches with assertions on and random initial state; ends with `N passed, M failed` |
| `mutants` | the planted-fault runs of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies only) |
| `synth`, `pnr` | ASAP7 flow with `syn/config.mk`, outside CI (see Known issues) |

## Measured results

Figures from the last runs on this machine (8 cores), seed 1.

| result | figure | make target |
|---|---|---|
| correlator records against the bit-exact reference model | every record of the run equal, several satellites on both bands with DC removal and blanking on | `make test-top_corr` |
| loss with the processing clock 2,000 ppm slow | 486 of 245,603 sample periods in 9 gaps (1,979 ppm) | `make test-top_slow_clock` |
| loss with the processing clock 10 ppm slow | 54 of 9,820,884 sample periods in 1 gap (5.5 ppm) | `make test-top_slow_clock_10ppm` (outside the default suite) |
| one transient FIFO overflow | one gap, then no further loss | `make test-top_overflow` |
| one engine, worst register-to-register slack at the slow corner, 2,715 ps clock | +1,266 ps after synthesis, +765 ps after placement, 88,647 cells | `make timing-engine`, `make timing-engine STAGE=place` |
| lint, elaboration, the 24 tests and the 15 mutants in a clean clone | about 10 minutes wall time, all passing | `bash .ci/run` (calls `make lint elab test`, then `make mutants`) |
| planted faults (deliberate test bugs on copies) | 14 of 15 killed, one waived (M07, reasoning only) | `make mutants` |

The customer's performance targets (C/A search time, code and carrier jitter,
loss-of-lock latency and false rate, BOC side-peak recovery) belong to units
that are not built yet and have not been measured.

## Known issues

The one list of missing features, failing tests and missed targets is
`doc/known_issues.rst`.
