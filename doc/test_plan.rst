Seine-GNSS top-level test plan
==============================

The top-level tests drive ``sgn_top`` through its ports only. One testbench
(``dv/top/sgn_top_tb.sv``) is built once into ``$(BUILD)/v_top`` and run with a
``+test`` plusarg per case, with a fixed seed, random initial state and
assertions on. The outside world is modelled in ``dv/tb``:

* a signal generator for GPS C/A (G1 and G2 with the PRN phase selector), an
  E1-like BOC(1,1) memory code (a random 4,092-chip stand-in), an L5-structured
  LFSR code (XA short-cycled at 8,190 chips, XB from a stand-in start state)
  with NH10 or NH20, and an E5a-like memory code (a random 10,230-chip
  stand-in) with a 20-bit secondary code. Each satellite has delay, Doppler,
  Doppler rate, data bits, C/N0 and a blockage window. Noise, a DC offset and
  pulsed interference are added per band before 4-bit quantization;
* clocks, with the processing clock slowed by a given ppm, gated to force a
  FIFO overflow, and the sample clock stopped to force a stall. Every sample
  edge is logged with the level of ``i_fe_rst_n``;
* an AXI4-Lite host with random, independent valid and ready delays. Accesses
  in flight at a reset are aborted, and an access queued during reset is
  presented in the first cycle after it. A list of writes can be queued at
  once, so that each write follows the response of the one before it by one
  cycle, or, with ``early_next`` set, follows the cycle in which the address
  and data of the one before were taken;
* an AXI4 memory with random ``awready``, ``wready`` and response delays,
  error responses on chosen bursts, and data committed only when an OKAY
  response is taken. The memory keeps the cycle of every commit, so a record
  below ``WR_PTR`` that was not in memory when ``WR_PTR`` was read is caught.

The host drains the ring while the test runs and writes every record to
``host.txt`` with the commands it issued. ``dv/top/check_top.py`` then runs the
reference model over the logged samples and compares every correlator record
bit for bit. Index 0 of a phase is searched among the sample edges just after
the reset release, and exactly one edge must match. After a time-lost marker
the search is repeated around the logged resume edge together with the
uncounted gap length (0, 255 or the change of ``GAP_SAMPLES``). Candidates
that give the same processed samples count as one. The processed stream is
the driven stream less the gaps of the ``EV_GAP`` records. A test passes only
if the simulation and the checker both end with no failure, and the last line
gives the combined ``N passed, M failed``.

Every ARM starts a run of a channel under its own tag, and records are matched
to runs by channel and tag. An ASSIGN, ARM or STOP of a running channel ends
its run. The host reads ``SAMPLE_INDEX`` before the command and again after
its response, and the checker holds the ended run to these bounds: its records
must be a prefix of the model's dumps, every dump more than four blocks before
the first read must be there, and no record may lie a block or more past the
second read.

Testbench structure
-------------------

The test sequences are methods of a class (``sgn_top_test`` over
``sgn_top_env``) declared inside the testbench module, and the initial block
only creates it and calls ``run``. Verilator inlines module tasks into the
calling process, and with every test inlined into one initial process the
C++ of that process was a single 7.6 MB file. Class methods compile as
separate functions.

.. list-table::
   :header-rows: 1

   * - build of ``Vsgn_top_tb``
     - wall time
   * - every test inlined into one initial process
     - 297 s
   * - test sequences as class methods
     - 28 s to 51 s

The times are for ``make $(BUILD)/v_top/Vsgn_top_tb`` with the ``vl_build``
flags on the 8-core machine. The host was shared with other jobs, so the
figures vary with its load (the class build took 104 s once under a load
average of about 10).

Verilator turns a nonblocking write from a class method into a forked
process that waits for the NBA region, so the testbench drives both resets
from request bits through small ``always`` blocks, with the timing of plain
module code.

Test cases
----------

