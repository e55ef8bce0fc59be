Binner synthesis
================

We synthesize the binner's top, ``car_bin_top``, for ASAP7 with the RVT cells at the slow corner,
against ``syn/car_top.sdc`` (400 MHz, 2,500 ps clock with 50 ps of uncertainty, ports bounded at
600 ps) and under the balanced goal. The balanced goal trades slack that its own layout estimate
does not need into area, so every figure below is the timing report of a netlist whose paths
synthesis had already slowed down to its own estimate of the clock. There are two modes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - target
     - RAMs above 4,096 bits
   * - ``make synth SYNTH_TOP=car_bin_top``
     - cut to one word, since the macros are placed only in layout
   * - ``make synth-macros SYNTH_TOP=car_bin_top``
     - on the register-file macros (``car_ram_1r1w`` under ``CAR_RAM_MACROS``), timed with their
       Liberty models

In the macro mode synthesis also builds the buffer trees to the data pins of registers and
macros, which it otherwise leaves to layout. ``tools/README.rst`` names the tool and its settings.

Results
-------

Both runs are of the RTL of this commit, on a machine loaded with other jobs.

.. list-table::
   :header-rows: 1

   * - target
     - WNS (ps)
     - TNS (ps)
     - worst endpoint slack (ps)
     - area (um^2)
     - cells
   * - ``make synth SYNTH_TOP=car_bin_top``
     - 0
     - 0
     - 140.2
     - 28,878.5
     - 183,845
   * - ``make synth-macros SYNTH_TOP=car_bin_top``
     - 0
     - 0
     - 159.0
     - 58,824.3
     - 184,220

The worst endpoint of the first run is a stage register of the front's edge setup
(``u_front.u_edge.e_part_q``), reached from the chunk slack of the pass control through the
admit decision and the stall. In the macro mode it is the front's stage-8 edge value
(``u_front.s8_e_q``). The walk's worst endpoint is no longer among the hundred worst in the first
run, which end at 289.1 ps, and has 274.7 ps in the macro mode.

