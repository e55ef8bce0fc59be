Mutation testing
================

We measure the unit testbenches by planting faults in the RTL and checking that a test fails.
The faults in ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each is a one-line change of
an RTL statement, and it is applied only to a copy of the tree under ``build/mutants/``, never to
the product.

The table
---------

``dv/mutants/draw.py`` drew 30 rows once with ``shuf`` across the eight units, half of them in
control logic. Rows are never redrawn, reordered or removed, and a later draw only appends rows.
A row leaves the table only when its copy does not build or its old text is gone from the file.

.. list-table::
   :header-rows: 1

   * - column
     - meaning
   * - ``id``, ``unit``, ``class``
     - row name, unit it was drawn from, control or data
   * - ``file``, ``line``
     - file under ``rtl/`` and the line where the text was drawn
   * - ``old``, ``new``
     - the statement, stripped, and its faulty form
   * - ``test``
     - ``unit:NAME`` runs ``make unit UNIT=NAME``, ``top:NAME`` runs ``make top TEST=NAME``
   * - ``result``
     - outcome of the last run, or the reason for a waiver

The runner
----------

``dv/mutants/run.sh`` (``make mutants``) runs every row, or only the ids given as arguments.
It first runs each test named in the table on an unchanged copy, because a kill means nothing
for a test that already fails. For each row it then copies ``rtl/``, ``dv/``, ``tools/`` and the
Makefile into ``build/mutants/ID/``, replaces the line whose stripped text equals ``old`` and lies
nearest to the recorded line number, and runs the row's test there under a wall-clock limit
(``MUTANT_TIMEOUT``, 300 s by default). Lines move while files are being retimed, so the match is
on the text. Up to ``MUTANT_JOBS`` rows run at once, by default ``nproc``.

.. list-table::
   :header-rows: 1

   * - verdict
     - rule
   * - killed
     - the test ran and failed with an error, a fatal or an assertion message, including the
       testbench's cycle watchdog
   * - survived
     - the test printed ``TEST PASSED`` last and exited with zero
   * - no build
     - the copy does not compile
   * - line gone
     - ``old`` is not in the file
   * - timeout
     - no verdict within the wall-clock limit
   * - not run
     - the test does not pass on the unchanged tree
   * - no verdict
     - any other ending, such as a crash

A build error or a wall-clock time-out is never a kill. The runner prints one line per row and
closes with ``N passed, M failed``. Killed and waived rows count as passed and every other
verdict as failed, and the exit status is non-zero when any row failed. A waiver is a result
that starts with ``waived:`` followed by its reason, and at most two rows may carry one. A
waived row is still run, and its line shows what the test did.

Results
-------

The last full run of ``dv/mutants/run.sh``, which ``make mutants`` calls, gave 27 passed and
3 failed: 25 killed, 2 waived, 2 survived and 1 not run.

