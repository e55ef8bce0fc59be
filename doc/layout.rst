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
  the RTL and the unit's row of the layout table.
- ``make pnr``: every unit in turn, then the whole table. ``make -k pnr`` goes on past a unit that
  fails.
- ``make layout-car_regs``: the layout alone, without the equivalence check.
- ``make equiv UNIT=...``: the equivalence check again on an existing layout.
- ``make layout-table``: the table from the reports that exist. A missing report, or a report
  without the expected line, fails it.

Each run starts from an empty ``build/pnr/<unit>`` and uses 4 cores. The equivalence check works
in ``build/eq/<unit>``. Layout is not run in CI.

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

Results
-------

The table is printed by ``make pnr`` (``syn/layout_table.py``). Slacks are in picoseconds, the
worst of every path group, reset checks included, with the parasitics that the flow extracts from
the routed wires at the final step. DRC is the router's count of violations after detailed
routing. The area is that of the placed cells, standard cells and macros, without fill.

.. list-table::
   :header-rows: 1

   * - unit
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - unrouted
     - area (um2)
     - macros
     - equivalence
   * - ``car_regs``
     - 607.1
     - 42.2
     - 1,021.1
     - 18.6
     - 0
     - 0
     - 471
     - 0
     - equivalent
   * - ``car_setup``
     - 459.9
     - 52.8
     - 1,093.5
     - 12.8
     - 0
     - 0
     - 37,715
     - 0
     - no answer
   * - ``car_coarse``
     - 450.3
     - 54.5
     - 1,381.2
     - 15.8
     - 0
     - 0
     - 17,705
     - 0
     - equivalent
   * - ``car_fine``
     - 472.9
     - 46.2
     - 1,386.3
     - 14.5
     - 0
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
     - 0
     - 44,477
     - 17
     - equivalent

The figures are for the RTL and constraints of this commit, measured by ``make pnr`` one unit at a
time. Every unit meets the pass criteria of every net routed, no router
violation and no negative setup or hold slack at WC or BC. Six units are proved equal to their RTL.
The check of ``car_setup`` gave no answer.

Run times and peak memory, with 4 cores for layout, on a machine shared with other jobs, so the
times are only a guide:

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis
     - layout
     - equivalence
   * - ``car_regs``
     - 1 s, 0.2 GB
     - 39 s, 0.4 GB
     - 1 s, 0.1 GB
   * - ``car_setup``
     - 38 s, 1.4 GB
     - 361 s, 3.5 GB
     - 1,788 s, 4.2 GB, no answer
   * - ``car_coarse``
     - 13 s, 0.9 GB
     - 138 s, 1.7 GB
     - 59 s, 2.4 GB
   * - ``car_fine``
     - 8 s, 0.7 GB
     - 118 s, 1.4 GB
     - 29 s, 1.4 GB
   * - ``car_order_group``
     - 2 s, 0.2 GB
     - 74 s, 0.9 GB
     - 3 s, 0.3 GB
   * - ``car_bary``
     - 50 s, 2.2 GB
     - 484 s, 5.3 GB
     - 176 s, 4.6 GB
   * - ``car_lod``
     - 33 s, 1.6 GB
     - 402 s, 3.9 GB
     - 111 s, 3.7 GB

Known issues
------------

- The DRC column is the router's own count. The flow's KLayout DRC and LVS were not run.
- The whole block (``car_top``) is not laid out as one, because it comes to about 900,000 cells.
  Each unit is laid out alone, with the port constraints above standing in for its neighbours.
- The 50 ps clock uncertainty of the synthesis constraints is kept for hold after the clock tree is
  built, so short register-to-register paths take many hold buffers.
- The equivalence check of ``car_setup`` ended without an answer (exit 2) when its budget of
  1,800 s ran out, with 8,792 registers of the netlist without a partner. Earlier runs on the
  previous RTL, one without the reset and one from reset with 3,183 s, also ended without an
  answer. The check reports that the reset leaves the data registers of the valid-bit pipelines
  unset and that the proof may hold if it chooses their values after reset, which has not been
  tried. Every other unit's check starts both designs from one cycle of reset and passes.