In the macro mode the paths into the macros and out of their read data are reported apart. The
worst path into a macro pin has 436.0 ps of slack (the read enable of the chunk read buffer) and
the worst from read data 688.8 ps (the list's state RAM into its next-chunk register). The area
of the macro mode includes 29,936.7 um^2 of macros.

Per-unit figures
----------------

The table of ``tools/synth_table.py``, printed by both targets. A flop, and a macro, belongs to
the unit of its instance path, and every other cell to the unit whose flops or macros it feeds.

``make synth SYNTH_TOP=car_bin_top``:

==============  ==========  =======  ==================  ===============
unit            area (um2)  cells    flops, async reset  flops, no reset
==============  ==========  =======  ==================  ===============
car_bin_regs    1,266.7     7,402    1,355               566
car_bin_bank    267.6       1,463    8                   608
car_bin_front   5,089.2     33,493   648                 6,748
car_bin_walk    4,515.4     29,251   115                 6,878
car_bin_list    11,397.7    70,767   4,203               14,978
car_bin_axi_wr  1,345.5     7,657    67                  2,445
car_bin_replay  3,724.5     23,830   108                 7,037
car_bin_axi_rd  1,040.0     6,659    49                  2,041
between units   231.8       3,323    0                   0
whole design    28,878.5    183,845  6,553               41,301
==============  ==========  =======  ==================  ===============

``make synth-macros SYNTH_TOP=car_bin_top``:

==============  ==========  =======  ==================  ===============  ======
unit            area (um2)  cells    flops, async reset  flops, no reset  macros
==============  ==========  =======  ==================  ===============  ======
car_bin_regs    1,265.8     7,398    1,355               566              0
car_bin_bank    274.1       1,535    8                   608              0
car_bin_front   5,369.6     32,885   653                 6,236            6
car_bin_walk    4,506.8     29,343   115                 6,902            0
car_bin_list    38,693.4    75,709   4,203               16,115           96
car_bin_axi_wr  1,365.7     8,125    67                  2,445            0
car_bin_replay  4,562.7     21,702   120                 6,219            14
car_bin_axi_rd  2,465.8     3,735    61                  1,043            11
between units   320.3       3,788    0                   0                0
whole design    58,824.3    184,220  6,582               40,134           127
==============  ==========  =======  ==================  ===============  ======

RAMs and macros
---------------

Nine RAMs are above 4,096 bits. ``car_ram_1r1w`` tiles each with the macro of least footprint,
and a RAM of several tile rows registers the row of a read to select its data.

.. list-table::
   :header-rows: 1

   * - RAM (instance)
     - unit
     - words x bits
     - macro
     - tiles
   * - ``u_front.u_pass.u_ring``
     - ``car_bin_front``
     - 32 x 256
     - 32x46
     - 6
   * - ``u_list.u_state_ram``
     - ``car_bin_list``
     - 4,096 x 50
     - 128x64
     - 32
   * - ``u_list.g_tail[0].u_tail_ram``
     - ``car_bin_list``
     - 4,096 x 28
     - 128x64
     - 32
   * - ``u_list.g_tail[1].u_tail_ram``
     - ``car_bin_list``
     - 4,096 x 28
     - 128x64
     - 32
   * - ``u_axi_rd.u_chunk_buf.u_ram``
     - ``car_bin_axi_rd``
     - 32 x 258
     - 32x46
     - 6
   * - ``u_axi_rd.u_data_buf.u_ram``
     - ``car_bin_axi_rd``
     - 128 x 258
     - 128x64
     - 5
   * - ``u_replay.u_emit.u_pending.u_ram``
     - ``car_bin_replay``
     - 64 x 76
     - 32x46
     - 4
   * - ``u_replay.u_emit.u_waiting.u_ram``
     - ``car_bin_replay``
     - 64 x 76
     - 32x46
     - 4
   * - ``u_replay.u_emit.u_out.u_ram``
     - ``car_bin_replay``
     - 16 x 258
     - 32x46
     - 6

That is 101 macros of 128x64 and 26 of 32x46, counted in the macro mode's netlist. Every other
RAM and FIFO stays in flops.

Timing closure
--------------

On the commit "Coverage report: the binner's files judged apart from the rasterizer's, each
against the required share" ``make synth SYNTH_TOP=car_bin_top`` missed with WNS -78.8 ps and TNS
-319.6 ps, and the macro mode missed with WNS -1,101.5 ps. Each fix below was followed by new runs
of both targets, and each run moved the worst endpoint to another unit, because the balanced goal
spends any slack that its estimate does not need. The estimate met the clock by 1 to 52 ps in every
run, while the report differed from it by up to 92 ps on carry chains. So the fixes take
the late choice off the carry chain in the RTL, where synthesis cannot undo it, rather than
making room.

- Walk. Synthesis shared the adders that form the left neighbour (from the left, far and lower
  values) behind the move select, which put the move decision in front of a 26-bit carry chain
  (-78.8 ps at ``u_walk.l_q``). The walk now registers the signs of its held values and its
  position tests, so the decision starts from flops, and each add feeds its own sign as well as
  the select. Prep 2 forms the corner offsets, 41-bit differences that missed by 44.8 ps, in
  split form. ``bin_walk.rst`` describes the loop.
- Front clip. The last grid pixel is registered with the frame's copy of the grid, which takes an
  add off the clip (-19.2 ps at ``u_front.rel_x1_q``).
- Replay chunk request. The pool base is chunk-aligned in every configuration that the register
  check accepts, so the address add starts at the chunk bit. The head chunk's address is kept
  beside the bin counter, and the add that remains takes the link chunk from its register
  (-52.5 ps and, after the first change alone, -26.8 ps at ``u_replay.creq_q``).
- Replay read issue. The record and token addresses are registered apart and chosen behind the
  flops. Chosen ahead of them, the two adders were shared behind the kind decode (-76.6 ps at
  ``u_replay.u_emit.iss_req_q``, in a run where that unit had not changed and had 139.9 ps
  before).
- List output. A beat stage sits ahead of the output register, which adds the pool base to the
  registered beat's chunk instead of to the queue head chosen that cycle (-45.0 ps at
  ``u_list.u_out.wr_o``, then 14.3 ps with the add started at the chunk bit). The stage adds a
  cycle of write latency and keeps one beat a cycle.
- Front pass control. The bins of an admitted triangle reach the pending count a cycle later, so
  the admit decision no longer gates that count's adder (-77.3 ps at ``u_front.u_pass.pend_q``
  in the macro mode).
- Macro mode. The first run timed a read address of the tail tables that one gate drove to 64
  macro pins (345 fF, a slew of 4.9 ns), because synthesis leaves the buffer trees to register
  and macro data pins to layout. With those trees built in the macro mode, no path into or out
  of a macro was among the hundred worst of any later run.

The unit testbenches of the walk, the front, the list and the replay (``make unit``), and the
binner's top-level tests smoke, mesh, long_list, overflow_pool and overflow_mix (``make bin``,
whose testbench is not on this branch yet and was run from a scratch copy) passed on the final
RTL. The walk's rates are unchanged from ``bin_walk.rst``, as its cycle behaviour is.

Limits
------

- Hold is not timed by synthesis, and the wires are estimated from fan-out. Layout has not been
  run on the binner.
- Margins move from run to run by up to 220 ps on paths that did not change. The smallest
  margin left is 140.2 ps, but a path with a late choice in front of a long add elsewhere in the
  binner can still come out low after an unrelated edit.
- The chunk slack of the front's pass control is still a loop through the admit decision (slack,
  compare, admit, subtract). It had 28.7 ps in one macro-mode run and is not among the hundred
  worst endpoints of the final runs.
