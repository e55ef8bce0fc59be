Layout
======

We lay out each unit of the block alone with the stock OpenROAD flow scripts on ASAP7, at the
block's clock of 400 MHz (2,500 ps). The whole block comes to about 900,000 cells after synthesis
(``make synth``), so it is laid out unit by unit and not as one. Every unit
uses the same settings (``syn/config.mk``) and the same constraints (``syn/car_layout.sdc``). The
unit is chosen by the make variable ``UNIT``, which sets the design name. A binner unit
(``car_bin_*``) reads ``rtl/car_bin.f`` and the others ``rtl/car.f``. The issue point, the two
order queues and the token FIFO are laid out together through a wrapper, ``syn/car_order_group.sv``,
which wires them as ``car_top`` does. The wrapper is used by layout and the equivalence check only.

The binner, ``car_bin_top``, comes to about 190,000 cells and is laid out the same way, from the
same config and constraints, unit by unit. Its write port and bank state are laid out together
through ``syn/car_bin_wr_group.sv``, which wires ``car_bin_axi_wr`` and ``car_bin_bank`` as
``car_bin_top`` does. The binner's units are in the section `Binner`_ below.

The commands and the tools behind them are described in ``tools/README.rst``.

Running
-------

- ``make pnr UNIT=car_regs`` (or ``UNIT=regs``): synthesis of the unit under the flow's variables,
  the flow from floorplan to the final GDS, the equivalence check of the routed netlist against
  the RTL, the KLayout DRC of the final GDS and the unit's row of the layout table.
- ``make pnr``: every unit of both blocks in turn, then the whole table. ``make -k pnr`` goes on
  past a unit that fails.
- ``make layout-car_regs``: the layout alone, without the equivalence check and the DRC.
- ``make equiv UNIT=...``, ``make drc UNIT=...``: the equivalence check or the DRC again on an
  existing layout.
- ``make layout-table``: the table from the reports that exist. A missing report, or a report
  without the expected line, shows as ``missing`` and fails it.

Each run starts from an empty ``build/pnr/<unit>`` and uses 4 cores (``PNR_CORES``). The
equivalence check works in ``build/eq/<unit>`` and the DRC in ``build/drc/<unit>``. Layout is not
run in CI.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - contains
     - register-file macros
   * - ``car_regs``
     - APB registers
     - none
   * - ``car_setup``
     - triangle setup
     - none
   * - ``car_coarse``
     - coarse tile walk
     - none
   * - ``car_fine``
     - fine walk and quad packing
     - none
   * - ``car_order_group``
     - ``car_issue``, ``car_order`` and the token FIFO
     - 4 x ``fakeregfile_128x64``, 16 x ``fakeregfile_64x64``
   * - ``car_bary``
     - barycentric interpolation
     - 16 x ``fakeregfile_32x46``
   * - ``car_lod``
     - level of detail
     - 17 x ``fakeregfile_32x46``
   * - ``car_bin_regs``
     - the binner's APB registers
     - none
   * - ``car_bin_front``
     - parsing, snapping, culling, bin box and pass control (``car_bin_front_pass``)
     - 6 x ``fakeregfile_32x46``
   * - ``car_bin_walk``
     - bin walk
     - none
   * - ``car_bin_list``
     - bin lists with the line buffer (``car_bin_list_lines``) and write queues
       (``car_bin_list_out``)
     - 128 x ``fakeregfile_128x64``
   * - ``car_bin_wr_group``
     - ``car_bin_axi_wr`` and ``car_bin_bank``
     - none
   * - ``car_bin_replay``
     - replay with its decoder, emitter and output
     - 14 x ``fakeregfile_32x46``
   * - ``car_bin_axi_rd``
     - read port with its two stream buffers
     - 6 x ``fakeregfile_32x46``, 5 x ``fakeregfile_128x64``

Flow settings
-------------

