Layout
======

We lay out each unit of the block alone with the stock OpenROAD flow scripts on ASAP7, at the
block's clock of 400 MHz (2,500 ps). The whole block comes to about 900,000 cells after synthesis
(``make synth``), so it is laid out unit by unit and not as one. Every unit
uses the same settings (``syn/config.mk``) and the same constraints (``syn/car_layout.sdc``). The
unit is chosen by the make variable ``UNIT``, which sets the design name. A binner unit
(``car_bin_*``) reads ``rtl/car_bin.f`` and the others ``rtl/car.f``. The issue point, the two
order queues and the token FIFO are one layout unit, ``car_order_group``, which ``car_top``
instantiates as it does the other units.

The binner, ``car_bin_top``, comes to about 190,000 cells and is laid out the same way, from the
same config and constraints, unit by unit. Its write port and bank state are one layout unit,
``car_bin_wr_group``, which ``car_bin_top`` instantiates. The binner's units are in the section
`Binner`_ below.

The texture unit, ``car_tex_top``, comes to 269,858 cells after synthesis
(``make synth SYNTH_TOP=car_tex_top``) and is laid out in the same way. Its units
(``car_tex_*``) read ``rtl/car_tex.f``. The register file and the drain flag that it reads are
one layout unit, ``car_tex_regs_group``, which ``car_tex_top`` instantiates. The texture unit's
layout is in the section `Texture unit`_ below.

The commands and the tools behind them are described in ``tools/README.rst``.

Running
-------

- ``make pnr``: every unit of the three blocks, three at a time (``PNR_JOBS``) with the longest
  first, then the netlist test of each block (``make netlist-sim``, ``netlist-sim-bin`` and
  ``netlist-sim-tex``) and, once the units of a block are routed, its block timing (section Block
  timing). It goes on past a unit that fails, prints the whole layout table and one line per
  block, and fails if any unit, netlist test or block timing failed.
- ``make pnr UNIT=car_regs`` (or ``UNIT=regs``): one unit alone. Synthesis of the unit under the
  flow's variables, the flow from floorplan to the final GDS, the equivalence check of the routed
  netlist against the RTL, the KLayout DRC of the final GDS and the unit's row of the layout
  table.
- ``make layout-car_regs``: the layout alone, without the equivalence check and the DRC.
- ``make equiv UNIT=...``, ``make drc UNIT=...``: the equivalence check or the DRC again on an
  existing layout.
- ``make layout-table``: the table from the reports that exist. A missing report, or a report
  without the expected line, shows as ``missing`` and fails it, and so does a negative setup or
  hold slack at either corner, an unrouted net, a router violation, an incomplete KLayout DRC or
  an equivalence result that is not a proof. Each ``pnr-<unit>`` target prints its own row, so
  one unit fails in the same way.
- ``make block-timing BLOCK=car_top`` (or ``car_bin_top``, ``car_tex_top``): the whole block timed
  at both corners on the routed netlists and parasitics of its units (section Block timing).
- ``make port-depth-car_tex_tag``: the depth of the logic on either side of every port of a unit,
  from the netlist of its layout's synthesis (section Constraints).

Each layout starts from an empty ``build/pnr/<unit>`` and uses 3 cores (``PNR_CORES``). The
equivalence check works in ``build/eq/<unit>``, the DRC in ``build/drc/<unit>`` and the block
timing in ``build/block/<block>``. Layout is not run in CI.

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
     - 64 x ``fakeregfile_128x64``, 4 x ``fakeram7_2048x39``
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

RAMs above 4,096 bits become register-file macros through ``car_ram_1r1w``, and the binner's
tail tables one-port SRAMs through ``car_ram_1rw``, when ``CAR_RAM_MACROS`` is defined. The layout
config defines it. The four macro shapes are listed for every unit, so a unit without RAMs reads
them and leaves them unused.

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
     - ``fakeregfile_32x46``, ``_64x64``, ``_128x64``, ``fakeram7_2048x39``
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
     - 45; 15 for ``car_order_group``, 12 for ``car_bin_axi_rd``, 18 for ``car_bin_replay``, 35 for
       ``car_bin_list``, 40 for ``car_bin_front`` and 18 for ``car_tex_data``
     - room for the hold buffers, and for the rows of macros with their channels inside the
       30 um margin
   * - ``DIE_AREA``, ``CORE_AREA``
     - a square die of 170 um for ``car_tex_regs_group`` and 190 um for ``car_tex_fill``, with the
       core 1 um inside it, in place of ``CORE_UTILIZATION``
     - room for their ports: the descriptors and the level table are ports of both
   * - ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 20 ps, 40 ps
     - detailed routing took up to 20 ps from the slacks that repair left at global routing, and
       nothing repairs timing after it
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
   * - ``PRE_GLOBAL_PLACE_TCL``, ``car_bin_list`` only
     - ``syn/place_latency.tcl``
     - global placement times the ports with a clock latency of 500 ps (section `Binner`_)
   * - ``CTS_ARGS``, ``car_bin_list`` only
     - a bound of 60 ps on the skew of the clock tree, an option of the router's own, so it is
       set in ``tools/tools.mk``
     - keeps the RAM macros' clock pins level with the registers (section `Binner`_)

The macros have every pin on their left edge, on M4. The flow's automatic macro placer stacked
the 16 macros of ``car_bary`` in a column 4 um from the die edge with 0.3 um between them, and the
router ended with 49 violations there, where the macros' pins meet the ports. The project's
placement script instead puts them in rows, 30 um inside the core and 10 um apart, so every
macro's pins face a channel of standard cells. Macros taller than 100 um (the one-port SRAMs,
166.6 um) take a row of their own along the bottom, and the other macros fill rows beside it
before the rows above it. In ``car_bin_list`` alone every macro's left edge is also put on the
track grid, 0.030 um right of an M5 track and 0.021 um right of an M3 track (section `Binner`_).
A unit without SRAMs keeps exactly the placement that it had before these two rules. That was
checked on the list's floorplan with its SRAMs taken out, placed by the old and the new script
under another unit's name, which gave the same positions.

Constraints
-----------

All times are in picoseconds, after the ideal clock edge.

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
   * - port window, every port but the clock
     - changes no earlier than 200, settles by 650 or by its listed later arrival
   * - input delay from ``io_clk``
     - max: arrival minus 150, min 50
   * - output delay to ``io_clk``
     - max: 2,650 minus arrival, min 0

A unit is laid out alone, and each of its ports meets a neighbouring unit, or the integrator,
whose registers sit down a clock tree like its own. Both sides of every cut keep to one window:
the signal changes no earlier than 200 ps and settles by 650 ps. The inputs take the window from
a virtual clock whose source latency of 150 ps stands for the neighbour's tree, which is about the
insertion delay that clock tree synthesis gives the units here (161 ps at the token FIFO macros of
the order group). The outputs are timed against the same clock, so a sender's output delay and its
receiver's input delay add up to the period, and every output must hold until 200 ps at both
corners. For setup the uncertainty counts on both sides of a cut, which leaves 50 ps for the wire
between the units. For hold the sender keeps its output to 200 ps exactly, and the receiver adds
the uncertainty.

Note that the window holds at BC as at WC, although the real trees are faster there. A sender
therefore pads its outputs at BC for a neighbour whose tree may be slower, and a receiver never
relies on a faster one.

A port that logic forms after a register, or that an input reaches through logic, cannot settle by
650 ps. Such a port has a later arrival in the SDC's table, given once and used for the sender's
output and the receiver's input alike, so each such cut splits the period between the logic in
front of it and the logic behind it. The splits follow the depths that synthesis of each unit alone
gave on either side. A registered output under a deep clock tree gets a later arrival too. No port
is asked for earlier than 650 ps, because an output that settles well before that at WC cannot
also hold until 200 ps at BC. The listed ports are:

- the busy lines of every unit (1,000), which meet in an OR between the units before the register
  file (1,100; in ``car_tex_top`` an AND of the idle states before the register group);
