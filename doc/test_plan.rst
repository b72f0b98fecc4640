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
  cycle;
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
       the same checks run again.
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
   * - slow_clock_10ppm
     - The slow_clock case at 10 ppm over 160 ms. It takes about half an hour
       of simulation, so it is not in ``make test``.
     - ``test-top_slow_clock_10ppm``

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

* A random reassign storm across many channels.
* ``EV_DUMP_LOST`` and the ``dump_lost`` flag. The engines dump at most once
  per block per channel, so the dump FIFOs cannot be filled from the ports
  without a stalled record writer, which the AXI memory can hold off.
* Host writes to a code RAM region in use.
* Blanking and DC removal across gaps, because the specification does not
  say which part of a gap was conditioned before it was discarded.
* A command that has to wait for a pending one. The back-to-back case saw no
  ``awready`` wait, so the hold-off in "Where requests meet" is not
  exercised.
* Tracking loops, lock monitor, acquisition and measurement records, which
  are not in the design yet. The rows below belong to these units.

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
     - not built
   * - A stopped sample clock lasting milliseconds clears every lock flag.
     - lock monitor
     - not built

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
