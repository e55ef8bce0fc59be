Mutation testing
================

We measure the testbenches by planting faults in the RTL and checking that a test fails. The
faults in ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each is a one-line change of an RTL
statement, and it is applied only to a copy of the tree under ``build/mutants/``, never to the
product.

The table
---------

The table holds 81 live rows, 43 of them in control logic. ``dv/mutants/draw.py`` collects the
statements of a unit's files that one of its fault operators can change, splits them into control
lines (those that name a valid, ready, pointer, count, state or similar signal) and data lines, and
draws each group with ``shuf`` from a seeded random source. ``--files`` narrows a draw to some files
of a unit, so that a file group with a testbench of its own can be drawn alone, and ``--prefix``
sets the letter of the new ids (``M`` by default). The fault of a line
is the first operator of a fixed list that applies, starting at a place set by a hash of the unit,
file and line number. Lines already in the table are matched by their text and not drawn again.

Rows are never redrawn or reordered, and a later draw only appends rows, with ids that continue
past every earlier row. A row leaves the table only when its copy does not build or its old text
is gone from the file. It then moves to ``dv/mutants/retired.tsv`` with its reason, and a new draw
of the same unit and class takes its place.

Every RTL unit with its own testbench, or with a top-level test of its own, must have at least
one live control row and one live data row. Rows M01 to M39 were drawn over the whole block,
which put most of them in setup and coarse, so M40 to M55 were drawn unit by unit to fill the
gaps. M56 to M63 were drawn for the four binner units that have a testbench of their own, and
M64 to M71 for the binner's AXI ports, bank and registers, whose faults go to the binner's
top-level tests. M83 to M103 were drawn for the texture unit, one control and one data row for
each of its units with code of its own, the texel cache's three units last.

.. list-table::
   :header-rows: 1

   * - column
     - meaning
   * - ``id``, ``unit``, ``class``
     - row name, unit of ``draw.py`` it was drawn from, control or data
   * - ``file``, ``line``
     - file under ``rtl/`` and the line where the text was drawn
   * - ``old``, ``new``
     - the statement, stripped, and its faulty form
   * - ``test``
     - ``unit:NAME`` runs ``make unit UNIT=NAME``, ``top:NAME`` runs ``make top TEST=NAME``,
       ``bin:NAME`` and ``tex:NAME`` run ``make bin`` and ``make tex`` with ``TEST=NAME``
   * - ``result``
     - outcome of the last run, the reason for a proof, or the reason for a waiver

Units and tests
~~~~~~~~~~~~~~~

Each file is drawn under one unit of ``draw.py``, and a fault in it is given the test that
exercises that file. The table lists the live rows of each file group.

.. list-table::
   :header-rows: 1
   :widths: 34 16 10 20 20

   * - files
     - test
     - unit
     - control rows
     - data rows
   * - ``car_setup_front``, ``car_setup_vertex``, ``car_setup_edge``, ``car_packet_parse``
     - ``unit:setup_front``
     - setup
     - M08, M32, M81
     - M16, M19, M20, M22, M34, M35, M39, M78
   * - ``car_setup_weight`` and its ``_mul``, ``_csa``, ``_cpa`` and ``_wprod`` blocks
     - ``unit:setup_weight``
     - setup
     - M54
     - M30
   * - ``car_setup``
     - ``top:smoke``
     - setup
     - none
     - none
   * - ``car_coarse``, ``car_coarse_pkg``, ``car_coarse_prep``, ``car_coarse_walk``,
       ``car_coarse_test``
     - ``unit:coarse``
     - coarse
     - M01, M02, M09, M12, M14
     - M18, M26, M28
   * - ``car_fine``, ``car_fine_pkg``, ``car_fine_walk``, ``car_fine_test``, ``car_fine_pack``
     - ``unit:fine``
     - fine
     - M03, M05, M13, M31
     - M49
   * - ``car_order``
     - ``unit:order``
     - order
     - M10
     - M50
   * - ``car_issue``
     - ``unit:order``
     - order
     - M104
     - M52
   * - ``car_recip``
     - ``unit:recip``
     - recip
     - M48 (waived), M55
     - M33
   * - ``car_fp_mul``, ``car_fp_add``, ``car_int2fp``
     - ``unit:fp``
     - recip
     - M46
     - M47
   * - ``car_bary``, ``car_bary_pixel``, ``car_bary_eval``, ``car_bary_add3``
     - ``unit:bary``
     - bary
     - M40
     - M41
   * - ``car_lod``, ``car_lod_level``
     - ``unit:lod``
     - lod
     - M06, M07
     - M38
   * - ``car_regs``, ``car_apb_access``, ``car_event_regs``
     - ``top:regs``
     - regs
     - M73
     - M76
   * - ``car_delay``
     - ``unit:bary``
     - shared
     - none
     - none
   * - ``car_fifo``
     - ``unit:fifo``
     - shared
     - M42, M43
     - none
   * - ``car_ram_1r1w``
     - ``unit:ram``
     - shared
     - M44
     - M45
   * - ``car_skid``
     - ``unit:setup_front``
     - shared
     - M82
     - none
   * - ``car_bin_front``, ``car_bin_front_pkg``, ``car_bin_front_box``, ``car_bin_front_corner``,
       ``car_bin_front_pass``
     - ``unit:bin_front``
     - bin_front
     - M56
     - M79
   * - ``car_bin_walk``, ``car_bin_walk_pkg``, ``car_bin_walk_prep``
     - ``unit:bin_walk``
     - bin_walk
     - M58
     - M80
   * - ``car_bin_list``, ``car_bin_list_lines``, ``car_bin_list_out``
     - ``unit:bin_list``
     - bin_list
     - M75
     - M72
   * - ``car_bin_replay``, ``car_bin_replay_pkg``, ``car_bin_replay_decode``,
       ``car_bin_replay_emit``, ``car_bin_replay_out``
     - ``unit:bin_replay``
     - bin_replay
     - M62
     - M63
   * - ``car_tex_in``
     - ``unit:tex_front``
     - tex_in
     - M83
     - M84
   * - ``car_tex_lod``
     - ``unit:tex_front``
     - tex_lod
     - M85
     - M86 (proved)
   * - ``car_tex_lod_log2``
     - ``unit:tex_log2``
     - tex_lod
     - none
     - M97
   * - ``car_tex_probe``
     - ``unit:tex_front``
     - tex_probe
     - M88
     - M89
   * - ``car_tex_addr``
     - ``unit:tex_front``
     - tex_addr
     - M90
     - M91
   * - ``car_tex_filter``
     - ``unit:tex_filter``
     - tex_filter
     - M92
     - M93
   * - ``car_tex_regs``
     - ``unit:tex_regs``
     - tex_regs
     - M94 (waived)
     - M95
   * - ``car_tex_tag``
     - ``unit:tex_tag``
     - tex_tag
     - M98
     - M99 (proved)
   * - ``car_tex_fill``
     - ``unit:tex_tag``
     - tex_fill
     - M100
     - M101 (proved)
   * - ``car_tex_data``
     - ``unit:tex_tag``
     - tex_data
     - M102
     - M103
   * - ``car_tex_top``, ``car_tex_regs_group``
     - ``unit:tex_reset``
     - tex_top
     - M96
     - none