RAMs above 4,096 bits become register-file macros through ``car_ram_1r1w``, which instantiates
them when ``CAR_RAM_MACROS`` is defined. The layout config defines it. The three macro shapes are
listed for every unit, so a unit without RAMs reads them and leaves them unused.

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - synthesis and repair at the slow corner, sign-off at both
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the platform's NLDM files and ``ADDITIONAL_LIBS``
     - the macros are timed at both corners
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_32x46``, ``_64x64``, ``_128x64``
     - the RAM macros
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - keeps standard cells 2 um off each macro
   * - ``MACRO_PLACEMENT_TCL``
     - ``syn/macro_place.tcl``
     - macros in rows inside the core, 10 um apart (see below)
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout of their own
   * - ``CORE_UTILIZATION``
     - 45; 15 for ``car_order_group``, 12 for ``car_bin_axi_rd``, 18 for ``car_bin_replay``, 25 for
       ``car_bin_list`` and 40 for ``car_bin_front``
     - room for the hold buffers, and for the rows of macros with their channels inside the
       30 um margin
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - routing took up to 7 ps of hold slack at BC after repair to 0
   * - ``TNS_END_PERCENT``
     - 100
     - setup repair works on every failing end, not only the worst
   * - ``PRE_CTS_TCL``
     - ``syn/reset_timing.tcl``
     - times the reset from clock tree synthesis on (see below)
   * - ``POST_CTS_TCL``
     - ``syn/cts_hold.tcl``
     - hold repair without the flow's cap of 20 % added buffers
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/corner_report.tcl``
     - worst slack per corner and unrouted nets, for the table

The macros have every pin on their left edge, on M4. The flow's automatic macro placer stacked
the 16 macros of ``car_bary`` in a column 4 um from the die edge with 0.3 um between them, and the
router ended with 49 violations there, where the macros' pins meet the ports. The project's
placement script instead puts them in rows, 30 um inside the core and 10 um apart, so every
macro's pins face a channel of standard cells.

Constraints
-----------

All times are in picoseconds. The maximum port delays are those of the unit synthesis
constraints, a fifth of the period, and every port has its own minimum and maximum delay.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - clock ``core_clk`` on ``clk_i``
     - period 2,500
   * - virtual clock ``io_clk`` for the port delays
     - period 2,500, source latency 150
   * - clock uncertainty, setup and hold, both clocks
     - 50
   * - input delay, every input but the clock, from ``io_clk``
     - max 500, min 50
   * - output delay, every output, to ``core_clk``
     - max 500, min 0

A unit is laid out alone, but each of its inputs comes from a register of a neighbouring unit that
sits down a clock tree like its own. The input delays are therefore given from a virtual clock
whose source latency of 150 ps stands for that tree, which is about the insertion delay that clock
tree synthesis gives the units here (161 ps at the token FIFO macros of the order group). It moves
the minimum and the maximum input delay alike, so setup on the inputs loses what hold gains.
Without it an input launched at the ideal edge, and hold repair padded every input to the depth of
the local tree: the order group then missed hold by 156.5 ps at WC and 119.7 ps at BC on the write
data of the token FIFO macros after three runs, with two thirds of its cells hold buffers.

The outputs stay on the core clock. The virtual clock's latency is the same at both corners, so at
BC, where the real tree is faster, it asked the outputs for hold that a neighbour on an equally fast
tree does not need. With the outputs on it as well, ``car_coarse`` and ``car_fine`` missed hold at
BC by 2.7 ps and 0.1 ps.

There is one timing exception:

- ``set_false_path -from rst_ni -to`` the asynchronous pins of every register. Before placement the
  reset port drives hundreds of pins with no buffer tree (574 on ``car_fine``), so its recovery and
  removal figures mean nothing and would only steer synthesis and placement. Placement's design
  repair builds its buffer tree, and ``syn/reset_timing.tcl`` takes the exception off before clock
  tree synthesis. From there on recovery and removal are timed and repaired like any other check,
  so the figures in the table include them. The reset is timed to data pins at every step.

