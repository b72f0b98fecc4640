Mutants
=======

We measure how well the tests catch real faults with 30 deliberate test bugs,
each a one-line change to the RTL. A mutant is applied only to a copy of
``rtl/`` under ``build/mutants/``, never to the product, and it is run against
the make target that its row names. The rows are kept in
``dv/mutants/mutants.tsv``.

Shares
------

The 30 mutants are split over the units as below. Half of them sit in control
logic.

.. list-table::
   :header-rows: 1

   * - unit
     - draw name
     - files
     - mutants
     - control
   * - sample interface
     - ``sample``
     - ``rtl/fe/``
     - 4
     - 2
   * - acquisition
     - ``acquisition``
     - ``rtl/acq/``
     - 7
     - 4
   * - code and carrier generation
     - ``codegen``
     - ``rtl/corr/sgn_code_gen.sv``, ``sgn_corr_nco.sv``, ``sgn_corr_prep.sv``
     - 3
     - 1
   * - correlator array
     - ``correlator``
     - other files of ``rtl/corr/``
     - 4
     - 2
   * - tracking loop processor
     - ``tlp``
     - ``rtl/tlp/``
     - 4
     - 2
   * - lock monitor and recovery
     - ``lock``
     - ``rtl/lock/``
     - 4
     - 2
   * - measurement and host
     - ``host``
     - ``rtl/host/``
     - 4
     - 2

Drawing
-------

A unit's share is drawn once, when the unit's own tests first pass, and the
new rows are committed before any of them is run:

::

   dv/mutants/draw.sh UNIT COUNT SEED TEST [CONTROL]

The script collects candidate lines from the unit's files and draws them with
``shuf`` from a seeded random source, so a draw can be repeated. Blank lines,
comments, directives, declarations, process headers and the assertions at the
end of each module are never drawn. A line counts as control when it holds a
condition (``if``, ``case``, ``?``, a comparison, ``&&``, ``||`` or ``!``) or
assigns a signal whose name contains valid, ready, full, empty, state, busy,
req, ack, pulse or en. Every other line is datapath.

Each drawn line gets one operator from the fixed list in
``dv/mutants/operators.txt``, picked by the seed among those whose pattern
matches the line, and only the first match is replaced. The operators swap
comparisons, logical and bitwise operators, additions and shifts, flip
one-bit constants or invert a branch condition. A line that none of them
matches has its assigned value forced to zero.

The table columns are: id, unit, file, line, old text, new text, kind, make
target, operator and waiver. The make target can be given per file, because a
unit's files are covered by different testbenches. The make target may be changed to a better test
before the rows are committed. Later draws only add rows. A row leaves the
table only if its mutant does not build or its line is gone.

Running
-------

``make mutants`` runs the rows of the units listed in
``dv/mutants/enabled.txt``. A unit is added there in the change where its own
tests first pass. With no unit listed the run says so and runs nothing.

For each row the runner copies ``rtl/`` into ``build/mutants/<id>/``, links
the rest of the repository beside it, checks that the line still reads as the
old text (a line that moved is found again when its text is unique), replaces
it and runs the row's make target in that tree. The results are:

.. list-table::
   :header-rows: 1

   * - result
     - meaning
     - accepted
   * - killed
     - the test ran and reported a failure (a failing check, an assertion or
       the cycle watchdog)
     - yes
   * - survived
     - the test passed
     - only with a waiver
   * - error
     - the build failed or the test stopped without reporting a failure
     - no
   * - time-out
     - the run exceeded ``MUTANT_TIMEOUT`` seconds
     - no
   * - line gone
     - the old text is no longer in the file
     - no

A survivor gets a new test, or a proof that it is equivalent (eqy or mcy).
At most two rows may carry a waiver, each with its reason in the waiver
column.

Results
-------

The shares of the sample interface, code and carrier generation, correlator
array and host units (15 rows, seed 20261220) were drawn and committed before
any of them was run. The other 15 are drawn with their units.

* One drawn row (a stuck-at-zero on an enum assignment in the CDC FIFO) did
  not build. It left the table and a replacement row (M16) was drawn for the
  sample interface with ``REPLACE=1``.
* M02 (the stall index register) first survived. The block sequencer
  testbench now also drives a stall pulse in the same cycle as an arrival,
  and kills it.
* M03 (the AGC blanked count forced to zero) survived every test until
  ``test-top_agc`` was added, which compares the AGC registers with the model.
* M07 (a reset value) survives and carries a waiver, given after reading the
  code and not proved.

* The loop processor's share (M17 to M20, seed 20261220) was drawn and
  committed when its own tests first passed, and all four were killed by
  ``test-tlp`` on their first run. The measurement latch belongs to the host
  unit, whose share was drawn before the latch existed.

* The acquisition share (M21 to M27, seed 20261220) was drawn when its own
  tests first passed. The first draw asked for 5 rows with 2 control, short of
  the unit's share of 7 with 4 control, so a second draw with ``REPLACE=1``
  and the same seed added the two missing control rows (M26, M27). Three of
  the first five fell on the generated twiddle table, which holds most of the
  unit's lines, because the draw weights every line alike.
* M26 (the round-robin mask of the narrow requests taking the channel just
  taken) first survived ``test-acq_jobs``. ``test-acq_rules`` now re-requests
  the channel just taken while another waits, and kills it; the row names that
  target.

The last full ``make mutants`` run killed 25 of the 26 rows and accepted the
waiver of M07.
