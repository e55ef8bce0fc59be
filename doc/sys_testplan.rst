Tiled system test plan
======================

The system testbench runs the tile binner (``car_bin_top``) into a rasterizer (``car_top``) with
bin tokens enabled, and feeds the same input to a second rasterizer alone, in immediate mode.
Tiling must not change the picture, so we compare the two rasterizers' outputs quad by quad. The
testbench is ``car_sys_tb`` in ``dv/sys/car_sys_tb.sv`` with its tests in
``dv/sys/car_sys_tests.svh``, and is written from the two interface specifications
(``doc/interface.rst`` and ``doc/bin_interface.rst``). It runs under the simulator
(``make sys TEST=<name>``) and Verilator (``make vsys TEST=<name>``), and prints ``TEST PASSED``
as its last line only when every check held.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - component
     - behaviour
   * - stimulus
     - The generators of ``dv/tb/car_tb_pkg.sv`` (meshes, fans, random triangles, slivers) write
       into one queue, which is copied to the binner's input and to the immediate rasterizer's
       input. Only the binner gets the frame-end beats, with random ``tdata``, ``tuser[0]`` and
       ``tlast``. Every token has a random bit 7, which the binner must clear and immediate mode
       ignores. The stimulus has no damaged packet, and its primitive IDs are unique over the
       test, so an ID names one triangle and its frame.
   * - drivers
     - One per input, each holding a beat until it is taken, with random gaps where a test asks
       for them. A hold entry in both queues stops both drivers at a frame boundary until the test
       has changed registers.
   * - sinks
     - Each rasterizer's output is ready with a percentage that the test sets.
   * - memory
     - The binner's memory model (``dv/bin/car_bin_mem_model.sv``) in its random timing mode, or
       the mode given by ``+MEM``. Its pass and region checks are off (see Not covered).
   * - APB hosts
     - One per block. The binner's configuration and both rasterizers' viewport, scissor,
       pattern and ``BIN_CTRL`` are tracked from our own writes and commits.
   * - models
     - Each rasterizer has its own reference model and scoreboard from ``dv/ref``. The tiled one
       is fed the stream that the binner actually sent it, with ``BIN_CTRL`` enabled, so every
       tiled output beat is also checked against the specification on its own.

Every test sets the binner's grid equal to both viewports, enables bin tokens in the tiled
rasterizer only, and drives one reset at the start.

Checks
------

The comparison of the two modes is made per primitive, so overlapping triangles are told apart.

- Coverage: every sample that immediate mode covers for a primitive is covered exactly once for
  that primitive in tiled mode, and tiled mode covers no other.
- Values: for every pixel with a covered sample in a tiled quad, the immediate quad of the same
  primitive and position has the same coverage bits of that pixel and bit-identical b1, b2 and
  depth. We require identity rather than the accuracy bound, because a pixel's values depend only
  on the triangle and the pixel's evaluation position, and tiling changes neither.
- Bin rectangle: every covered pixel of a tiled quad lies inside the rectangle of the last bin
  token before it on the tiled output, and the quad's primitive belongs to that token's frame.
  A tiled quad before any bin token or after a frame-end token fails.
- Order: within one bin token's span, the primitives of the tiled quads never go back in
  submission order.
- Bin tokens on the tiled input: each rectangle equals the rectangle of its bin index in the
  grid that its frame took at its first input beat, the last column and row cut at the grid
  edge; the index lies inside that grid; the bits that the binner sends as zero are zero; a
  frame-end token has no bin, the last-pass flag and neither the first-pass nor the empty flag,
  and carries the number of the frame it ends. Stored tokens arrive with bit 7 clear,
  which the tiled scoreboard would otherwise report.
- Both scoreboards end with nothing outstanding and no mismatch, and both rasterizers'
  ``CNT_TOKENS``, ``CNT_QUADS``, ``CNT_CULLED``, ``ERR`` and ``STATUS`` match their models.
- The binner ends idle, with ``CNT_FRAMES`` equal to the frames sent, one frame-end token per
  frame on the tiled stream, and ``ERR`` bits 2 to 0 equal to the immediate model's (bits 6 to 3
  zero). Where no scissor was used, the binner's ``CNT_TRI_IN``, ``CNT_CULLED`` and
  ``CNT_REJECTED`` equal the immediate model's counts, since the grid is the viewport.
- A cycle watchdog fails the test at 200,000 plus 20,000 per percent of ``+SCALE`` cycles, and
  when no handshake happens on any stream or memory channel for 50,000 cycles while beats or
  packets are outstanding.

Tests
-----

