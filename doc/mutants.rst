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
3 failed: 25 killed, 2 waived, 2 survived and 1 not run. Rows M20, M21, M24 and M27 were
changed after that run and rerun on their own with ``dv/mutants/run.sh M20 M21 M24 M27``, and
their proofs with ``dv/mutants/equiv/prove.sh`` (see Equivalence proofs). The table gives the
outcome of those runs for these four rows.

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
     - proved equivalent, survives its test
   * - M21
     - recip
     - adder ``sign_q3`` resets to one
     - ``unit:fp``
     - proved equivalent from reset, survives its test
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
     - ``unit:fp_extra``
     - killed by the new test, survived ``unit:fp``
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
     - waived, equivalent by inspection, proof unfinished
   * - M28
     - coarse
     - left end with ``||``
     - ``unit:coarse``
     - killed (watchdog)
   * - M29
     - regs
     - APB write with ``||``
     - ``top:regs``
     - killed (``irq_o`` fell in the cycle the ``ERR`` clear completed)
   * - M30
     - setup
     - carry-select sum subtracts
     - ``unit:setup_weight``
     - killed (assertion)

Files are still being retimed, so some rows matched away from their recorded line (M19 at line
402 of ``car_setup_edge.sv`` instead of 355, for example). The runner prints the line it used.

New tests
---------

Three testbenches were added. Their expected values come from the interface specification,
not from the RTL.

- ``make unit UNIT=coarse_extra`` sends tokens to ``car_coarse`` with random output stalls and
  resets the unit at 60 points in that traffic. After each reset it holds the input idle for 100
  cycles, and it fails on any output beat or on ``busy_o`` still high (a reset discards every
  item in flight). It ends with 40 tokens, which must leave in order. M02 left a stale
  ``eval_q`` valid after reset, so an old token came out.
- ``make unit UNIT=lod_extra`` writes a zero slot and sends 60 single primitive items with one
  or two uv sets to ``car_lod``. From the cycle after each item until its last uv beat has been
  written, ``busy_o`` must be high, and the item must give exactly ``nuv`` beats and one slot free
  when it is the last of its primitive. M07 dropped ``busy_o`` in the first cycle.
- ``make unit UNIT=fp_extra`` checks that ``car_fp_add`` and ``car_fp_mul`` put out +0.0 while
  the pipeline fills after a reset, and the exact results that follow (Arithmetic, Reset). It
  resets both blocks 40 times and drives negative operands and -0 from the first cycle. M24 gave
  -0.0 in the fourth fill slot of the adder.

All three pass under the simulator and were also built and run under Verilator (``make vunit``).

Equivalence proofs
------------------

M20 and M21 cannot be killed by any test, because the faulty design computes the same outputs.
Each has an eqy job in ``dv/mutants/equiv/ID.eqy`` that compares the product tree (gold) with the
copy in ``build/mutants/ID`` (gate). ``dv/mutants/equiv/prove.sh`` runs the job of every row
whose result starts with ``proved:``, or of the ids given. It first checks that the copy differs
from ``rtl/`` in the row's file alone, and runs ``dv/mutants/run.sh ID`` to remake it when not.
A row is proved only when eqy ends with ``DONE (PASS, rc=0)``. A failed or undecided partition,
an error or the time limit (``PROOF_TIMEOUT``, 1,800 s by default) gives ``not proved``, and
the script exits non-zero. ``EQY_JOBS`` sets the parallel solver runs, 2 by default.

.. list-table::
   :header-rows: 1

   * - id
     - design
     - method
     - run time
   * - M20
     - ``car_setup_front``
     - combinational, registers matched by name, ``sat`` strategy
     - 93 s
   * - M21
     - ``car_fp_add``
     - from reset, stages 3 to 5 in one partition, ``abc pdr``
     - 133 s

Run times are wall-clock times of one ``dv/mutants/equiv/prove.sh`` run with ``EQY_JOBS=2``.

The M20 job keeps ``car_setup_edge`` and ``car_setup_vertex`` as black boxes. Their sources are
the same in both trees, which the copy check ensures, so their outputs are matched by instance
name. ``opt_dff`` turns the asynchronous loads that the SystemVerilog reader makes of the
resets back into resets. Without it the registers lose their names, eqy cannot match them, and
the job of the earlier attempt did not finish partitioning.

The M21 job gives every register its reset value as initial value (``sim -rstlen 1 -n 1 -w``),
so that both designs start from reset, and the reset input stays free. ``sign_q3``, ``sign_q4``,
``class_q3``, ``class_q4``, ``sum_q``, ``zero_d``, ``zero_q``, ``s_d`` and ``s_q`` are left
unmatched. The partition that holds them then sees the zero sum and the normal class that travel
beside the reset value of ``sign_q3``, and the rest is matched one to one. As a check of the
method, the same job was run on a copy in which ``sum_q`` also resets to all ones, where the
reset value of ``sign_q3`` reaches ``s_o``. eqy reported the ``s_o`` partitions as not equivalent.
For M20 the same check was made on a copy with the compare turned into ``>``. eqy could not
prove the ``b2_info_q`` partition and failed the job.

``dv/mutants/run.sh`` does not know the ``proved:`` result yet. It shows M20 and M21 as
survived and counts them as failed, so ``make mutants`` fails on these two rows until the
runner counts a proved row as passed when its test passes and ``prove.sh`` proves it.

Waived rows
-----------

M27 is waived as equivalent by inspection. The reset value of ``all_zero_q`` travels through the
side delay line beside the reset value of ``norm_q``, which is zero. Both squares of a zero are
+0.0, and their sum is +0.0, so ``length_max_q`` has a zero exponent field when the value reaches
``all_zero_log_q``, which is set in either design. ``lod_o`` therefore never differs. The eqy job
``dv/mutants/equiv/M27.eqy`` starts both designs from reset and leaves ``norm_q``, the class and
sign path of the squares, both adders, the delay line and ``length_max_q`` unmatched. The
``abc pdr`` run on that partition had not finished after more than 11 minutes and was stopped,
so the row has no proof. A variant of the job with X propagation turned off failed on
``exp_q``, a register that the mutation does not reach. We did not find the cause.

M27 is the only waived row.

Every row is now killed, proved equivalent or waived.