.. list-table::
   :header-rows: 1

   * - name
     - checks
     - target
   * - corr
     - Seven channels on both bands (three C/A, E1 BOC memory code, two L5
       LFSR codes with secondary codes, E5a memory code) with DC removal on
       both bands and blanking on L1 under pulsed interference. Reset values,
       ``CH_STATE`` after ASSIGN and ARM, one RATE and two OFFSET commands,
       every correlator record against the model, no gap, AGC bins summing to
       twice the window, ``REC`` and ``AGC`` interrupt status.
     - ``test-top_corr``
   * - overflow
     - One ``i_clk`` pause of 40 sample periods in the middle of a C/A epoch.
       ``EV_GAP``, ``GAP`` status, no time-lost, no further gap to the end of
       the run, records bit-exact across the gap.
     - ``test-top_overflow``
   * - gaps
     - Pauses aimed at gaps of about 1, 9, 12 and 16 samples in mid-epoch of
       C/A, L5, E5a and E1 channels, then a drop count of 255 or more. The
       measured gap sizes are printed. Records bit-exact across every gap,
       flagged counts against the gap events, dump spacing against the
       commanded rate, ``EV_TIME_LOST`` with cause 1 or 4 for the last gap.
     - ``test-top_gaps``
   * - slow_clock
     - Processing clock 2,000 ppm slower than six sample periods. Loss is seen,
       its figure is printed, and it stays below twice the deficit plus one
       block and one FIFO of slack. Records bit-exact.
     - ``test-top_slow_clock``
   * - reset_sample
     - ``i_fe_rst_n`` low for 8 sample cycles in mid-epoch. AXI4-Lite read and
       write in the first cycle after it, sample index keeps counting,
       channels and DMA keep their state, ``TL_RESTART``, sticky
       ``TIME_LOST``, no replayed sample (the first sample after the marker
       comes after the release), records bit-exact on both sides.
     - ``test-top_reset_sample``
   * - reset_proc
     - ``i_rst_n`` low for 4 cycles with bursts outstanding at a slow memory.
       Quiet AXI ports during reset, read and write in the first cycle after
       it, every register at its reset value, sample index restarted, then a
       new set-up with records bit-exact from index 0.
     - ``test-top_reset_proc``
   * - reset_pulse
     - As reset_proc with a one-cycle ``i_rst_n`` pulse, the shortest reset
       the interface specification allows.
     - ``test-top_reset_pulse``
   * - dma
     - Forty C/A channels into a 512-byte ring under random backpressure.
       Ring full at 448 or 480 bytes, ``REC_DROP`` counted and shown as a
       sequence gap, wrap, W1C of ``IRQ_STATUS`` and the ``o_irq`` level,
       SLVERR stopping the writer with ``WR_PTR`` at the last good record,
       drops while stopped, recovery through ``ENABLE``, DECERR reported in
       ``DMA_STATUS``.
     - ``test-top_dma``
   * - dma_commit
     - Forty C/A channels in groups of eight with close code phases, so that
       records come in bursts, into a 16 KB ring. The memory answers after up
       to 1,500 cycles at random, and four bursts must be seen outstanding.
       At every ``WR_PTR`` read, every word of every record below it must have
       been committed by an OKAY response before the cycle of the read data.
       With only ``REC`` enabled, at every rising edge of ``o_irq`` the record
       at the last ``WR_PTR`` read must already be committed (more than ten
       edges are required). A SLVERR on one unit must leave ``WR_PTR`` at the
       record of the failed unit and never move it past. After recovery
       through ``ENABLE`` at a new ``RD_PTR``, with the ring image forgotten,
       the same checks run again. Every record in the ring is matched by its
       index to the model's dump of its run and must equal it bit for bit,
       and the settled dumps missing from the ring must be exactly as many
       as the records dropped, counted from the sequence numbers.
     - ``test-top_dma_commit``
   * - stall
     - ``STALL_LIMIT`` read back, a 5-sample input pause that is no stall, a
       3 us stop of ``i_fe_clk`` with ``STATUS.STALLED`` and ``STALL`` status
       while stopped, ``EV_STALL`` then ``TL_STALL``. The time-lost marker
       must sit on the first sample after the stop (or one of the two samples
       before it that the input register can still hold), every dump whose
       epoch contains the marker must carry ``time_lost``, and the
       ``EV_STALL`` index may precede the marker by at most the 16-sample
       conditioner delay. Records bit-exact on both sides.
     - ``test-top_stall``
   * - stall_index
     - The stall case, with the ``EV_STALL`` index required to equal the
       marker index. A stall advances the index by 0, so the next sample
       expected at the stalled input is the marker sample. This test fails
       at present (see below).
     - ``test-top_stall_index``
   * - reassign
     - Channel 0 is reassigned to another C/A code and armed again while
       ``awready`` is held low around one of its dumps, so that dump is still
       in the record path when the commands land (no burst is accepted in
       that time). The dump arrives with the old tag, ``CH_STATE`` shows the
       new tag and run, and the records of both runs equal the model within
       the run bounds above.
     - ``test-top_reassign``
   * - stop
     - STOP of a channel in mid-epoch and of a channel armed about 1.1 ms
       ahead, before its target. ``CH_STATE`` shows the new tag and run 0,
       the stopped channel makes no dump after the command and none under
       its new tag, the armed channel never reports although the run goes two
       periods past its target, and the records before the STOP equal the
       model.
     - ``test-top_stop``
   * - cmd_b2b
     - Commands written with no gap between the writes: ASSIGN of 0 then of
       7 with the staging of 7 written right after the ``CMD`` write of 0, the
       same for two ARMs, ASSIGN and ARM of 30 as consecutive ``CMD`` writes,
       ARM of 14 then 15, RATE and OFFSET of 14 for one epoch as consecutive
       ``CMD`` writes, and STOP of 15 then 7. Every ``CH_STATE`` afterwards,
       and every record against the model, so no command and no staging value
       is lost. The wait of the second ``CMD`` write for ``awready`` is
       printed.
     - ``test-top_cmd_b2b``
   * - arm_gap
     - Channel 14 is armed with its target in the middle of a planned gap of
       about 120 samples. The gap must hold the target, and the channel must
       start at the next epoch (first dump one period later, epoch count one
       more than armed), bit-exact with the model.
     - ``test-top_arm_gap``
   * - overrange
     - Two ``i_clk`` pauses of about 160 drops each, two sample periods apart,
       aimed at offset 12 of one block. The merged count must exceed 255,
       ``EV_TIME_LOST`` with cause 4, ``STATUS.TIME_LOST`` and its interrupt
       status set, ``SAMPLE_INDEX`` against the driven sample count (sample
       edge minus index unchanged within 3), the checker alignment after the
       marker at the same edge offset, and every dump over the gap flagged
       ``time_lost`` with no advance, bit-exact with the model.
     - ``test-top_overrange``
   * - agc
     - DC removal and blanking on both bands (R 3, H 5) under pulsed
       interference on both, with ``AGC_CTRL`` set to W 12 at bring-up and to
       W 11 in mid-window later. Snapshots of ``AGC_SEQ``, the fourteen
       statistics registers and ``AGC_SEQ`` again are taken every 80 us to
       140 us, then back to back over two windows, and a snapshot is kept
       only when its two ``AGC_SEQ`` reads agree. The checker runs the
       model's AGC windows over the arrived samples (no gap, so the sample
       edges after the release) and compares the bins, ``SAT``, ``BLANK``
       and ``POWER`` of both bands. The restart edge of each ``AGC_CTRL``
       write is searched over the whole stream, and exactly one edge must
       put every snapshot on the window given by its ``AGC_SEQ`` distance
       from the value read after the write. That edge must lie between the
       write less 80 edges and its response, and each window must close
       before the first ``AGC_SEQ`` read of its snapshot. The test fails
       with no snapshot or with no blanked sample on either band in the
       compared windows. ``AGC`` interrupt status is set again after a W1C.
       A blanked sample is counted in the window of its own arrival, because
       the interface specification takes every count as the sample leaves
       the delay line, so the checker calls ``agc_windows`` with
       ``blank_at_decision`` off.
     - ``test-top_agc``
   * - agc_gaps
     - The agc case at W 11 with pulses of 60 samples, an ``i_clk`` pause
       that drops about 24 samples at the full FIFO and a 3 us stop of
       ``i_fe_clk``, each started inside a pulse so that one saturated run
       spans the gap. Snapshots are taken back to back over three windows
       after each gap. Windows count arrived samples, so the checker finds
       the restart from the snapshots before the pause, the number of
       dropped edges from the bins, ``SAT`` and ``POWER`` after it (exactly
       one count must fit), and the first dropped edge from the windows that
       hold the hole (drops inside a run of equal samples leave the same
       stream). Every snapshot is then compared in full with the model over
       the arrived stream, blanking included. The compared windows must span
       both gaps, and the L1 samples on both sides of each gap must be
       blanked.
     - ``test-top_agc_gaps``
   * - cmd_wait
     - A host that waits for each response never meets a pending command,
       because every ``CMD`` write is answered two cycles after its address
       and the command is taken by then (none of 100 consecutive pairs was
       held). Here ASSIGN and ARM of channel 14 or 15 are staged and then
       written as two ``CMD`` writes and a write of ``ARM_CARR_RATE``, each
       presented in the cycle after the address and data of the one before
       were taken, eight times at random points of the block. Every ARM write
       must be held while the ASSIGN is pending, with ``wready`` low, and no
       write other than these two may be held. ``CH_STATE`` must show the
       new tag with run set after each pair, and the last runs are compared
       with the model, which fails if the ARM took the rate written after
       it.
     - ``test-top_cmd_wait``
   * - storm
     - Forty-eight C/A channels. ``awready`` is held low for 1,300 us, about
       62 dumps, below the 64 entries of the dump queue alone (with a longer
       hold the first dump was lost after 1,500 us). Then 16 channels are
       reassigned and armed again and 8 others are stopped while their dumps
       wait. No burst is accepted during the storm and ``DUMP_LOST`` stays 0.
       Every run ended by the storm must deliver a dump made while the writer
       was held, under its old tag, no stopped channel may report under its
       new tag, and every record is compared with the model within the run
       bounds above, so every dump made more than four blocks before its
       command must arrive and no new run may report before its start.
     - ``test-top_storm``
   * - code_write
     - Channel 21 runs a 1,023-chip memory code, and word 8 of it is
       rewritten when the prompt is in the middle of that word. A channel
       reads its words at the read-ahead of each block, and the one that
       reads as the word is written may see either, so the checker accepts
       the records only if they equal the model with the old word before
       some block and the new word from that block on. The block is searched
       from four blocks before the ``SAMPLE_INDEX`` read ahead of the write
       to one block after the read behind it. The records must differ from
       the model with the old word throughout and from the model with the
       new word throughout. Because the accumulators are sums over samples,
       the mixed model is the sum of two model runs, each with the other
       part of the samples set to zero. ``CODE_ADDR`` must step to 9.
     - ``test-top_code_write``
   * - meas_smoke
     - Periodic measurement epochs every 30,690 samples from a loaded index,
       with one-shots ahead of the next epoch, beyond it, on the periodic
       index the sequencer holds, on a later periodic index written while an
       earlier epoch is held, and behind the current index. Every periodic
       epoch must be latched at its own index and not flagged moved, so a
       pending one-shot holds none back. A one-shot on a periodic index must
       give one set with the one-shot bit, and the passed one must be latched
       between the index reads around its command and flagged moved.
       ``MEAS_STATUS`` after each command, header fields, set numbers, running
       mask, and channel records (type, length, channel, tag, epoch count
       within one of the armed count, chip, rates, zero lock word) from the
       programmed channels. The checks are in the testbench, without the
       model.
     - ``test-top_meas_smoke``
   * - loop_ca
     - A C/A channel at 55 dB-Hz, 1,200 Hz Doppler and 10 Hz/s Doppler rate,
       armed 0.3 chip late and 200 Hz high with its loop enabled (coherent
       length 1, C/A profile), and a C/A channel at 45 dB-Hz whose loop is
       disabled. Periodic measurement epochs every 100,003 samples and a
       one-shot half way between two. Every correlator and measurement
       record against the closed-loop model (below). The loop must pass
       FLL-assisted PLL on its way to PLL, no record of the loop may carry
       ``late``, and from three epochs after PLL mode every measurement of
       the loop channel is compared with the generator: code phase within
       0.05 chip, NCO less true carrier phase constant within 0.08 cycle
       modulo a half cycle, carrier rate within 20 Hz of the Doppler.
       ``TLP_AID`` reset values, profile staging read back, ``LOOP_CTRL``
       coherent length clamped, dumps inside slots (block offsets 1 to 62).
     - ``test-top_loop_ca``
   * - loop_l5
     - As loop_ca for one L5 channel with NH10 and a data bit every 10
       epochs, 1-chip early-late spacing and the L5 profile, 896 Hz Doppler,
       and measurement epochs every 50,003 samples. The code tolerance is 0.12 chip, because at 6 samples per chip the
       early-minus-late ratio moves in steps of 1/6 chip.
     - ``test-top_loop_l5``
   * - loop_edge
     - A C/A channel whose data bits last four epochs and alternate, so that
       a short run holds many bit edges and each is a data transition, with
       coherent length 2 and three ``LOOP``
       commands: edge not valid (one-epoch intervals), edge one epoch off the
       data bits, then on them. Records bit for bit, at least one closed
       interval over a data transition while the edge is off, and intervals
       closing but none over a bit edge once it is on. The second and third
       commands realign the intervals and keep the loop, which the records
       show. The tracking is not compared with the truth here.
     - ``test-top_loop_edge``
   * - loop_weak
     - Two C/A channels at the same 1,500 Hz Doppler, at 55 and 35 dB-Hz,
       with measurement epochs every 50,003 samples. The strong one pulls in
       from 0.1 chip and 50 Hz. The weak one is armed 0.02 chip and 2 Hz off
       with the hand-off profile, which enters PLL mode at once. Both are
       compared with the truth, the weak one from 20 ms after PLL mode
       within 0.2 chip, 0.15 cycle and 50 Hz (the 1 ms Costas discriminator
       reads 0.063 cycle rms at 35 dB-Hz, 9.4 Hz rms through the
       proportional term).
     - ``test-top_loop_weak``
   * - loop_meas
     - A C/A channel in PLL. A gap of about 120 samples over a periodic
       epoch, which must be marked at the marker sample and flagged moved. A
       one-shot whose index has passed, marked at once and flagged moved,
       its latched index within four blocks of the index reads around the
       command. ``PERIODIC`` cleared with an epoch armed, which is still
       marked. Then epochs every 384 samples (``MEAS_PERIOD`` written as 100)
       while ``awready`` is held low for 150 us, so sets are dropped. The set
       numbers must skip exactly the dropped sets, each header must carry the
       sets dropped before its epoch, ``MEAS_OVERRUN`` at the end must count
       all of them, and every recorded set is compared bit for bit.
     - ``test-top_loop_meas``
   * - loop_reassign
     - Two C/A channels in PLL. ``awready`` is held low around a dump of
       channel 0 while it is reassigned to another satellite and armed
       again, so that dump, whose interval closes, meets the ARM in the
       record path and its update carries the old tag. The new run must
       equal the model, which never applies that update. A one-shot between
       the new start and the first new dump must record channel 0 under its
       new tag with no lock flags, because the mode array entry still holds
       the old tag, and later sets must show its loop again.
     - ``test-top_loop_reassign``
   * - slow_clock_10ppm
     - The slow_clock case at 10 ppm over 160 ms. It takes about half an hour
       of simulation, so it is not in ``make test``.
     - ``test-top_slow_clock_10ppm``
   * - loop_e1
     - As loop_ca for an E1 BOC(1,1) memory code (4,092 chips, 4 ms epochs,
       a data bit every epoch, 0.125-chip early-late half spacing), armed 0.1
       chip and 20 Hz off, because the cross-dot FLL over 4 ms epochs sees at
       most 62.5 Hz. Its phase takes about 30 ms to settle after PLL mode,
       so the truth checks start eight intervals after it, the run covers
       80 ms and is not in ``make test``.
     - ``test-top_loop_e1``
   * - loop_pilot
     - An E5a memory code with NH20 and no data, as a pilot with the edge
       valid, coherent length 4 and the edge epoch written through
       ``LOOP_EDGE`` after the ARM (the start epoch plus one), so the PLL
       uses the four-quadrant arctangent. Armed 0.2 chip and 30 Hz off. The
       truth checks start eight intervals after PLL mode, and the run covers
       80 ms and is not in ``make test``.
     - ``test-top_loop_pilot``

The last run of ``test-top_slow_clock_10ppm`` (seed 1) gave these results.

.. list-table::
   :header-rows: 1

   * - item
     - result
   * - sample periods processed
     - 9,820,884
   * - lost in gaps
     - 54, in 1 gap
   * - loss
     - 5.5 ppm (deficit 10 ppm)
   * - correlator records equal to the model
     - 477
   * - checks
     - 1,437 passed, 0 failed
   * - wall time
     - 1,787 s simulation, 45 s checker

Every run also checks the AXI4 bursts (length, size, INCR, cache 0011, prot
000, ID 0, alignment, inside the ring, at most four outstanding, full
strobes, payload held while not ready), the AXI4-Lite responses (held until
taken, no response without a request), quiet ports during reset from the
second clock edge on, every ``WR_PTR`` read of the ring drain against the
memory commits, and the model-free invariants: the flagged count of each dump
equals the gap samples whose last sample before the gap lies in that epoch,
the gap flag matches the gap events, a dump whose epoch holds a time-lost
marker carries ``time_lost``, and the sample periods between two dumps times
the commanded rate make exactly one code period within one sample step.