Note that the 50 ps uncertainty also applies to hold. Short register-to-register paths then need
hold buffers, and on the larger units these run to about a third of the cell count.

Equivalence
-----------

Each routed netlist (``6_final.v``) is compared with a reference read from the RTL, with the
register-file macros compared at their pins. Both designs start from one cycle of reset, and only
a proof counts as equivalent. The commands are in ``tools/README.rst``.

Every unit runs the same job. ``car_setup`` used to be the exception, because its registers
paired badly with the reference's. On the layout before the bin-token merge its reference had
54,024 register bits and the routed netlist 45,232, and the 8,792 reference bits without a partner
came from three causes in synthesis:

- 7,440 were bits of the context store that no stage read, which synthesis removed (the store
  kept 18,190 of its 25,630 bits), and most of the remaining 149 in each of the skid and edge
  registers were unread fields as well.
- Copies were merged. The entry copy of w and the w product's own operand registers held the
  same value (93 and 72 bits), and the second b operand of each pair of difference units held the
  same anchor value as the first (64 bits of ``sub_b_q`` and 62 of the adders' magnitudes).
- Bits that synthesis found constant, such as the top partial-product and carry rows of the
  integer multipliers and the high inputs of the integer-to-FP32 converters.

None of these registers had a reset, so where the reference held two copies of one value or a
constant, the check had to show that the copies agree and the constant holds from the first cycle
after reset, which is true only once the first item has passed. The check ended with no answer
three times (1,638 s without the reset, 3,183 s and 1,800 s from reset). It was then allowed to
choose the values of the unreset registers after reset (``unset_registers: chosen_after_reset``,
which it proposed), a weaker claim, and still had no answer after 1,800 s and, on the next
netlist, after 5,282 s.

The setup weighting stage now stores none of these registers but one deliberate copy of the w
fractions (Setup weighting stage, section Context store). The front end and edge unit store no
constant bit, and no unread one but the 291 bits of gamma, cull mode and winding that the edge
record carries to the weighting stage, which does not read them (Setup front end, section
Sharing over three cycles). On the layout of this commit the reference of ``car_setup`` has
45,782 register bits and the routed netlist 45,164, which leaves 618 without a partner: that copy
(69 bits), those record bits (291), and merged copies in the front end and inside the shared FP32
blocks. Before the front end was trimmed the reference had 46,005. The common job proved it in
262 s.

The reference of ``car_bin_front`` has 7,297 register bits and its routed netlist 6,898. Most of
the 399 without a partner are bits of the shared edge unit that the binner does not read (264,
gamma and the tile box, which the setup front end passes on) and constant bits of the bin-corner
stage (98). The common job proved it in 14 s.

KLayout DRC
-----------

``make pnr`` checks each unit's final GDS with the platform's KLayout deck
(``platforms/asap7/drc/asap7.lydrc`` of the flow, the deck of its own ``make drc``), after the
equivalence check (``syn/drc.sh``). The flow writes the pin shapes of the block and of the cells on
datatype 251 of each metal layer, which the deck does not read, so ``syn/drc_pins.py`` first
copies them onto the drawing datatype.

The deck as shipped runs hierarchically in one process. On ``car_regs`` it takes 19 to 27 minutes,
most of it in the latch-up rule and the V1 enclosure rules. Its time grows faster than the size
of the unit: over the first 140 lines of the deck ``car_order_group``, 26 times larger in flat
polygons, took 19 times as long as ``car_regs`` on a machine shared with other jobs, which puts a whole run at about six hours for that
unit and longer for the four larger ones (up to 127 times larger). ``syn/drc.sh`` therefore runs the deck in two parts. ``syn/drc_deck.py`` copies each part
from the platform's deck at run time, outside the repository, with the rule text unchanged:

- The routing part holds every rule from the deck's M2 section to its end (M2 to M9 and V1 to
  V9). It runs on the final GDS, flat, in tiles of 25 um with the deck's own 1 um tile border,
  which is wider than any of these rules reaches.