A row's test is the unit testbench of its file, or the extra testbench of that unit
(``coarse_extra``, ``lod_extra``, ``tex_reset``) that was written for it. ``car_issue`` is
instantiated by the ``order`` testbench, so its faults go there. Before M40 its faults were to go to
``top:random``, but no row was ever drawn in it. The delay line, the FIFO and the RAM wrapper are
used by several units, so they form a unit of their own.

Five file groups fall short of the rule, for reasons of the draw rather than of the tests:

- ``car_fifo`` has no data line. Every candidate names a pointer, count, push, pop or pending
  signal, and its data moves (``out_q[0] <= out_q[1]``, ``head_o``) hold no operator of the list.
  It carries two control rows instead.
- ``car_delay`` gives a single candidate line, the ``Cycles == 0`` choice of its generate block,
  because no operator of the list changes its plain register moves. It has no testbench of its
  own and no row.
- ``car_setup`` joins the front end and the weighting stage and gives one candidate line, its
  busy output. It has no testbench of its own and no row.
- ``car_tex_lod_log2`` has no control line. Its five candidates are the compares and sums of the
  logarithm.
- ``car_tex_top`` has no data line. Its two candidates are the reset and the load of the drain
  flag ``empty_q``.

The binner's AXI ports, bank and registers have no testbench of their own, so their rows name a
test of the binner's top-level testbench (``bin:mesh``, ``bin:frames``, ``bin:regs``, run as
``make bin TEST=name``). ``car_bin_top`` only connects the units and is not drawn from. Some files of ``rtl/car.f`` are not drawn from either.
``car_pkg`` and ``car_setup_weight_pkg`` hold types and constants with no candidate statement.
``car_recip_table`` and ``car_lod_log2_table`` are generated constant tables. ``car_top`` only
connects the units. The register-file macro models in ``dv/models/`` are simulation models of the
kit's macros, not RTL, and the ``ram`` testbench checks one of them directly.