- in ``car_top``: the token push (1,350) and pop (1,150), the token FIFO's full and empty flags
  (700, decoded under the order group's tree of about 400 ps), the quad queue write (800) and its
  data (1,550), the barycentric valid (800, under the 460 ps tree of ``car_bary``) and item
  (1,500), the tile ready (1,000) and the output events (1,000);
- in ``car_bin_top``: the read request readies (1,150), the chunk and data beat readies (1,800,
  1,300), the read error (1,200), the tail reads (1,050 out, 1,800 and 2,000 back), the bank free
  lines (700), the pass open and pass lines (1,400, 1,900), the replay start and bank (1,650,
  1,700), the record and line readies (1,200, 1,100), the list ready (950) and the input ready
  (900);
- in ``car_tex_top``: the descriptors (1,050), the hold (1,850) and the invalidate (900) of the
  register group, the counter events (1,200), the readies of ``car_tex_lod`` and
  ``car_tex_probe`` (750, 1,050), the latency FIFO's full flag, push and pass (800, 1,350, 2,000),
  the releases (1,400 valid, 1,050 line), the miss valid, miss and miss ready (950, 1,050, 1,100)
  and the line write data (2,050), found as the section `Texture unit`_ describes;
- the APB read data and error (1,850), which the register files form in the access phase from
  the address, so they take the 600 ps that the block's own constraints leave the host.

The quad handshake between ``car_fine`` and the order group is not in the list: ``car_issue``
takes the quad into a skid register and its ready comes from a flop. The table is checked whole
by ``make block-timing`` (below).

There is one timing exception:

- ``set_false_path -from rst_ni -to`` the asynchronous pins of every register. Before placement the
  reset port drives hundreds of pins with no buffer tree (574 on ``car_fine``), so its recovery and
  removal figures mean nothing and would only steer synthesis and placement. Placement's design
  repair builds its buffer tree, and ``syn/reset_timing.tcl`` takes the exception off before clock
  tree synthesis. From there on recovery and removal are timed and repaired like any other check,
  so the figures in the table include them. The reset is timed to data pins at every step.

Note that the 50 ps uncertainty also applies to hold. Short register-to-register paths and the
outputs then need hold buffers, and on the larger units these run to about a third of the cell
count.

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
Sharing over three cycles). On the layout before the port window the reference of
``car_setup`` had 45,782 register bits and the routed netlist 45,164, which left 618 without a
partner: that copy (69 bits), those record bits (291), and merged copies in the front end and
inside the shared FP32 blocks. The common job proves it, in 233 s at this commit.

The reference of ``car_bin_front`` has 7,297 register bits and its routed netlist 6,898. Most of
the 399 without a partner are bits of the shared edge unit that the binner does not read (264,
gamma and the tile box, which the setup front end passes on) and constant bits of the bin-corner
stage (98). The common job proved it in 14 s then, and in 37 s at this commit.

KLayout DRC
-----------

``make pnr`` checks each unit's final GDS with the platform's KLayout deck
(``platforms/asap7/drc/asap7.lydrc`` of the flow, the deck of its own ``make drc``), after the
equivalence check (``syn/drc.sh``). The flow writes the pin shapes of the block and of the cells on
datatype 251 of each metal layer, which the deck does not read, so ``syn/drc_pins.py`` first
copies them onto the drawing datatype.

The deck as shipped runs hierarchically in one process. On ``car_regs`` it takes 19 to 27 minutes,
most of it in the latch-up rule and the V1 enclosure rules, and its time grows faster than the
size of the unit. ``syn/drc.sh`` therefore runs the deck in two parts. ``syn/drc_deck.py`` copies
each part from the platform's deck at run time, outside the repository, with the rule text
unchanged:

- The cell part holds the rules above the M2 section (well, fin, gate, active, select, SDT, LIG,
  LISD, V0 and M1). These layers are drawn only inside the library cells and the via definitions,
  because the router draws from M2 up. ``syn/drc_cells.py`` places one copy of every cell and
  orientation that the unit's top places, 40 um apart, and the part runs on that layout,
  hierarchically as the deck sets. The register-file macros have no layout in the GDS, only their
  abstracts, and are left out.
- The routing part holds every rule from the deck's M2 section to its end (M2 to M9, V1 to V9,
  and the grid rules, which the deck switches off). It runs flat, in the six groups below.

.. list-table::
   :header-rows: 1

   * - group
     - rules
     - layers read
   * - ``m2``
     - M2
     - M2
   * - ``m3``
     - M3
     - M3
   * - ``v1_via``
     - V1.W.1, V1.M1.EN.1, V1.M2.EN.2, V1.AUX.1, V1.M2.AUX.2
     - M1, M2, V1 without the lone rail cuts
   * - ``v1_space``
     - V1.S.1 to V1.S.4
     - M2, V1 without the lone rail cuts
   * - ``v2_v3``
     - V2 and V3
     - M2, V2, M3, V3, M4
   * - ``upper``
     - M4 to M9, V4 to V9 and the grid rules
     - M4 to M9, V4 to V9, pad

Each group runs once for each horizontal band of the die, at most 60 um high (``DRC_BAND_UM``),
and each run is a job of its own. ``syn/drc_layers.py`` writes the input of every job, a flat GDS
with the whole shapes of the group's layers that touch the band widened by 4 um. The farthest reach
of a routing rule is 2 um (M8.W.5 and M9.W.5 size by 1 um twice), so a result that lies within 2 um
of its band is the one the whole layout gives. ``syn/drc_count.py`` counts each result in the band
that holds its centre, so a result that two bands report counts once, and it fails the run if a
counted result reaches more than 2 um past its band. Three jobs run at a time (``DRC_JOBS``), the
cell part among them, and the jobs of a band start as soon as its inputs are written.

The inputs are flat because KLayout reports a result that is a whole input layer, unchanged, once
in each cell that holds its shapes, and every other result once for each placed shape. On the
hierarchical GDS of ``car_regs``, V5.M6.AUX.2 came out as 3 results in via definitions, where every
one of its 247 V5 cuts breaks the rule.

Where the time went
~~~~~~~~~~~~~~~~~~~

The earlier routing part ran on the whole GDS in tiles of 25 um, with ``threads(8)``, and stopped
at its limit of 120 s of processor time on every unit. Without the limit it took 145 s, and 297 s
of processor time, on ``car_regs`` on 3 cores, 210 s of it in the V1 section.

- The power rails on M1 and M2 are one rectangle each per row, and each holds a row of V1 cuts at
  a pitch of 36 nm (786 cuts on ``car_regs``, 9,043 on ``car_bary``). KLayout's shielded enclosure
  check grows with the square of the cuts inside one polygon: on one rail, 100 cuts took 0.016 s,
  400 cuts 0.19 s, 1,600 cuts 3.2 s and 6,400 cuts 31 s. V1.M1.EN.1 and V1.M2.AUX.2 check exactly
  that. A tile receives the whole rail and the cuts of its own 27 um, so every tile pays for its
  share, and a flat run without tiles pays for the whole rail at once: on a 50 um by 50 um clip of
  ``car_bary``, the ``v1_via`` rules took 1,103 s of processor time, 797 s of it in the four M1
  enclosure checks of V1.M1.EN.1 and 208 s in the M2 enclosure check of V1.M2.AUX.2.
- 10.6 million of the 13.2 million V1 cuts of ``car_bary`` are rail cuts, so the V1 rules spend
  most of their time on cuts that all sit in the same pattern (below).
- The other rules cost about the same flat as in tiles. On ``car_bary``, M2.S.1 took 223 s of
  processor time in the earlier part's tiles and 202 s flat in bands. KLayout's space check on a
  layer as read measures its unmerged shapes as well as the merged ones (on ``car_regs``,
  m2.space(31.nm) gives 62,158 edge pairs on the layer as read and 18,521 on the merged layer), so
  the M2 and M3 rules pay for every raw shape, 5.7 and 3.3 million on ``car_bary``.

Lone rail cuts
~~~~~~~~~~~~~~