- The cell part holds the rules above the M2 section (well, fin, gate, active, select, SDT, LIG,
  LISD, V0 and M1). These layers are drawn only inside the library cells and the via definitions,
  because the router draws from M2 up. ``syn/drc_cells.py`` places one copy of every cell and
  orientation that the unit's top places, 40 um apart, and the part runs on that layout,
  hierarchically as the deck sets. The register-file macros have no layout in the GDS, only their
  abstracts, and are left out.

The routing part stops after 120 s of processor time (``DRC_ROUTING_CPU_S``). That is the time
that the part took on ``car_regs``, 106 s of processor time and 592 s of wall-clock time at a load
of about 50, with a margin. We limit processor time rather than wall-clock time because the
wall-clock time of a run grows with the load of the shared machine, which changed from run to run.
A part that stops at the limit is named in the layout table, and the unit fails ``make pnr``.

``make drc UNIT=... DRC_MODE=full`` runs the deck unchanged in one run, into ``build/drc_full``.
``syn/drc_count.py`` counts the violations per rule, and the layout table takes the total of the
two parts.

On ``car_regs`` both ways were run on the same GDS, its layout before the move of the APB access
decode. The deck in one run reported 126 violations in nine rules (``DRC_MODE=full``, 1,239 s of
its own time and 97 minutes of wall-clock time on the shared machine). The two parts reported the same nine rules and no other rule, apart from the rules of
a lone cell below, with the same counts for the wire rules (M4.S.5 80, M5.S.5 4). The counts of
the other rules differ only in how they are counted: the hierarchical run counts a violation inside
a cell or a via definition once for each placed variant of that cell, the routing part (flat)
once for each placed instance, and the cell part once for each variant.

A lone cell cannot show what its neighbours decide, so the cell part reports some rules that a
placed row does not break, and it cannot judge them:

- ACTIVE.LUP.1 (latch-up) on every cell with a device, because no tap cell lies within 30 um.
- FIN.W.2, NSELECT.W.1, PSELECT.W.1 and WELL.W.1 in ``FILLERxp5_ASAP7_75t_R``, the half-site
  filler, whose layers are narrower than these widths until they abut the next cell.
- M1.A.1 in ``VIA_VIA12``, whose M1 pad alone is below the minimum area and lies on a cell's M1
  pin in the layout.

The deck in one run found none of these on ``car_regs``. Interactions between neighbouring cells
are judged only by that run on ``car_regs``, where there are none.

.. list-table::
   :header-rows: 1

   * - unit
     - routing part
     - cell part (of them lone-cell rules)
     - run time (routing, cells)
   * - ``car_regs``
     - 3,498
     - 289 (261)
     - 328 s, 49 s
   * - ``car_coarse``
     - not finished
     - 655 (615)
     - -, 258 s
   * - ``car_fine``
     - not finished
     - 585 (545)
     - -, 211 s
   * - ``car_setup``
     - not finished
     - 704 (659)
     - -, 54 s
   * - ``car_order_group``
     - not finished
     - 434 (389)
     - -, 351 s
   * - ``car_bary``
     - not finished
     - 723 (673)
     - -, 22 s
   * - ``car_lod``
     - not run
     - 745 (685)
     - -, 86 s

The counts above are of the layouts in the results table below. The routing part of ``car_coarse``,
``car_fine`` and ``car_order_group`` ran for 85 to 120 minutes on a machine shared with other
jobs at a load of 20 to 50 and was stopped still in the V1 enclosure rules, less than halfway
through the part, whose V1 rules took 209 s of its 341 s on ``car_regs``. It was not started on
``car_lod``. On ``car_bary`` it was run with ``make drc`` and did not get past the first M3 rule.
It grew to 11.0 GB and was killed by the machine's out-of-memory handler after 2,876 s. On
``car_setup`` it ran within ``make pnr`` at this commit, before the part had its limit of
processor time (``DRC_ROUTING_CPU_S``), and we stopped it for time after 1,538 s at 4.6 GB, with
17 of the part's 151 rules done (through V1.S.1), before the V1 enclosure rules. At the same time
and also without the limit, the part finished on a layout of ``car_bin_front`` from the same RTL
at 45 % utilization, in 1,908 s at up to 3.0 GB, with 38,920 violations in M4.S.3, M4.S.4,
M4.S.5, M5.S.5, V1.S.4, V2.M3.AUX.2, V4.M5.AUX.2 and V5.M6.AUX.2. We did not check where each of
them lies. Those units show the cell part alone, and ``make pnr`` fails on their missing
reports.