The texture unit's front end (``car_tex_in``, ``car_tex_lod``, ``car_tex_probe`` and
``car_tex_addr``) shares the ``tex_front`` testbench, and the texel cache (``car_tex_tag``,
``car_tex_fill`` and ``car_tex_data``) the ``tex_tag`` testbench. Each of these files is a unit of
``draw.py`` of its own, so that each gets a row of each class. The log2 block of ``car_tex_lod`` is
drawn with that unit, and its faults go to ``tex_log2``. The drain flag of ``car_tex_top`` was given
the top-level test ``tex:invalidate_full``, whose invalidates wait for that flag. Its row survived
there, and it is now run against ``tex_reset`` (see New tests). ``car_tex_pkg`` is not drawn from.
It holds types and two small functions, and its candidates are two enum values, whose fault would
not build, and the level size that only ``car_tex_addr`` calls. ``car_tex_lod_log2_table``,
``car_tex_probe_coef_table`` and ``car_tex_srgb_table`` are generated constant tables.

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
   * - M40, M41
     - ``draw.py --units bary --control 1 --data 1 --seed 11``
     - ``car_bary`` had no row
   * - M42, M43
     - ``draw.py --units shared --files car_fifo.sv --control 2 --data 0 --seed 13``
     - ``car_fifo`` had no row and has no data line
   * - M44, M45
     - ``draw.py --units shared --files car_ram_1r1w.sv --control 1 --data 1 --seed 15``
     - ``car_ram_1r1w`` had no row
   * - M46, M47
     - ``draw.py --units recip --files car_fp_mul.sv,car_fp_add.sv,car_int2fp.sv --control 1
       --data 1 --seed 17``
     - the FP32 blocks had no row
   * - M48
     - ``draw.py --units recip --files car_recip.sv --control 1 --data 0 --seed 19``
     - ``car_recip`` had no control row
   * - M49
     - ``draw.py --units fine --control 0 --data 1 --seed 21``
     - ``fine`` had no data row
   * - M50
     - ``draw.py --units order --files car_order.sv --control 0 --data 1 --seed 23``
     - ``car_order`` had no data row
   * - M51, M52
     - ``draw.py --units order --files car_issue.sv --control 1 --data 1 --seed 25``
     - ``car_issue`` had no row
   * - M53
     - ``draw.py --units regs --control 1 --data 0 --seed 27``
     - ``car_regs`` had no control row
   * - M54
     - ``draw.py --units setup --files car_setup_weight_mul.sv,car_setup_weight_csa.sv,``
       ``car_setup_weight_cpa.sv,car_setup_weight_wprod.sv --control 1 --data 0 --seed 29``
     - ``setup_weight`` had no control row
   * - M55
     - ``draw.py --units recip --files car_recip.sv --control 1 --data 0 --seed 31``
     - M48, the control row of ``car_recip``, is waived and measures nothing
   * - M56, M57
     - ``draw.py --units bin_front --control 1 --data 1 --seed 33``
     - binner front end, first draw
   * - M58, M59
     - ``draw.py --units bin_walk --control 1 --data 1 --seed 35``
     - binner bin walk, first draw
   * - M60, M61
     - ``draw.py --units bin_list --control 1 --data 1 --seed 37``
     - binner list append, first draw
   * - M62, M63
     - ``draw.py --units bin_replay --control 1 --data 1 --seed 39``
     - binner replay, first draw
   * - M64, M65
     - ``draw.py --units bin_ports --control 1 --data 1 --seed 41``
     - binner AXI ports, first draw
   * - M66, M67
     - ``draw.py --units bin_bank --control 1 --data 1 --seed 43``
     - binner bank states, first draw
   * - M68, M69
     - ``draw.py --units bin_regs --control 1 --data 1 --seed 45``
     - binner registers, first draw; M68 does not build and is retired
   * - M70
     - ``draw.py --units bin_regs --control 1 --data 0 --seed 47``
     - in place of M68; does not build and is retired
   * - M71
     - ``draw.py --units bin_regs --control 1 --data 0 --seed 49``
     - in place of M70
   * - M72
     - ``draw.py --units bin_list --control 0 --data 1 --seed 51``
     - in place of M61, whose line went with the timing closure of the list output
   * - M73, M74
     - ``draw.py --units regs --control 1 --data 1 --seed 53 --prefix A``
     - in place of M53 and M29, whose lines moved to ``car_apb_access.sv``; drawn as A1 and A2 while other draws were open, and numbered on when the table was merged
   * - M75
     - ``draw.py --units bin_list --control 1 --data 0 --seed 53 --prefix L``
     - in place of M60, whose line went with the held triangle entry of the list; drawn as L1 and numbered on when the table was merged
   * - M76
     - ``draw.py --units regs --files car_event_regs.sv --control 0 --data 1 --seed 55 --prefix S``
     - in place of M74, whose line moved to ``car_event_regs.sv``; drawn from that file alone so
       that the shared block has a row, and to be numbered on when the table is merged
   * - M77
     - ``draw.py --units bin_regs --control 0 --data 1 --seed 57 --prefix S``
     - in place of M69, whose line moved to ``car_event_regs.sv``; to be numbered on when the
       table is merged
   * - M78
     - ``draw.py --units setup --files car_packet_parse.sv --control 0 --data 1 --seed 59 --prefix S``
     - in place of M23, whose line moved to ``car_packet_parse.sv``; to be numbered on when the
       table is merged
   * - M79
     - ``draw.py --units bin_front --control 0 --data 1 --seed 61 --prefix S``
     - in place of M57, whose line moved to ``car_bin_front_box.sv``; to be numbered on when the
       table is merged
   * - M80
     - ``draw.py --units bin_walk --control 0 --data 1 --seed 63 --prefix S``
     - in place of M59, whose text changed with the helpers that moved to ``car_bin_walk_pkg.sv``;
       to be numbered on when the table is merged
   * - M81
     - ``draw.py --units setup --files car_setup_front.sv,car_packet_parse.sv,car_setup_edge.sv``
       ``--control 1 --data 0 --seed 65 --prefix S``
     - in place of M15, whose line moved to ``car_skid.sv``; to be numbered on when the table is
       merged
   * - M82
     - ``draw.py --units shared --files car_skid.sv --control 1 --data 0 --seed 67 --prefix S``
     - ``car_skid`` had no row; to be numbered on when the table is merged
   * - M104
     - ``draw.py --units order --files car_issue.sv --control 1 --data 0 --seed 93 --prefix Q``
     - in place of M51, whose text went when the issue point took its quads through
       ``car_skid``; drawn as Q1 and numbered on when the table was merged
   * - M83, M84
     - ``draw.py --units tex_in --control 1 --data 1 --seed 69``
     - texture input stage, first draw
   * - M85, M86
     - ``draw.py --units tex_lod --files car_tex_lod.sv --control 1 --data 1 --seed 71``
     - texture LOD stage, first draw
   * - M87
     - ``draw.py --units tex_lod --files car_tex_lod_log2.sv --control 0 --data 1 --seed 73``
     - log2 block of the LOD stage, first draw, killed and then retired when its line went with
       the cut of that block
   * - M88, M89
     - ``draw.py --units tex_probe --control 1 --data 1 --seed 75``
     - texture probe stage, first draw
   * - M90, M91
     - ``draw.py --units tex_addr --control 1 --data 1 --seed 77``
     - texel addressing, first draw
   * - M92, M93
     - ``draw.py --units tex_filter --control 1 --data 1 --seed 79``
     - texture filter, first draw
   * - M94, M95
     - ``draw.py --units tex_regs --control 1 --data 1 --seed 81``
     - texture register file, first draw
   * - M96
     - ``draw.py --units tex_top --control 1 --data 0 --seed 83``
     - drain flag of the texture unit's top, which has no data line
   * - M97
     - ``draw.py --units tex_lod --files car_tex_lod_log2.sv --control 0 --data 1 --seed 85``
     - in place of M87
   * - M98, M99
     - ``draw.py --units tex_tag --control 1 --data 1 --seed 87``
     - texel cache tag lookup, first draw, after its timing work had been merged
   * - M100, M101
     - ``draw.py --units tex_fill --control 1 --data 1 --seed 89``
     - texel cache line fills, first draw, after its timing work had been merged
   * - M102, M103
     - ``draw.py --units tex_data --control 1 --data 1 --seed 91``
     - texel cache data banks, first draw