A cut of a rail row that has nothing but its own rail and row near it gives no result in any V1
rule, because every such cut sits in the same pattern. The rules of the ``v1_via`` group look no
further than 5.5 nm from a cut (its M1 and M2 enclosure, and the end-cap mask sized from it), and
the spacing rules of ``v1_space`` no further than 30 nm for a pair and about 50 nm through the
masks they subtract. ``syn/drc_layers.py`` finds the rows (a cell with one M1 and one M2 rectangle
and equal cuts across their full height) and leaves a cut out of a group's input when no other M1,
M2 or V1 shape and no end of the rail lies within the group's reach, with a margin:

- ``v1_via``: 12 nm. The cuts of a row are 18 nm apart, so leaving a cut out changes nothing that
  another cut sees.
- ``v1_space``: 60 nm for other V1 and for the rail's ends, 12 nm for M2. A cut within 60 nm of a
  cut that does see something stays too, because the two can form a pair.

On ``car_bary`` this leaves 4,876 of the 10.6 million rail cuts for ``v1_via`` and 3.7 million
for ``v1_space``. We ran both V1 groups on all cuts and on the thinned inputs, on the same layouts,
and the results were identical item by item:

.. list-table::
   :header-rows: 1

   * - layout
     - results of both
     - processor time, all cuts
     - processor time, thinned
   * - ``car_regs``
     - V1.S.4 1,136
     - 255 s and 32 s
     - 16 s and 19 s
   * - ``car_bary``, 50 um clip
     - V1.M1.EN.1 32, V1.M2.EN.2 52, V1.W.1 187, V1.S.3 1, V1.S.4 1,599
     - 1,103 s and 102 s
     - 32 s and 43 s

The times are of ``v1_via`` and ``v1_space`` in that order. Most results of the clip lie where the
clip cut shapes, so it tests the thinning near the ends of rails and next to cut shapes.

Limits and counts
~~~~~~~~~~~~~~~~~

Every job stops after 3,600 s of processor time (``DRC_JOB_CPU_S``). A job runs on one core, so
the limit is about its wall-clock time on a free core, and the band bounds what one job holds. The
largest job of ``car_bary`` took 505 s. A job that stops, crashes or leaves a report that does not
parse fails the unit, and the layout table names its group and band.

``make drc UNIT=... DRC_MODE=full`` runs the deck unchanged in one run, into ``build/drc_full``.
``syn/drc_count.py`` counts the violations per rule, and the layout table takes the total of the
two parts.

On ``car_regs`` the earlier routing part (without its limit) and the groups were run on the same
GDS, the baseline layout of this commit. They agree rule by rule, item by item, except for results
that the earlier part split or repeated at a tile boundary:

.. list-table::
   :header-rows: 1

   * - rule
     - earlier part (tiles)
     - groups (flat)
     - difference
   * - M4.S.3, M4.S.4, M4.S.5
     - 13, 3, 44
     - 13, 3, 44
     -
   * - V1.S.4
     - 1,137
     - 1,136
     - one edge pair at x = 15.16 um, reported by both tiles beside it
   * - V2.M3.AUX.2
     - 636
     - 630
     - six V2 cuts across the tile boundary at y = 15.12 um, each reported as two halves
   * - V4.M5.AUX.2
     - 1,260
     - 1,260
     -
   * - V5.M6.AUX.2
     - 249
     - 247
     - two V5 cuts across the tile boundary at y = 14.5925 um, each reported as two halves

Each operation of the earlier part set its tiles around its own input, so the boundaries differ
from rule to rule.

With the earlier routing part, the deck in one run and the two parts were compared on
``car_regs``, on its layout before the move of the APB access decode. The deck in one run reported
126 violations in nine rules (``DRC_MODE=full``, 1,239 s of its own time and 97 minutes of
wall-clock time on the shared machine). The two parts reported the same nine rules and no other
rule, apart from the rules of a lone cell below, with the same counts for the wire rules (M4.S.5
80, M5.S.5 4). The counts of the other rules differ only in how they are counted: the hierarchical
run counts a violation inside a cell or a via definition once for each placed variant of that
cell, the routing part (flat) once for each placed instance, and the cell part once for each
variant.

A lone cell cannot show what its neighbours decide, so the cell part reports some rules that a
placed row does not break, and it cannot judge them:

- ACTIVE.LUP.1 (latch-up) on every cell with a device, because no tap cell lies within 30 um.
- FIN.W.2, NSELECT.W.1, PSELECT.W.1 and WELL.W.1 in ``FILLERxp5_ASAP7_75t_R``, the half-site
  filler, whose layers are narrower than these widths until they abut the next cell.
- M1.A.1 in ``VIA_VIA12``, whose M1 pad alone is below the minimum area and lies on a cell's M1
  pin in the layout.

The deck in one run found none of these on ``car_regs``. Interactions between neighbouring cells
are judged only by that run on ``car_regs``, where there are none.

We ran the routing part as above on three layouts of the RTL before the binner list's one-port
tail tables and the texture unit's layout work, with 3 jobs at a time on the shared machine. The times are of the whole of ``syn/drc.sh``, the copy of the pins and the
writing of the inputs included, and the memory is the largest sum over the jobs that ran at once.

.. list-table::
   :header-rows: 1

   * - unit
     - routing part
     - cell part (of them lone-cell rules)
     - wall-clock time
     - processor time
     - peak memory
   * - ``car_regs``
     - 3,333
     - 293 (265)
     - 70 s
     - 105 s
     - 1.4 GB
   * - ``car_bary``
     - 335,046
     - 728 (673)
     - 64 min
     - 10,787 s
     - 5.8 GB
   * - ``car_tex_tag``
     - 61,623
     - 730 (693)
     - 14 min
     - 1,842 s
     - 2.7 GB

``car_bary`` holds 16 register-file macros, which have no layout in the GDS, and its die is
327.6 um square. Its layout then had the same slacks, area and cell count as in the full run
below. ``car_tex_tag`` (136.6 um square, no macros) was laid out again since.

After the full run of ``make pnr`` (section Results), whose KLayout DRC was still the earlier
two-part one, the routing part as above was run with ``make drc`` on that run's final GDS of
21 of the 23 units, three units at a time with 3 jobs each on this 8-core machine. Every
one finished. It was not run on ``car_bary`` and ``car_lod`` before the end of this work, so
their rows of the layout table keep the earlier run's cell part only.

.. list-table::
   :header-rows: 1

   * - unit
     - routing part
     - cell part (of them lone-cell rules)
     - wall-clock time
     - processor time
   * - ``car_regs``
     - 3,333
     - 293 (265)
     - 67 s
     - 113 s
   * - ``car_coarse``
     - 93,195
     - 601 (561)
     - 23 min
     - 2,819 s
   * - ``car_fine``
     - 74,370
     - 603 (565)
     - 15 min
     - 2,160 s
   * - ``car_setup``
     - 210,350
     - 756 (709)
     - 40 min
     - 6,540 s
   * - ``car_order_group``
     - 102,089
     - 400 (357)
     - 550 s
     - 887 s
   * - ``car_bin_regs``
     - 11,009
     - 491 (455)
     - 186 s
     - 311 s
   * - ``car_bin_front``
     - 41,732
     - 609 (563)
     - 398 s
     - 1,015 s
   * - ``car_bin_walk``
     - 32,839
     - 528 (493)
     - 11 min
     - 1,009 s
   * - ``car_bin_list``
     - 303,253
     - 771 (717)
     - 23 min
     - 3,428 s
   * - ``car_bin_wr_group``
     - 13,399
     - 404 (357)
     - 270 s
     - 455 s
   * - ``car_bin_replay``
     - 70,083
     - 605 (553)
     - 379 s
     - 996 s
   * - ``car_bin_axi_rd``
     - 48,875
     - 416 (369)
     - 237 s
     - 329 s
   * - ``car_tex_regs_group``
     - 91,182
     - 589 (553)
     - 560 s
     - 1,401 s
   * - ``car_tex_in``
     - 42,504
     - 524 (489)
     - 15 min
     - 1,216 s
   * - ``car_tex_lod``
     - 61,264
     - 606 (569)
     - 14 min
     - 1,836 s
   * - ``car_tex_probe``
     - 19,605
     - 481 (447)
     - 384 s
     - 663 s
   * - ``car_tex_addr``
     - 10,159
     - 449 (415)
     - 183 s
     - 298 s
   * - ``car_tex_tag``
     - 64,564
     - 643 (607)
     - 14 min
     - 1,794 s
   * - ``car_tex_fill``
     - 83,784
     - 526 (471)
     - 303 s
     - 656 s
   * - ``car_tex_data``
     - 86,886
     - 539 (493)
     - 402 s
     - 699 s
   * - ``car_tex_filter``
     - 32,461
     - 510 (477)
     - 14 min
     - 1,072 s