The violations found, with where they lie and why they stay:

.. list-table::
   :header-rows: 1

   * - rule
     - where
     - why it stays
   * - M4.S.3, M4.S.4, M4.S.5, M5.S.5
     - router wires on M4 and M5: short parallel runs and line ends on adjacent tracks
     - rules of the design rule manual that the technology LEF given to the router does not carry,
       so the router's own count is zero; fixing them needs those rules in the router's view of
       the process
   * - V1.S.4
     - inside ``DFFASRHQNx1_ASAP7_75t_R``, two for each placed flop
     - a library cell; it is the library's only flop with an asynchronous reset
   * - V2.M3.AUX.2, V4.M5.AUX.2, V5.M6.AUX.2
     - inside the via definitions that the flow writes from the technology LEF
       (``VIA_VIA23_1_3_36_36``, ``VIA_VIA45_1_2_58_58``, ``VIA_VIA56`` and the power-grid vias)
     - the platform's via definitions, counted at every placed via in the routing part
   * - LIG.LISD.S.7
     - inside ``TIEHIx1_ASAP7_75t_R`` and ``TIELOx1_ASAP7_75t_R``
     - library cells; the flow's tie cells for constant inputs
   * - LIG.SDT.S.8
     - inside ``DFFASRHQNx1_ASAP7_75t_R``
     - a library cell, as above
   * - LIG.S.4-5
     - inside ``DFFHQNx1_ASAP7_75t_R``, ``DFFHQNx2_ASAP7_75t_R`` and ``DFFHQNx3_ASAP7_75t_R``
     - library cells; the flops of every data register without reset
   * - V0.S.1
     - inside ``DFFASRHQNx1_ASAP7_75t_R``, ``TIEHIx1_ASAP7_75t_R`` and ``TIELOx1_ASAP7_75t_R``
     - library cells, as above

None of them is fixed. None lies at a pin of a block.

LVS is not run. The platform has no LVS deck and no CDL netlists of its cells for the flow's
``make lvs``, and the register-file macros exist only as LEF views with no layout. LVS from LEF
views gives false opens on this machine, so it could not give a result that means anything here.

Results
-------

The table is printed by ``make pnr`` (``syn/layout_table.py``). Slacks are in picoseconds, the
worst of every path group, reset checks included, with the parasitics that the flow extracts from
the routed wires at the final step. Router DRC is the router's count of violations after detailed
routing, and KLayout DRC the total of the deck above. The area is that of the placed cells,
standard cells and macros, without fill.

