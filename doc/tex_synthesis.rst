Texture unit synthesis
======================

We synthesize the texture unit's top, ``car_tex_top``, for ASAP7 with the RVT cells at the slow
corner, against ``syn/car_top.sdc`` (400 MHz, 2,500 ps clock with 50 ps of uncertainty, ports
bounded at 600 ps) and under the balanced goal. The balanced goal trades slack that its own
layout estimate does not need into area, so every path is slowed down to that estimate of the
clock, and the slack in the timing report is mostly the difference between the two. There are
two modes.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - target
     - RAMs above 4,096 bits
   * - ``make synth SYNTH_TOP=car_tex_top``
     - cut to one word, since the macros are placed only in layout
   * - ``make synth-macros SYNTH_TOP=car_tex_top``
     - on the register-file macros (``car_ram_1r1w`` under ``CAR_RAM_MACROS``), timed with their
       Liberty models, with the buffer trees to register and macro data pins built

``tools/README.rst`` names the tool and its settings. A unit synthesized alone
(``SYNTH_TOP=car_tex_tag``, say) also has its RAMs cut to one word, so only the two runs of the
top time the unit as it is built.

Results
-------

Both runs are of the RTL of this commit, after the layout work (layout note, section Texture
unit), on a machine loaded with other jobs.

.. list-table::
   :header-rows: 1

   * - target
     - WNS (ps)
     - TNS (ps)
     - worst endpoint slack (ps)
     - area (um^2)
     - cells
   * - ``make synth SYNTH_TOP=car_tex_top``
     - 0
     - 0
     - 114.9
     - 40,437.8
     - 269,858
   * - ``make synth-macros SYNTH_TOP=car_tex_top``
     - 0
     - 0
     - 99.0
     - 44,938.6
     - 268,906

