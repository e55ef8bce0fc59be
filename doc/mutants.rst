Mutation testing
================

We measure the unit testbenches by planting faults in the RTL and checking that a test fails.
The faults in ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each is a one-line change of
an RTL statement, and it is applied only to a copy of the tree under ``build/mutants/``, never to
the product.

The table
---------

The table holds 30 live rows, half of them in control logic. ``dv/mutants/draw.py`` collects
the statements of every unit's files that one of its fault operators can change, splits them into
control lines (those that name a valid, ready, pointer, count, state or similar signal) and data
lines, and draws each group with ``shuf`` from a seeded random source. The fault of a line is the
first operator of a fixed list that applies, starting at a place set by a hash of the unit, file
and line number. Lines already in the table are matched by their text and not drawn again.

Rows are never redrawn or reordered, and a later draw only appends rows, with ids that continue
past every earlier row. A row leaves the table only when its copy does not build or its old text
is gone from the file. It then moves to ``dv/mutants/retired.tsv`` with its reason, and a new draw
of the same class keeps 30 live rows.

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
     - outcome of the last run, the reason for a proof, or the reason for a waiver

Units and tests
~~~~~~~~~~~~~~~

Each file is drawn under one unit, and a fault in it is given the test that exercises that file.

.. list-table::
   :header-rows: 1

   * - unit
     - files
     - test
   * - setup
     - ``car_setup_front``, ``car_setup_vertex``, ``car_setup_edge``
     - ``unit:setup_front``
   * - setup
     - ``car_setup_weight`` and its ``_mul``, ``_csa``, ``_cpa`` and ``_wprod`` blocks
     - ``unit:setup_weight``
   * - setup
     - ``car_setup``
     - ``top:smoke``
   * - coarse
     - ``car_coarse``, ``car_coarse_pkg``, ``car_coarse_prep``, ``car_coarse_walk``,
       ``car_coarse_test``
     - ``unit:coarse``
   * - fine
     - ``car_fine``, ``car_fine_pkg``, ``car_fine_walk``, ``car_fine_test``, ``car_fine_pack``
     - ``unit:fine``
   * - order
     - ``car_order``
     - ``unit:order``
   * - order
     - ``car_issue``
     - ``top:random``
   * - recip
     - ``car_recip``
     - ``unit:recip``
   * - recip
     - ``car_fp_mul``, ``car_fp_add``, ``car_int2fp``
     - ``unit:fp``
   * - bary
     - ``car_bary``, ``car_bary_pixel``, ``car_bary_eval``, ``car_bary_add3``
     - ``unit:bary``
   * - lod
     - ``car_lod``, ``car_lod_level``
     - ``unit:lod``
   * - regs
     - ``car_regs``
     - ``top:regs``
   * - shared
     - ``car_delay``
     - ``unit:bary``
   * - shared
     - ``car_fifo``
     - ``unit:fifo``
   * - shared
     - ``car_ram_1r1w``
     - ``unit:ram``

The delay line, the FIFO and the RAM wrapper are used by several units, so they form a unit of
their own. Note that ``car_delay`` gives a single candidate line, the ``Cycles == 0`` choice of
its generate block, because no operator of the list changes its plain register moves.
``car_issue`` is instantiated only in ``car_top``, so its faults go to a top-level test.

Some files of ``rtl/car.f`` are not drawn from. ``car_pkg`` and ``car_setup_weight_pkg`` hold
types and constants with no candidate statement. ``car_recip_table`` and ``car_lod_log2_table``
are generated constant tables. ``car_top`` only connects the units. The register-file macro
models in ``dv/models/`` are simulation models of the kit's macros, not RTL, and the ``ram``
testbench checks one of them directly.

Draws
~~~~~

.. list-table::
   :header-rows: 1

   * - rows
     - command
     - reason
   * - M01 to M30
     - ``draw.py --seed 1``
     - first draw, 15 control and 15 data rows
   * - M31 to M36
     - ``draw.py --control 2 --data 4 --seed 3``
     - M04 and M11 (control) and M17, M21, M24 and M27 (data) retired
   * - M37
     - ``draw.py --control 0 --data 1 --seed 5``
     - M36 (data) retired
   * - M38, M39
     - ``draw.py --control 0 --data 2 --seed 7``
     - M25 and M37 (data) retired after the timing closure of the setup edge

In the draw of M31 to M36 the ``<<`` operator still matched inside ``<<<``, which gave M36 a
fault that does not build. ``draw.py`` was then changed so that ``<<`` and ``>>`` match only as
operators of their own, before M37 was drawn.