.. list-table::
   :header-rows: 1

   * - unit
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - router DRC
     - KLayout DRC
     - unrouted
     - area (um2)
     - macros
     - equivalence
   * - ``car_regs``
     - 751.3
     - 40.1
     - 1,052.3
     - 18.6
     - 0
     - 3,787
     - 0
     - 473
     - 0
     - equivalent
   * - ``car_setup``
     - 406.7
     - 71.1
     - 985.5
     - 14.2
     - 0
     - cell part 704, routing part not finished
     - 0
     - 37,727
     - 0
     - equivalent
   * - ``car_coarse``
     - 523.0
     - 58.1
     - 1,316.6
     - 12.8
     - 0
     - cell part 655, routing part not finished
     - 0
     - 17,776
     - 0
     - equivalent
   * - ``car_fine``
     - 472.9
     - 46.2
     - 1,386.3
     - 14.5
     - 0
     - cell part 585, routing part not finished
     - 0
     - 13,941
     - 0
     - equivalent
   * - ``car_order_group``
     - 894.9
     - 38.5
     - 1,145.6
     - 11.0
     - 0
     - cell part 434, routing part not finished
     - 0
     - 9,592
     - 20
     - equivalent
   * - ``car_bary``
     - 462.5
     - 11.0
     - 1,199.9
     - 11.3
     - 0
     - cell part 723, routing part not finished
     - 0
     - 60,977
     - 16
     - equivalent
   * - ``car_lod``
     - 706.8
     - 36.9
     - 1,349.1
     - 7.8
     - 0
     - cell part 745, routing part not run
     - 0
     - 44,477
     - 17
     - equivalent

``car_setup`` was laid out again at this commit, after the unread and constant registers of the
setup front end and edge unit were removed. ``car_bary`` was laid out earlier, after the depth
change, and its RTL has not changed since. ``car_regs`` was laid out again after its sticky
errors, interrupt and counters moved to the shared ``car_event_regs``, with the same steps. Its
equivalence check passed and both DRC parts finished, the routing part in 107 s of processor time.
The other four units were laid out from the RTL before these changes, and none of the files they
contain has changed since.

The figures were measured by the steps of ``make pnr`` (``make layout-<unit>``,
``make equiv-<unit>``, ``make drc-<unit>`` and ``make layout-table``) on the RTL named above, with
3 cores for each layout (2 for ``car_fine`` and ``car_order_group``). Every unit is routed with
every net routed, no router violation and positive setup and hold slack at WC and BC. The worst WC
setup slack is 406.7 ps (``car_setup``) and the worst hold slack 7.8 ps (``car_lod``). All seven
units are proved equal to their RTL with the same job. ``car_bary`` gave no answer in the first
run at this commit (1,784 s of its 1,800 s, on a machine at a load of about 45, where the check
left out its ladder of synthesis stages for time, memory or disk) and was proved in a second run
of the same job with a budget of 3,600 s (``EQ_WALL_S``), which took 343 s.

Run times and peak memory, with 3 cores for layout, on a machine shared with other jobs at a load of
about 28 (about 45 for ``car_bary`` and 30 to 37 for ``car_setup``), so the times are only a
guide. The DRC run
times are in the DRC table above.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis
     - layout
     - equivalence
   * - ``car_regs``
     - 4 s, 0.2 GB
     - 97 s, 0.4 GB
     - 3 s, 0.1 GB
   * - ``car_setup``
     - 65 s, 1.2 GB
     - 598 s, 3.5 GB
     - 262 s, 3.9 GB
   * - ``car_coarse``
     - 220 s, 0.7 GB
     - 1,791 s, 1.7 GB
     - 231 s, 2.5 GB
   * - ``car_fine``
     - 86 s, 0.5 GB
     - 474 s, 1.4 GB
     - 100 s, 1.3 GB
   * - ``car_order_group``
     - 19 s, 0.2 GB
     - 262 s, 0.9 GB
     - 27 s, 0.3 GB
   * - ``car_bary``
     - 37 s, 1.9 GB
     - 458 s, 5.4 GB
     - 343 s, 4.8 GB (second run)
   * - ``car_lod``
     - 399 s, 1.3 GB
     - 3,700 s, 3.7 GB
     - 341 s, 3.6 GB

Binner
------

The binner's units are laid out with the steps, config and constraints above. The front end was
laid out again at this commit, after the trimming of the shared edge unit and the later move of
an ended pass's counts in its pass control. The register file and bin walk were laid out after
the split of the front end and walk into their stage files and the move of the register file's
error and counter blocks to ``car_event_regs``, as was the last attempt at the list. The write group, replay and read port were laid out before those
merges, which changed for them only package types and a function that they do not use, and their
routed netlists were checked again against the RTL of this commit.