In the draw of M31 to M36 the ``<<`` operator still matched inside ``<<<``, which gave M36 a
fault that does not build. ``draw.py`` was then changed so that ``<<`` and ``>>`` match only as
operators of their own, before M37 was drawn. ``--files`` was added, and ``car_issue`` given to
the ``order`` testbench, in a commit of their own before M40 was drawn, and the two binner units
were added the same way before M56, and the next two before M60. The binner's ports, bank and
registers, and the ``bin:`` tests of ``run.sh``, were added before M64. ``car_apb_access`` joined
the ``regs`` unit, and ``--prefix`` was added, in a commit of their own ahead of the draw of M73 and
M74, and ``car_event_regs`` joined it the same way ahead of M76. ``car_packet_parse`` joined the
``setup`` unit, with the ``setup_front`` testbench as its test, ahead of M78, and the new files of
the binner's front end and bin walk joined their units ahead of M79 and M80, and ``car_skid`` joined
the ``shared`` unit, with the ``setup_front`` testbench as its test, ahead of M81 and M82. The
texture unit's ten units joined ``draw.py`` in a commit of their own, and the ``tex:`` tests of
``run.sh`` in the next one, ahead of M83. Each draw from M40 on was committed before its rows were
run. M83 to M96 were committed and run first. The cache rows M98 to M103 were drawn once the cache's
timing work (tags in flops, a registered input ready, the fill's block shift a stage earlier) had
reached the main line, and were committed with M97 before they were run.

M54 was drawn from the weighting term blocks only, not from ``car_setup_weight.sv``, because that
file is to be split into several files, and a row drawn in it would lose its line.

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
   * - M29, M53
     - ``car_regs.sv``
     - line gone, the APB access decode moved to ``car_apb_access.sv``
   * - M60
     - ``car_bin_list.sv``
     - line gone after the held triangle entry of the list
   * - M69, M74
     - ``car_bin_regs.sv``, ``car_regs.sv``
     - line gone, the sticky errors and counters moved to ``car_event_regs.sv``
   * - M23
     - ``car_setup_front.sv``
     - line gone, the packet framing moved to ``car_packet_parse.sv``
   * - M57
     - ``car_bin_front.sv``
     - line gone, the bin count moved to ``car_bin_front_box.sv``
   * - M59
     - ``car_bin_walk.sv``
     - line gone, the step add became ``car_bin_split_add`` of ``car_bin_walk_pkg.sv``
   * - M15
     - ``car_setup_front.sv``
     - line gone, the skid and its valid moved to ``car_skid.sv``
   * - M87
     - ``car_tex_lod_log2.sv``
     - line gone, the log2 block was cut after its table read and reads the exponent from its
       split record
   * - M51
     - ``car_issue.sv``
     - line gone, the gap flag is decoded from the skid's output quad, not from ``quad_i``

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
       testbench's cycle watchdog, or it printed an error and ended with ``TEST FAILED``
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

The binner testbenches end a failing run with ``TEST FAILED`` and exit status zero, so a run that
printed an ``ERROR`` line and ended that way is a kill whatever its exit status. A build error or a
wall-clock time-out is never a kill. The runner prints one line per row and
closes with ``N passed, M failed``. Killed, proved and waived rows count as passed and every
other verdict as failed. A waiver is a result that starts with ``waived:`` followed by its
reason, and at most two rows may carry one. A waived row is still run, and its line shows what
the test did. ``make mutants`` then runs ``dv/mutants/equiv/prove.sh`` on every proved row, and
it fails when the runner or any proof fails.

Results
-------

The figures below come from one ``MUTANT_JOBS=2 EQY_JOBS=2 make mutants`` run on the table and
RTL before M64 was drawn. The run gave 54 passed and 0 failed: 49 rows killed, 4 proved equivalent
and 1 waived. M64 to M71 were then run on their own with ``make mutants MUTANTS="..."``: the six
live ones were killed, and M68 and M70 did not build and were retired. M61's line then went with
the timing closure of the list output, so it was retired and M72 drawn in its place. The binner's
fourteen live rows were run again on the final RTL and all were killed. When the APB access
decode of both register files moved to ``car_apb_access``, M29 and M53 lost their lines and were
retired, and M73 and M74 were drawn in their place. The four rows in the register files (M73, M74,
M69 and M71) were then run with ``dv/mutants/run.sh M73 M74 M69 M71`` (under their draw ids), and all four were killed.
The held triangle entry of the list took M60's line, so M60 was retired and M75 drawn in its
place; M75 and M72 were run with ``run.sh`` and both were killed.
When the sticky errors and counters, the packet framing and the input skid moved to shared
modules and the binner's front end and bin walk were split, M15, M23, M57, M59, M69 and M74 lost
their lines and were retired, and M76 to M82 were drawn (M82 for ``car_skid``, which had no row).
Each was run with ``make mutants MUTANTS="..."`` together with the rows left in the files that
moved (M08, M56, M58, M71, M73, M78), and all were killed, while M20 and M32 were proved again.
So 61 live rows stand: 56
killed, 4 proved equivalent and 1 waived. The figures of the whole run below are from before
these changes. The four proofs passed in the same run, and ``make mutants`` exited with zero. The run took
16 minutes of wall-clock time and 18 minutes of processor time on a machine shared with other jobs
(load average of about 32 to 36 on 8 cores), 5 minutes for the 54 rows and 11 for the four proofs,
most of it M32. An earlier run of the same proofs under a lighter load took 7 minutes.

The texture unit's rows were run with ``dv/mutants/run.sh`` and their ids, not in a run of the
whole table. M83 to M96 were run first, on the RTL from before the cache's timing work and the cut
of the LOD stage's log2 block. Both then reached the main line, M87 lost its line, and M97 to M103
were drawn. The 20 live rows were run together with ``MUTANT_JOBS=4``, which took about one minute
of wall-clock time with the tests on the unchanged tree. 15 were killed and M86, M94, M96, M99 and
M101 survived. The new ``tex_reset`` testbench was written for M96. The main line then changed the
tag unit's reference counts and the address, data, LOD and register units, every row still found
its text, and the 20 rows were run once more on that RTL, M96 against ``tex_reset``. 16 were
killed, M86, M99 and M101 survived and were proved equivalent, and M94 survived and is waived. Each
unit test takes one or two seconds under the simulator, so these rows add little to ``make
mutants``, and the three proofs took 6, 24 and 14 seconds. So 81 live rows stand: 72 killed, 7
proved equivalent and 2 waived.

When ``car_issue`` took its quads through ``car_skid``, the gap flag came to be decoded from the
skid's output, so M51 lost its text and was retired, and M104 was drawn in its place. M52 and M104
were run with ``dv/mutants/run.sh M52 M104`` and both were killed by the ``order`` testbench's
watchdog. The count of 81 live rows, 72 of them killed, is unchanged.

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
   * - M40
     - bary
     - control
     - token flag with ``||``
     - ``unit:bary``
     - killed (assertion)
   * - M41
     - bary
     - data
     - adder segment subtracts the carry word
     - ``unit:bary``
     - killed
   * - M42
     - shared
     - control
     - RAM read only when the RAM is empty
     - ``unit:fifo``
     - killed (assertion)
   * - M43
     - shared
     - control
     - ``rd_pending_q`` resets to one
     - ``unit:fifo``
     - killed (assertion)
   * - M44
     - shared
     - control
     - row select kept for a single row
     - ``unit:ram``
     - proved equivalent, survives its test
   * - M45
     - shared
     - data
     - 32x46 tiles chosen for the other macros
     - ``unit:ram``
     - killed
   * - M46
     - recip
     - control
     - leading-zero count within a group subtracted
     - ``unit:fp``
     - killed
   * - M47
     - recip
     - data
     - conversion leading-zero count two too high
     - ``unit:fp``
     - killed
   * - M48
     - recip
     - control
     - estimate range checked on special operands
     - ``unit:recip``
     - waived, survives its test
   * - M49
     - fine
     - data
     - carry-save majority with ``|``
     - ``unit:fine``
     - killed
   * - M50
     - order
     - data
     - uv beat count rises
     - ``unit:order``
     - killed (assertion)
   * - M52
     - order
     - data
     - end items take a quad queue credit
     - ``unit:order``
     - killed (watchdog)
   * - M54
     - setup
     - control
     - ``base_last_q`` compare inverted
     - ``unit:setup_weight``
     - killed (assertion)
   * - M55
     - recip
     - control
     - infinity and NaN swapped
     - ``unit:recip``
     - killed
   * - M56
     - bin_front
     - control
     - token taken only when the job queue is full
     - ``unit:bin_front``
     - killed (watchdog)
   * - M58
     - bin_walk
     - control
     - triangle item test inverted
     - ``unit:bin_walk``
     - killed
   * - M75
     - bin_list
     - control
     - fill count of a ref with a state entry falls
     - ``unit:bin_list``
     - killed
   * - M72
     - bin_list
     - data
     - two-beat flag of a line beat forced high
     - ``unit:bin_list``
     - killed
   * - M62
     - bin_replay
     - control
     - read job never pushed
     - ``unit:bin_replay``
     - killed
   * - M63
     - bin_replay
     - data
     - bin token bit 7 cleared
     - ``unit:bin_replay``
     - killed
   * - M64
     - bin_ports
     - control
     - read buffer checker count wrong
     - ``bin:mesh``
     - killed (an assertion of the read port)
   * - M65
     - bin_ports
     - data
     - write error pulse set in reset
     - ``bin:mesh``
     - killed
   * - M66
     - bin_bank
     - control
     - replay start taken for both banks
     - ``bin:frames``
     - killed (an assertion of the bank)
   * - M67
     - bin_bank
     - data
     - pass open taken for both banks
     - ``bin:frames``
     - killed (an assertion of the bank)
   * - M71
     - bin_regs
     - control
     - configuration error only with a commit
     - ``bin:regs``
     - killed
   * - M73
     - regs
     - control
     - ready flop resets to one
     - ``top:regs``
     - killed
   * - M76
     - regs
     - data
     - held flags kept only where a new event sets them
     - ``top:regs``
     - killed (assertion)
   * - M77
     - bin_regs
     - data
     - capacity check always fails
     - ``bin:regs``
     - killed (watchdog)
   * - M78
     - setup
     - data
     - later beats of a packet take primitive IDs too
     - ``unit:setup_front``
     - killed (assertion)
   * - M79
     - bin_front
     - data
     - bin box height two short
     - ``unit:bin_front``
     - killed (watchdog)
   * - M80
     - bin_walk
     - data
     - a step down from the lower neighbour one too large
     - ``unit:bin_walk``
     - killed
   * - M81
     - setup
     - control
     - every vertex beat counts as malformed
     - ``unit:setup_front``
     - killed
   * - M82
     - shared
     - control
     - skid register resets full
     - ``unit:setup_front``
     - killed (assertion)
   * - M83
     - tex_in
     - control
     - ``op_valid_q`` resets to one
     - ``unit:tex_front``
     - killed (assertion)
   * - M84
     - tex_in
     - data
     - infinity and NaN test of an input inverted
     - ``unit:tex_front``
     - killed
   * - M85
     - tex_lod
     - control
     - ``major_valid_q`` resets to one
     - ``unit:tex_front``
     - killed
   * - M86
     - tex_lod
     - data
     - minimum LOD taken with ``<=``
     - ``unit:tex_front``
     - proved equivalent, survives its test
   * - M88
     - tex_probe
     - control
     - output FIFO popped with ``||``
     - ``unit:tex_front``
     - killed (assertion)
   * - M89
     - tex_probe
     - data
     - ``upper_q`` resets to one
     - ``unit:tex_front``
     - killed
   * - M90
     - tex_addr
     - control
     - ``align_valid_q`` resets to one
     - ``unit:tex_front``
     - killed (assertion)
   * - M91
     - tex_addr
     - data
     - texel outside flag set by default
     - ``unit:tex_front``
     - killed
   * - M92
     - tex_filter
     - control
     - ``m_axis_tlast_o`` low
     - ``unit:tex_filter``
     - killed
   * - M93
     - tex_filter
     - data
     - FP16 rounding up with ``||``
     - ``unit:tex_filter``
     - killed (assertion)
   * - M94
     - tex_regs
     - control
     - ``p2_valid_q`` resets to one
     - ``unit:tex_regs``
     - waived, survives its test
   * - M95
     - tex_regs
     - data
     - queued sequence set at the end of each sequence
     - ``unit:tex_regs``
     - killed (watchdog)
   * - M96
     - tex_top
     - control
     - drain flag resets to zero
     - ``unit:tex_reset``
     - killed, survived ``tex:invalidate_full``
   * - M97
     - tex_lod
     - data
     - exponent bias added
     - ``unit:tex_log2``
     - killed
   * - M98
     - tex_tag
     - control
     - stage 1 takes a pass only while it is full
     - ``unit:tex_tag``
     - killed (watchdog)
   * - M99
     - tex_tag
     - data
     - error bit set as a line is allocated (drawn at its drop)
     - ``unit:tex_tag``
     - proved equivalent, survives its test
   * - M100
     - tex_fill
     - control
     - stage B moves only while stage C is full
     - ``unit:tex_tag``
     - killed (assertion)
   * - M101
     - tex_fill
     - data
     - level clamp with ``>``
     - ``unit:tex_tag``
     - proved equivalent, survives its test
   * - M102
     - tex_data
     - control
     - ``rd_valid_q`` resets to one
     - ``unit:tex_tag``
     - killed
   * - M103
     - tex_data
     - data
     - head error starts at one
     - ``unit:tex_tag``
     - killed
   * - M104
     - order
     - control
     - issue only in the cycle after a two-set quad
     - ``unit:order``
     - killed (watchdog)

Every live row but the waived M48 and M94 is killed or proved, and each file group of the units
table with a testbench of its own has at least one killed or proved row of each class, apart
from the gaps named there. The ``ram`` testbench kills no control fault, because the wrapper's
only control line is the row select, and M44 proves that fault harmless at every shape of the
block.

Files are still being retimed, so 22 of the rows up to M35 matched away from their recorded line
(M19 at line 441 of ``car_setup_edge.sv`` instead of 355, for example). The runner prints the
line it used.

New tests
---------

Four testbenches were added for rows that survived their first test. Their expected values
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
- ``make unit UNIT=tex_reset`` resets ``car_tex_top`` 300 times, between random register writes
  that load descriptors and IRQ_EN, set the descriptor error flag and start commits and
  invalidates, so that about 130 of the resets fall inside a sequence. It takes the register
  addresses and reset values from the Registers section of the texture interface, not from the
  package. It checks the outputs that Clock and reset names, in reset, in cycle 1 and from cycle 2
  on, and reads ``STATUS`` once in cycles 2 to 12, with the access phase in cycle 1 (one wait
  state), in cycle 2 or later. ``STATUS`` must read zero, because no request has been accepted and
  no sequence written since the reset. It then reads the reset value of every register. M96 left
  the drain flag low in cycle 1, so ``STATUS.busy`` read one in cycle 2. The flag has since moved
  from ``car_tex_top`` into ``car_tex_regs_group``, and the row with it, on its reset line.

No new test was needed for M31 to M63. Each of them was killed by its own unit test, or by
``top:regs`` for ``car_regs``, or was proved or waived. Of M83 to M103 only M96 needed one.

Equivalence proofs
------------------

M20, M32, M38, M44, M86, M99 and M101 cannot be killed by any test, because the faulty design
computes the same outputs, or the same outputs for every input that its neighbours can give. Each
has an eqy job in ``dv/mutants/equiv/ID.eqy`` that compares the product tree (gold) with the copy
in ``build/mutants/ID`` (gate). ``dv/mutants/equiv/prove.sh`` runs the job of every
row whose result starts with ``proved:``, or of the ids given. It first checks that the copy
differs from ``rtl/`` in the row's file alone, and runs ``dv/mutants/run.sh ID`` to remake it when
not. A row is proved only when eqy ends with ``DONE (PASS, rc=0)``. A failed or undecided
partition, an error or the time limit (``PROOF_TIMEOUT``, 1,800 s by default) gives ``not
proved``, and the script exits non-zero. ``EQY_JOBS`` sets the parallel solver runs of one job, 2
by default, and the jobs run side by side, as many as the cores hold at that count
(``PROOF_PARALLEL``). Copies that need remaking are made first, one at a time.

.. list-table::
   :header-rows: 1

   * - id
     - design
     - method
     - run time
   * - M20
     - ``car_setup_front``
     - combinational, registers matched by name, ``sat`` strategy
     - 124 s
   * - M32
     - ``car_setup_front``
     - from reset, the B2 valid and last bits in one partition, ``abc pdr``
     - 399 s
   * - M38
     - ``car_lod_level``
     - combinational, registers matched by name, ``sat`` strategy
     - 100 s
   * - M44
     - ``car_ram_1r1w`` at the block's five RAM shapes, macro path
     - registers matched by name, ``sat`` strategy
     - 24 s
   * - M86
     - ``car_tex_lod``
     - combinational, registers matched by name, ``sat`` strategy
     - 6 s
   * - M99
     - ``car_tex_tag`` at 2 sets and 2 ways, read through ``tag_filled.sv``
     - from reset, the two bits of every line in one merged partition, ``abc pdr`` there and
       ``sat`` elsewhere
     - 24 s
   * - M101
     - ``car_tex_fill`` read through ``fill_levels.sv``
     - combinational, registers matched by name, ``sat`` strategy
     - 14 s

Run times are wall-clock times of the ``prove.sh`` run named under Results, with ``EQY_JOBS=2``
on a shared machine. The times of M86, M99 and M101 are from ``dv/mutants/equiv/prove.sh M86 M99
M101``.

The jobs of M20 and M32 keep ``car_setup_edge`` and ``car_setup_vertex`` as black boxes. Their
sources are the same in both trees, which the copy check ensures, so their outputs are matched by
instance name. ``opt_dff`` turns the asynchronous loads that the SystemVerilog reader makes of the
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

M44 turns the generate choice ``Rows > 1`` into ``Rows >= 1``, so a wrapper with one row of macros
also registers the row of each read and selects its output by that register. The register has no
reset and only ever loads row 0. Every RAM of the block has one row on the macro path
(``doc/memories.rst``), so the fault reaches all of them, and without ``CAR_RAM_MACROS`` it changes
nothing. The job reads ``dv/mutants/equiv/ram_shapes.sv``, which instantiates the wrapper at the
five shapes of the block with widths and depths taken from ``car_pkg``, with ``CAR_RAM_MACROS`` set
and the macros as black boxes from their port lists (``macro_ports.sv``). It elaborates to the 53
macros that ``doc/memories.rst`` lists. ``opt_dff`` replaces the row register by the constant it
loads, which takes its undefined power-up value to be row 0. The proof therefore holds from the
first read on. Before the first read the wrapper's output is not defined, and the macro model gives
X there in both designs. As a check of the method, the job was run on a copy that carries M44 and
loads the inverted row, so that the register holds row 1 after a read. eqy failed the ``rdata_o``
partition of all five shapes and failed the job.

M86 changes the compare that raises the biased level to the descriptor's minimum from ``<`` to
``<=``. The two differ only where the level equals the minimum, and either arm then gives that
value. The job keeps the FP32 blocks, the delay line, the log2 blocks and the output FIFO of
``car_tex_lod`` as black boxes (their module names carry the instance path, hence the wildcards)
and proves the registers one cycle deep. As a check of the method, the job was run on a copy with
the compare turned into ``>``, and eqy failed the ``raised`` partition.

M99 was drawn at the clear of the error bit when a line is dropped (line 373 at the draw). The
reference count rework then moved that statement, and the runner's nearest match for its text is
now the same clear in the allocation branch, so the fault sets the error bit of a line as it is
allocated. In both places the bit is set on a line that is not filled, and the line's fill or its
next allocation sets the bit again before it can be read. The bit is seen only through
``line_error_o``, and ``car_tex_data`` reads the error bits of a pass's lines only once all of them
are filled. A release names only a filled line, because the FIFO head waits for its lines, which
``tag_release_filled_a`` checks in every test that holds the tag unit. The job reads both trees
through ``dv/mutants/equiv/tag_filled.sv``, which holds these two rules: it passes a release on
only for a filled line, and shows an error bit only while its line is filled. The tag unit is
elaborated with 2 sets and 2 ways a bank (16 lines), the size of the w2 task of its formal proof,
because at the full size of 256 lines the partition of the tag writes had not ended after 18
minutes, and the solver ran out of memory on it. Every register starts from its reset value, as in
the job of M32. The error and filled bits, the drop and release nets and the ports between them are
left unmatched, so that one partition holds both bits of every line in both designs. The partitions
that read a drop or an error bit (the valid bits, the two outputs and stage 2's hits and ways) are
merged into it, because a matched net is a free input of every partition that does not drive it.
That partition is proved with ``abc pdr`` and the others with the ``sat`` strategy. A first version
without the merge failed, with the filled bits free in the partitions of ``line_error_o`` and stage
2's hits. As a check of the method, the job was run on a copy that carries M99 and also keeps the
error bit when the line is filled, so that it shows. eqy found the merged partition not equivalent
and failed the job. A run of the same job at 2 sets and 4 ways proved every partition but
stage 1's hits within two minutes and was stopped after twelve minutes on that one.

M101 changes the level clamp of ``car_tex_fill`` from ``>=`` to ``>``, which differs only for
level 15. A descriptor has at most 15 levels (1 + floor(log2(16384))) and the LOD stage clamps the
level to the last one, so no miss carries level 15. The job reads both trees through
``dv/mutants/equiv/fill_levels.sv``, which maps a level of 15 to 14 at the miss input, and leaves
that mapped input unmatched, so that it stays inside the partitions that read it. The registers
are then matched by name and proved one cycle deep. As a check of the method, the job was run on a
copy whose clamp starts at level 13, and eqy failed it.

Waived rows
-----------

M48 and M94 are waived, and the table allows no further waiver. M48's line lies in the
simulation-only checks of ``car_recip`` (inside ```ifndef SYNTHESIS``) and feeds only the assertion
``estimate_in_range_a``, which checks that the second Newton-Raphson estimate lies in [0.5, 1). The
design and its outputs are unchanged, so neither a test nor a proof of the design can tell the two
apart. The fault moves the range check from normal operands to zero, infinite and NaN ones, which
go through the same mantissa path, and the ``recip`` testbench sends both kinds. The row is still
run and survives its test. M55 was drawn so that ``car_recip`` keeps a control row that measures
its testbench.

M94 resets ``p2_valid_q``, the valid bit of the second stage of the level table's pipeline in
``car_tex_regs``, to one. In cycle 2 after a reset the third stage then writes one entry of the
table, at the slot and level held by the stage registers, which have no reset. Every slot is
invalid after a reset until a commit, and a commit's 120 steps rewrite every entry of the table
before its descriptor check sets ``SLOT_OK``. The units read the table only for a valid slot, so
no test can see the entry. The tables of the two designs differ, so a proof of
``car_tex_regs`` alone must fail, and a proof that reads the table only for valid slots needs the
invariant that each valid slot's entries match its committed descriptor, which holds the running
sums of a commit. No such proof was attempted. The row is still run and survives its test, and
M95 measures the same testbench.

Known limits
------------

- ``draw.py`` skips the lines of an assertion but not the other simulation-only code inside
  ```ifndef SYNTHESIS``, which is how M48 was drawn. Excluding those blocks would change the
  candidate lists of later draws, so it has not been done.
- The units table has five gaps: no data row for ``car_fifo`` or ``car_tex_top``, no control row
  for ``car_tex_lod_log2``, and no row for ``car_delay`` or ``car_setup``, for the reasons given
  there. ``car_tex_pkg`` is not drawn from.
- M99 is proved for a tag unit of 16 lines, not for the product's 256, and under two rules of its
  neighbours, that a release names a filled line and that an error bit is read only for a filled
  line. The first is checked by the assertion ``tag_release_filled_a`` in every test that holds the
  tag unit, the second is how ``car_tex_data`` is written, and neither is proved.
- M101 is proved for misses of levels 0 to 14. That no miss has level 15 follows from the
  descriptor check and the LOD clamp, and is not proved.
- M44 is proved for the five RAM shapes of the block at their present widths and depths, not for
  every parameter of the wrapper, and from the first read on.
- ``make unit UNIT=bin_front`` and ``make unit UNIT=bin_walk`` exit with zero after ``TEST
  FAILED``, which the runner allows for (the regression judges by the last line). The other
  binner files named under the units table have no row until they have a testbench of their own.
- The rows measure the tests named in the table only. A fault in ``car_issue``, for example, is
  run against the ``order`` testbench, not against the top-level tests that also reach it.
