Known issues
============

This is the one list of what is missing, failing or weak. A test named in the
make target column may fail without failing ``make test``, which names it
separately in its summary, so a test is named there only while it fails. Any
other failing test fails the build. A row leaves the list when its feature is
built and its tests pass.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - item
     - reason
     - make target
   * - Acquisition job that waits for ever
     - A job that waits for fresh samples while counted gaps or time-lost
       gaps keep restarting the resampler never starts, and every job behind
       it waits too (DR-24). There is no time-out.
     - none
   * - Narrow code window and the arm's epoch count
     - A job's code window is given in lags of a capture that the requester
       cannot know in advance, and it cannot wrap around lag 0, so the
       sequencer's requeues search every lag around the last Doppler instead
       of a window around the last code phase. The epoch count and secondary
       index of the arm refer to a target that the requester cannot predict,
       so a requeue arms with both at 0 and an E1 pilot relies on secondary
       sync to correct the index (DR-28, DR-29).
     - none
   * - Acquisition detection details
     - The second peak uses the lag distance without wrap, so a peak next to
       lag 0 or N-1 sees its own shoulder across the end, and a code that
       repeats in the frame gives equal peaks unless the window holds one
       period (DR-30). The power is truncated by ``pwr_shift`` before it is
       summed, which biases a low noise floor down (DR-33). ``per_aid`` and
       ``TLP_AID_L1`` are unsigned, so a front end with an inverted spectrum
       is not supported (DR-35). An 8-bit tag that wraps through 256 changes
       while a job waits passes the tag check (DR-31).
     - none
   * - Arm presented before a time-lost gap
     - An arm that waits for the arbiter (behind a host command) when a
       time-lost gap is marked is still sent, because a presented command is
       held until it is taken. The time-lost flag reaches the control about
       six cycles after the sequencer marks the gap.
     - none
   * - Replica generator and code RAM port
     - Memory codes shorter than 64 chips can leave gaps in the replica
       stream, which the FFT input allows, and host code RAM writes that take
       nearly every free cycle can hold the acquisition reads off. Both only
       slow the replica frame. ``ACQ_RS_RATE`` below 2^28 lets the resampler
       sums wrap, which the specification forbids but the hardware does not
       check.
     - none
   * - Half-LSB front-end DC offset
     - A quantizer that rounds down leaves half an LSB of DC, which DC
       removal cannot take out of integer samples. With a non-zero
       ``ACQ_IF`` it leaks through the C/A code lines into the whole-kHz
       bins and roughly doubles their noise floor (seen in a NumPy run of
       the signal generator through the model). The acquisition tests centre
       their quantizer.
     - none
   * - Acquisition cases not tested
     - A time-lost gap while a job waits at the top level, ``STALE`` and
       ``TIME_LOST`` records at the top level, and the upper K clamp at the top
       level (it needs 16 ms of capture). The FFT flop delay lines are shift
       registers, so about 4,300 flip-flops move on every valid sample.
     - none
   * - Run time of the false-loss target
     - ``make test-lock_false`` needs 400,000 epochs, at 80 cycles per dump
       in the loop processor, and the loop processor, lock monitor and
       sequencer simulate at about 20 to 25 us per cycle, so it takes 11 to
       15 minutes of one core, four to five times the three minutes a test
       may take.
     - none
   * - Carrier re-centering and false frequency lock
     - The re-center of the carrier back to FLL pull-in is not built. A
       Costas PLL with a 1 ms cross-dot FLL cannot see a 500 Hz error (the
       data-bit ambiguity of the discriminator), and a channel armed that far
       off settles there in PLL mode. The lock monitor shows it only as a
       channel without bit sync (no C/N0, no phase lock) and raises no
       action.
     - none
   * - Cross-correlation test of pilot channels
     - Pilots are never tested for cross-correlation. The planned test of a
       constant carrier phase relative to the strong channel (DR-16) is not
       built.
     - none
   * - Lock monitor and sequencer readings and limits
     - The failure count is four bits and saturates, so with ``max_narrow +
       max_warm`` above 15 a channel is never dropped. A host job pushed
       after the sequencer stopped a channel arms it with the tag the wait
       expects, so its wait stays in ``REC_WAIT`` until the next tag move
       (no wrong event results, DR-41 is not directed). The cross-correlation
       pair counts are cleared lazily by tag, so 256 reassignments with no
       bit event in between would keep old counts. Pilots without secondary
       sync search at every report (up to 135 cycles), so many of them can
       fill the report queue, which counts drops. A ``LOOP`` command while a
       pilot's edge is held after an index correction sends no extra edge.
       The partner arm takes the partner's epoch start from its dump index,
       so it is exact to half a sample.
     - none
   * - Edges from the lock monitor with the reset lock settings
     - With the reset ``LOCK`` settings a channel has a bit length of 1, so
       the lock monitor declares bit sync at its first report in PLL mode and
       sends that epoch to the loop processor as an edge. The loop processor
       then sets edge valid and realigns, so a coherent length above one that
       the host set without an edge starts running from that epoch, across
       data-bit edges. A host must write ``LOCK`` with the channel's true bit
       length (and a bit-sync profile) before it uses coherent sums. Sending
       no edge for a bit length of 1 would remove this and is not done yet.
       ``make test-top_loop_edge`` sets the bit length and a bit-sync count
       that is not reached in its run, and the long pilot loop run by hand
       (``make test-top_loop_pilot``) has not been run with the lock monitor.
     - none
   * - Margin of the false-loss target
     - ``make test-lock_false`` counted 2 losses in 419,232 epochs at
       35 dB-Hz against the limit of 4.19, more than the 0.6 that a NumPy
       estimate of the detector predicted. The test is deterministic for its
       seed, but a change of the random draws or of the RTL timing can move
       the count.
     - none
   * - Lock monitor fields of measurement records at the top level
     - The top-level checker compares the loop mode bits of a measurement
       record but not the C/N0, its valid bit and the lock monitor's flags,
       whose values depend on which reports the lock monitor has finished at
       the epoch sample. The register array itself is compared with the
       model in ``make test-lock_mon``.
     - none
   * - Interrupt coalescing
     - Not built yet. ``o_irq`` follows the status bits directly.
     - none
   * - Coverage and formal targets
     - Not set up yet. The requirements add them once every unit runs at the
       top level.
     - none
   * - CI wall time
     - The last ``bash .ci/run`` in a clean clone with an empty HOME took 51
       minutes on eight cores for lint, elaboration, the tests and the
       mutants, with two small unit layouts running beside it for a few
       minutes. An earlier ``make lint elab test`` took 100.7 minutes with
       ``TEST_JOBS=4`` beside a whole-block synthesis. Both are far above the
       half hour that the requirements aim at once every unit runs at the top.
       The top-level runs of 20 to 40 ms of samples (closed loops, acquisition
       and the lock tests, 10 to 17 minutes each) and the 400,000-epoch
       false-loss run dominate. The mutant runs add more.
     - none
   * - 10 ppm slow processing clock
     - Takes about 30 minutes of simulation, so it runs outside the default
       suite. Its last run lost 54 of 9,820,884 sample periods in one gap
       (5.5 ppm). The default suite runs the same check at 2,000 ppm.
     - none (run by hand)
   * - Long closed-loop runs
     - The E1 (BOC, memory code) and E1-C/E5a pilot loop tests close every
       4 ms and need 80 ms of simulation, about 12 minutes each, so they run
       outside the default suite (``make test-top_loop_e1``, ``make
       test-top_loop_pilot``). Their last runs passed.
     - none
   * - Synthesis of the whole block
     - ``make synth`` runs to completion with the memory macros: 1,010,274
       cells, 151,821 flip-flops and 219 macros, of which the acquisition
       engine has 61 and the lock monitor and sequencer 15. The engine command rows take 120 macros
       (``fakeregfile_64x64``, 8 of 64 words used), and the full-width hold
       registers of the RAM wrappers are several thousand of the
       flip-flops. The lock monitor (118,075 cells, ``make timing-lock``) and
       the sequencer (``make timing-recovery``) keep their
       per-channel rates, tags, settings and register array in about 31,000
       flip-flops.
     - none
   * - Unit layouts
     - ``make pnr`` has not yet run to the end, so it is not known to pass,
       and it fails as things stand because ``sgn_corr_array`` does not
       synthesize (next row). Of its 35 units, these passed every sign-off
       check with the final configuration, constraints and check: the engine
       ``sgn_corr_engine`` (40,579 cells after synthesis, 13 macros, worst
       setup slack +539.6 ps at WC, worst hold slack +15.9 ps at BC),
       ``sgn_tlp`` at reduced size (62,769 cells, +415.4 ps, +0.6 ps),
       ``sgn_fft_stage_2`` (2,353 cells, +1,047.4 ps, +48.2 ps),
       ``sgn_fft_stage_4`` (10,846 cells, +564.9 ps, +30.4 ps),
       ``sgn_lock_cn0`` (7,396 cells, +498.3 ps, +19.1 ps) and
       ``sgn_tlp_mul`` (5,474 cells, +1,257.0 ps, +32.0 ps). These layouts
       finished before the sign-off check gained its per-corner slack and
       untimed-logic report, so only their final report was run again with
       it, on the same routed database. Their port delays did not change
       when the sample-side minimum input delay did, and they were not
       checked again after that change. ``sgn_fe_capture`` (76 cells,
       +10,904.7 ps, +25.0 ps) and ``sgn_cdc_fifo`` (2,407 cells, +752.2 ps,
       +23.3 ps) were laid out again through the whole flow with the final
       constraints and check, and passed.
       ``sgn_fft_stage_6`` (14,827 cells), ``sgn_lock_secsync`` (14,269
       cells) and ``sgn_code_ram`` (630 cells) passed the check as it stood
       before that report was added, and were not checked again.
       ``sgn_sample_cond``, ``sgn_acq_codegen`` and ``sgn_acq_resampler``
       passed with an earlier synthesis setting and sign-off check and were
       not run again. The detailed router of ``sgn_regs`` (28,439 cells)
       took 21 GB and still had 9,676 violations at 40 % of its first pass
       after 30 minutes, and was stopped. Started beside it, the runs of
       ``sgn_fft_stage_8`` to ``sgn_fft_stage_14``, ``sgn_lock_xcorr``,
       ``sgn_lock_array``, ``sgn_acq_peak``, ``sgn_acq_capture``,
       ``sgn_acq_xcorr``, ``sgn_acq_accum`` and ``sgn_rec_writer`` were
       stopped to keep memory for the engine's router, so these units have
       no result. ``sgn_meas_latch``, ``sgn_acq_ctrl``, ``sgn_block_seq``,
       ``sgn_lock_track``, ``sgn_dump_collect``, ``sgn_cmd_arbiter``,
       ``sgn_recovery_seq`` and ``sgn_lock_mon`` were not run with the final
       configuration. The first detailed-routing pass of the larger units
       leaves thousands of violations (11,450 after the engine's first
       pass), which makes the router slow and memory-hungry. The cause was
       not investigated.
     - none
   * - Parts of the block that are not laid out
     - The lock monitor and the correlator array are laid out as parents, with
       their sub-units as hard macros from the abstracts of those sub-units'
       own layouts, so that their own logic is laid out too. The parent
       ``sgn_corr_array``, in its last run, failed in synthesis with an error
       on ``CH_AW`` when the engine was read as a black box from its timing
       model. ``CH_AW`` is a local parameter of the engine and the engine
       instance sets no parameter, so the cause is not yet understood.
       ``sgn_lock_mon`` was not run as a parent at all. The connecting logic
       of ``sgn_top`` (combinational only) and the glue of ``sgn_acq`` (10
       cells after synthesis) and ``sgn_fft_r22`` (172 cells) are in no
       layout. The loop processor and the recovery sequencer are laid out with
       six channels, so their channel read multiplexers are 6:1 instead of
       60:1 and are timed at full size only after synthesis (``make
       timing-tlp``, ``make timing-recovery``). The flat layout of the whole
       block, which stopped in detailed placement (DPL-0036) with engine
       command-RAM macros not legalized, is no longer run and its cause was
       not investigated.
     - none
   * - Sign-off check limits
     - ``syn/signoff_check.py`` reads the worst setup and hold slack of each
       corner from ``syn/signoff_report.tcl``, which the flow runs after its
       final report, and fails if a corner has no figure, a register or
       endpoint is untimed, extraction fell back to estimates, a slow library
       lacks its fast twin, a port delay differs from the budget of
       ``syn/constraint.sdc``, or a timing exception other than the two
       clock-crossing ones appears. Its limits: the memory macros have one
       timing library, which is read at both corners, so memory hold at BC
       uses slow-corner figures. A block's timing model, as the flow writes
       it, carries maximum delays only, so hold at a parent on paths from a
       block output is optimistic by the block's clock-to-output spread, which
       is not measured. A net counts as routed if it has any wire, so a
       partly routed net would not be caught by that count. A parent takes a
       block's pass from an earlier run in the same build folder without
       checking that it was made from the present sources, which is safe
       only when the whole unit list is laid out again, as plain
       ``make pnr`` does.
     - none
   * - Setup budgets between units
     - The maximum port delays of two units that meet do not add up. A unit
       input is assumed to arrive 30 % of the period after the clock
       (814.5 ps on ``clk``), while the output that drives it may arrive as
       late as 70 % (1,900.5 ps), so a path split across two units can take
       1.4 periods with both layouts passing. The same holds on the sample
       clock and for the sample FIFO's read data, whose crossing bound of
       one period is checked inside the FIFO and the conditioner separately.
       Across unit boundaries setup is timed only by the whole-block timing
       after synthesis (``make timing``), with ideal clocks and no wires.
       Budgets that add up, for example 50 % on each side, change the
       constraints of every unit, and all of them would have to be laid out
       again. This has not been done.
     - none
   * - Output hold budget
     - The minimum output delay of -5 % of the processing period asks the
       unit to hold every output 136 ps after the clock at its registers, so
       about 100 ps of hold delay goes onto every output. The engine took 712
       hold buffers at clock tree synthesis, and its final netlist holds 3,913
       ``HBnxp67`` cells.
     - none
   * - Netlist replay from X
     - ``make gls`` replays ``ev_seq_hold`` (51,027 processing cycles) on
       the ASAP7 netlist of ``make synth`` in Icarus. Its first run on the
       whole-block netlist compiled in about two minutes and had not
       finished after 94 minutes of simulation, so the requirement that
       the netlist passes a top-level test from X is not yet shown. Earlier
       trials ran only on a Yosys netlist of ``sgn_top`` that keeps
       processes, which Icarus simulates less pessimistically than cells.
     - none
   * - Timing evidence
     - Timing after synthesis at the slow corner with ideal clocks, data pins
       only: the whole block meets 368.28 MHz with +122.4 ps (``make timing``
       after ``make synth``). The sample FIFO crossing, now bounded to one
       processing period instead of cut, has +2,355.3 ps over its 32
       endpoints from ``fe_clk`` to ``clk`` and +2,558.2 ps over its 6
       endpoints from ``clk`` to ``fe_clk``, with ideal clocks, so the bound
       still has to be met after placement and clock tree synthesis. The worst path ends behind the read enable of
       the engine command RAMs, which synthesis merges for all ten engines
       into one unbuffered net into 121 pins, because it does not see the
       load of macro pins. The first synthesis with the acquisition engine
       missed by -35.2 ps on that net into the generation-group flops, which
       now read with an enable of their own. ``fe_clk`` has +11,388 ps. One
       engine alone has +665.6 ps (``make timing-engine``), the loop
       processor +333.0 ps with its edge inputs constrained (``make
       timing-tlp``) and the acquisition engine
       +386.1 ps (``make timing-acq``), the lock monitor +1,012.9 ps (``make
       timing-lock``) and the sequencer +583.1 ps (``make timing-recovery``),
       whose port paths rely on the unit constraint's budgets. These unit
       figures and the whole-block figure were measured with the earlier
       unit configurations and constraint files, before they were merged
       into ``syn/config.mk`` and ``syn/constraint.sdc``. With the merged
       files, before synthesis kept the hold buffers out, the engine gave
       40,576 cells and +707.2 ps, the acquisition engine 177,834 cells and
       +301.2 ps, and the loop processor +115.5 ps on a path through seven
       hold buffers used as fan-out buffers. Hold, the fast corner,
       placement and routing of the whole block were not timed.
     - none
   * - Generation group in flip-flops
     - Four command groups of each engine share a macro-backed row, written
       by 64-bit lanes. The fifth, the 9-bit generation group (tag and run),
       is kept in 54 flip-flops per engine. Two layouts with all five groups
       in macros missed 368.28 MHz at the whole block after synthesis
       (``make timing``). With a per-bit write mask the miss was -6,515 ps,
       on an unbuffered net into 283 mask pins. With the generation group as
       a thirteenth lane it was -32.0 ps, on the merged command RAM read
       enable that then drives 130 macro pins, although one engine alone
       gave 39,435 cells and +771.2 ps (``make timing-engine``). A separate
       read enable per engine should remove the miss and has not been tried.
     - none
   * - Loop processor area
     - The loop processor alone synthesizes to 111,669 cells
       (``make timing-tlp``), above the 40,000 cells at which a unit is laid
       out on its own. The loop settings, profiles, snooped arm rates and the
       mode array are flip-flops, and only the per-channel loop state is in a
       RAM.
     - none
   * - Measurement latch area
     - About 5,900 flip-flops hold the ten snapshots of a slot twice over and
       the copy of the mode array.
     - none
   * - Mutation testing
     - All 30 mutants are drawn. The lock unit's four (M28 to M31) were run
       against the lock tests, and M30 first survived, so the recovery test
       gained a requeue of a BOC memory-code channel. The measurement latch
       belongs to the host unit, whose share was drawn before it existed, so
       none of its lines has a mutant. Three of the seven acquisition rows fell on the
       generated twiddle table. One row (M07, a
       reset value that is rewritten before it is read) is waived after
       reading the code, without an equivalence proof.
     - none
   * - Power-up reset order
     - The FIFO handshake is defined only if ``i_fe_rst_n`` is asserted at
       least three sample-clock cycles before ``i_rst_n`` is released at
       power-up, as the interface specification requires. That bound comes
       from the two synchronizer stages of each side. The four-state test
       (``test-cdc_fifo_x``) overlaps the resets by eight cycles, so the
       shorter bound is not tested. Clearing the request synchronizer on a
       sample-side reset shows the read side a false acknowledge drop about
       two sample cycles long, which was argued harmless for clocks of at
       least 6:1 but not proven.
     - none
   * - Test gaps
     - ``EV_DUMP_LOST`` is reached at the top level only with correlator
       records off, so the ``dump_lost`` flag of the next dump is not checked
       at the top level nor in a closed loop. No test fills an engine's
       lost-event queue in the collector, so ``EVENT_DROP`` bits 15:8 are
       seen only at 0, and ``sgn_dump_collect`` has no unit testbench. Blanking and DC removal across gaps are
       not compared in correlator records. The ``CMD`` hold-off is reached at
       the top only with a host that issues the next write before the
       response (``early_next``). The top-level checker matches runs by
       channel and 8-bit tag, so a channel re-armed more than 127 times in
       one test would be compared against an earlier run. The measurement
       latch has no unit testbench, and its same-cycle meetings of ``LOAD``,
       ``ONESHOT`` and a mark are covered only by its assertions. The loop
       processor's ``LOOP`` and ``PROF_CMD`` in the exact cycle a dump is
       taken are not directed.
     - none
   * - Measurement epochs that have passed
     - The latch decides whether a mark reaches a pending index from the
       armed index, because the latched index is known only when the
       snapshots arrive. A passed target marked beyond the other pending
       index therefore gives two sets, the second flagged as moved.
     - none
   * - CORDIC on small inputs
     - As specified, the CORDIC never scales small vectors up, so an angle
       from 10-bit inputs can be off by about 64 LSB (2^-16 cycle), and by
       at most 1.5 LSB from 16 bits up. Coherent sums at the tested C/N0
       are far larger.
     - none
   * - Code references
     - The Galileo E5b polynomials used to fix the bit order of the E5a-Q
       check were typed without a cited source. They are confirmed only
       because the published first chips of four PRNs match.
     - none
   * - Verible
     - ``verible-verilog-lint`` is not run, because its rule for constant
       names conflicts with the upper-case parameters of the house style. The
       RTL is formatted with ``verible-verilog-format``, except a few
       assertions with ``$past`` in ``sgn_rec_writer``, ``sgn_dump_collect``
       and ``sgn_sample_cond``, which the formatter breaks into one token a
       line and which are kept on one line.
     - none
