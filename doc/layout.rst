Layout
======

We lay out each unit of the block alone with the stock OpenROAD flow scripts on ASAP7, at the
block's clock of 400 MHz (2,500 ps). The whole block comes to about 900,000 cells after synthesis
(``make synth``), so it is laid out unit by unit and not as one. Every unit
uses the same settings (``syn/config.mk``) and the same constraints (``syn/car_layout.sdc``). The
unit is chosen by the make variable ``UNIT``, which sets the design name. The issue point, the two
order queues and the token FIFO are laid out together through a wrapper, ``syn/car_order_group.sv``,
which wires them as ``car_top`` does. The wrapper is used by layout and the equivalence check only.

The commands and the tools behind them are described in ``tools/README.rst``.

Running
-------

- ``make pnr UNIT=car_regs`` (or ``UNIT=regs``): synthesis of the unit under the flow's variables,
  the flow from floorplan to the final GDS, the equivalence check of the routed netlist against
  the RTL, the KLayout DRC of the final GDS and the unit's row of the layout table.
- ``make pnr``: every unit in turn, then the whole table. ``make -k pnr`` goes on past a unit that
  fails.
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
     - 45, and 15 for ``car_order_group``
     - room for the hold buffers, and for the order group's 20 macros with their channels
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

``car_setup`` is the one unit whose registers do not pair with the reference's. On the layout
before the bin-token merge its reference had 54,024 register bits and the routed netlist 45,232,
and the 8,792 reference bits without a partner come from three causes in synthesis:

- 7,440 are bits of the context store that no stage reads, which synthesis removes (the store
  keeps 18,190 of its 25,630 bits), and most of the remaining 149 in each of the skid and edge
  registers are unread fields as well.