The default grid is 320 by 200 pixels at (13, 7) with bins of 32 by 16, so the last bin row is
cut. Counts are at ``+SCALE=100``.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - test
     - stimulus
     - direct checks beyond the common ones
   * - ``sys_smoke``
     - One token and 20 random triangles, one frame.
     - None.
   * - ``sys_mesh``
     - Grid at (37, 21) with bins of 16 pixels, so bin edges fall on odd pixels and split quads.
       1x and 4x meshes and fans, meshes across the grid's edges, two frames back to back, with
       input gaps and backpressure.
     - None.
   * - ``sys_slivers``
     - Sliver meshes 2 to 3 subpixels wide along a pixel-center row and column, 60 random
       slivers up to 300 pixels long, and 40 one-subpixel-wide triangles in 4x.
     - None.
   * - ``sys_large``
     - Grid of 512 by 384 with bins of 64 by 64 pixels: eight triangles of 2,000 to 20,000
       pixels, one triangle far larger than the grid with its vertices thousands of pixels
       outside it, and four more in 4x.
     - None.
   * - ``sys_modes``
     - 24 draws with every token field random (1x and 4x, every cull mode and winding, zero to
       two uv sets, both derivative modes), each of three to eight triangles, IDs starting up to
       three past the last.
     - None.
   * - ``sys_id_gaps``
     - 12 draws of ten triangles: zero area, random winding (culled by facing under some
       modes), outside the grid, a NaN z, an x of 32768 and ordinary triangles, under cull modes 0 to 2, with ID bases up
       to nine past the last.
     - The binner's culled and rejected counts and ``ERR`` against the immediate model.
   * - ``sys_frames``
     - Five frames back to back on a 256 by 256 grid with bins of 32, each a random draw of 15
       triangles and a mesh, one frame with a second draw.
     - One frame-end token per frame.
   * - ``sys_overflow``
     - 24 records, three tokens and a pool of twice the bins plus eight chunks a bank: two frames
       of 80 and 60 triangles in draws of ten, one in five of them 2,000 to 12,000 pixels.
     - At least two passes ended by an overflow.
   * - ``sys_reg_change``
     - Row B2 of the tile binner design review. Four frames. Between frames the scissor (on and off in turn, at random edges) and the
       sample pattern change in both rasterizers. The immediate rasterizer commits once its input
       reaches the frame boundary; the tiled one commits right after a read of the binner's
       ``STATUS`` shows ``busy`` low, and only then does the next frame enter the binner. Both
       sinks are ready 35 % of the time, so the last beats of a frame wait in front of the tiled
       rasterizer.
     - The tiled commit completes at most four cycles after that read.
   * - ``sys_config_commit``
     - Row B4 of the tile binner design review. Frame A overflows under configuration C1. C2, with another grid, bin size and regions
       laid over C1's, is committed once a pass of A has ended and before A's frame-end beat. C3,
       again different and over C1's regions, is committed while a bank replays after A has
       ended. Then the viewports follow C3's grid at the binner's idle point, and frame B
       overflows under C3.
     - A took C1 and B took C3 at their first beats; C2 was committed between a pass end and
       A's frame end, and C3 while ``STATUS`` showed a bank replaying; at least one overflow
       pass; every bin token of A has C1's rectangles and every one of B has C3's.

The regression runs every test once with the memory's random timing, ``sys_frames`` with its
bursty timing (``+MEM=2``), and ``sys_mesh`` a second time with 100-cycle reads (``+MEM=3``,
``sys_mesh_read100``, for row B1 of the review).

Not covered
-----------

- The memory model's pass and region checks are off, because they need the binner's reference
  model to open and close passes. The binner's own testbench runs them. A write or read outside
  the regions would still show here only as wrong output.
- Damaged packets and frame-end beats inside a triangle packet are not sent, because the
  immediate rasterizer has no frame-end beat to compare with. The binner's testbench covers
  them.
- Write and read faults of the memory, and resets in traffic, are left to the binner's testbench.
- uv values and the LOD are compared only against each rasterizer's model, not between the
  modes, because quad-difference derivatives use neighbouring pixels that a bin edge can cut
  from a quad.
- The binner's performance is not measured here.

Known issues
------------

- Under Verilator, which starts every flop from a random value, some seeds stop at time 0,
  before the first reset, on a unique-case assertion in ``car_setup_edge`` (multiple matches).
  ``make vsys TEST=sys_smoke`` stops this way with the default ``SIM_SEED=1`` and passes with
  ``SIM_SEED=5``. The rasterizer's own testbench shows the same under ``make vtop`` with
  ``SIM_SEED=7``, on the RTL before and after bin tokens.
