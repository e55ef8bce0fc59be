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
the context store of setup weighting, the per-set derivative offset and the timing closure of
every unit under the balanced goal.

=============  ==========  =======  ==================  ===============
unit           area (um2)  cells    flops, async reset  flops, no reset
=============  ==========  =======  ==================  ===============
car_setup      28,863.4    192,850  512                 44,717
car_coarse     13,560.2    88,519   76                  18,190
car_fine       10,309.5    63,208   569                 15,137
car_issue      237.7       1,137    2                   533
car_bary       44,906.3    293,407  836                 62,566
car_lod        33,587.9    224,519  551                 47,871
car_order      1,903.5     11,499   65                  3,608
car_regs       338.5       1,812    566                 0
token FIFO     524.2       2,820    26                  1,024
between units  105.4       1,736    0                   0
whole design   134,336.7   881,507  3,203               193,646
=============  ==========  =======  ==================  ===============

The clock is met with WNS 0 and TNS 0. The worst endpoint has 94.5 ps of slack, in the final adder
of the W times E multiplier of setup weighting, and the next is the quad packer's valid in
``car_fine`` at 111.1 ps.

Flops with an asynchronous reset went from 127,786 to 3,203. The rest are valid bits and control
state. The whole design is 4.3% smaller than before the rework, although the timing closure added
operand copies and pipeline registers in ``car_setup``, ``car_coarse`` and ``car_bary``.

The margins are thin by nature under this goal. It builds each path only as fast as its own layout
estimate needs, and that estimate was 4 to 8% more optimistic than the timing report on long carry
chains. During the rework an unrelated edit moved a unit's worst slack by 50 to 200 ps, so the RTL
keeps carry chains short and splits operand registers with a wide fan-out into copies that
synthesis cannot merge. Layout times every unit again with placed cells and routed wires
(``layout.rst``).