Retired rows
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - id
     - file
     - reason
   * - M04, M11
     - ``car_coarse_prep.sv``
     - line gone after the rework
   * - M17
     - ``car_setup_weight.sv``
     - line gone after the rework
   * - M21, M24
     - ``car_fp_add.sv``
     - line gone after the rework
   * - M27
     - ``car_lod_level.sv``
     - line gone after the rework
   * - M36
     - ``car_coarse_prep.sv``
     - does not build, the shift fault turned ``<<<`` into ``>><``
   * - M25, M37
     - ``car_setup_edge.sv``
     - line gone after the timing closure of the setup edge

The proof jobs of M21 and M27 left with their rows. M27 was the only waived row.

The runner
----------

``dv/mutants/run.sh`` (``make mutants``) runs every row, or only the ids given as arguments.
It first runs each test named in the table on an unchanged copy, because a kill means nothing
for a test that already fails. For each row it then copies ``rtl/``, ``dv/``, ``tools/`` and the
Makefile into ``build/mutants/ID/``, replaces the line whose stripped text equals ``old`` and lies
nearest to the recorded line number, and runs the row's test there under a wall-clock limit
(``MUTANT_TIMEOUT``, 300 s by default). Lines move while files are being retimed, so the match is
on the text. Up to ``MUTANT_JOBS`` rows run at once, by default ``nproc``.
``dv/mutants/run.sh --match`` only prints the line that each row would change, or that its line
is gone, and fails when a line is gone.

.. list-table::
   :header-rows: 1

   * - verdict
     - rule
   * - killed
     - the test ran and failed with an error, a fatal or an assertion message, including the
       testbench's cycle watchdog
   * - survived
     - the test printed ``TEST PASSED`` last and exited with zero
   * - proved
     - the row survived its test and its result starts with ``proved:``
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
closes with ``N passed, M failed``. Killed, proved and waived rows count as passed and every
other verdict as failed. A waiver is a result that starts with ``waived:`` followed by its
reason, and at most two rows may carry one. A waived row is still run, and its line shows what
the test did. ``make mutants`` then runs ``dv/mutants/equiv/prove.sh`` on every proved row, and
it fails when the runner or any proof fails.

Results
-------

The figures below come from one ``MUTANT_JOBS=3 make mutants`` run on the table of this commit,
with every unit at its final RTL. The run gave 30 passed and 0 failed: 27 rows killed and 3
proved equivalent, with no waiver. The three proofs passed in the same run, and ``make mutants``
exited with zero.

.. list-table::
   :header-rows: 1
   :widths: 7 9 9 30 18 27

   * - id
     - unit
     - class
     - fault
     - test
     - result
   * - M01
     - coarse
     - control
     - tile accept with ``||``
     - ``unit:coarse``
     - killed
   * - M02
     - coarse
     - control
     - ``eval_valid_q`` resets to one
     - ``unit:coarse_extra``
     - killed
   * - M03
     - fine
     - control
     - ``group_ready_o`` inverted
     - ``unit:fine``
     - killed (watchdog)
   * - M05
     - fine
     - control
     - primitive test inverted at the output
     - ``unit:fine``
     - killed (assertion)
   * - M06
     - lod
     - control
     - ``item_valid_q`` resets to one
     - ``unit:lod``
     - killed (assertion)
   * - M07
     - lod
     - control
     - ``busy_o`` with ``&&``
     - ``unit:lod_extra``
     - killed
   * - M08
     - setup
     - control
     - ``b2_valid_q`` resets to one
     - ``unit:setup_front``
     - killed
   * - M09
     - coarse
     - control
     - ``hold_valid_q`` resets to one
     - ``unit:coarse``
     - killed
   * - M10
     - order
     - control
     - output valid with ``&&``
     - ``unit:order``
     - killed (watchdog)
   * - M12
     - coarse
     - control
     - primitive test inverted in the tile test
     - ``unit:coarse``
     - killed
   * - M13
     - fine
     - control
     - ``emit_valid_q`` resets to one
     - ``unit:fine``
     - killed (assertion)
   * - M14
     - coarse
     - control
     - walk step on ``hit_q``
     - ``unit:coarse``
     - killed (assertion)
   * - M15
     - setup
     - control
     - ``b0_valid_q`` resets to one
     - ``unit:setup_front``
     - killed (assertion)
   * - M16
     - setup
     - data
     - snap increment forced
     - ``unit:setup_front``
     - killed
   * - M18
     - coarse
     - data
     - walk x decrements
     - ``unit:coarse``
     - killed (assertion)
   * - M19
     - setup
     - data
     - zero-area test inverted
     - ``unit:setup_front``
     - killed (watchdog)
   * - M20
     - setup
     - data
     - scissor x1 compare with ``<=``
     - ``unit:setup_front``
     - proved equivalent, survives its test
   * - M22
     - setup
     - data
     - edge stage enable with ``||``
     - ``unit:setup_front``
     - killed
   * - M23
     - setup
     - data
     - ID consumed on the wrong beat
     - ``unit:setup_front``
     - killed
   * - M25
     - setup
     - data
     - partial product sign bit set
     - ``unit:setup_front``
     - killed
   * - M26
     - coarse
     - data
     - rightward step with carry-in
     - ``unit:coarse``
     - killed
   * - M28
     - coarse
     - data
     - left end with ``||``
     - ``unit:coarse``
     - killed (watchdog)
   * - M29
     - regs
     - data
     - APB write with ``||``
     - ``top:regs``
     - killed
   * - M30
     - setup
     - data
     - carry-select sum subtracts
     - ``unit:setup_weight``
     - killed (assertion)
   * - M31
     - fine
     - control
     - spare tile never held
     - ``unit:fine``
     - killed (assertion)
   * - M32
     - setup
     - control
     - ``b2_last_q`` resets to one
     - ``unit:setup_front``
     - proved equivalent, survives its test
   * - M33
     - recip
     - data
     - rounding carry subtracted from the exponent
     - ``unit:recip``
     - killed
   * - M34
     - setup
     - data
     - ``alpha_0`` adds the y term
     - ``unit:setup_front``
     - killed
   * - M35
     - setup
     - data
     - reserved cull mode test inverted
     - ``unit:setup_front``
     - killed
   * - M38
     - lod
     - data
     - larger exponent picked with ``>=``
     - ``unit:lod``
     - proved equivalent
   * - M39
     - setup
     - data
     - late stage advance with ``||``
     - ``unit:setup_front``
     - killed