.. list-table::
   :header-rows: 1
   :widths: 8 12 30 20 30

   * - id
     - unit
     - fault
     - test
     - result
   * - M01
     - coarse
     - tile accept with ``||``
     - ``unit:coarse``
     - killed
   * - M02
     - coarse
     - ``eval_valid_q`` resets to one
     - ``unit:coarse_extra``
     - killed by the new test, survived ``unit:coarse``
   * - M03
     - fine
     - ``group_ready_o`` inverted
     - ``unit:fine``
     - killed (watchdog)
   * - M04
     - coarse
     - ``to_accept`` subtracts the y term
     - ``unit:coarse``
     - killed
   * - M05
     - fine
     - primitive test inverted at the output
     - ``unit:fine``
     - killed (assertion)
   * - M06
     - lod
     - ``item_valid_q`` resets to one
     - ``unit:lod``
     - killed (assertion)
   * - M07
     - lod
     - ``busy_o`` with ``&&``
     - ``unit:lod_extra``
     - killed by the new test, survived ``unit:lod``
   * - M08
     - setup
     - ``b2_valid_q`` resets to one
     - ``unit:setup_front``
     - killed
   * - M09
     - coarse
     - ``hold_valid_q`` resets to one
     - ``unit:coarse``
     - killed
   * - M10
     - order
     - output valid with ``&&``
     - ``unit:order``
     - killed (watchdog)
   * - M11
     - coarse
     - ``to_edge`` adds the reject sum
     - ``unit:coarse``
     - killed
   * - M12
     - coarse
     - primitive test inverted in the tile test
     - ``unit:coarse``
     - killed
   * - M13
     - fine
     - ``emit_valid_q`` resets to one
     - ``unit:fine``
     - killed (assertion)
   * - M14
     - coarse
     - walk step on ``hit_q``
     - ``unit:coarse``
     - killed (assertion)
   * - M15
     - setup
     - ``b0_valid_q`` resets to one
     - ``unit:setup_front``
     - killed (assertion)
   * - M16
     - setup
     - snap increment forced
     - ``unit:setup_front``
     - killed
   * - M17
     - setup
     - weight pass test inverted
     - ``unit:setup_weight``
     - killed
   * - M18
     - coarse
     - walk x decrements
     - ``unit:coarse``
     - killed (assertion)
   * - M19
     - setup
     - zero-area test inverted
     - ``unit:setup_front``
     - killed (watchdog)
   * - M20
     - setup
     - scissor x1 compare with ``<=``
     - ``unit:setup_front``
     - waived, equivalent by inspection
   * - M21
     - recip
     - adder ``sign_q3`` resets to one
     - ``unit:fp``
     - waived, equivalent by inspection
   * - M22
     - setup
     - edge stage enable with ``||``
     - ``unit:setup_front``
     - killed
   * - M23
     - setup
     - ID consumed on the wrong beat
     - ``unit:setup_front``
     - killed
   * - M24
     - recip
     - adder ``both_neg_q2`` resets to one
     - ``unit:fp``
     - survived, open
   * - M25
     - setup
     - partial product sign bit set
     - ``unit:setup_front``
     - killed
   * - M26
     - coarse
     - rightward step with carry-in
     - ``unit:coarse``
     - killed
   * - M27
     - lod
     - ``all_zero_q`` resets to zero
     - ``unit:lod``
     - survived, open
   * - M28
     - coarse
     - left end with ``||``
     - ``unit:coarse``
     - killed (watchdog)
   * - M29
     - regs
     - APB write with ``||``
     - ``top:regs``
     - not run, the top-level testbench does not build yet
   * - M30
     - setup
     - carry-select sum subtracts
     - ``unit:setup_weight``
     - killed (assertion)

Files are still being retimed, so some rows matched away from their recorded line (M19 at line
402 of ``car_setup_edge.sv`` instead of 355, for example). The runner prints the line it used.

New tests
---------

Two testbenches were added. Their expected values come from the interface specification, not
from the RTL.

- ``make unit UNIT=coarse_extra`` sends tokens to ``car_coarse`` with random output stalls and
  resets the unit at 60 points in that traffic. After each reset it holds the input idle for 100
  cycles, and it fails on any output beat or on ``busy_o`` still high (a reset discards every
  item in flight). It ends with 40 tokens, which must leave in order. M02 left a stale
  ``eval_q`` valid after reset, so an old token came out.
- ``make unit UNIT=lod_extra`` writes a zero slot and sends 60 single primitive items with one
  or two uv sets to ``car_lod``. From the cycle after each item until its last uv beat has been
  written, ``busy_o`` must be high, and the item must give exactly ``nuv`` beats and one slot free
  when it is the last of its primitive. M07 dropped ``busy_o`` in the first cycle.

Both pass under the simulator and were also built and run under Verilator (``make vunit``).

Open rows
---------

M24 and M27 change the reset value of a datapath register in a pipeline that has no valid bits
(Arithmetic, FP32 pipelines). The change shows at the unit's ports only in the bubble slots right
after a reset, where the output is not defined, so a test that kills them would have to check an
undefined value. We left both as survived and did not prove that no consumer reads those slots.

M20 and M21 are waived as equivalent by inspection, with the argument in the table. Neither has
a finished proof. The team's equivalence checker refused the SystemVerilog package sources, so
eqy was tried in its place. The jobs are in ``dv/mutants/equiv/`` and run in ``build/mutants/ID``
after ``dv/mutants/run.sh ID``. The M20 job did not get past partitioning within 9 minutes. The
M21 job failed because eqy cut the partition at ``zero_d`` and started the registers from
arbitrary values, so the reset argument cannot be expressed in it as written.

M29 is not run because the top-level testbench does not compile yet (``car_scoreboard`` is not
declared). It must be run with ``dv/mutants/run.sh M29`` once ``make top TEST=regs`` passes.
