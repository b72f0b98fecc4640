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
   * - Acquisition engine
     - Not built yet, so the C/A search target (21 bins, 10 ms, under
       2,000,000 cycles) is not measured and DR-10 to DR-12 have no test.
     - none
   * - Tracking loop processor
     - Not built yet, so the code and carrier-phase jitter targets are not
       measured. The arbiter's loop-processor port is tied off at the top.
     - none
   * - Lock monitor and recovery sequencer
     - Not built yet, so the loss-of-lock and BOC side-peak targets are not
       measured. The rules for DR-16, DR-17 and the lock part of DR-19 are in
       the architecture note and the test plan, without a test. The
       arbiter's sequencer port is tied off at the top.
     - none
   * - Measurement latch and its records
     - Not built yet. The engines produce snapshots, which the engine
       testbench checks, but nothing records them, and the measurement epoch input of
       the block sequencer is tied off at the top.
     - none
   * - Interrupt coalescing
     - Not built yet. ``o_irq`` follows the status bits directly.
     - none
   * - Coverage and formal targets
     - Not set up yet. The requirements add them once every unit runs at the
       top level.
     - none
   * - 10 ppm slow processing clock
     - Takes about 30 minutes of simulation, so it runs outside the default
       suite. Its last run lost 54 of 9,820,884 sample periods in one gap
       (5.5 ppm). The default suite runs the same check at 2,000 ppm.
     - none (run by hand)
   * - Synthesis and layout of the whole block
     - ``make synth`` stops at the flow's 4,096-bit memory check, because no
       array is mapped to a memory macro yet (code RAM 2048 x 64, dump queue
       banks 32 x 437, engine context RAM 6 x 899 bits). ``make pnr`` has not
       been run. One engine alone synthesizes to about 88,600 cells, so ten
       engines are near 890,000 cells, mostly the command and context RAMs and
       the per-slot registers built from flops.
     - none
   * - Timing evidence
     - Only one engine has been timed, after synthesis and after placement,
       at the slow corner with an ideal clock (``make timing-engine``). Hold,
       the fast corner, routing and the other units at the top level were not
       timed.
     - none
   * - Mutation testing
     - 15 of the 30 mutants are drawn, those of the units built so far. One
       row (M07, a reset value that is rewritten before it is read) is
       waived after reading the code, without an equivalence proof.
     - none
   * - Block sequencer event queue
     - When its four-entry event queue is full an event is dropped and
       counted inside the block sequencer, but the count reaches no register.
       The conditioner cannot produce events that fast, so it was never seen.
     - none
   * - Power-up reset order
     - The FIFO handshake is defined only if ``i_fe_rst_n`` is asserted no
       later than ``i_rst_n`` is released at power-up, as the interface
       specification requires.
     - none
   * - Top-level test gaps
     - The back-to-back command test never makes a second ``CMD`` write wait
       for ``awready``, so the hold-off itself is covered only by the host
       unit testbench. The DMA commit test does not compare its records with
       the model. A reassign storm at the top, AGC statistics across gaps,
       and code RAM writes to a region in use are not tested.
     - none
   * - Reference model checks
     - The model has no slow per-sample path to cross-check its vectorized
       one, and the galois check covers C/A, L5-Q and E5a-I but not L5-I or
       E5a-Q, for which no initial-state table was typed in.
     - none
   * - Register block structure
     - ``sgn_regs`` gates its AXI ready outputs with ``i_rst_n`` directly,
       which makes a path from the reset pin to output pins, so that an access
       in the first cycle after reset is taken. The file is 863 lines with its
       address tables, above the 600-line guide, and is not split yet.
     - none
   * - Verible lint
     - ``verible-verilog-lint`` is not run, because its rule for constant
       names conflicts with the upper-case parameters of the house style. The
       RTL is formatted with ``verible-verilog-format``.
     - none
