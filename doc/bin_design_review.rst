Tile binner design review
=========================

The binner's plan was reviewed before design work by a reviewer who had no part in it and who
read the requirements, the rasterizer's architecture and interface, and the binner plan. The
reviewer worked concrete cases through ordinary operation, limits, errors, mode changes and the
budgets. Each row gives the failing case, its severity, the fix now in the design, and the tests
or runs that cover it. Tests named ``binner_*`` run the binner's testbench (``make bin``), tests
named ``sys_*`` the system testbench (``make sys``), ``bin_*`` tests of kind ``top`` the
rasterizer's testbench, and unit names the unit testbenches (``make unit``); all are in
``dv/regress.list`` and run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - B1
     - replay of a mesh with nine or more nonempty bins: the chunk sequencer reserves all 128
       beats of a shared read buffer for eight head chunks, so bin 0's record reads can never be
       issued and no chunk frees its space
     - deadlock
     - two read buffers with their own reservations, 32 beats for chunks and 128 for records and
       tokens; a chunk read asks only for the beats that hold entries, which the tail tables make
       known; the list model includes both read streams
     - ``binner_read100``, ``binner_long_list``, ``binner_perf_replay``, ``sys_mesh_read100``,
       unit ``bin_replay`` (mesh pass at a 100-cycle latency), every one with a cycle watchdog;
       ``model/car_bin_list.m``; proof ``car_bin_axi_rd.sby``
   * - B2
     - frame f replays while frame f+1 bins, and software commits frame f+1's scissor to the
       rasterizer, so every token that frame f still replays takes the new scissor
     - wrong image
     - in tiled use the rasterizer's registers change only while the binner is idle, which its
       ``STATUS`` busy bit shows; a per-draw scissor is not supported in tiled use; both
       interface documents say so
     - ``sys_reg_change`` (register change at the cycle the binner goes idle)
   * - B3
     - a producer token with reserved bit 7 set becomes a bin token, so modes and primitive base
       are not loaded and a random clip applies
     - wrong image, broken existing tests
     - a rasterizer register bit (``BIN_CTRL``), off after reset, enables bin tokens; the binner
       clears bit 7 of every token that it stores and of every token that it reads back
     - ``bin_off``, ``bin_ordinary``, ``bin_random`` (rasterizer, bit 7 random with the enable
       off and on), ``binner_tokens``, unit ``setup_front``
   * - B4
     - the next frame's grid is committed while frame f streams in and overflows; its second pass
       bins with the new grid, and a bank still replaying reads the moved regions
     - wrong image, reads of unwritten memory
     - the committed configuration is copied for a frame at its first beat; every pass, flush,
       check and replay of the frame uses the frame's copy; a commit takes effect at the next
       frame
     - ``binner_commit_mid_frame``, ``binner_cfg_change`` (commit during an overflowing frame
       and during a replay), ``sys_config_commit``
   * - B5
     - a triangle over half of a 64 x 64-bin box: a raster walk of the box lists 2,143 of 4,096
       bins (0.52 a cycle), each evicted line costs two write beats, and the flush of 4,096 bins
       takes 8,192 beats
     - targets missed
     - row-interval walk as in ``car_coarse``; an evicted partial line writes only the beats
       holding new entries; one strobed beat for each end entry
     - ``binner_perf_bin_wide``, ``binner_perf_flush``, unit ``bin_walk`` (rate at least 0.9),
       unit ``bin_list`` (rate and flush of 4,096 bins)

Findings of the protocol models
-------------------------------

The two Murphi models (``doc/bin_model.rst``) were written before the RTL of the bank protocol
and of the per-bin state pipeline. Their findings were folded into the design like review rows.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - M1
     - the replay reads the next bins' head chunks before a list's link has gone out, so the
       continuation chunk arrives behind them in the chunk buffer and its entries are decoded as
       another bin's
     - data corruption
     - chunk reads go out in list order, each continuation read issued from the beat that carries
       the link (interface, "Reads")
     - ``model/car_bin_list.m``; unit ``bin_replay`` (two-chunk list followed by a nonempty bin);
       ``binner_long_list``
   * - M2
     - the list finishes its flush while token 0 of the pass still waits at the write port, so
       the bank sees the flush done before the front closes the pass
     - hang (assertion in the bank) or a bank ready too early
     - the bank records a flush that ends while it is still binning, and moves to draining only
       after the pass closes; the bank becomes ready only when every write of the pass has its
       response
     - ``model/car_bin_bank.m``; ``binner_frames``, ``binner_reset_states``