The default top-level suite (the 16 targets before ``agc`` was added,
``TEST_JOBS=4``, testbench already built) took 5 minutes 4 seconds and 5
minutes 19 seconds in two runs on the shared machine. Each simulation took 36 s to 67 s, and the checker 8 s to
160 s (``gaps``).

Event path at the top level
---------------------------

These tests hold the event records to the counts the host can read. They run
without the model checker, and the testbench makes every check. Each reads the
ring itself and keeps every event record, the first sequence number and the
count of missing ones.

.. list-table::
   :header-rows: 1

   * - name
     - stimulus and checks
     - target
   * - ev_seq_hold
     - No channels, ``EVENT_EN`` and ``ENABLE`` set, a 64 KB ring drained
       about every 1,000 cycles. The memory holds ``awready`` and ``wready``
       low for about 32,400 cycles, and meanwhile the sample clock stops 16
       times for 400 cycles, 2,000 cycles apart (``STALL_LIMIT`` 64).
       ``GAP_COUNT`` rises by 16 and no burst is accepted during the hold.
       ``REC_DROP`` is 0, the first sequence number is 0 and none is missing.
       Records written plus ``EVENT_DROP`` 7:0 equal the 32 events raised,
       ``EVENT_DROP`` 7:0 is between 1 and 28, bits 15:8 are 0, and
       ``STATUS.EVENT_DROP`` is set and clears by W1C. The records are the
       oldest events in order, each ``EV_STALL`` or ``EV_TIME_LOST`` (cause
       3) of its stop with its index inside that stop's window.
     - ``test-top_ev_seq_hold``
   * - ev_dump_lost
     - 60 channels with 64-chip LFSR codes at 1/8 chip per sample
       (512-sample epochs). Even slots start at the last sample of a block,
       odd slots at the first sample of the next. ``CORR_EN`` is 0, the
       memory answers at once and a 1 MB ring is drained about every 1,000
       cycles. The loop processor cannot keep up, so engine FIFOs overflow
       during 80,000 cycles. ``EV_DUMP_LOST`` records equal ``DUMP_LOST``,
       ``EVENT_DROP`` and ``REC_DROP`` are 0, and no sequence number is
       missing. Each event has a channel below 60 and an index on its
       channel's dump grid, no dump is reported twice, and the argument never
       decreases, is at least the number of events so far and ends at
       ``DUMP_LOST``.
     - ``test-top_ev_dump_lost``
   * - ev_dump_pair
     - As ev_dump_lost, but odd slots start at the first sample of the block
       whose last sample the even slots start on, so two slots of each engine
       lose a dump in consecutive cycles. Same checks.
     - ``test-top_ev_dump_pair``
   * - ev_recovery
     - Eight L5/E5a channels without a partner track 300 to 328-chip LFSR
       codes at 60 dB-Hz with code lock, ``rec_en``, ``REC_CTRL.ENABLE``,
       ``EVENT_EN`` and ``LOCK_STALL`` of 1,000, and a 256 KB ring that is
       not drained. The sample clock then stops for 2,500 processing cycles.
       The memory answers each burst within 2 cycles. Code lock in PLL mode
       on every channel before the stop and 300 us later, the stall clears
       the lock flags, and every channel is stopped under its next tag. The
       ring holds one ``EV_LOSS`` (cause 2) then one ``EV_DROP`` (cause 1)
       under its tag for every channel, one ``EV_STALL`` and one
       ``EV_TIME_LOST`` (cause 3), and nothing else. ``REC_DROP``,
       ``REC_EVENT_DROP``, ``EVENT_DROP`` and ``LOCK_DROP`` are 0, and no
       sequence number is missing.
     - ``test-top_ev_recovery``
   * - ev_recovery_slow
     - As ev_recovery with a random response delay of 0 to 20 cycles.
     - ``test-top_ev_recovery_slow``

Not checked here: the channels of ev_recovery never reach phase lock, because
the 1 ms loop profile is too weak for 30 us epochs, and the header tag of
``EV_DUMP_LOST`` is not compared.

Closed loop at the top level
----------------------------

The loop tests compare their records with a closed-loop model
(``dv/model/sgn_loop.py``). Each run of a channel is computed with the
channel model, and its dumps go one by one to the loop processor model
(``dv/model/sgn_tlp.py``), which gets the profiles, aiding factors and
``LOOP`` settings from the host log. A rate update becomes visible to the
engine two blocks after the block of its dump, and the run is computed again
with it, so lateness follows the engine rules of the interface
specification. Any arrival before the next dump of the channel gives the
same records, and a run where the next dump lies within eight blocks fails
as undecidable. A ``LOOP`` command applies to the first dump six blocks
after the index read behind it, and a dump within six blocks of either read
also fails as undecidable. Runs of one channel share one loop state, so a
dump that carries an old tag meets the state of the run it belongs to.

The measurement latch model (``dv/model/sgn_meas.py``) marks the first
processed sample at or past the armed index. A host setting lands somewhere
between the index read before it and four blocks after the read behind it,
and the checker places it where it explains the most header records. The
specification does not say how soon the latch arms the next target after a
mark, so an epoch whose index passed meanwhile may be latched up to four
blocks after the mark before it. The channel records are the snapshots of the closed-loop run at
the latched sample. The mode array entry copied with them may come from any
dump of the channel made in the four blocks before the latched sample, or
from the last one before those, and the record must equal one of these.

The profiles are written by the tests (``load_profiles`` in
``dv/top/sgn_top_tests.svh``). A gain is the part of the error removed per
update: the FLL and PLL coefficients are the gain times 2^32 / (61,380 T),
with T the epoch or interval in milliseconds, and the DLL coefficient also
divides by the slope of the early-minus-late ratio at the spacing used.

.. list-table::
   :header-rows: 1

   * - profile
     - FLL
     - PLL (K1, K2), assist
     - DLL
     - switches
   * - 0, C/A at 1 ms
     - 0.25
     - 0.15, 0.011, 0.1
     - 0.2, slope 4/3
     - FLL-PLL below 60 Hz, PLL below 0.1 cycle, FLL above 150 Hz, 3 intervals
   * - 1, L5 at 1 ms
     - 0.25
     - 0.15, 0.011, 0.1
     - 0.2, slope 2
     - as profile 0
   * - 2, E1 at 4 ms
     - 0.5
     - 0.3, 0.045, 0.2
     - 0.2, slope 4.8
     - FLL-PLL below 30 Hz, PLL below 0.1 cycle, 1 interval
   * - 3, E5a pilot, 4 ms intervals
     - 0.5
     - 0.3, 0.045, 0.2
     - 0.2, slope 2
     - FLL-PLL below 15 Hz, FLL above 40 Hz, 2 intervals
   * - 4, C/A hand-off
     - 0.025
     - 0.15, 0.011, 0.01
     - 0.05, slope 4/3
     - PLL mode after the first two intervals, never back to FLL

The loop channels run at 55 dB-Hz except the weak one. Even there the
1 ms FLL read 23 Hz rms in runs of the model with the NCO on frequency,
several times its thermal figure, and the prompt phase wandered smoothly by
a few hundredths of a cycle, which we put down to the 16-step carrier
table. The PLL therefore takes over at 60 Hz and has a wide bandwidth to
pull in the rest. Runs of the model over the pull-in of loop_ca reached PLL
mode within 25 epochs for ten starting phases.

The loop runs are the longest top-level tests. With the testbench built, on
the shared machine at a load average of about 15, where the simulation ran
at about 100 us of sample time per second, the six in the default suite
took from 110 s (``test-top_loop_meas``) to 281 s (``test-top_loop_weak``)
each, above the three minutes we aim for, and ``test-top_loop_e1`` and
``test-top_loop_pilot`` about 13 minutes each.

The host arms from its own estimate of the sample edge of an index, which
``read_sample_index`` takes as the edge of its read less 18 samples. With
24 there, the estimate was 5 to 6 samples short in every loop run, which is
a whole chip at L5, so the L5 channel started 1.3 chip off and locked 500
Hz off its Doppler, where a Costas PLL and the cross-dot FLL over 1 ms see
nothing. The initial errors of the loop tests are therefore nominal, within
a sample of the estimate.

Top-level lock and recovery tests
---------------------------------

These tests run the lock monitor, the recovery sequencer and the acquisition
engine around real channels, from a blocked or misleading signal to the
event records, commands and narrow jobs that follow. A top-level run with
the lock units takes about half a minute of wall time per millisecond of
sample time, so each run is kept to about 40 ms and the lock settings are
shortened to fit:

* Lock profile 0 (1 ms epochs): outage windows of two reports (``out_w``
  2), lost after two low windows (``out_n`` 2), ``out_th`` 96, so a window is
  low when its mean prompt power is below three times the noise tap's,
  ``nf_k`` 4 and a hold-off of at most four windows. Profile 1 (E1, 4 ms)
  has ``out_n`` 3, a hold-off of two windows and ``cn0_bias`` 96. At 36
  dB-Hz a window of two reports is low once in six, so the channels near
  that level take profile 2, with windows of four reports, ``out_n`` 3 and a
  threshold of 1.5 times the noise per report (low once in 700 windows).
* Side-peak windows of two reports with ``sp_n`` 2, and a ``slew`` of half a
  chip over one epoch.
* Data bits of one epoch with ``bit_len`` 1 where only the bits matter, so
  bit sync comes at the first report in PLL mode. The partner test needs the
  bit position, so its L1 bits last 5 epochs and alternate.
* Cross-correlation windows of 8 bits (``XC_LEN`` 8, ``XC_HI`` 8, ``XC_LO``
  0, ``XC_WINDOWS`` 3). ``XC_GAP`` is 0 because a data channel with
  ``bit_len`` 1 reads C/N0 0, and ``XC_TOL`` is 40 Hz.
* Requeue template 0: a C/A search of two frames of 4,096 points (K 2) over
  5 bins of 250 Hz, 9 bins for warm searches, ``max_narrow`` 2.

The loop profiles are those of the loop tests, with profile 5 added for L5
hand-off (profile 4 with the DLL gain of profile 1). Channels start from the
truth within 0.02 chip and 2 Hz unless the scenario says otherwise.

