Synthesis
=========

``make synth`` synthesizes the whole design (or one unit, with ``SYNTH_TOP``) for ASAP7 with the
RVT cells at the slow corner, against ``syn/car_top.sdc`` (400 MHz, 2,500 ps clock, ports bounded
at 600 ps) or, for one unit, ``syn/car_unit.sdc``. The synthesis goal is chosen by ``SYNTH_GOAL``.
The balanced goal trades slack that it does not need into area, so it gives the area that layout
will start from, and the design must meet the clock under it. A run of the whole design
takes about five minutes on 8 cores. ``tools/README.rst`` names the tool and its script.

Every RAM above 4,096 bits is cut to one word in this run, because the register-file macros are
placed only in layout. There are five such RAMs, so the area and cell counts below leave out the
storage of the token FIFO, the output queues and the triangle slots.

Per-unit figures
----------------

After a run of the whole design, ``make synth`` prints one line per unit: area, cells, and flops
with and without asynchronous reset. A flop belongs to the unit of its instance path. Synthesis
flattens the design, so every other cell is counted with the unit whose flops it feeds. Cells that
feed more than one unit, or only output ports, are listed as between units. WNS and TNS are those
of the whole design at the slow corner, with ideal clocks and wires estimated from fan-out.

Before the timing rework
------------------------

Measured by ``SYNTH_GOAL=balanced make synth`` on the commit "Shared definitions for the rework:
valid-qualified delay line, derivative exponent offset, first cycle after reset, uv range of the
bounds", which is main before the rework.

=============  ==========  =======  ==================  ===============
unit           area (um2)  cells    flops, async reset  flops, no reset
=============  ==========  =======  ==================  ===============
car_setup      30,465.5    171,754  6,513               47,602
car_coarse     11,634.6    71,664   76                  17,983
car_fine       10,470.0    65,636   569                 15,248
car_issue      238.6       1,132    2                   533
car_bary       44,478.9    247,581  64,154              1,402
car_lod        40,233.0    231,425  55,816              1,959
car_order      1,910.8     11,814   65                  3,612
car_regs       319.1       1,627    565                 0
token FIFO     527.1       2,870    26                  1,024
between units  71.8        955      0                   0
whole design   140,349.3   806,458  127,786             89,363
=============  ==========  =======  ==================  ===============

The clock was missed: WNS -116.1 ps and TNS -4,028.6 ps. The ten worst endpoints were all in the
product stage of ``car_coarse``. The synthesis tool's own layout estimate called the clock met
with 102 ps to spare, but we go by the timing report, which is the stricter of the two here.

After the rework
----------------

Measured by ``make synth`` on the RTL of this commit, after the valid-bit rework of the datapaths,
the context store of setup weighting, the per-set derivative offset, the timing closure of every
unit under the balanced goal, the split of the accept-corner add in ``car_coarse`` and the bin
clip in setup and the registers.

=============  ==========  =======  ==================  ===============
unit           area (um2)  cells    flops, async reset  flops, no reset
=============  ==========  =======  ==================  ===============
car_setup      28,903.4    193,857  575                 44,586
car_coarse     13,584.0    89,586   76                  18,238
car_fine       10,340.9    63,402   569                 15,137
car_issue      506.9       2,787    4                   1,066
car_bary       46,018.1    302,006  832                 63,402
car_lod        33,616.0    224,381  551                 47,871
car_order      1,897.4     11,690   65                  3,608
car_regs       335.2       1,776    568                 0
token FIFO     525.8       2,861    26                  1,024
between units  112.1       1,877    0                   0
whole design   135,839.7   894,223  3,266               194,932
=============  ==========  =======  ==================  ===============

The clock is met with WNS 0 and TNS 0. The worst endpoint has 31.5 ps of slack, at a sign flop of
the coordinate stage in ``car_lod``. ``car_issue`` holds one quad in its input skid, so that its
ready comes from a flop.

Flops with an asynchronous reset went from 127,786 to 3,266. The rest are valid bits and control
state. The whole design is 4.2% smaller than before the rework, although the timing closure added
operand copies and pipeline registers in ``car_setup``, ``car_coarse`` and ``car_bary``.

Both synthesis runs
-------------------

The design must meet the clock at the slow corner in two runs of the same RTL, constraints and
goal: ``make synth``, which cuts the large RAMs to one word, and the synthesis step of
``make netlist-sim`` (``SYNTH_RAMS=macros``), which keeps the register-file macros as cells of the
netlist. Both figures below are from the RTL of this commit. Before the issue point took its
quads through a skid register the same two runs gave +69.5 ps and +12.9 ps, the latter at the
quad packer's valid in ``car_fine``, whose ready came through ``car_issue`` without a register.

.. list-table::
   :header-rows: 1

   * - run
     - WNS, TNS (ps)
     - worst endpoint
   * - ``make synth``
     - 0, 0
     - +31.5 ps, a sign flop of the coordinate stage in ``car_lod``
   * - synthesis of ``make netlist-sim``
     - 0, 0
     - +81.9 ps, a product register of ``car_bary`` behind a slot RAM macro

The macro run used to miss by 33.5 ps at the accept-corner offset of ``car_coarse`` (accept corner
less reject corner, 40 bits), which synthesis had built as one carry chain of about 36 full adders
in the sums stage. The offset only passes through the next stage, the start stage, so we now add
its low 20 bits with their carry in the sums stage and the high 20 bits in the start stage. The
latency of the unit is unchanged. F at the first tile has the same form, and splitting it the same
way made ``make synth`` miss by 71.8 ps, because synthesis built the new 25-bit low half as a
slower chain than the carry-select add it replaced. F therefore keeps its single add. It is the
worst path of ``make synth`` and the second of the macro run, at +23.8 ps.

The margins are thin by nature under this goal. It builds each path only as fast as its own layout
estimate needs, and that estimate was 4 to 8% more optimistic than the timing report on long carry
chains. During the rework an unrelated edit moved a unit's worst slack by 50 to 200 ps, so the RTL
keeps carry chains short and splits operand registers with a wide fan-out into copies that
synthesis cannot merge. Layout times every unit again with placed cells and routed wires
(``layout.rst``).