The draw is over lines, not units, so the live rows fall mostly in setup (12) and coarse (8).
No live row lies in bary or in the shared files, so this table does not measure the ``bary``,
``fifo`` and ``ram`` testbenches.

Files are still being retimed, so most rows matched away from their recorded line (M19 at line
411 of ``car_setup_edge.sv`` instead of 355, for example). The runner prints the line it used.

New tests
---------

Three testbenches were added for rows that survived their first test. Their expected values
come from the interface specification, not from the RTL.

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
  resets both blocks 40 times and drives negative operands and -0 from the first cycle. It was
  written for M24, which has left the table, and it stays in the regression.

No new test was needed for M31 to M39. Every one of them was killed by its own test or proved.

Equivalence proofs
------------------

M20, M32 and M38 cannot be killed by any test, because the faulty design computes the same outputs.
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
     - 33 s
   * - M32
     - ``car_setup_front``
     - from reset, the B2 valid and last bits in one partition, ``abc pdr``
     - 107 s
   * - M38
     - ``car_lod_level``
     - combinational, registers matched by name, ``sat`` strategy
     - 29 s

Run times are wall-clock times of the ``prove.sh`` run named under Results, with ``EQY_JOBS=2``
on a shared machine.

Both jobs keep ``car_setup_edge`` and ``car_setup_vertex`` as black boxes. Their sources are
the same in both trees, which the copy check ensures, so their outputs are matched by instance
name. ``opt_dff`` turns the asynchronous loads that the SystemVerilog reader makes of the
resets back into resets, so that the registers keep their names and eqy can match them.

M20 changes a compare whose two sides are equal only where the assignment leaves the value as it
was, so the registers are matched one to one and each partition is combinational. As a check of
the method, the job was run on a copy of the current RTL with the compare turned into ``>``. eqy
could not prove the ``b2_info_q`` partition and failed the job.

M32 changes the reset value of ``b2_last_q``, which every reader qualifies with ``is_vertex``, and
``is_vertex`` needs ``b2_valid_q``. ``b2_last_q`` is loaded in every cycle that sets
``b2_valid_q``, so its reset value is never seen. The job gives every register its reset value as
initial value (``sim -rstlen 1 -n 1 -w``, before the submodules become black boxes, because the
simulation cannot run a black box), so that both designs start from reset, and the reset input
stays free. ``b2_last_q``, ``b2_valid_q``, ``is_vertex`` and ``is_token`` are left unmatched, so
that the partitions that read ``b2_last_q`` also hold the valid bit. A first version that left
only ``b2_last_q`` and ``b2_valid_q`` unmatched failed, because ``is_vertex`` was then a free input
of the partition and could be high in the first cycle. As a check of the method, the job was run
on a copy of the current RTL that carries M32 and also resets ``b2_valid_q`` to one. eqy found
14 of 154 partitions not equivalent, among them ``tri_good`` and ``malformed``, and failed the
job.

M38 changes the compare that picks the larger of two exponents from ``>`` to ``>=``. The two
differ only where the exponents are equal, and either arm then loads the same value. Its job keeps
the FP32 blocks, the delay line and the log table of ``car_lod_level`` as black boxes and proves
the registers one cycle deep. As a check of the method, the job was run on a copy with the
compare turned into ``<``, and eqy failed it.

Waived rows
-----------

No row carries a waiver.