On ``car_bary`` the groups took 2,573 s (``m2``), 1,985 s (``m3``), 1,638 s (``v1_via``), 2,208 s
(``v1_space``), 1,565 s (``v2_v3``) and 312 s (``upper``) of processor time in 36 jobs, the largest
505 s. The largest job held 3.1 GB (``v1_space``). ``syn/drc_layers.py`` takes 304 s and 2.6 GB on
``car_bary``, beside at most two jobs. The rules with violations on ``car_bary`` are
the ones in the table below: M4.S.3 323, M4.S.4 127, M4.S.5 7,110, M5.S.5 854, V1.S.4 64,326,
V2.M3.AUX.2 71,449, V4.M5.AUX.2 143,640 and V5.M6.AUX.2 47,217.

The earlier routing part ran on the same GDS of ``car_bary`` for 9 minutes on 3 cores before we
stopped it: in 1,344 s of processor time and 2.9 GB it had checked M2.W.1 (51 s), M2.S.1 (223 s)
and M2.S.2 (477 s) and was in M2.S.3, where the groups took 38 s, 202 s and 455 s for the first
three. In earlier runs without a limit it was still in the V1 enclosure rules after 85 to 120
minutes and was ended at 11 GB by the machine's out-of-memory handler.

The violations found, with where they lie and why they stay:

.. list-table::
   :header-rows: 1

   * - rule
     - where
     - why it stays
   * - M4.S.2
     - 60 in ``car_bin_list`` only, at the left edges of register-file macros, between the wire on
       a pin and the M4 shapes of the macro beside it (two of them looked at)
     - the macros' pin access; not looked into further
   * - M4.S.3, M4.S.4, M4.S.5, M5.S.5
     - router wires on M4 and M5: short parallel runs and line ends on adjacent tracks
     - rules of the design rule manual that the technology LEF given to the router does not carry,
       so the router's own count is zero; fixing them needs those rules in the router's view of
       the process
   * - V1.S.4
     - inside ``DFFASRHQNx1_ASAP7_75t_R``, two for each placed flop; on ``car_bary`` inside
       ``DFFHQNx1_ASAP7_75t_R`` (20 of 20 results we looked at)
     - library cells; ``DFFASRHQNx1_ASAP7_75t_R`` is the library's only flop with an asynchronous
       reset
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
   * - GATE.ACTIVE.S.4
     - inside ``AO211x2_ASAP7_75t_R``, two in ``car_setup``
     - a library cell, placed in this layout only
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
     - 38.5
     - 49.7
     - 338.5
     - 36.2
     - 0
     - routing part 3,333, cell part 293
     - 0
     - 640
     - 0
     - equivalent
   * - ``car_setup``
     - 93.0
     - 85.0
     - 320.7
     - 32.8
     - 0
     - routing part 210,350, cell part 756
     - 0
     - 43,071
     - 0
     - equivalent
   * - ``car_coarse``
     - 94.3
     - 68.9
     - 335.1
     - 20.6
     - 0
     - routing part 93,195, cell part 601
     - 0
     - 19,952
     - 0
     - equivalent
   * - ``car_fine``
     - 96.3
     - 66.6
     - 339.8
     - 21.7
     - 0
     - routing part 74,370, cell part 603
     - 0
     - 15,791
     - 0
     - equivalent
   * - ``car_order_group``
     - 2.5
     - 53.6
     - 158.5
     - 34.8
     - 0
     - routing part 102,089, cell part 400
     - 0
     - 10,754
     - 20
     - equivalent
   * - ``car_bary``
     - 70.5
     - 57.7
     - 380.5
     - 28.4
     - 0
     - cell part 728, routing part not run
     - 0
     - 68,558
     - 16
     - equivalent
   * - ``car_lod``
     - 41.6
     - 62.3
     - 299.1
     - 29.9
     - 0
     - cell part 723, routing part not run
     - 0
     - 50,000
     - 17
     - equivalent

The figures are those of one plain ``make pnr`` on a clean checkout of the commit that brought the
binner list's timing settings, which laid out every unit of the three blocks, ran their netlist
tests and timed each block in 57 minutes of wall-clock time on this 8-core machine (the KLayout
DRC there was the earlier two-part run, whose routing part stopped at its limit). Later commits
change the DRC scripts and the documents only. The KLayout DRC column gives the routing part of the
current scripts, run afterwards with ``make drc`` on the same layouts where it was run (section
KLayout DRC), and the cell part. Every figure of the seven rasterizer units equals
that of their layouts at the commit before, so the layouts are repeatable. Every routed netlist
is proved equal to its RTL with the same job. The worst WC setup slack is 2.5 ps
(``car_order_group``, at the output events from the quad stream's ready) and the worst hold slack
20.6 ps (``car_coarse``, BC). Setup slack is lower than in the layouts before the window, because
an output must now settle by 650 ps, or by its later arrival, instead of 1,950 ps.

The window was reached in these runs, each from an empty folder with the steps of ``make pnr``:

- With repair to 0 ps of setup and 20 ps of hold, ``car_order_group`` ended at WC setup -1.84 ps
  on ``tok_full_o`` with 2 router violations, ``car_coarse`` at BC hold -1.42 ps on ``tile_o``,
  and ``car_setup`` with every slack positive. Detailed routing had taken up to 20 ps from the
  slacks that repair left, so the margins became 20 ps and 40 ps.
- ``car_order_group`` then missed on ``tok_full_o`` again (-1.59 ps) and, after that flag had its
  700 ps, on ``tok_empty_o`` (-0.34 ps; one run between them had every slack positive and 2 router
  violations on M5). Both flags are decoded from the token FIFO's counts under a clock tree of
  about 400 ps, which its 20 macros make deep, so both have 700 ps.
- ``car_bary`` ended at WC setup -76.58 ps on ``qq_we_o`` and -49.35 ps on ``bary_valid_o``,
  both straight from registers under its clock tree of 460 ps, so both have 800 ps.
- ``car_bin_front`` ended at BC hold -16.38 ps on ``s_axis_tready_o``, whose late input left hold
  repair no setup slack at 800 ps, so the port has 900 ps.
- ``car_bin_walk`` ended at BC hold -27.58 ps on ``unlisted_o``, which was then asked for by
  450 ps: an output that settles well before 650 ps at WC cannot hold until 200 ps at BC, so no
  port is asked for earlier than the default.

Each change of an arrival was laid out again on both sides of its cut.

Block timing
------------

``make block-timing`` times a whole block on the routed netlists and parasitics of its layout
units. Synthesis writes the block's top with the units as boxes, which leaves only the gates
between them (the OR of the busy lines, the bank-free compares), and the router's timer links it
with every unit's ``6_final.v`` and reads each unit's ``6_final.spef`` under its instance. The
clock is propagated through each unit's own tree from an ideal edge at the unit's clock pin, the
wires between the units have no layout and count as ideal, and the block's own ports keep the
window and later arrivals of ``syn/car_layout.sdc``. The reset is timed to the asynchronous pins.
For each unit the report gives the worst setup and hold path at each corner through any of its
ports, so every cut is timed with both of its sides as built, with the real skew between the
units' trees.

.. list-table::
   :header-rows: 1

   * - through the ports of
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``car_regs``
     - 49.4
     - 50.1
     - 343.1
     - 35.7
   * - ``car_setup``
     - 111.9
     - 104.1
     - 341.9
     - 42.9
   * - ``car_coarse``
     - 735.0
     - 303.4
     - 1,286.9
     - 119.3
   * - ``car_fine``
     - 659.9
     - 303.4
     - 1,246.0
     - 119.3
   * - ``car_order_group``
     - 45.3
     - 127.1
     - 316.0
     - 53.9
   * - ``car_bary``
     - 413.9
     - 381.3
     - 1,236.9
     - 138.8
   * - ``car_lod``
     - 672.2
     - 357.2
     - 1,245.3
     - 124.4
   * - whole block
     - 45.3
     - 50.1
     - 316.0
     - 22.9

Every slack is positive. The worst setup path, +45.3 ps at WC, leaves ``car_order_group`` at the
``m_axis_tlast_o`` port of the block, and the worst hold path, +22.9 ps at BC, is also at a port of
the block. Between units the worst setup path runs from the issue register of
``car_order_group`` into ``car_bary`` (+413.9 ps at WC), and the worst hold path from
``car_coarse`` into ``car_fine`` (+119.3 ps at BC). The quad handshake between ``car_fine`` and
``car_issue`` is inside these figures on both sides of its cut. The run took 281 s.

The first run took the block's ports from the synthesis constraints (``syn/car_top.sdc``, inputs
from 50 ps after the ideal edge) and failed hold at three input ports, by up to 99.9 ps at
``pwdata_i``, because the units had been laid out for inputs that change no earlier than 200 ps.
The block's ports now keep the units' window.