The worst endpoint of both runs is the level table's block count in ``car_tex_regs``
(``u_regs.u_regs.p2_units_q``, from the multiplier's operand), at 114.9 ps in the first run and
99.0 ps in the macro mode.

The paths into the macros and out of their read data are reported apart in the macro mode. The
worst path into a macro pin has 734.7 ps of slack (the write data of the latency FIFO's RAM,
from the tag unit's stage register), and the worst from read data 1,764.9 ps (a data bank into
the output queue of ``car_tex_data``). The area of the macro mode includes 4,953.4 um^2 of macros.

Per-unit figures
----------------

The table of ``tools/synth_table.py``, printed by both targets. A flop, and a macro, belongs to
the unit of its instance path, and every other cell to the unit whose flops or macros it feeds.

``make synth SYNTH_TOP=car_tex_top``:

==============  ==========  =======  ==================  ===============
unit            area (um2)  cells    flops, async reset  flops, no reset
==============  ==========  =======  ==================  ===============
car_tex_regs    4,936.1     28,382   8,230               197
car_tex_in      5,772.5     37,875   84                  10,431
car_tex_lod     8,364.3     54,507   110                 14,304
car_tex_probe   2,779.0     19,124   52                  4,468
car_tex_addr    1,510.5     10,087   21                  2,101
car_tex_tag     7,880.1     53,322   2,976               9,833
car_tex_fill    1,292.6     8,699    23                  1,481
car_tex_data    2,170.3     12,685   43                  3,606
car_tex_filter  5,353.3     40,731   19                  3,696
between units   379.1       4,446    0                   0
whole design    40,437.8    269,858  11,558              50,117
==============  ==========  =======  ==================  ===============
WNS 0.0 ps, TNS 0.0 ps

``make synth-macros SYNTH_TOP=car_tex_top``:

==============  ==========  =======  ==================  ===============  ======
unit            area (um2)  cells    flops, async reset  flops, no reset  macros
==============  ==========  =======  ==================  ===============  ======
car_tex_regs    4,935.2     28,313   8,230               197              0
car_tex_in      5,784.6     37,845   84                  10,431           0
car_tex_lod     8,362.5     54,504   110                 14,304           0
car_tex_probe   2,780.4     19,084   52                  4,468            0
car_tex_addr    1,508.2     9,958    21                  2,101            0
car_tex_tag     7,866.2     53,314   2,976               9,833            0
car_tex_fill    1,293.5     8,763    23                  1,481            0
car_tex_data    6,667.6     11,901   50                  2,368            18
car_tex_filter  5,355.9     40,696   19                  3,696            0
between units   384.4       4,528    0                   0                0
whole design    44,938.6    268,906  11,565              48,879           18
==============  ==========  =======  ==================  ===============  ======

The register file and the drain flag are one unit, ``car_tex_regs_group``, so the flag, which
used to sit in the top, now counts in the ``car_tex_regs`` row. The output FIFOs of ``car_tex_in``,
``car_tex_lod`` and ``car_tex_probe`` and the output queue of ``car_tex_data`` hold RAMs of a power
of two of entries (layout note, section Texture unit), which adds to those rows.

The flops with an asynchronous reset in ``car_tex_regs`` are the staged and committed
descriptors and the level table, and in ``car_tex_tag`` the line states and reference counts.
The tags themselves have no reset, because a line is only read while its valid bit is set.

RAMs and macros
---------------

Two RAMs are above 4,096 bits, both in ``car_tex_data``. ``car_ram_1r1w`` tiles each with the
macro of least footprint. Every other RAM and FIFO of the unit, the front end's output FIFOs
among them, stays in flops. The 25 entries of 176 bits of ``car_tex_lod``'s output FIFO are kept
in two FIFOs of 88 bits, 2,200 bits each. Since the layout work their RAMs have 32 entries each
(2,816 bits), and the other front-end FIFOs and the output queue of ``car_tex_data`` a power of two
of entries as well (texture front end note). The figures of this note are from the RTL before that
change.

.. list-table::
   :header-rows: 1

   * - RAM (instance)
     - words x bits
     - macro
     - tiles
   * - ``u_data.u_latency.u_ram``
     - 128 x 109
     - 128x64
     - 2
   * - ``u_data.gen_bank[0]`` to ``[3]``, ``u_bank``
     - 256 x 128 each
     - 128x64
     - 4 each

That is 18 macros of 128x64, counted in the macro mode's netlist.

Timing closure
--------------

We started from main with the texel cache's timing work merged, which keeps the tag array in
flops (a packed array, which synthesis does not take as a memory), registers the tag unit's input
ready behind a skid entry and moves the fill's block shift a stage earlier (texel cache note).
Before that merge the back-end note gave WNS -166.5 ps for ``make synth SYNTH_TOP=car_tex_top``,
and ``make synth-macros SYNTH_TOP=car_tex_top`` stopped before mapping, because the 7,936-bit tag
array was taken as a memory above the flow's limit. We did not repeat those two runs. On the
merge itself ``make synth`` missed with WNS -42.6 ps and TNS -48.9 ps (36,585.0 um^2), and the
macro mode with WNS -236.8 ps and TNS -2,236.4 ps (41,098.2 um^2).

Both targets were run again after each change. Twice a fix moved the failing path to a carry
chain that synthesis had built behind a late choice (the counts and the major stage below), so
the fixes take that choice off the chain in the RTL, where synthesis cannot undo it.

- LOD log2. The log of each axis length read its 512-entry table, compared the low fraction
  bits with the table's offset and added the result to the candidate, all in one cycle after the
  output register of the length adder, whose index bits each drive about 75 table inputs
  (-42.6 ps and -236.8 ps at ``u_lod.log_x_q``). ``car_tex_lod_log2`` now has a port pair
  between the table read and the compare, and ``car_tex_lod`` registers the table read there.
  The compare, now a choice between the candidate and its successor, runs at the head of the
  major stage. At first the major stage then missed by 71.4 ps at ``u_lod.diff_q``: synthesis
  had shared the two subtracts Qx - Qy and Qy - Qx behind the major-axis compare, which put a
  16-bit ripple subtract after it. The major stage now keeps the signed difference, and the count
  stage compares it with each threshold and its negative, which gives the same thermometer code.
  The latency of the unit (22 cycles) and its output FIFO were unchanged by this.
  A first version with one more stage met the clock in both modes, but its 24-entry FIFO of
  176 bits went over 4,096 bits and onto four macros, so it was withdrawn.
- Reference counts. A line's count took ``count + raise - release``, where the raise comes from
  stage 2's go (after the victim search over the counts) and the release from the latency FIFO's
  head (after the filled lookup of its four lines). The release lines and the data bank read
  lines now leave the head without waiting for its go, and only the valids do. Written as a
  choice between the count plus one and minus one, the update was merged back into one adder by
  synthesis (-45.8 ps at ``u_tag.count_q``, from stage 2). The count now flips its trailing ones
  on a raise and its trailing zeros on a release, so the raise and the release only choose which
  bits flip. The cycle behaviour of the lookup is unchanged, so the lookup model was not rerun.
- Coordinate clamp. ``car_tex_addr`` negated a negative coordinate (40 bits) and then compared
  it with the clamp bounds, 1.0 ps from the clock in the macro mode (``u_addr.wrap_q``). The
  compares now read the magnitude and its floor bit, beside the negation.
- Level table. The product of BX_l and BY_l missed by 3.2 ps at its top bit, which no size can
  set because both operands are at most 2^13, so the product is now 27 bits wide with an
  assertion on the operands. The next run had 15.8 ps at the running sum (``u_regs.p3_next_q``),
  whose shift by the texel size stood in front of the add, so the shift now follows the multiply
  in its own stage. The commit sequence is unchanged.

The two rewritten compares (the clamp bounds, and the thresholds against the signed difference)
were each proved equal to the expression they replace by SymbiYosys on a scratch module that holds
both, and a changed constant in each made the proof fail. Those checks are not part of
``make formal``.

On the RTL of this commit the unit tests ``tex_log2``, ``tex_front``, ``tex_filter``,
``tex_regs``, ``tex_reset`` and ``tex_tag``, the model's self-test and every ``tex`` and
``texsys`` line of ``dv/regress.list`` ran under the simulator (``tools/regress.sh`` on those 51
lines), and all 51 passed. ``make vtex TEST=smoke`` passed under Verilator.

Limits
------

- Hold is not timed by synthesis, and the wires are estimated from fan-out. Layout has not been
  run on the texture unit.
- The margins move from run to run on paths that did not change. The top bit of the level
  table's product had between -3.2 ps and 56.8 ps in nine runs in which ``car_tex_regs`` was not
  edited, and the miss queue of ``car_tex_tag`` between 19.0 ps and 370.9 ps in the runs since
  the tag unit's last change. A late choice in front of an add can still come out low after an
  unrelated edit.
- Stage 2 of ``car_tex_tag`` (victim search, go, raise and the miss queue's write) holds most of
  the hundred worst endpoints in both modes.