- Copies are merged. The entry copy of w and the w product's own operand registers hold the same
  value (93 and 72 bits), and the second b operand of each pair of difference units holds the
  same anchor value as the first (64 bits of ``sub_b_q`` and 62 of the adders' magnitudes).
- Bits that synthesis finds constant, such as the top partial-product and carry rows of the
  integer multipliers and the high inputs of the integer-to-FP32 converters.

None of these registers has a reset. Each is loaded only together with a valid item, so its
power-up value is never used: until the first load the valid bits that go with it are low, and
no stage or output reads it as data. Where the reference holds two copies of one value or a
constant, the check must assume that the copies agree and the constant holds from the first cycle
after reset, which holds for every power-up once the first item has passed but not at power-up.
Without further settings the check ended with no answer three times (1,638 s without the reset,
3,183 s and 1,800 s from reset).

The check itself proposed the way out, and we use it for ``car_setup`` alone: it may choose the
values of the registers that no reset sets after reset (``unset_registers`` in the check's job). A
pass then claims less, and the check names the assumption in its verdict and report: "what a
register that no reset sets holds may be picked after the reset is seen". The routed netlist is then
shown to act as the RTL for some choice of those values, not for every one. That is enough for these
registers because they load only with a valid item. The RTL's power-up value of such a register is
arbitrary in silicon as well, and the top-level tests start every flop from a random value. Every
other unit is checked without this setting.

KLayout DRC
-----------

``make pnr`` runs the platform's KLayout deck (``platforms/asap7/drc/asap7.lydrc`` of the flow, the
deck of its own ``make drc``) on each unit's final GDS (``syn/drc.sh``), after the equivalence
check. The flow writes the pin shapes of the block and of the cells on datatype 251 of each metal
layer, which the deck does not read, so ``syn/drc_pins.py`` first copies them onto the drawing
datatype. The deck works on the hierarchy, so a violation inside a library cell or a via
definition is counted once for each placed variant of that cell, not once per instance.
``syn/drc_count.py`` counts the violations per rule in the report database, and the layout table
takes the total.

On ``car_regs`` the deck reports 136 violations on its GDS laid out from the RTL before the bin-
token change, in 27 minutes (the run on the final GDS lost its report to a path fault of the script,
which is fixed, and its rerun had not finished when this note was written):

.. list-table::
   :header-rows: 1

   * - rule
     - count
     - where, and why it stays
   * - LIG.LISD.S.7LIG.LISD.S.7
     - 16
     - inside the library cell ``TIEHIx1_ASAP7_75t_R``, counted once per placed orientation
   * - LIG.SDT.S.8LIG.SDT.S.8
     - 4
     - inside the library cell ``DFFASRHQNx1_ASAP7_75t_R``, counted once per placed orientation
   * - M4.S.3
     - 6
     - router wires, a rule of the design rule manual that the technology LEF given to the router does not carry
   * - M4.S.5
     - 82
     - router wires, a rule of the design rule manual that the technology LEF given to the router does not carry
   * - M5.S.5
     - 6
     - router wires, a rule of the design rule manual that the technology LEF given to the router does not carry
   * - V0.S.1
     - 8
     - inside the library cell ``DFFASRHQNx1_ASAP7_75t_R``, ``TIEHIx1_ASAP7_75t_R``, counted once per placed orientation
   * - V1.S.4
     - 8
     - inside the library cell ``DFFASRHQNx1_ASAP7_75t_R``, counted once per placed orientation
   * - V2.M3.AUX.2
     - 1
     - inside the via definition ``VIA_VIA23_1_3_36_36`` that the flow writes from the technology LEF
   * - V4.M5.AUX.2
     - 2
     - inside the via definition ``VIA_VIA45_1_2_58_58`` that the flow writes from the technology LEF
   * - V5.M6.AUX.2
     - 3
     - inside the via definition ``VIA_VIA56``, ``VIA_via5_6_120_288_1_2_58_322`` that the flow writes from the technology LEF

None of them is fixed. The library cells and via definitions are the platform's own, and the cells
are needed: ``TIEHIx1`` is the flow's tie-high cell and ``DFFASRHQNx1`` the library's only flop with
an asynchronous reset. The wire violations are short parallel runs and line ends on adjacent tracks
of M4 and M5. The router follows the technology LEF, which has no such rule, so its own count is
zero. Fixing them would need those rules in the router's view of the process. None of them lies at a
pin of the block.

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
     - 719.8
     - 43.6
     - 1,029.5
     - 18.6
     - 0
     - missing
     - 0
     - 473
     - 0
     - equivalent
   * - ``car_setup``
     - 416.9
     - 69.8
     - 1,113.8
     - 12.4
     - 0
     - missing
     - 0
     - 37,811
     - 0
     - missing
   * - ``car_coarse``
     - 523.0
     - 58.1
     - 1,316.6
     - 12.8
     - 0
     - missing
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
     - missing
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
     - missing
     - 0
     - 9,592
     - 20
     - equivalent
   * - ``car_bary``
     - 503.0
     - 36.2
     - 1,237.8
     - 11.7
     - 0
     - missing
     - 0
     - 59,791
     - 16
     - equivalent
   * - ``car_lod``
     - 706.8
     - 36.9
     - 1,349.1
     - 7.8
     - 0
     - missing
     - 0
     - 44,477
     - 17
     - equivalent

The figures are for the RTL and constraints of this commit, after the bin-token change, measured by
the steps of ``make pnr`` (``make layout-<unit>``, ``make equiv-<unit>``, ``make drc-<unit>`` and
``make layout-table``), two units at a time with 3 cores each (``car_fine`` and
``car_order_group`` with 2 each, in a later run of the same steps on the same RTL). Every unit is
routed with every net routed, no router violation and positive setup and hold slack at WC and BC.
The worst WC setup slack is 416.9 ps (``car_setup``) and the worst hold slack 7.8 ps
(``car_lod``). Six units are proved equal to their RTL. ``car_bary`` gave no answer within its
1,800 s in the first run and was proved in a second run of the same check on a quieter machine.
The check of ``car_setup`` ended without an answer (below).

Run times and peak memory, with 3 cores for layout, on a machine shared with other jobs at a load of
about 28, so the times are only a guide:

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis
     - layout
     - equivalence
     - KLayout DRC
   * - ``car_regs``
     - 5 s, 0.2 GB
     - 145 s, 0.4 GB
     - 4 s, 0.1 GB
     - not finished
   * - ``car_setup``
     - 130 s, 1.2 GB
     - 1,774 s, 3.3 GB
     - not finished
     - not run
   * - ``car_coarse``
     - 220 s, 0.7 GB
     - 1,791 s, 1.7 GB
     - 231 s, 2.5 GB
     - not run
   * - ``car_fine``
     - 86 s, 0.5 GB
     - 474 s, 1.4 GB
     - 100 s, 1.3 GB
     - not run
   * - ``car_order_group``
     - 19 s, 0.2 GB
     - 262 s, 0.9 GB
     - 27 s, 0.3 GB
     - not run
   * - ``car_bary``
     - 190 s, 1.7 GB
     - 3,804 s, 5.0 GB
     - 354 s, 4.7 GB (second run)
     - not run
   * - ``car_lod``
     - 399 s, 1.3 GB
     - 3,700 s, 3.7 GB
     - 341 s, 3.6 GB
     - not run

Known issues
------------

- The KLayout DRC has finished only on ``car_regs``, on its layout before the bin-token change.
  Its run time grows with the area, and the other units are 20 to 130 times larger, so it was not
  run on them in the time we had, and the rerun on the final ``car_regs`` had not finished.
  ``make pnr`` therefore fails on the missing reports, and the DRC column shows ``missing``.
- The layout runs of this commit took four to eight times as long as the same runs on a quieter
  machine, and the first equivalence check of ``car_bary`` ran out of its 1,800 s with no answer;
  its second run proved it.
- LVS is not run (see above).
- The whole block (``car_top``) is not laid out as one, because it comes to about 900,000 cells.
  Each unit is laid out alone, with the port constraints above standing in for its neighbours.
- The 50 ps clock uncertainty of the synthesis constraints is kept for hold after the clock tree is
  built, so short register-to-register paths take many hold buffers.
- The equivalence check of ``car_setup`` with the check free to choose the unreset registers'
  values after reset ran out of 1,800 s with no answer on the netlist before the bin-token merge
  (exit 2, 45,830 compare points undecided, 965 s of CPU time on a shared machine), and on the
  final netlist it had no answer after 5,282 s of its 5,400 s, when the run was stopped. Earlier runs
  without this setting, one without the reset (1,638 s) and two from reset (3,183 s and
  1,800 s), also ended without an answer.
