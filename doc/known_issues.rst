Known issues
============

This is the one list of what is missing or failing. A test named in the make
target column may fail without failing ``make test``, which names it
separately in its summary. Any other failing test fails the build. A row
leaves the list when its feature is built and its tests pass.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - item
     - reason
     - make target
   * - Acquisition engine
     - Not built yet.
     - none
   * - Tracking loop processor
     - Not built yet.
     - none
   * - Lock monitor and recovery sequencer
     - Not built yet.
     - none
   * - Measurement latch and its records
     - Not built yet. The engines produce snapshots, but nothing records
       them.
     - none
   * - Interrupt coalescing
     - Not built yet.
     - none
   * - Design review findings DR-16 to DR-20
     - Open. No fix has been designed and no test covers them.
     - none
   * - Mutation testing
     - No unit's share of mutants has been drawn, so ``make mutants`` runs
       no mutant.
     - none
   * - Synthesis and layout
     - ``make synth`` stops at the flow's memory check, because no array is
       mapped to a memory macro yet and the code RAM (2048 x 64), two
       32 x 437 arrays and the 6 x 901 arrays exceed its 4,096-bit limit.
       ``make pnr`` has not been run.
     - none