The checker does not compare these records with a model, because the lock
monitor and the sequencer close the loop over the loop processor. It holds
them instead to the event table and to the scenario. Every event record must
carry a known code, a channel and an argument of the form the table gives,
with its reserved bits zero, and there must be no gap, stall or lost-dump
event. Every correlator record must belong to a run that an arm started: a
host ``ARM``, an acquisition record with ``ARMED`` (tag plus one) or an
``EV_PARTNER_START`` (tag plus one). Within a run only the first record
carries ``first``, the epoch count steps by one, no sample is flagged, and
consecutive dumps lie one code period apart within 8 samples, or a chip more
for a slewed epoch. Sequence numbers must have no gap. The testbench reads
``CH_STATE``, ``LOCK_STATE``, ``REC_REQ``, ``REC_WAIT``, ``ACQ_REQ`` and
``IRQ_STATUS`` at each step, and at the end ``LOCK_DROP`` and
``REC_EVENT_DROP`` must be 0.

.. list-table::
   :header-rows: 1

   * - target
     - scenario
     - checks
   * - ``test-top_lock_outage``
     - A C/A channel at 50 dB-Hz with recovery enabled and the acquisition
       engine on. The satellite is blocked from 7 to 15 ms.
     - One ``EV_LOSS`` (outage) at the dump sample of a report inside the
       blockage, then a ``STOP`` (``CH_STATE``), the ``LOSS`` status and a
       wait in ``REC_WAIT``. One narrow record per ``EV_REQUEUE``, each with
       the template's identifier, K and bin count and the tag after the stop.
       The failure count steps from 0, warm from ``max_narrow`` on, and the
       first requeue carries the tag of the report. Jobs on blocked data fail,
       the one on data after the blockage detects and arms, then
       ``EV_REACQUIRED`` and the ``RECOVERY`` status. The new run's first
       dump lies a whole number of periods after the record's target, with
       the epoch count of the catch-up. Code lock under the new tag, and the
       prompt over ten times the noise tap in its last records.
   * - ``test-top_lock_boc``
     - An E1 BOC(1,1) memory code at 50 dB-Hz, 4 ms epochs, armed half a chip
       late with ``half_wide`` 128, so the prompt sits on a side peak and the
       very-early tap on the main peak.
     - ``EV_FALSE_LOCK`` kind 1 with direction 1 at the second report, which
       ends the first side-peak window, and the first two records show the
       side peak. ``EV_RECENTER`` (advance) follows, exactly the epoch two
       after the report is slewed, the tag does not change, and the last
       three records have the prompt above both very-early and very-late.
   * - ``test-top_lock_xcorr``
     - A strong C/A satellite S at 56 dB-Hz in the strong table, a genuine
       satellite W at 36 dB-Hz and the same Doppler whose data bits share a
       run of ten with S, and a false channel X whose memory code is S's code
       moved by 20 chips with 460 of 1,023 chips flipped, so it tracks S
       about 20 dB down. The acquisition engine is off. The carrier NCO
       starts at phase zero and a phase pull-in at 36 dB-Hz took about 20
       ms, so S's carrier phase is set to zero where X starts.
     - ``EV_FALSE_LOCK`` kind 2 naming S, at a report of X, and the 24 bits
       of X before that report (a weak bit is compared one bit late) all
       agree, or all differ, with those of S. Then
       ``EV_REQUEUE`` (count 0), the stop, and X's request waiting in
       ``REC_WAIT`` and ``ACQ_REQ``. No event for S or W, both keep running,
       and W tracks to the end.
   * - ``test-top_lock_partner``
     - An L1 C/A channel with bit sync on 5-epoch bits (``bit_len`` 5), and
       its L5 signal 0.8 L5 chip later with a 5-chip secondary code and no
       data, so the L1 bit position is the L5 secondary index as it is for
       20-epoch bits and NH10. LOCK with ``start`` and a code offset of -0.75
       chip starts the L5 channel (pilot set, so the secondary sync runs). A
       second L5 channel is armed by the host with its secondary index three
       off.
     - One ``EV_PARTNER_START`` naming the L1 channel, the ``RECOVERY``
       status, ``CH_STATE`` armed under the next tag. The first L5 record is
       ``first`` and ``slewed`` and ends the epoch of the same count as an
       L1 record, 4.5 samples later for the code offset. The two records
       before any loop update have the prompt above the late taps. No
       ``EV_SEC_SYNC`` and no sign flip of the prompt over the last ten
       records, so the arm's secondary index is right; code lock and
       secondary sync at the end. The second L5 channel gives one
       ``EV_SEC_SYNC`` with the true index of the epoch two after its
       report, that epoch alone is slewed, and its prompt then keeps its
       sign. No loss on any channel.
   * - ``test-top_lock_race``
     - Two C/A channels lost in a blockage while the acquisition engine is
       off. A is reassigned while its narrow request waits. The engine is
       enabled, and B is reassigned while its job waits for samples of a sky
       where B's old satellite is back.
     - A's request and wait are cleared by its reassignment, and B's wait by
       its own while the job still runs. The only narrow record is B's,
       ``STALE`` and not ``ARMED`` though ``DETECTED``. No ``EV_REACQUIRED``,
       no ``RECOVERY`` status, no record under a tag that no host arm gave,
       both channels end under their host tags with code lock, and the
       prompt is over ten times the noise tap.

With the testbench built, two runs at a time on the shared machine took
598 s (``test-top_lock_race``, 22 ms), 706 s (``test-top_lock_outage``, 26
ms), 845 s (``test-top_lock_boc``, 32 ms), 869 s (``test-top_lock_partner``,
34 ms) and 1,042 s (``test-top_lock_xcorr``, 40 ms), far above the three
minutes we aim for. Each runs one seed.

The secondary index set by an offset is also checked bit for bit in the
engine testbench (case ``sec_set`` of ``test-engine``: on time with and
without a rate, late, the last index so that the next epoch wraps, two in
turn, and one replaced by an offset without ``sec_set``) and in
``test-model_xcheck``.

What these runs do not check: the records are not compared bit for bit with
a model, the narrow records are not compared with the acquisition model, the
partner arm's fields are seen only through its first dump, and the C/N0 and
phase-lock values are not checked, because the data channels have
``bit_len`` 1 or too few bits for an estimate.

Loop processor testbench
------------------------

``sgn_tlp`` has a testbench of its own (``dv/tlp``), because its arithmetic
is too deep to check through the record path alone. The testbench drives
the fixed ports of the unit and closes the loop itself. Each channel keeps a
true C/A-like signal (code phase, carrier phase, Doppler and Doppler rate,
data bits on 20-epoch edges, C/N0) and the engine NCO, integrated from the
commanded rates with the engine rules of the interface specification: an
update tagged t applies from the first sample of epoch t, and it is late only
if epoch t had begun when it arrived, in which case it applies at the next
dump sample and that dump carries ``late``. An update arrives in the epoch
after its dump, so the tag e + 2 of the loop processor is on time. Every epoch
gives six taps with the triangle correlation at their spacing, the carrier
phase and frequency error over the epoch, and complex Gaussian noise scaled
like the engine accumulators (carrier table gain 7.07, 2 LSB per sample and
component), with the noise of taps closer than a chip correlated by their
overlap. The N tap is noise only.

A round is one epoch of every active channel. Its dumps are offered at once
in a random order, and the round ends when every report, update and
forwarded dump is out. The log holds every dump taken, every input with the
cycle it was sampled in, and every output. ``dv/tlp/check_tlp.py`` then
replays the inputs through the model (``dv/model/sgn_tlp.py``) and requires
every update, report and forwarded dump bit for bit and in order. Every
logged mode array entry must hold the model's tag and flags with C/N0 not
valid once its channel has had a dump, and read all zero before. The
``expect`` lines of a case add checks on the design's outputs that are taken
from the specification and not from the model (listed in ``check_tlp.py``).
The model reads the specification as follows where it leaves a choice:

* a dump has started when it is taken from the queue, so a ``LOOP`` command
  after that applies from the next dump of the channel;
* a ``LOOP`` command enables a loop that was not enabled when it sets enable
  while the stored settings have it clear. Several commands before one dump
  add up, and a reinitialization takes the place of a realignment, so a loop
  disabled and enabled again before its next dump is reinitialized;
* a ``LOOP`` command that clears enable realigns the channel like any other,
  so the channel keeps its mode and reports it while disabled. The design
  does the same. The specification also says that a disabled channel always
  reports FLL, which does not hold after such a command, so the two
  sentences have to be reconciled there;
* the DLL uses the rates of the last snooped ARM at the time of the close.

