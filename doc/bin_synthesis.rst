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

Both runs are of the RTL of this commit, on a machine loaded with other jobs. The per-unit table
of the first mode further down is from the RTL before the list's held triangle entry, the walk's
single next-set select and the one-port tail tables, so its list and walk rows are slightly off.
The table of the macro mode is of this commit.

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
     - 228.3
     - 30,269.5
     - 189,662
   * - ``make synth-macros SYNTH_TOP=car_bin_top``
     - 0
     - 0
     - 85.5
     - 63,963.2
     - 188,669

In the macro mode the worst endpoint at this commit is the job queue of the front's pass
control (``u_front.u_pass.u_jobs.out_q``, from ``u_front.u_pass.beat_valid_q``). The list's state
RAM is 4,096 x 107 since the held triangle entry, 64 macros of 128x64, and each bank's tail table
is on two one-port SRAMs (``car_ram_1rw``, ``fakeram7_2048x39``), which brings the binner to 99
macros.

In the runs before those changes the worst endpoints had +123.0 ps and +64.5 ps of slack. The
worst endpoint of the first run was the front's stage-8 edge value (``u_front.s8_e_q``),
from the edge setup's last stage, and the next is the chunk slack of the front's pass control
(126.3 ps). In the macro mode it is a flag of the list's flush walk (``u_list.walk_stored_q``,
from ``u_list.bank_q``). The walk's worst endpoint has 316.8 ps in the first run and 301.9 ps in
the macro mode.

In the macro mode the paths into the macros and out of their read data are reported apart. The
worst path into a macro pin has 561.0 ps of slack (the read enable of the replay's entry queue,
from ``m_axi_arready_i``) and the worst from read data 847.6 ps (a tail table into the replay's
job queue). The area
of the macro mode includes 29,936.7 um^2 of macros.

Per-unit figures
----------------

The table of ``tools/synth_table.py``, printed by both targets. A flop, and a macro, belongs to
the unit of its instance path, and every other cell to the unit whose flops or macros it feeds.

``make synth SYNTH_TOP=car_bin_top``:

==============  ==========  =======  ==================  ===============
unit            area (um2)  cells    flops, async reset  flops, no reset
==============  ==========  =======  ==================  ===============
car_bin_regs    1,263.3     7,364    1,355               566
car_bin_bank    267.1       1,480    8                   608
car_bin_front   5,086.4     33,624   648                 6,748
car_bin_walk    4,506.8     29,108   115                 6,878
car_bin_list    11,403.2    70,815   4,203               14,978
car_bin_axi_wr  1,347.7     7,654    67                  2,445
car_bin_replay  3,722.7     23,767   108                 7,037
car_bin_axi_rd  1,039.0     6,648    49                  2,041
between units   229.6       3,279    0                   0
whole design    28,865.9    183,739  6,553               41,301
==============  ==========  =======  ==================  ===============

``make synth-macros SYNTH_TOP=car_bin_top``:

==============  ==========  =======  ==================  ===============  ======
unit            area (um2)  cells    flops, async reset  flops, no reset  macros
==============  ==========  =======  ==================  ===============  ======
car_bin_regs    1,266.9     7,401    1,355               566              0
car_bin_bank    270.1       1,513    8                   608              0
car_bin_front   5,350.2     32,468   648                 6,236            6
car_bin_walk    4,513.0     29,327   115                 6,902            0
car_bin_list    43,962.8    81,452   4,219               16,266           68
car_bin_axi_wr  1,360.8     7,729    67                  2,445            0
car_bin_replay  4,538.4     21,849   120                 6,219            14
car_bin_axi_rd  2,466.5     3,753    61                  1,043            11
between units   234.3       3,177    0                   0                0
whole design    63,963.2    188,669  6,593               40,285           99
==============  ==========  =======  ==================  ===============  ======

RAMs and macros
---------------

Nine RAMs are above 4,096 bits. ``car_ram_1r1w`` tiles each with the register-file macro of
least footprint, and a RAM of several tile rows registers the row of a read to select its data.
The two tail tables are one-port RAMs (``car_ram_1rw``) on the platform's 2048x39 SRAM.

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
     - 4,096 x 50 (107 in this commit)
     - 128x64
     - 32 (64 in this commit)
   * - ``u_list.g_tail[0].u_tail_ram``
     - ``car_bin_list``
     - 4,096 x 28, one port
     - ``fakeram7_2048x39``
     - 2
   * - ``u_list.g_tail[1].u_tail_ram``
     - ``car_bin_list``
     - 4,096 x 28, one port
     - ``fakeram7_2048x39``
     - 2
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
-319.6 ps, and the macro mode missed with WNS -1,101.5 ps. After each round of fixes both targets
were run again, and each run moved the worst endpoint to another unit, because the balanced goal
spends any slack that its estimate does not need. The estimate met the clock by 1 to 52 ps in
every run, while the report differed from it by up to 92 ps on carry chains. So the fixes take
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

The unit testbenches of the walk, the front, the list and the replay (``make unit``, and
``make vunit`` for the walk) and the binner's top-level tests smoke, mesh, long_list,
overflow_pool and overflow_mix (``make bin``, whose testbench is not on this branch yet and was
run from a scratch copy) passed on the RTL of these changes. After the last merge of main, which
changed the front's edge stage selects, smoke and ``make vunit`` of the list, the replay and the
front passed again, and both synthesis runs above were repeated. The walk's rates are unchanged
from ``bin_walk.rst``, as its cycle behaviour is.

Limits
------

- Hold is not timed by synthesis, and the wires are estimated from fan-out. The layout of the
  binner's units, with hold timed at both corners, is in ``layout.rst``.
- Margins move from run to run by up to 220 ps on paths that did not change. The smallest
  margin left is 64.5 ps (macro mode), and the same endpoint had 115.7 to 265.1 ps in earlier
  runs. A path with a late choice in front of a long add elsewhere in the binner can still come
  out low after an unrelated edit.
- The chunk slack of the front's pass control is still a loop through the admit decision (slack,
  compare, admit, subtract). It had 28.7 ps in one macro-mode run, and 126.3 ps and 273.7 ps in the
  final runs of ``make synth`` and ``make synth-macros``.
