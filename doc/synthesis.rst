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

After the timing rework
-----------------------

Measured by ``make synth`` on the RTL of the commits that rework ``car_coarse`` and ``car_fine``.
The other units are as before.

=============  ==========  =======  ==================  ===============
unit           area (um2)  cells    flops, async reset  flops, no reset
=============  ==========  =======  ==================  ===============
car_setup      30,530.0    172,312  6,513               47,602
car_coarse     12,672.0    79,961   76                  18,121
car_fine       10,112.5    62,834   569                 14,930
car_issue      239.7       1,153    2                   533
car_bary       44,472.2    247,885  64,154              1,402
car_lod        40,231.3    232,009  55,816              1,959
car_order      1,904.1     11,740   65                  3,612
car_regs       318.5       1,623    565                 0
token FIFO     520.2       2,817    26                  1,024
between units  89.7        1,336    0                   0
whole design   141,090.3   813,670  127,786             89,183
=============  ==========  =======  ==================  ===============

The clock is still missed: WNS -48.5 ps and TNS -305.9 ps, over 15 endpoints.

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - failing endpoints
   * - ``car_setup``
     - -48.5
     - partial products of ``u_weight.u_walpha_mul`` (6), ``u_front.u_edge.late_q`` (2)
   * - ``car_coarse``
     - -21.7
     - sample value sums into ``u_prep.corner_q`` (4), A-hat accumulator of the walk loop (1)
   * - ``car_lod``
     - -13.7
     - ``gen_level[3].u_level.norm_q`` (2)

Every other unit meets the clock in this run, with its worst endpoint at +5.5 ps or more. Alone
(``make synth SYNTH_TOP=car_coarse``), ``car_coarse`` meets the clock, so its remaining misses
come from the way the balanced goal spends slack across the whole design. It builds each path
only as fast as its own layout estimate needs, and that estimate is 4 to 8% more optimistic than
the timing report on long carry chains. A path that meets in one run can therefore miss by tens
of picoseconds in another after an unrelated edit, and the RTL fix is to keep carry chains short
enough that their smallest forms meet the clock. The speed goal has not been run on the reworked
RTL.