One setting depends on the unit: the core utilization is lowered for a unit with many macros so
that its rows of macros, with their channels, fit inside the 30 um margin. ``car_bin_list`` holds
128 macros of 128x64, 64 for the state RAM of 4,096 x 107 bits and 32 for each bank's tail table
of 4,096 x 28 bits.

``car_bin_list`` does not route. In every attempt detailed routing stopped with violations left
at the macros' pins. The pins are 0.024 um squares on M4 at each macro's left edge, 0.144 um apart,
with the macro's own M4 supply straps starting 0.024 um to their right. Most violations lie between
a wire or via at a pin and those straps, or between the wires and vias of neighbouring pins on M4
and M5. They involve the read data, the write data and the tie cells of the write masks and of
the unused data bits alike (the tail tables use 28 of each macro's 64 bits). The attempts, each
from an empty folder with the steps of ``make layout-car_bin_list``:

.. list-table::
   :header-rows: 1

   * - placement of the macros
     - utilization, channel
     - violations left
   * - in rows as for every other unit
     - 25 %, 10 um
     - 9,152 after three passes, then the run ran out of memory on the shared machine
   * - origins on a 0.432 um grid, with M4 and M5 tracks through the pins
     - 25 %, 10 um
     - 38,493
   * - the same
     - 15 %, 30 um
     - 39,283
   * - the same, with the cell rows cut 5 um or 10 um from the macros, or with no via allowed in
       an M4 pin
     - 15 %, 30 um
     - 27,000 to 30,000 after three passes, when the runs were stopped
   * - origins on the M4 grid and half an M5 pitch off it, so that no M5 track runs over the pins
     - 15 %, 30 um
     - about 18,900, not falling, when the run was stopped
   * - in rows as for every other unit (this commit)
     - 25 %, 10 um
     - 9,997 after eleven passes, not falling, when the run was stopped

The grid placements were also tried on ``car_order_group``, which routed with no violation in rows
as above. With M4 and M5 tracks through the pins it kept 1,452 violations, and with the origins
half an M5 pitch off it routed with none. Neither placement routed the list, so the placement script
is unchanged. The list has 128 macros against at most 20 in any other unit, most of them with
every pin connected, and a remedy has to take pins away, for example by packing two tail entries
in each 64-bit word of the tail tables (16 macros a bank instead of 32) or by a macro shape with
fewer unused bits. That is a change of the list's RTL.


.. list-table::
   :header-rows: 1

   * - unit
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - router DRC
     - KLayout DRC
     - unrouted
     - area (um2)
     - macros
     - equivalence
   * - ``car_bin_regs``
     - 563.5
     - 39.7
     - 952.0
     - 16.8
     - 0
     - cell part 487, routing part stopped
     - 0
     - 1,610
     - 0
     - equivalent
   * - ``car_bin_front``
     - 476.9
     - 38.7
     - 1,128.5
     - 14.5
     - 0
     - cell part 617, routing part stopped
     - 0
     - 7,038
     - 6
     - equivalent
   * - ``car_bin_walk``
     - 579.2
     - 48.0
     - 1,442.7
     - 15.5
     - 0
     - cell part 553, routing part stopped
     - 0
     - 5,810
     - 0
     - equivalent
   * - ``car_bin_list``
     - -
     - -
     - -
     - -
     - not routed, 9,997 left
     - not run
     - -
     - -
     - 128
     - not run
   * - ``car_bin_wr_group``
     - 953.0
     - 68.5
     - 1,130.8
     - 14.7
     - 0
     - cell part 415, routing part stopped
     - 0
     - 2,493
     - 0
     - equivalent
   * - ``car_bin_replay``
     - 395.4
     - 29.1
     - 845.1
     - 15.2
     - 0
     - cell part 570, routing part stopped
     - 0
     - 6,709
     - 14
     - equivalent
   * - ``car_bin_axi_rd``
     - 809.5
     - 39.0
     - 1,065.7
     - 14.1
     - 0
     - cell part 380, routing part stopped
     - 0
     - 3,142
     - 11
     - equivalent

The KLayout DRC column gives the cell part's count. On every binner unit the routing part stopped
at its limit of 120 s of processor time (``DRC_ROUTING_CPU_S``), so the wires and vias of the
binner are checked by the router's own count alone.

.. list-table::
   :header-rows: 1

   * - unit
     - cell part (of them lone-cell rules)
     - routing part
     - run time (cells)
   * - ``car_bin_regs``
     - 487 (451)
     - stopped at 120 s of processor time
     - 104 s
   * - ``car_bin_front``
     - 617 (571)
     - stopped at 120 s of processor time
     - 34 s
   * - ``car_bin_walk``
     - 553 (515)
     - stopped at 120 s of processor time
     - 102 s
   * - ``car_bin_list``
     - not run
     - not run
     - -
   * - ``car_bin_wr_group``
     - 415 (373)
     - stopped at 120 s of processor time
     - 50 s
   * - ``car_bin_replay``
     - 570 (519)
     - stopped at 120 s of processor time
     - 38 s
   * - ``car_bin_axi_rd``
     - 380 (333)
     - stopped at 120 s of processor time
     - 49 s

The cell part found the rules of the rasterizer's units and no other: the lone-cell rules listed
above, and LIG.LISD.S.7, LIG.S.4-5, LIG.SDT.S.8 and V0.S.1 inside the tie cells and flops.

Run times and peak memory, with 3 cores for layout, two layouts at a time on a machine shared with
other jobs at a load of 20 to 55. ``car_bin_front`` was laid out again alone, at a load of about
30.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis
     - layout
     - equivalence
   * - ``car_bin_regs``
     - 4 s, 0.2 GB
     - 205 s, 0.4 GB
     - 24 s, 0.3 GB
   * - ``car_bin_front``
     - 5 s, 0.3 GB
     - 63 s, 0.8 GB
     - 14 s, 0.9 GB
   * - ``car_bin_walk``
     - 12 s, 0.3 GB
     - 288 s, 0.7 GB
     - 150 s, 1.0 GB
   * - ``car_bin_list``
     - 56 s, 0.7 GB
     - not routed
     - not run
   * - ``car_bin_wr_group``
     - 3 s, 0.2 GB
     - 127 s, 0.5 GB
     - 17 s, 0.3 GB
   * - ``car_bin_replay``
     - 3 s, 0.2 GB
     - 114 s, 0.9 GB
     - 33 s, 0.6 GB
   * - ``car_bin_axi_rd``
     - 2 s, 0.2 GB
     - 98 s, 0.5 GB
     - 9 s, 0.2 GB

Known issues
------------

- ``car_bin_list`` does not route (section `Binner`_), so it has no equivalence or DRC result and
  the binner is not released.
- On every binner unit the routing part of the KLayout DRC stopped at its limit of 120 s of
  processor time.
- Both parts of the KLayout DRC finished on ``car_regs`` only. On the other units the routing part did
  not finish or was not run, so their wires and vias are checked by the router's own count alone,
  and ``make pnr`` fails on their missing reports. Interactions between neighbouring cells are
  judged only on ``car_regs``. The cell part of ``car_lod`` was run by the commands of
  ``syn/drc.sh`` outside ``make``, without the routing part. On ``car_bary`` the routing part
  ran out of memory in the M3 rules, and on ``car_setup`` it was stopped for time in the V1
  rules.
- The first equivalence check of ``car_bary`` ran out of its 1,800 s with no answer, at this
  commit as at the one before; its second run proved it.
- LVS is not run (see above).
- The whole block (``car_top``) is not laid out as one, because it comes to about 900,000 cells.
  Each unit is laid out alone, with the port constraints above standing in for its neighbours.
- The 50 ps clock uncertainty of the synthesis constraints is kept for hold after the clock tree is
  built, so short register-to-register paths take many hold buffers.