``make pnr`` times ``car_bin_top`` in the same way, on the layouts of its seven units from the
same run (``make block-timing BLOCK=car_bin_top``). Every slack is positive:

.. list-table::
   :header-rows: 1

   * - through the ports of
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``car_bin_regs``
     - 62.6
     - 85.3
     - 343.3
     - 29.9
   * - ``car_bin_front``
     - 203.6
     - 79.4
     - 536.4
     - 19.7
   * - ``car_bin_walk``
     - 509.1
     - 324.0
     - 1,517.0
     - 131.8
   * - ``car_bin_list``
     - 395.8
     - 341.7
     - 1,292.9
     - 146.4
   * - ``car_bin_wr_group``
     - 61.4
     - 89.9
     - 342.1
     - 21.9
   * - ``car_bin_replay``
     - 96.6
     - 80.5
     - 348.9
     - 6.9
   * - ``car_bin_axi_rd``
     - 138.2
     - 71.8
     - 367.1
     - 7.5
   * - whole block
     - 61.4
     - 56.7
     - 342.1
     - 6.9

The worst setup path, +61.4 ps at WC, leaves ``car_bin_wr_group`` at the block's write data
port, and the worst hold path, +6.9 ps at BC, leaves ``car_bin_replay`` at the block's output
data port. Between units the worst setup path runs from the bank state of ``car_bin_wr_group``
into the list (+395.8 ps at WC), and the worst hold path from the replay's bin register into an
address pin of the list's tail SRAMs (+146.4 ps at BC).

Run times and peak memory, with 3 cores for each layout and up to six layouts at a time on this
8-core machine, so the times are only a guide.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis
     - layout
     - equivalence
   * - ``car_regs``
     - 3 s, 0.2 GB
     - 87 s, 0.4 GB
     - 3 s, 0.1 GB
   * - ``car_setup``
     - 70 s, 1.2 GB
     - 899 s, 3.8 GB
     - 233 s, 3.9 GB
   * - ``car_coarse``
     - 32 s, 0.8 GB
     - 299 s, 1.8 GB
     - 125 s, 2.4 GB
   * - ``car_fine``
     - 35 s, 0.6 GB
     - 437 s, 1.5 GB
     - 89 s, 1.3 GB
   * - ``car_order_group``
     - 4 s, 0.2 GB
     - 182 s, 1.0 GB
     - 7 s, 0.4 GB
   * - ``car_bary``
     - 90 s, 2.0 GB
     - 1,765 s, 5.8 GB
     - 404 s, 4.8 GB
   * - ``car_lod``
     - 54 s, 1.4 GB
     - 825 s, 4.2 GB
     - 198 s, 4.0 GB

Binner
------

The binner's units are laid out with the steps, config and constraints above, with the port
window and the later arrivals of the binner's cuts. The list was laid out at this commit and the
other six at the commit before its tail tables moved to one port. That change gives the other
units a wrapper in ``rtl/car_bin.f`` that they do not instantiate, one more macro in the config's
list and placement rules that leave their macros where they were, and they were not laid out
again with it.

The core utilization is lowered for a unit with many macros so that its rows of macros, with their
channels, fit inside the 30 um margin. ``car_bin_list`` also has a clock latency for its global
placement and a bound on the skew of its clock tree, which no other unit has (below).
``car_bin_list`` holds 68 macros: 64 register files of 128x64 for the state RAM of 4,096 x 107
bits, and two one-port SRAMs of 2,048 x 39 for each bank's tail table of 4,096 x 28 bits. Until the
tail tables moved to one port (``doc/bin_architecture.rst``, section Tail tables) they took 32
register files each, 128 macros in all.

With 128 register files the list did not route. In every attempt detailed routing stopped with
violations left at the macros' pins. The pins are 0.024 um squares on M4 at each macro's left
edge, 0.144 um apart, with the macro's own M4 supply straps starting 0.024 um to their right. Most
violations lay between a wire or via at a pin and those straps, or between the wires and vias of
neighbouring pins on M4 and M5. They involved the read data, the write data and the tie cells of
the write masks and of the unused data bits alike (the tail tables used 28 of each macro's 64
bits). The attempts, each from an empty folder with the steps of ``make layout-car_bin_list``, the
first six with 128 register files and the rest with 64 and the four SRAMs:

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
   * - in rows as for every other unit (the last attempt, before the port window)
     - 25 %, 10 um
     - 9,997 after eleven passes, not falling, when the run was stopped
   * - tail tables on SRAMs in a row of their own, register files in rows above it as for every
       other unit
     - 25 %, 10 um
     - 5,317 after six passes, not falling (4,784 at the fewest), when the run was stopped
   * - the same, every macro's left edge 0.030 um right of an M5 track
     - 25 %, 10 um
     - 2,784 when the router stopped because the count no longer fell (807 at the fewest)
   * - the same, and 0.021 um right of an M3 track
     - 25 %, 10 um
     - none; WC setup -186.68 ps
   * - the same, register files also in the rows beside the SRAMs
     - 35 %, 10 um
     - none; WC setup -50.27 ps
   * - the same
     - 38 %, 10 um
     - none; WC setup -50.31 ps

With the SRAMs every violation lay at register-file pins, and which macros kept them depended on
where a macro's left edge fell against the M3 and M5 tracks (pitches 0.036 and 0.048 um). In the
first of these runs the 32 register files with an M5 track 0.006 um left of the edge kept about 125
violations each and the 32 with one 0.030 um left of it one or two. Once every edge sat 0.030 um
right of an M5 track, most of the 22 register files with an M3 track 0.003 um right of the edge
kept about 130 each and the others none or a few. With both tracks placed, 0.030 um and 0.021 um
left of every edge (0.138 um modulo 0.144 um from the die origin), the list routed with no
violation. The SRAMs, with pins 1.776 um apart, had none at any position. The placement script puts
the list's macros on that grid, and only the list's.

Once it routed, the list missed WC setup at its ports. Its 19,255 sinks and 68 macros on a die of
356 um take a clock tree of 420 to 500 ps at the slow corner, against the 150 ps that the port
window takes for a neighbour. Two things made that cost slack, and both are mended.