.. list-table::
   :header-rows: 1

   * - case
     - checks
     - target
   * - pullin
     - Three C/A channels (45, 45 and 42 dB-Hz) armed 0.3 chip and 200 Hz
       off, coherent length 20 from the bit edge, tracking profile. The
       modes must go FLL, FLL-assisted PLL, PLL, reach PLL within 3,000
       epochs and end with the code within 0.05 chip and the carrier within
       0.1 cycle (modulo a half). No dump may be ``late`` at the engine, and
       every interval must close, so closes are exactly 20 epochs apart.
     - ``test-tlp``
   * - coherent
     - Coherent lengths 1, 5 and 20, pilots with and without an edge
       (four-quadrant and Costas), the third-order PLL and second-order DLL
       profile, random profiles, L5/E5a band aiding, C/N0 from 30 to 50
       dB-Hz. ``F_DROP`` is lowered for 100 epochs, so locked channels drop
       back to FLL and pull in again.
     - ``test-tlp``
   * - skips
     - Ten channels with every flag injected (``late``, ``blank``, ``gap``,
       ``time_lost``, ``slewed``, ``first``, ``dump_lost``), lost dumps
       (an epoch missing, ``dump_lost`` on the next), tag changes and ARMs
       mid-interval, ``LOOP`` between dumps and 1 to 11 cycles after the
       channel's dump was taken, loops disabled and enabled, ``PROF_CMD``
       and aiding factor changes, full-scale random accumulators.
     - ``test-tlp``
   * - backpressure
     - Twenty channels, half of them in ``CORR_EN``, with ``i_rec_pop`` and
       ``i_upd_ready`` at random and held low for up to 6,000 cycles, and
       ``CORR_EN`` changes. Offered updates and forwarded dumps must stay
       unchanged until taken (assertions in the testbench).
     - ``test-tlp``
   * - burst
     - Sixty channels, so every round offers 60 dumps at once, with every
       channel forwarded to a writer that pops at most every other cycle.
       Each round must finish (last report, update or forwarded dump) within
       15,360 cycles of its first offered dump.
     - ``test-tlp``
   * - realign
     - Seven channels at 45 dB-Hz pull in to PLL. In epoch 1,000 after the
       arm, five of them get a ``LOOP`` command with the same settings, a
       coherent length of 10, an edge 40 epochs back (5 cycles after the
       channel's dump was taken), an edge about 300 epochs ahead of the
       channel, and another profile. Each must stay in PLL mode through the
       command and move its carrier rate by at most 350 (about 5 Hz) from
       the last update before it, and every close must end an interval of
       the new settings, the first one covering no dump from before the
       command. The sixth is disabled and enabled again 10 epochs later,
       the seventh is disabled and enabled again before its next dump, and
       both must then report FLL at once. No dump may be ``late``.
     - ``test-tlp``
   * - edge
     - Edge epochs ahead of the channel's first dump by 1 to 20 epochs, by
       45 to 64 epochs across the epoch count wrap, and by 3 epochs for a
       pilot at a coherent length of 5, and behind by about 30,000 epochs
       and by 1 to 20 epochs across the wrap. Every channel must pull in as
       in pullin (PLL within 1,200 epochs), no dump may be ``late``, and
       every close must fall where ``e - edge_epoch``, taken as a signed
       16-bit value, is ``L - 1`` modulo L.
     - ``test-tlp``
   * - lcnt
     - Four channels whose profiles are rewritten while they run. ``LCNT`` is
       lowered from 250 to 8 after about 35 qualifying intervals, once in
       FLL and once in FLL-assisted PLL, and the channel must switch at its
       next close (the model confirms that the count had reached the new
       ``LCNT``). With ``LCNT`` 0 and 1 and ``F_TH`` 0 the channel must stay
       in FLL for 400 epochs, switch at the first close after ``F_TH`` is
       raised, stay in FLL-assisted PLL while ``P_TH`` is 0, and switch to
       PLL at the first close after ``P_TH`` is raised.
     - ``test-tlp``
   * - random
     - Thirty channels with random spacings, profiles (``LCNT`` 0 to 255),
       flags, lost dumps, ARMs, ``LOOP`` and ``PROF_CMD`` commands, holds and
       aiding factors, seeds 1 and 2.
     - ``test-tlp``
   * - jitter
     - Four channels at each of 35, 40 and 45 dB-Hz with the tracking
       profile for 14,000 epochs, bit-exact as above, with no dump ``late``
       and every interval closed, then the jitter targets below.
     - ``test-tlp_jitter``

The tracking profile (``dv/tlp/tlp_loops.py``) has a second-order PLL of
3 Hz and a first-order carrier-aided DLL of 1 Hz with 1-chip early-late
spacing, designed for a close every 20-epoch interval, and an FLL on the
1 ms pairs for pull-in. The same file gives the noise bandwidth of the loop
as it runs, from its impulse response, and the thermal-noise bounds.
``dv/tlp/tlp_sim.py`` runs the model in the same closed loop in Python and
was used to choose the profile. The jitter check takes each channel from
2,000 epochs after it last entered PLL mode, pools the channels of one C/N0
about their own means, and fails a figure above 1.3 times its bound or a
channel that slips a half cycle. The bounds use the noise bandwidth of the
loop closed at the spacing measured in the run, which is 20 epochs, so every
interval closes. With the update applied two epochs after the close, that
bandwidth is 3.62 Hz for the PLL and 1.06 Hz for the DLL, against the 3 Hz
and 1 Hz of the design.

.. list-table::
   :header-rows: 1

   * - C/N0
     - code jitter (bound)
     - carrier-phase jitter (bound)
     - target
   * - 35 dB-Hz
     - 0.0128 chip (0.0130), ratio 0.99
     - 0.0319 rad (0.0340), ratio 0.94
     - ``test-tlp_jitter``
   * - 40 dB-Hz
     - 0.0074 chip (0.0073), ratio 1.02
     - 0.0180 rad (0.0191), ratio 0.94
     - ``test-tlp_jitter``
   * - 45 dB-Hz
     - 0.0038 chip (0.0041), ratio 0.94
     - 0.0113 rad (0.0107), ratio 1.06
     - ``test-tlp_jitter``

The figures are from seed 1, with 45,086, 45,180 and 46,126 settled epochs at
35, 40 and 45 dB-Hz. All six meet the target. ``make test-tlp_jitter`` took
58 s on the shared machine with the testbench already built, 43 s of it in
simulation.

Channels with a coherent length of 1 form an FLL pair at every close (1,499
of 1,500 closes of channels 3, 7 and 13 in the coherent case had a frequency
error). The tracking profile is designed for 20-epoch intervals, so no
pull-in check is run at a coherent length of 1.

The ``edge_port`` case of ``make test-tlp`` drives the edge input of the
loop processor. Seven channels run with no edge for 300 epochs, so every
epoch closes an interval of one. Then one gets an edge of its tag, one an
edge of an older tag, one an edge followed by a ``LOOP`` command, one two
edges before its next dump (the second a different bit edge), one an edge 3
cycles after its dump was taken, one an edge followed by a tag change, and
one an edge during its dump and a ``LOOP`` command with another edge before
the next. Besides the bit-exact comparison, every close from one interval
later must end a 20-epoch interval from the edge that should have been
used, and the channels whose edge was dropped must keep closing every epoch.

Lock monitor testbench
----------------------

``sgn_lock_mon`` has a testbench of its own (``dv/lock``), because its
per-channel state is hard to reach through the loop processor. No loop
processor runs there. ``dv/lock/lock_cases.py`` writes the reports
directly: the raw prompt with the data bit or the secondary code against the
engine's replica index, the six tap powers ``(I^2 + Q^2) >> 16`` of taps with
Gaussian noise at a chosen C/N0 (2 LSB per sample and component, carrier
table gain 7.07), the loop mode, the flags, and closes with a phase error.
The pilot streams follow the index corrections that their ``SEC_SET``
actions ask for, two epochs later.

The testbench ``dv/lock/tb_lock_mon.sv`` reads a case file of commands:
reports (at least 80 cycles apart, runs of them exactly 80 apart), ``LOCK``,
``LPROF_CMD`` and ``LOOP`` commands, cross-correlation settings with their
clear pulses, snooped writes, mode array entries, stall levels and
``LOCK_STALL``, holds of the sequencer and peeks. It takes actions with random
backpressure, asks random peeks between reports, and logs every input with
the cycle it was sampled in and every output: actions as they are taken,
edges, stall loss maps, each change of a register-array entry, peek answers
and ``LOCK_DROP``. It checks that an offered action stays unchanged until
taken, that the stall loss map is a one-cycle pulse, that every peek takes
the same number of cycles and that no output is unknown.
``dv/lock/check_lock.py`` replays the logged inputs through the model
(``dv/model/sgn_lock.py``) and requires, bit for bit and in order, every
action, edge and stall loss map, the sequence of values of every
register-array entry, the final ``LOCK_DROP`` and every peek made at a quiet
point. A ``LOCK_DROP`` count outside a hold must fall within 80 cycles of a
report, which the model then leaves out; counts during a hold are action
drops, and the model keeps the first eight actions of a hold. Each edge must
leave after the register-array changes of the channel's earlier reports and
no later than the first change from its own report on, and each action after
the changes of earlier reports, which checks that a held secondary edge
waits for epoch r + 2.

The specification leaves the processing time free, so every input that the
model applies between two reports comes when the reports it must not
overlap are 20,000 cycles old: a channel's ``LOCK`` settings, ``LOOP``
commands, mode array entry, snooped configuration and arm after the
channel's own last report, and profiles, cross-correlation settings, stall
clears, holds and carrier rates of table channels after every report. The checker confirms this from
the log. The testbench therefore assumes that a report is processed within
20,000 cycles of its arrival (64 reports of about 300 cycles each).

The model reads the specification as follows where it leaves a choice:

* within a report the steps run in the order of the specification's
  sections, so the noise floor is updated before the window test, the
  secondary search comes before the side-peak window (a report that raises
  ``SEC_SET`` counts into no window), and a loss and a C/N0 estimate in one
  report leave C/N0 not valid;
* an estimate of a lost channel still sets C/N0 (not valid) and the
  phase-lock flag, since only C/N0 valid is excepted;
* a ``first`` report clears the window sums but not the count of reports in
  the window, which still counts from the reinitialization, and it leaves
  the code-lock flag;
* bit sync is decided when a bin increments. The pilot NWPR interval and
  the replica index at the reinitialization take the epoch difference
  modulo 2^16 first, and a pilot interval counts epochs from the first
  report after sync;
* a data channel with B = 1 gets C/N0 0 with C/N0 valid from its estimates;
* the cross-correlation test uses the register array as it stands before
  the report's entry is written, for the weak channel too. After a hit every
  pair count of the weak channel is zero and the lowest entry that hit is
  reported, and ``|d - k * h| < h / 2`` is exact;
* a reinitialization clears the channel's pair counts and previous bit as a
  weak channel, and an edge it had still to send;
* a held secondary edge goes before an edge asked for again by a ``LOOP``
  command in the same report;
* the peek shows the last report with ``skip`` clear under the current tag,
  with the sync flag, phase and length as they were after that report (the
  phase is compared only with sync);
* the mode bits of an entry are taken from the mode array when the entry is
  written, and a stall that stays past ``LOCK_STALL`` clears once.

A profile that channels use is rewritten only in its thresholds, and a
channel's bit length, pilot flag and secondary code change only with a new
tag, because the specification does not say how a window, interval or
histogram already under way meets a new length. Pilot NWPR intervals stay
clear of the epoch wrap.

.. list-table::
   :header-rows: 1

   * - case
     - checks
     - target
   * - reinit
     - Reinitialization by the first report and by tag changes mid-stream
       (with and without ``first``, back to an older tag), a channel that
       reports with no settings or snoops, peeks before and after. The new
       tags must show in the register array.
     - ``test-lock_mon``
   * - first
     - ``first`` without a tag change: after an outage loss, twice in a
       row, and mid-window during a hold-off with the very-early tap above
       the prompt. Exactly one loss, and code lock again at the end.
     - ``test-lock_mon``
   * - noise_floor
     - ``nf_k`` 0, 1, 5 and 15 with the count past 255, windows tested at
       about the prompt-to-noise ratio of 40 dB-Hz, and steps of the noise
       tap by 1.6 and 0.5. With ``nf_k`` 5 the raised floor must lead to a
       loss.
     - ``test-lock_mon``
   * - outage
     - Zero signal after the hold-off with ``hold_max``/``out_n`` of 0/0,
       1/1, 5/4 and 3/2, the hold-off ended by power and, with the
       very-early tap above the prompt, by ``hold_max``. Exactly one loss
       per channel, and no code lock after the signal returns. Fixed powers
       at the edges of the tests: a window sum exactly at the threshold is
       not low and one below is, and a prompt equal to the very-early tap
       does not end the hold-off.
     - ``test-lock_mon``
   * - bitsync
     - Data bits every 20 epochs with the edge at a random bin, skips and
       FLL-assisted reports, C/N0 38 and 45 dB-Hz, B = 1 (C/N0 must read 0),
       B = 4 and B = 20 across the epoch wrap, and an edge that alternates
       between two bins until the histogram reaches 63 and is cleared. Every
       edge must be a true bit edge.
     - ``test-lock_mon``
   * - secsync
     - Pilots with codes of 4, 20, 25 and 100 chips, a random true phase
       and arm index, d = 0, skips, a code whose shift by two is its
       inverse (the lowest offset wins), and a jump of exactly S epochs
       after a shorter one. Every edge must have corrected index 0 and every
       ``SEC_SET`` the true index of the report epoch plus 2; the stopped
       channel sends no edge.
     - ``test-lock_mon``
   * - cn0
     - NWPR at 30, 35, 40, 45 and 50 dB-Hz (data, M = 20) and 35 and 45
       dB-Hz (pilots, M = 20), each within 2 dB; a phase 60 degrees off
       (no phase lock); a noiseless negative prompt (B' <= 0, C/N0 255) and
       a zero prompt (A <= 0, C/N0 0); closes with phase errors at and past
       ``slip_th``, -32768, and in FLL-assisted mode.
     - ``test-lock_mon``
   * - sidepeak
     - BOC channels with the side peak early and late, at the window size
       of 0, equal very-early and very-late sums (retard), a centred
       channel, the test turned off, and skipped reports.
     - ``test-lock_mon``
   * - settings
     - ``LOCK`` between reports: another profile with the recovery fields,
       the side-peak test on and off, a profile that declares an outage,
       and a new bit length with a new tag.
     - ``test-lock_mon``
   * - stall
     - A stall in the background and one alone, both shorter than
       ``LOCK_STALL``, a clear with five channels in code lock and one in
       hold-off (the loss map must hold the five), a clear with none, and
       ``LOCK_STALL`` 0 with a long stall. The lost channels must not regain
       code lock, and a new tag must.
     - ``test-lock_mon``
   * - rep_overflow
     - Ten pilots with a code of 128 and no signal, reports 80 cycles apart.
       The search tries one offset per cycle, so reports must be dropped
       and counted.
     - ``test-lock_mon``
   * - act_overflow
     - Twelve channels raise a side peak each during a hold, past the
       spacing of their previous ones: ``LOCK_DROP`` must be 4. Then 20%
       backpressure.
     - ``test-lock_mon``
   * - xcorr_same
     - A weak channel (32 dB-Hz) on the bits of a strong one (46 dB-Hz),
       default settings and a C/N0 gap of 10 dB. Exactly one ``XCORR``,
       between 768 and 850 bits after the start.
     - ``test-lock_mon``
   * - xcorr_genuine
     - A weak channel at 30 dB-Hz and the strong channel's Doppler whose
       bits equal the strong ones for 60 bits in every 300 and are
       otherwise independent, 1,560 bits with the default settings. No
       ``XCORR``.
     - ``test-lock_mon``
   * - xcorr_offset
     - Eight pairs on the L1 table and three on the L5 table, windows of
       16 bits (14 and 2) and 4 windows. The weak
       bit is compared one bit late, so with weak bits ending 1 sample,
       25,000 samples, 3 epochs, and 9 epochs and 40,000 samples after the
       strong ones, or 20,000 samples before, the strong bit is bit 1 of the
       history, and with the strong stream 30 epochs ahead in processing
       order bit 2: all must be found. Weak bits 10.5 epochs after (the
       nearest strong bit is the wrong one) and a strong stream 50 epochs
       ahead (bit 3) must not. On the L5 table, weak bits exactly half a bit
       after must not be found, one sample less must, and so must inverted
       weak bits.
     - ``test-lock_mon``
   * - xcorr_lead
     - Weak bits that end 1, 20,000 and 61,000 samples before the strong
       bits they copy, with the reports in dump order (the false lock of
       DR-08). All must be found.
     - ``test-lock_mon``
   * - xcorr_doppler
     - Doppler modulo 1 kHz with a 5 Hz tolerance: offsets of 0, 1 kHz,
       -2 kHz plus the tolerance and -3 kHz minus it (L5 table) are found,
       500 Hz and 1 kHz plus the tolerance plus one are not, nor is a weak
       channel only 5 dB below the strong one. Then a table write restarts
       the history of a strong stream 30 epochs ahead, whose weak channel
       needs bit 2, and moves another entry, whose strong bits are then not
       valid at some bit ends (FLL-assisted mode). Last, a strong and a weak
       channel take new tags.
     - ``test-lock_mon``
   * - xcorr_wrap
     - Carrier rates across the 32-bit wrap with no modulus at and one below
       the tolerance, a modulus whose inverse is one too small, and inverted
       weak bits with ``XC_LO`` 0. Then strong channels that take a new tag,
       with ``XC_GAP`` 0 and a weak channel without a C/N0 estimate, so the
       pair is tested as soon as the strong history restarts: bits of 20
       epochs, and bits of one epoch (``XC_BIT`` 61,380), whose first bit
       under the new tag is valid.
     - ``test-lock_mon``
   * - resend
     - ``LOOP`` commands to synced channels: B of 20, 1 and 4 (across the
       epoch wrap), pilots with codes of 4, 25 and 100, two commands to one
       channel, and one followed by a new tag. Each command gives exactly
       one edge at the channel's next report, except the one before the new
       tag. ``LOOP`` commands to channels without sync (bitsync, secsync)
       give none.
     - ``test-lock_mon``
   * - order
     - Two actions from one report: a weak BOC channel that hits at every
       bit and raises a side peak every third report, a BOC channel whose
       outage and side-peak windows end together at its loss, and a pilot
       whose loss and ``SEC_SET`` come from its fourth report. They must
       leave as side peak then cross-correlation, loss then side peak, and
       loss then secondary index.
     - ``test-lock_mon``
   * - saturation
     - A noiseless pilot prompt at full scale with the quadrature slightly
       smaller, 200 intervals of 20 per estimate: ANB saturates at 2^51 - 1
       and AND does not, so with ``pli_th`` 1 the phase-lock flag must be
       set (256 AND is 3.16e15, ANB 2.25e15), and C/N0 must read 255.
     - ``test-lock_mon``
   * - random
     - Channels that start, pause, change their settings, mode array entry
       and rate, get ``LOOP`` commands, and restart with new tags; random
       profiles, flags, lost epochs, ``first``, FLL stretches, phase errors,
       BOC, pilots, a pair on shared bits, profile and table writes,
       background stalls, stall clears, holds, random and strict peeks and
       backpressure. Seeds 1 to 4.
     - ``test-lock_mon``

``make test-lock_model`` runs the ``expect`` lines of every case above on
the model alone, with the testbench's timing, so the stimulus and the model
can be checked without the design.

Not tested: the rows of "Where requests meet" that involve the lock
monitor (a ``LOCK`` or ``LOOP`` command while the channel's report is
processed, ``LPROF_CMD`` to a profile in use, an ``XC_TABLE_*`` write during
a bit event, a stall clear at the end of a report), because the testbench
applies such inputs only at quiet points; profile writes that change a
window, interval or histogram length under a running channel; pilot NWPR
intervals across the epoch wrap; runs longer than 65,536 epochs; and the
saturation of ``AND`` and ``AWB``. A peek made while reports flow is only
checked against the reports that may be the last one processed.

``make lock_model_mutants`` (not a test) measures what the suite can tell
apart. It changes one rule at a time in a copy of the model (comparisons one
off, steps reordered, widths, the one-bit-late comparison, the spacing of
offsets, the held edge, the edge sent again, the mode merge, the stall
clear, the queue size) and replays the logs of the last ``make
test-lock_mon`` through each copy. 59 of its 62 changes are noticed. The
other three cannot be: no report raises both a cross-correlation and a
secondary index (a pilot has no bit events), no case sends a ``LOOP``
command while a secondary edge is held, and the absolute and the advanced
bit position differ only 65,536 epochs after a reinitialization.

Lock targets and recovery harness
---------------------------------

The lock targets and the recovery flows run in one closed-loop harness
(``dv/lock_loop``). ``sgn_tlp``, ``sgn_lock_mon`` and ``sgn_recovery_seq``
are connected as in the microarchitecture note: the loop reports and the mode
array go to the lock monitor, its edges to the loop processor and the
sequencer, and its actions, register array and peek port to the sequencer.
The testbench ``tb_lock_loop.sv`` plays the command arbiter, the acquisition
engine and the record writer, and ``+test`` selects one of the four tests
in ``lock_loop_tests.svh``.

Channel model
~~~~~~~~~~~~~

The channels are those of the loop processor testbench, extended by a
subclass in ``dv/lock_loop/lock_tb_pkg.sv``:

* an outage, which scales the signal of a dump by the part of its epoch that
  lies outside the outage interval;
* BOC(1,1), with the correlation ``R(t) = 1 - 3|t|`` up to half a chip,
  ``|t| - 1`` up to one chip and 0 beyond. The noise of a tap is weighted +1
  over the first half of its chip and -1 over the second, so two taps share
  the noise correlation R of their spacing;
* the E1 code of 4,092 chips with 4 ms epochs;
* secondary chips, taken as the chip of the true epoch against the index
  the engine uses, which follows the arm and an ``OFFSET`` with ``sec_set``;
* the one-epoch code offset of an ``OFFSET`` command and of an arm, with the
  engine's rule for a late offset and the ``slewed`` flag on its dump;
* arms from commands with the engine's start rule (the target advances by
  one period while it lies behind, and the prompt fraction is set at the
  start sample), and arms placed on a true epoch with a chosen code and
  frequency error;
* clean channels, with no noise on the five signal taps and a noise tap of
  fixed power, for the recovery flows.

The base class in ``dv/tlp/tlp_tb_pkg.sv`` gained virtual hooks for these
(tap correlation, signal scale, code rate of the epoch, noise gain, noise tap
and weighted noise segments). At their defaults the model draws the same
random numbers as before, and ``make test-tlp_jitter`` gives the same
figures.

Harness
~~~~~~~

* A round is 1 ms of sample time. The dumps that fall in it are offered in
  the order of their dump samples, and the round ends once every dump has
  been reported and nothing has moved for 300 cycles.
* The arbiter takes one command per cycle, host first, then the sequencer,
  then the loop processor. It keeps the tag and run bit of every channel
  (``chan_gen_t``) and discards a sequencer or loop processor command whose
  tag differs from the channel's. Its group writes are snooped to the three
  units in the next cycle, and they reach the channel models at the end of
  the round, which stands for the next read-ahead. A host ``ASSIGN``,
  ``ARM`` or ``STOP`` gives the host clear in the cycle it is taken.
* The sequencer port is open in 70 to 80% of the cycles, the writer takes
  an event in 60 to 100% and the loop processor's updates are taken in 90%.
* The acquisition model keeps the request map, takes requests round robin,
  drops a stale one, runs a job for three rounds and answers with the
  outcome the test gave the channel: an arm on ``i_arm`` and then an
  ``ARMED`` record, a record without detection, a ``STALE`` record or a
  ``TIME_LOST`` record. The writer takes a record one to four cycles after
  it is presented.
* A presented sequencer command, event or rate update must stay unchanged
  until it is taken (assertions in the testbench).

The sample index seen by the sequencer is ``(round + 1) x 61,380`` plus a
sixth of the cycles since the round began. An event that carries the sample
index when it is raised must lie between the index at its cause (the
action, record or command taken) and the index at the cycle it leaves.

Settings
~~~~~~~~

``dv/lock_loop/lock_settings.py`` writes the profiles and templates that
the testbench loads.

.. list-table::
   :header-rows: 1

   * - setting
     - values and reason
   * - loop profile 0
     - The C/A tracking profile of ``dv/tlp/tlp_loops.py``, coherent length
       20 from the bit edge.
   * - loop profile 1
     - E1 pilot, closed every 4 ms epoch: second-order PLL of 10 Hz, FLL gain
       0.3, first-order DLL of 1 Hz with the gain scaled for the BOC slope
       (``D = 3e / (1 - 3h)``), half spacings of 0.1 chip (E, L) and 0.5 chip
       (VE, VL). With the update two epochs after the close the loop runs
       at 12.8 Hz (PLL) and 1.02 Hz (DLL) noise bandwidth.
   * - loop profile 2
     - Pilots on C/A timing closed every epoch: ``pll_profile`` of
       ``tlp_loops.py`` at 10 Hz with a coherent length of 1.
   * - lock profile 0 (C/A)
     - ``out_w`` 10, ``out_n`` 3, ``out_th`` 416, ``nf_k`` 8, ``hold_max``
       10, ``bs_min`` 10, ``bs_gap`` 6, ``nw_m`` 20, ``nw_k`` 50,
       ``cn0_bias`` 120, ``pli_th`` 128, ``slip_th`` 16,384.
   * - lock profile 1 (E1)
     - ``out_w`` 5, ``out_n`` 3, ``out_th`` 400, ``nf_k`` 8, ``hold_max``
       10, ``sp_w`` 4, ``sp_n`` 3, ``slew`` 8,747 (half a chip over the
       245,520 samples of an epoch), ``cn0_bias`` 96.
   * - recovery
     - ``max_narrow`` 2, ``max_warm`` 1, templates 0 (C/A) and 1 (E1) with
       distinct values in every field, ``ACQ_IF`` 0x01234567 so that the
       centre of a narrow job is not the carrier rate itself.

A window of ``out_w`` reports is low when its prompt sum is below
``out_th / (16 x out_w)`` noise floors per report, 2.6 for profile 0. A 1 ms
report carries 4.16 noise floors of prompt power at 35 dB-Hz and 11.0 at
40 dB-Hz. An outage that starts just after a window begins leaves that
window above the threshold, so without noise the loss comes at most
``out_w x (out_n + 1)`` = 40 reports after the outage starts. Noise that
lifts one outage window above the threshold restarts the count, and that
is the tail beyond 40 ms. A lower threshold gives fewer false losses and a
longer tail. We chose the settings with ``dv/lock_loop/lock_detector.py``,
which runs the detector of the specification in NumPy on synthesized tap
powers (20,000 outages per row, seed 1). The false rate assumes independent
windows.

.. list-table::
   :header-rows: 1

   * - ``out_w``, ``out_n``, ``out_th``
     - low window at 35 dB-Hz
     - false losses per 100,000 epochs
     - mean latency
     - 99th percentile
     - latency above 40 ms
   * - 10, 3, 320
     - 1.75e-3
     - 5e-5
     - 34.1 ms
     - 52.4 ms
     - 1.7%
   * - 10, 3, 400
     - 1.70e-2
     - 0.049
     - 33.3 ms
     - 38.7 ms
     - 0.11%
   * - 10, 3, 416 (chosen)
     - 2.46e-2
     - 0.15
     - 33.1 ms
     - 38.6 ms
     - 0.045%
   * - 9, 3, 360
     - 2.23e-2
     - 0.12
     - 29.9 ms
     - 34.9 ms
     - 0.15%
   * - 8, 4, 320
     - 2.90e-2
     - 0.009
     - 34.6 ms
     - 39.1 ms
     - 0.38%
   * - 12, 2, 480
     - 1.01e-2
     - 0.85
     - 27.9 ms
     - 34.4 ms
     - 0.03%

Targets
~~~~~~~

The targets are the customer's, measured by the RTL runs below with seed 1.
A channel counts an epoch for the false rate when the lock monitor's
register array shows code lock under the report's tag, and a channel that
declares a loss is armed again at the next round.

.. list-table::
   :header-rows: 1

   * - target
     - run
     - result
     - make target
   * - Loss declared within 40 ms of an outage at 40 dB-Hz.
     - 60 C/A channels, two outages each at a random sample of an epoch 100
       to 300 ms after the arm, once the channel has code lock. Recovery is
       off. Every outage must be declared, no loss may come outside one, and
       each loss must give ``EV_LOSS``. The latency runs from the outage to
       the dump sample of the report that raised ``LOSS``.
     - 120 of 120 declared, worst 39.33 ms, mean 33.30 ms, none outside an
       outage. Latencies by 2 ms from 26 ms: 1, 21, 23, 22, 23, 26 and 4.
     - ``test-lock_outage``
   * - Fewer than one false loss per 100,000 epochs at 35 dB-Hz, over at
       least 400,000 epochs.
     - 60 C/A channels for 7,000 ms, recovery off.
     - 2 losses in 419,232 epochs with code lock (0.48 per 100,000), both
       with the code within 0.01 chip, so the loops were tracking.
     - ``test-lock_false``
   * - A BOC side-peak lock detected and corrected within 100 ms in at least
       95% of 200 trials.
     - 50 E1 pilot channels at 40 dB-Hz, four trials each, armed 0.5 to 0.6
       chip off the main peak, either way. Recovery is on. A trial counts
       when a ``SIDE_PEAK`` action of its tag came and the code error stays
       within a quarter chip for the last 20 epochs of the 75, and it is
       timed from the arm target to the middle of the first of those epochs.
     - 200 of 200 within 100 ms, every one at 26.0 ms: the action at the
       fourth report (16 ms), the offset active in the sixth epoch, the first
       epoch on the main peak the seventh.
     - ``test-lock_boc``

The specification gives no C/N0 for the side-peak target. We run it at 40
dB-Hz, the level of the outage target, where every trial is detected at the
first window.

Recovery flows
~~~~~~~~~~~~~~

``make test-lock_recovery`` runs every flow below in one simulation, each on
its own channels, with the expected values computed by the testbench from
the specification and the channel truth. The flows use clean channels, so a
loss falls on a known report. An outage planned for window k of an arm
covers reports ``10k`` on, the hold-off ends at the first window, and every
``LOSS`` must come at report ``10k + 29`` with the epoch, dump sample and tag
of that dump (``5k`` and ``5k + 14`` under the E1 lock profile). The events,
the sequencer commands and the narrow requests of a channel are each
compared in order, and at the end no channel may wait or hold a requeue
request, and the ``LOSS`` and ``RECOVERY`` pulses must equal the events that
set them. An E1 pilot with a memory BOC code, template 1 and a first LFSR
with reload set also runs the requeue flow to ``EV_DROP``, so the code
fields of the narrow jobs are compared with both values of the source, BOC
and reload flags and a non-zero memory base, and the run fails if any of
these was not seen.

.. list-table::
   :header-rows: 1

   * - flow
     - checks
   * - requeue
     - ``LOSS``, ``EV_LOSS`` with the report's dump sample, a ``STOP`` of the
       report's tag, and narrow requests after the ``STOP`` is applied: every
       job field against the template, the channel's ``ASSIGN`` code
       fields, the centre ``rate(c) - ACQ_IF`` from the arbiter's last
       carrier rate, every lag, no reuse, and an arm of the channel with the
       tag after the stop, epoch 0 and secondary index 0. Three results
       without detection give ``EV_REQUEUE`` with counts 0, 1 and 2, the last
       with bit 8 and the warm bin count, then ``EV_DROP`` (cause 2). A host
       job's record of the same tag and a narrow record of another tag come
       ahead of every result and must change nothing.
   * - reacquire
     - A ``TIME_LOST`` result raises the requeue again with count 0. A
       detection sends the arm through ``i_arm``, which must leave the
       sequencer port unchanged, and ``EV_REACQUIRED`` follows it. A second
       outage then starts again from count 0 and ends in ``EV_DROP``.
   * - stale result
     - A ``STALE`` result ends the wait with nothing more.
   * - host clear with a job
     - A host ``ARM`` while the channel's narrow job runs. The job's record
       is ``STALE``, and no command, request or event follows.
   * - host clear with a request
     - Two losses behind a closed sequencer port, then a host ``ARM`` of
       each channel, then the port opens. Only the two ``EV_LOSS`` remain: a
       ``STOP`` already presented is discarded by the arbiter, and no request
       or other event follows (DR-04).
   * - stale request
     - The host re-arms the channel before its losing report reaches the
       lock monitor. ``EV_LOSS`` carries the old tag, and the request is
       dropped with no command and no event.
   * - side peak
     - E1 channels armed 0.55 chip early and late: ``SIDE_PEAK`` at the fourth
       report with direction 1 and 2, ``EV_FALSE_LOCK`` (kind 1),
       ``OFFSET`` at epoch + 2 with ``+slew`` and ``-slew``, ``EV_RECENTER``
       after it is applied, one slewed dump, and the code within 0.1 chip at
       the end.
   * - secondary index
     - A pilot with a 20-chip secondary code armed with a wrong index:
       ``SEC_SET`` with the true index of epoch + 2, ``EV_SEC_SYNC`` with it,
       ``OFFSET`` with rate 0, epoch + 2 and ``sec_set``, and the edge at the
       epoch whose corrected index is 0, sent at a report of epoch + 2 or
       later.
   * - partner starts
     - ``LOCK`` with ``start`` for partners with bit sync (ratio 1 and 3),
       an E1 pilot partner (ratio 4), a pilot partner with secondary sync,
       and a partner locked without sync, and the loss of a tracking L5
       channel. Every field of the ``ARM`` is computed from the formulas of
       the specification, with the partner's last report with ``skip`` clear
       and the arbiter's last carrier rate at the peek, and its sync, bit
       position or true secondary index from the channel truth.
       ``EV_PARTNER_START`` must follow the applied ``ARM``, and no ``STOP``
       may come before it.
   * - partner not locked
     - A ``LOCK`` start right after the partner's ``ARM``, and the loss of a
       running L5 channel whose partner was never armed, must give
       ``EV_DROP`` (cause 3), the second with a ``STOP``.
   * - arm priority
     - Four losses behind a closed port, then an acquisition arm. After the
       port opens the arm must be the first command taken, or the second
       when a sequencer command was already presented. The four channels
       then go through their requeues to ``EV_DROP`` as in the requeue
       flow.
   * - event queue
     - Twelve losses without recovery while the writer takes no event: the
       first eight ``EV_LOSS`` are delivered in the order of the losses,
       the sequencer's event drop count grows by four and twelve ``LOSS``
       pulses come.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The tag of ``EV_REQUEUE`` is that of the sequencer's request, so the first
  requeue after a loss carries the report's tag while its narrow request
  carries the tag after the ``STOP``. A requeue raised again by a record
  carries the record's tag.
* A wait ends with no event once the channel's tag moves on. We do not apply
  this to the acquisition engine's own arm, whose ``ARMED`` record must still
  give ``EV_REACQUIRED``, as the Results rule says.
* ``rate(c)`` and ``rate(p)`` are the last carrier rate the arbiter wrote for
  the channel, from an arm or a rate update.
* A command that the sequencer has presented stays until it is taken, so
  an acquisition arm that comes after it goes next.
* The ``narrow`` bit of a requested job is not checked, because the
  specification does not say which unit sets it.

Not covered here: cross-correlation actions, the stall loss map,
``LOCK_DROP``, gaps, lost dumps and time-lost dumps, which the lock monitor
testbench drives at its ports. The recovery flows use clean channels, so
noise reaches them only through the targets. The L5 channels are C/A-timed
stand-ins assigned to band L5, and a channel started from its partner is not
tracked afterwards, because its model does not follow L5 rates.

The three units simulate at 20 to 25 us per cycle in Verilator, most of it
in the sequential logic of the lock monitor and the sequencer, and the loop
processor needs 80 cycles per dump. The 419,854 reports of
``make test-lock_false`` therefore take 11 to 15 minutes of one core (673 s
and 903 s in two runs on the shared machine), above the three minutes a
test may take. The other
three take 60 s (outage), 29 s (side peak) and 45 s (recovery). The harness
build takes 3.5 to 5 minutes with ``-j 2``.

Record writer measurement input
-------------------------------

``dv/host/tb_host.sv`` drives the measurement input of ``sgn_rec_writer``
the way the latch does, holding each record until it is popped, with junk in
the sequence field and past the one unit of a header record. The expected
ring records are built from the record layout of the interface
specification.

.. list-table::
   :header-rows: 1

   * - part
     - checks
     - target
   * - measurement records
     - Three sets (three, zero and two channels) in a 512-byte ring: each
       record in the ring with its own length, header and body, the sequence
       number exactly the count of records presented, ``WR_PTR`` moved by the
       units of the sets, ``REC`` status and no drop. Then three sets of four
       channels into the ring with nothing drained: a record is kept while its
       units fit in the ring less one unit, so the second set loses two
       channel records and the third set's header takes the last unit. The
       kept records must carry exactly the expected sequence numbers,
       ``REC_DROP`` must grow by the six that did not fit, and the
       ``REC_DROP`` status must be set. In a 4 KB ring, 24 dumps and 24
       measurement records presented together must alternate in sequence
       order.
     - ``test-host``

Acquisition testbenches
-----------------------

The FFT and the acquisition engine have testbenches of their own. Both are
checked against NumPy models written from the interface specification:
``dv/model/sgn_fft.py`` for the transform and ``dv/model/sgn_acq.py`` for the
resampler, the ring and job rules, the search, the arm and the record. The
FFT model is itself checked against a one-butterfly-at-a-time transcription of
the specification and against ``numpy.fft`` within a bound derived from the
rounding.

.. list-table::
   :header-rows: 1

   * - target
     - checks
   * - ``test-fft``
     - The committed twiddle table against its generator, the model against
       numpy, and ``sgn_fft_r22`` bit-exact against the model for both sizes:
       impulses, random full-scale frames that saturate, extreme and small
       frames, replica frames, wiped 4-bit frames and inverse product frames,
       16 frames back to back per run and again with random bubbles inside
       and between frames, with a clear and a size change between runs.
       ``o_first`` and ``o_last`` must fall on positions 0 and N-1, and the
       output count and latency are checked.
   * - ``test-acq_model``
     - Self-test of the acquisition model (every requantization shift, the
       ring rules, the round-robin order of requests, the stale and time-lost
       flags, the pack and unpack helpers).
   * - ``test-acq_surface``
     - Every lag of every bin of the accumulated surface, read at the
       accumulator's scan port, and every record and arm command bit-exact
       for N = 4,096 with K = 1, 2 and 10 and N = 16,384 with K = 1 and 2,
       LFSR and memory codes with BOC, a non-zero IF, windows beyond N,
       product and accumulator saturation with tied peaks, and the code RAM
       port held off.
   * - ``test-acq_target``
     - The C/A search of 21 bins, K = 10 and N = 4,096 with 10 ms in the
       ring, timed from the push to the record by the testbench. It must be
       under 2,000,000 cycles, and the record's job time must equal the
       testbench count.
   * - ``test-acq_jobs``
     - Host jobs interleaved with reuse jobs and narrow requests (DR-11), a
       reuse job after the ring resumed, a full queue, a gap followed by a job
       that must wait for fresh samples, a time-lost gap while the ring is
       frozen, stale requests and stale arming jobs, a host clear of a
       request, round-robin requests alternating with host jobs, held
       records and the K and bin clamps. Flags, capture numbers, order and the
       data window of every job are checked against the model of the rules.
   * - ``test-acq_detect``
     - Double-precision check from the generated signal: C/A and an E1-like
       BOC memory code at about 45 dB-Hz must be detected with the code phase
       within a quarter chip and the Doppler within one bin, and absent codes
       must not be detected.
   * - ``test-acq_rules``
     - Round-robin order when the channel taken last asks again while
       another request waits, and when the order wraps past channel 59. Arm
       channels 60 and 63 (stale, no arm), a time-lost gap during an arming
       job that does not detect and during a job without an arm (no
       ``TIME_LOST``), ``ENABLE`` cleared while a job runs, with and without a
       reuse job queued, and while a job waits for samples. Surfaces and
       records bit-exact with ``RS_SHIFT`` 0 and 12, the latter at
       ``ACQ_RS_RATE`` 2^28. The checker also confirms from the model that
       each situation arose (order of takes, flags, gap while the job runs).

Not tested yet: a narrow request for a channel above 59, which the
specification does not define.

Known failures
--------------

* ``test-top_stall_index``: the ``EV_STALL`` index is the index of the next
  sample written to a block, 16 below the marker, because the 16 samples in
  the conditioner delay line are written after the stall. The interface
  specification says "the index of the next expected sample", which we read
  as the next sample at the stalled input. Either the RTL or the
  specification has to change.

Not built yet
-------------

* ``EV_DUMP_LOST`` and the ``dump_lost`` flag. The engines dump at most once
  per block per channel, so the dump FIFOs cannot be filled from the ports
  without a stalled record writer, which the AXI memory can hold off.
* Blanking and DC removal across gaps, because the specification does not
  say which part of a gap was conditioned before it was discarded.
* Lock monitor. The rows below belong to it.

.. list-table::
   :header-rows: 1

   * - case
     - unit
     - status
   * - A genuine weak GPS satellite 20 dB below a strong one at the same
       Doppler, sharing about 600 almanac bits, is not declared a
       cross-correlation.
     - lock monitor
     - not built
   * - A pilot channel uses the carrier-phase test for cross-correlation.
     - lock monitor
     - not built
   * - A reassigned or stopped channel reads zero C/N0 and no lock in
       measurements.
     - lock monitor, measurement latch
     - the mode array part in ``test-top_loop_reassign``, C/N0 not built
   * - A stopped sample clock lasting milliseconds clears every lock flag.
     - lock monitor
     - not built

Model and code checks
---------------------

These run without a simulator.

.. list-table::
   :header-rows: 1

   * - name
     - checks
     - target
   * - lfsr
     - The model's LFSR code generator against codes built with galois from
       the public interface documents: GPS C/A (10 PRNs, the first 10 chips
       of 7 against their octal table values), L5 I5 and Q5 (PRNs 1 to 4,
       each initial state against its published XB code advance from all
       ones), Galileo E5a-I and E5a-Q (PRNs 1 to 3). The Galileo start value
       bit order and polynomial direction are fixed by the published first
       24 chips of E5b-Q PRNs 1 to 4. The L5 and E5a register words are the
       ones a host writes (taps from the polynomial, the initial state as
       the ``init`` field), and the L5 tap words must equal those of the
       top-level channels.
     - ``test-lfsr``
   * - model_xcheck
     - The vectorized channel model against a per-sample loop written from
       the interface specification (``dv/model/sgn_channel_ref.py``), over
       260 blocks of random samples on both bands with blanked runs, an exact
       gap, a gap holding an epoch boundary and a time-lost gap. Nine
       channels cover a rate update and a code offset for one epoch, a late
       update and a late offset, an offset from the arm, a lost dump, a
       stop, secondary codes, BOC, a memory code, arm targets before the
       stream, inside a gap and on the first sample of a block, and offsets
       that set the secondary index, on time and late. Every field
       of every dump must be equal for seeds 1 to 3, every flag must occur,
       and a spacing one step wider must change the dumps.
     - ``test-model_xcheck``

Cover points to add
-------------------

* Dump offset within the slot (0 to 63) for each band, and a dump on the
  first sample after a marker.
* Gap marker offset in the block, merged gaps in one block (plain and over
  range), gap count above 255 (``TL_OVERRANGE``) and a gap starting at block
  offset 0.
* Every time-lost cause, and a stall during a FIFO overflow.
* Arm target before the block, inside it, inside its gap and after it.
* Ring wrap inside a correlator record, a full ring with one free unit, and
  each error response on the first and the second unit of a record.
* One to four bursts outstanding when ``WR_PTR`` advances, and an error
  response with later bursts already answered OKAY.
* A rate update and an offset in one epoch, each seen late.
* A ``CMD`` write held off by a pending command, and a tag change at the
  read-ahead of the block holding the channel's dump.
* Each AXI4-Lite access in the first cycle after each reset, and a read and a
  write to the same address in one cycle.