- Global placement times the ports against the ideal clock, which reaches every register at
  once. It saw the registered outputs (``wr_o``, ``wr_valid_o``, the events) with some 450 ps of
  slack that the tree later takes, and left their registers as far as 120 um from their pins.
  Behind the tree they missed by up to 70 ps, and no repair after the tree moves a register that
  far. ``syn/place_latency.tcl`` now gives the clock a latency of 500 ps for global placement
  alone: the tree's 420 to 460 ps and 50 ps for the global routes, which came out slower than the
  placer's estimate. At 450 ps the outputs were 21 ps short after global routing and met after
  detailed routing. The clock tree step reads the constraints again, so the latency goes no
  further.
- Unbounded, the tree builder put the macros' clock pins from 110 ps on and the registers up to
  480 ps, a skew of about 290 ps. The row registers of the tail tables, which take the late tail
  read inputs (2,000 ps, changing from 200 ps), then carried about 780 ps of hold buffers and
  missed setup. With the skew bounded at 60 ps the tree is level (15 to 27 ps of skew) and the
  row registers meet. The SRAMs' inputs from the same ports are harder (below).

Options that aim at a shallower tree were tried on one placement, each through clock tree
synthesis alone: the tree stayed between 427 and 499 ps at WC with a balanced tree, with a slew
aim of 75 ps (7 levels), with BUFx24 as root and tree buffer, and with no timing (487 to 499 ps).
At the slow corner each level costs 45 to 80 ps. A share of skew spent on purpose on the data
paths (up to 150 ps) left the outputs 88 ps short, because their registers stayed far from the
pins.

The hold repair after global routing still pads the tail read inputs well beyond need. In the
attempt with 450 ps it added 11 buffers to ``tail_rd_bin_i[0]`` in front of the SRAMs, whose BC
hold slack then ended at 229 ps, and the setup of ``tail_rd_bin_i`` into the SRAMs missed by 38.29
ps. Its estimate of the tree is about 50 ps later at BC than the routed tree, and a port's data,
unlike a register's, does not come later with it. With 500 ps the placement differs, and the worst
of these paths (``tail_rd_bin_i[11]`` to an SRAM's enable) ends with 98.72 ps in hand. The worst
end is then a registered event output, with 48.36 ps.

The timing attempts, each from an empty folder with the steps of ``make layout-car_bin_list`` and
the macros placed as above. Those marked CTS went only through clock tree synthesis and its
repair, on the placement of the first row:

.. list-table::
   :header-rows: 1

   * - placement of the macros
     - utilization
     - what changed
     - WC setup (ps)
   * - SRAM row and register files beside and above it, on the tracks
     - 35 %
     - none (tree 193 to 483 ps)
     - -50.27, at the row registers and ``wr_o``
   * - the same
     - 38 %
     - none (tree 501 ps)
     - -50.31, at the registered outputs
   * - the same
     - 35 %
     - row register of ``car_ram_1rw`` loaded in every cycle without a write (tree 496 ps)
     - -109.18
   * - the same
     - 35 %
     - skew bound 60 ps (tree 444 to 471 ps), CTS
     - -69.83, at ``wr_o``
   * - the same
     - 35 %
     - skew bound 200 ps with 150 ps spent on purpose (tree 321 to 484 ps), CTS
     - -88.19, at ``wr_o``
   * - the same
     - 35 %
     - skew bound 60 ps and the placer's own option to time the ports against the tree to come
     - gave the same placement as without it, stopped
   * - the same
     - 38 %
     - skew bound 60 ps (tree 424 to 444 ps)
     - -33.17, at an SRAM's enable from ``tail_rd_bin_i``
   * - the same
     - 35 %
     - skew bound 60 ps, placement latency 450 ps (tree 424 to 438 ps)
     - -38.29, at an SRAM's address from ``tail_rd_bin_i``; outputs met
   * - the same
     - 35 %
     - placement latency 500 ps without the skew bound (tree 239 to 527 ps)
     - -23.97, at ``wr_o``
   * - the same
     - 35 %
     - skew bound 60 ps, placement latency 500 ps (tree 436 to 456 ps)
     - +48.36, kept

Two more were stopped before a result: the placement latency of 450 ps without the skew bound, and
the same with the row register of ``car_ram_1rw`` loaded in every cycle. The routed attempts ended
with no router violation and no unrouted net, but for the one with the row register loaded in every
cycle, whose router count was not kept. The table below gives the kept layout as
``make pnr UNIT=bin_list`` ran it.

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
     - 54.5
     - 78.9
     - 336.7
     - 30.6
     - 0
     - routing part 11,009, cell part 491
     - 0
     - 2,000
     - 0
     - equivalent
   * - ``car_bin_front``
     - 47.5
     - 69.3
     - 131.0
     - 20.6
     - 0
     - routing part 41,732, cell part 609
     - 0
     - 8,018
     - 6
     - equivalent
   * - ``car_bin_walk``
     - 96.9
     - 64.3
     - 350.0
     - 29.5
     - 0
     - routing part 32,839, cell part 528
     - 0
     - 6,675
     - 0
     - equivalent
   * - ``car_bin_list``
     - 48.4
     - 116.9
     - 293.7
     - 30.9
     - 0
     - routing part 303,253, cell part 771
     - 0
     - 51,376
     - 68
     - equivalent
   * - ``car_bin_wr_group``
     - 25.8
     - 55.3
     - 217.7
     - 25.7
     - 0
     - routing part 13,399, cell part 404
     - 0
     - 3,365
     - 0
     - equivalent
   * - ``car_bin_replay``
     - 51.2
     - 56.7
     - 314.8
     - 20.6
     - 0
     - routing part 70,083, cell part 605
     - 0
     - 7,466
     - 14
     - equivalent
   * - ``car_bin_axi_rd``
     - 64.7
     - 54.3
     - 266.4
     - 16.6
     - 0
     - routing part 48,875, cell part 416
     - 0
     - 3,347
     - 11
     - equivalent

The KLayout DRC column gives the routing part and the cell part of the current scripts on these
layouts (section KLayout DRC), where the routing part found the rules of the rasterizer's units
and, on ``car_bin_list`` alone, 60 results of M4.S.2 at the pins of its register-file macros.

The cell part found the rules of the rasterizer's units and no other: the lone-cell rules listed
above, and LIG.LISD.S.7, LIG.S.4-5, LIG.SDT.S.8 and V0.S.1 inside the tie cells and flops.

Run times and peak memory, with 3 cores for layout, up to six layouts at a time on this 8-core
machine, so the times are only a guide.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis
     - layout
     - equivalence
   * - ``car_bin_regs``
     - 5 s, 0.2 GB
     - 133 s, 0.4 GB
     - 8 s, 0.3 GB
   * - ``car_bin_front``
     - 18 s, 0.3 GB
     - 232 s, 0.9 GB
     - 37 s, 0.9 GB
   * - ``car_bin_walk``
     - 11 s, 0.3 GB
     - 255 s, 0.7 GB
     - 56 s, 1.0 GB
   * - ``car_bin_list``
     - 23 s, 0.6 GB
     - 706 s, 3.3 GB (two layouts at a time)
     - 64 s, 2.0 GB
   * - ``car_bin_wr_group``
     - 4 s, 0.2 GB
     - 182 s, 0.5 GB
     - 7 s, 0.3 GB
   * - ``car_bin_replay``
     - 11 s, 0.2 GB
     - 228 s, 0.9 GB
     - 16 s, 0.5 GB
   * - ``car_bin_axi_rd``
     - 4 s, 0.2 GB
     - 136 s, 0.5 GB
     - 5 s, 0.2 GB

Texture unit
------------

The texture unit's units are laid out with the steps, config and constraints above, at the RTL
and constraints of this commit. ``car_tex_top`` instantiates the nine layout units below, and the
top itself keeps only the AND of the idle states that feeds the register group.

.. list-table::
   :header-rows: 1

   * - unit
     - contains
     - register-file macros
   * - ``car_tex_regs_group``
     - ``car_tex_regs`` (APB registers, commit and invalidate, level table) and the drain flag
     - none
   * - ``car_tex_in``
     - request parsing with the packet buffers and quad differences
     - none
   * - ``car_tex_lod``
     - footprint: scaled gradients, lengths, log2, probe count, LOD and levels
     - none
   * - ``car_tex_probe``
     - probe expansion along the major axis
     - none
   * - ``car_tex_addr``
     - texel positions, wrap modes and blocks
     - none
   * - ``car_tex_tag``
     - pass split, tag lookup, victims, reference counts and miss queue
     - none
   * - ``car_tex_fill``
     - block reads over the AXI4 read port and line writes
     - none
   * - ``car_tex_data``
     - latency FIFO, data banks and output queue
     - 18 x ``fakeregfile_128x64``
   * - ``car_tex_filter``
     - filter and response
     - none

Changes for layout
~~~~~~~~~~~~~~~~~~

The first layouts of the nine units, at the commit before this work with only the file list
added to the config, stopped or missed as follows:

- ``car_tex_regs`` and ``car_tex_fill`` stopped at pin placement. The committed descriptors and
  the level table are ports of both (6,143 and 6,934 pins), more than the 4,472 and 2,224 pin
  positions around a core sized by their cells. Both now have a square die of their own
  (``DIE_AREA`` and ``CORE_AREA``): 170 um for the register group and 190 um for ``car_tex_fill``,
  about a tenth more perimeter than their pins take.
- ``car_tex_lod`` and ``car_tex_probe`` stopped in synthesis. The flow counts each case statement
  as a table of constants and refuses one above 4,096 bits, and the log2 and probe offset tables
  held 7,680 bits each. Their generators now write the log2 candidates as one table of 512 x 8
  bits and its offsets as two of 256 x 15 bits (by the top index bit), and the probe offsets as two
  tables of 128 x 32 bits (N up to 8 and above 8). Every entry and the ports are unchanged.
- ``car_tex_data`` stopped in macro placement, because its 18 macros did not fit in rows inside
  the 30 um margin of a core at 45 %. It now has a core utilization of 18 %, as ``car_bin_replay``
  with its 14 macros.
- ``car_tex_tag`` missed WC setup by 257.2 ps at its pass into the latency FIFO (``pass_o``),
  ``car_tex_filter`` by 117.7 ps at its response event (``sent_o``, from the response port's
  ready), and the other two units that routed, ``car_tex_in`` and ``car_tex_addr``, had every slack
  positive. Every failing path ended at a port, which the cut arrivals below address.

The top's only register was the drain flag that ``car_tex_regs`` reads as ``empty_i``. Timed on
the routed units, it would launch from the ideal edge with no tree into the register file's tree,
against the earliest change of 200 ps that the file's layout assumes for its inputs. The flag and
the register file are now one module, ``car_tex_regs_group``, under the top's instance name
``u_regs``, so that the group is laid out as one unit and ``car_tex_regs`` and its unit testbench
are unchanged.

Cut arrivals
~~~~~~~~~~~~

We took the logic depth on either side of every port from each unit's netlist after the layout
flow's synthesis under the default window, before any texture entry was in the table, with
``syn/port_depth.tcl`` (``make port-depth-<unit>``). It times the netlist at the slow corner with an
ideal clock, ports without delay and wires without load, and gives for an output the latest
arrival behind a register and behind an input, and for an input the latest arrival at a register
(setup included) or at an output. A port whose depth is more than a flop and two gates (150 ps),
or that an input reaches, gets a later arrival. The arrival splits the 2,400 ps between the
sender's tree and uncertainty (200 ps) and the receiver's capture edge (2,600 ps) in proportion to
the two depths, each with 100 ps added for its port buffer and wire, and is rounded to 50 ps and
never earlier than 650 ps. For a feed-through the split starts at its input's arrival plus the
uncertainty instead of 200 ps, and the later of the two splits counts. Where several units read
one port, the deepest reader counts.

.. list-table::
   :header-rows: 1

   * - cut
     - sender depth (ps)
     - receiver depth (ps)
     - arrival
   * - descriptors, register group to ``car_tex_in``, ``lod``, ``addr``, ``fill``, ``data``
     - 574 (the field decrements after the committed words)
     - 1,107 (``car_tex_lod``)
     - 1,050
   * - hold, register group to ``car_tex_in``
     - 249 behind a register, 228 behind the APB inputs (a ``CTRL`` write)
     - 103
     - 1,850
   * - invalidate, register group to ``car_tex_tag``
     - 228
     - 700
     - 900
   * - ready of ``car_tex_lod`` to ``car_tex_in``
     - 173
     - 794
     - 750
   * - ready of ``car_tex_probe`` to ``car_tex_lod``
     - 354 behind a register, 118 behind its item input
     - 880
     - 1,050
   * - latency FIFO full, ``car_tex_data`` to ``car_tex_tag``
     - 190
     - 756
     - 800
   * - push into the latency FIFO, ``car_tex_tag`` to ``car_tex_data``
     - 587 behind a register, 11 behind the full flag
     - 617
     - 1,350
   * - pass into the latency FIFO
     - 639
     - 152
     - 2,000
   * - release valid, ``car_tex_data`` to ``car_tex_tag``
     - 638 behind a register, 274 behind the filled bits
     - 609
     - 1,400
   * - release line
     - 388
     - 796
     - 1,050
   * - miss valid, ``car_tex_tag`` to ``car_tex_fill``
     - 200
     - 587
     - 950
   * - miss
     - 526
     - 1,092
     - 1,050
   * - miss ready, ``car_tex_fill`` to ``car_tex_tag``
     - 224 behind a register, 33 behind the read port's ready
     - 462
     - 1,100
   * - line write data, ``car_tex_fill`` to ``car_tex_data``
     - 426
     - 50
     - 2,050

The busy lines keep 1,000 ps and the idle input of the register group 1,100 ps, as in the other
blocks. The counter events (``probe_o``, ``lookup_o`` and ``stall_set_o`` of ``car_tex_tag``, up to
604 ps deep, the miss and fill beat events of ``car_tex_fill`` and ``sent_o`` of
``car_tex_filter``) are registered on entry to the register group and take 1,200 ps, as the
binner's memory events do. The APB read data and error take 1,850 ps at the group and at the
block's ports. Every other port of the block keeps the window.

The equivalence check at first ended without an answer on ``car_tex_in`` and ``car_tex_lod``
(1,800 s, twice for ``car_tex_lod``) and took 1,471 s and 1,570 s on ``car_tex_data``. Its report
named the read data of the output FIFOs of ``car_tex_lod``, and for ``car_tex_in`` a difference that
rests on an x of the reference. Their RAMs had 10, 25 and 5 entries, the reference reads x past
the end of such a RAM, and the check has to prove the pointers in range before it can use
anything behind them. The same jobs with every x of the reference free to match any value, run by
hand as a diagnosis and not as a result, proved the three units in 9 to 51 s. The RAMs of the output
FIFOs of ``car_tex_in``, ``car_tex_lod`` and ``car_tex_probe`` and of the output queue of
``car_tex_data`` now have 16, 32, 16 and 8 entries, and the credits and room count still use 10,
25, 15 and 5 of them, so nothing changes at the ports. The placed cells of ``car_tex_in`` and
``car_tex_lod`` grew by about 1,270 and 1,110 um2 (16 % and 9 %), and the three units then proved
in 22 s, 50 s and 8 s.

The first block timing of the routed units failed hold at BC by 4.4 ps at ``m_axi_araddr_o[21]``.
The block timing starts a unit's tree from an ideal edge at its clock pin, and the first clock
buffer of ``car_tex_fill``, which saw no input slew there, was 21.6 ps faster than in the unit's
own layout, where the read port had kept 18.0 ps. ``car_tex_fill`` is now repaired to 70 ps of hold
(``CAR_HOLD_UNITS`` in ``syn/config.mk``), which left 44.9 ps at BC in its own layout.

Results
~~~~~~~

Every unit was laid out at this commit with ``make pnr UNIT=...`` or its steps (``car_tex_fill``
with ``make layout-car_tex_fill`` and then ``make equiv`` and ``make drc``), 3 cores each and two
layouts at a time, and its routed netlist proved equal to its RTL with the common job.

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
   * - ``car_tex_regs_group``
     - 63.1
     - 63.0
     - 320.7
     - 12.7
     - 0
     - routing part 91,182, cell part 589
     - 0
     - 8,038
     - 0
     - equivalent
   * - ``car_tex_in``
     - 97.9
     - 63.7
     - 349.8
     - 28.4
     - 0
     - routing part 42,504, cell part 524
     - 0
     - 9,123
     - 0
     - equivalent
   * - ``car_tex_lod``
     - 113.9
     - 80.9
     - 351.9
     - 16.0
     - 0
     - routing part 61,264, cell part 606
     - 0
     - 13,070
     - 0
     - equivalent
   * - ``car_tex_probe``
     - 53.3
     - 66.7
     - 205.9
     - 32.9
     - 0
     - routing part 19,605, cell part 481
     - 0
     - 4,216
     - 0
     - equivalent
   * - ``car_tex_addr``
     - 66.3
     - 58.4
     - 344.0
     - 35.5
     - 0
     - routing part 10,159, cell part 449
     - 0
     - 2,243
     - 0
     - equivalent
   * - ``car_tex_tag``
     - 109.3
     - 63.0
     - 265.8
     - 17.2
     - 0
     - routing part 64,564, cell part 643
     - 0
     - 11,968
     - 0
     - equivalent
   * - ``car_tex_fill``
     - 33.6
     - 96.8
     - 123.6
     - 44.9
     - 0
     - routing part 83,784, cell part 526
     - 0
     - 2,704
     - 0
     - equivalent
   * - ``car_tex_data``
     - 71.1
     - 50.8
     - 309.5
     - 19.4
     - 0
     - routing part 86,886, cell part 539
     - 0
     - 8,118
     - 18
     - equivalent
   * - ``car_tex_filter``
     - 93.1
     - 66.0
     - 351.0
     - 27.6
     - 0
     - routing part 32,461, cell part 510
     - 0
     - 6,546
     - 0
     - equivalent

The worst WC setup slack is 33.6 ps (``car_tex_fill``) and the worst hold slack 12.7 ps
(``car_tex_regs_group``, BC). The routing part of the KLayout DRC finished on every texture unit
(section KLayout DRC) and found the rules of the rasterizer's units, and the cell part found only
the library-cell rules listed above.

Run times and peak memory, with 3 cores for each layout and two layouts at a time beside other
jobs on this 8-core machine, so the times are only a guide.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis
     - layout
     - equivalence
   * - ``car_tex_regs_group``
     - 7 s, 0.2 GB
     - 193 s, 1.2 GB
     - 25 s, 0.8 GB
   * - ``car_tex_in``
     - 8 s, 0.3 GB
     - 144 s, 0.9 GB
     - 22 s, 0.8 GB
   * - ``car_tex_lod``
     - 12 s, 0.5 GB
     - 188 s, 1.3 GB
     - 50 s, 1.3 GB
   * - ``car_tex_probe``
     - 6 s, 0.2 GB
     - 98 s, 0.6 GB
     - 13 s, 0.5 GB
   * - ``car_tex_addr``
     - 5 s, 0.2 GB
     - 90 s, 0.5 GB
     - 11 s, 0.4 GB
   * - ``car_tex_tag``
     - 43 s, 0.4 GB
     - 513 s, 1.2 GB
     - 127 s, 1.3 GB
   * - ``car_tex_fill``
     - 6 s, 0.2 GB
     - 170 s, 0.8 GB
     - 17 s, 0.7 GB
   * - ``car_tex_data``
     - 4 s, 0.2 GB
     - 132 s, 0.8 GB
     - 8 s, 0.4 GB
   * - ``car_tex_filter``
     - 18 s, 0.3 GB
     - 154 s, 0.8 GB
     - 39 s, 1.2 GB

``make block-timing BLOCK=car_tex_top`` times the whole texture unit on these routed units in the
way the section Block timing describes:

.. list-table::
   :header-rows: 1

   * - through the ports of
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``car_tex_regs_group``
     - 173.8
     - 73.9
     - 376.6
     - 8.8
   * - ``car_tex_in``
     - 124.6
     - 70.3
     - 364.9
     - 22.5
   * - ``car_tex_lod``
     - 499.4
     - 291.0
     - 1,529.0
     - 111.4
   * - ``car_tex_probe``
     - 693.1
     - 291.0
     - 1,599.1
     - 111.4
   * - ``car_tex_addr``
     - 693.1
     - 281.8
     - 1,599.1
     - 116.6
   * - ``car_tex_tag``
     - 551.2
     - 333.4
     - 1,407.0
     - 111.4
   * - ``car_tex_fill``
     - 81.0
     - 122.6
     - 343.3
     - 23.1
   * - ``car_tex_data``
     - 591.2
     - 293.1
     - 1,574.0
     - 111.4
   * - ``car_tex_filter``
     - 99.9
     - 108.8
     - 357.5
     - 21.7
   * - whole block
     - 81.0
     - 50.8
     - 343.3
     - 8.8

Every slack is positive. The worst setup path, +81.0 ps at WC, leaves ``car_tex_fill`` at
``m_axi_araddr_o``, and the worst hold path, +8.8 ps at BC, leaves the register group at
``irq_o``, both at ports of the block. Between units the worst setup path runs from the output FIFO of
``car_tex_in`` through the slot's descriptor into the operand register of ``car_tex_lod``
(+499.4 ps at WC), and the worst hold paths run from ``car_tex_lod`` into ``car_tex_probe`` and
from the pass register of ``car_tex_tag`` into the latency FIFO's macros in ``car_tex_data``
(+111.4 ps at BC).
Two runs took 41 s and 77 s, with a peak of 2.3 GB.

Known issues
------------

- ``car_bin_list`` meets setup and hold at both corners only through two settings of its own
  (section `Binner`_): a clock latency of 500 ps for its global placement, a figure taken from
  these layouts that must be set again if its clock tree changes depth, and a skew bound of 60 ps
  on its tree. The hold repair after global routing pads its tail read inputs by some 150 ps at
  BC beyond need, which in one attempt cost 38.29 ps of setup. The list's tree is still about
  460 ps deep against the 150 ps that the port window takes for a neighbour.
- ``make pnr`` has not been seen to pass. The routing part of the KLayout DRC now finishes where
  it runs, but it takes about an hour on ``car_bary`` alone, and at this commit it was run on
  21 of the 23 layouts of the full run and not on ``car_bary`` and ``car_lod`` (section
  KLayout DRC). Interactions between neighbouring cells were judged in full only on an earlier
  layout of ``car_regs``.
- LVS is not run (see above).
- The rasterizer (``car_top``) is not laid out as one, because it comes to about 900,000 cells.
  Each unit is laid out alone, with the port window standing in for its neighbours. The block
  timing joins the routed units with an ideal edge at each unit's clock pin and ideal wires
  between them, so a top-level clock tree and the wires between the units are not timed.
- The port window takes a neighbour's clock tree to be 150 ps deep, while the trees of
  ``car_order_group`` and ``car_bary`` came to about 400 ps and 460 ps, so four of their
  registered outputs have later arrivals. The block timing, with every tree as built, has every
  slack positive.
- The whole binner (``car_bin_top``, about 190,000 cells) and the whole texture unit
  (``car_tex_top``, about 270,000 cells) are not laid out as one either, for the same reason, and
  their block timing has the same limits.
- The texture unit's output FIFOs and the data unit's output queue hold RAMs of 16, 32, 16 and 8
  entries for 10, 25, 15 and 5 credits, so that the equivalence check of their layouts has no read
  past the end of a RAM to rule out. The unused entries cost about 2,600 um2 of placed cells.
- The texture unit's cut arrivals were set once from the depths of a synthesis under the default
  window and not revisited from layout results. Its worst hold slack in the block timing is 8.8 ps
  at BC, at the block's ``irq_o``.
- The 50 ps clock uncertainty of the synthesis constraints is kept for hold after the clock tree is
  built, so short register-to-register paths take many hold buffers.
