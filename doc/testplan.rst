Caorle-RAST top-level test plan
===============================

The top-level testbench drives ``car_top`` through its three ports and checks it against the
reference model and scoreboard in ``dv/ref``. It is written from the interface specification
(``doc/interface.rst``) alone. It runs under the team simulator and under Verilator, selects its
test with ``+TEST=<name>`` and prints ``TEST PASSED`` as its last line when every check held.

Testbench
---------

The top module is ``car_tb`` in ``dv/tb/car_tb.sv``. Stimulus generators, the random number
generator, FP32 conversion and the closed-mesh checker are in ``dv/tb/car_tb_pkg.sv``, and the
tests are in ``dv/tb/car_tb_tests.svh``. All stimulus is generated in SystemVerilog, so
``dv/tests/cases/`` holds no files for these tests.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - component
     - behaviour
   * - geometry front end
     - A queue of input beats filled by the generators and sent by a driver that holds each
       beat until it is taken. Modes: back to back, random gaps, and bursts (idle runs of 1 to
       40 cycles, valid runs of 1 to 120). Idle cycles carry random data, ``tuser`` and ``tlast``.
   * - shader-array sink
     - ``m_axis_tready_i`` always high, random (60 % high by default), bursty (runs of 20 to
       400 cycles ready, then as long stalled), held low, or left to a timed trial.
   * - APB host
     - Write and read tasks with byte strobes and random ``pprot_i``. Each access has a setup
       and an access phase, and the access phase is held with address, data and strobes stable
       through every cycle in which ``pready_o`` is low.
   * - timed trial
     - Takes the input, APB and sink ports for one trial and drives them cycle by cycle: a list
       of input beats back to back from a given cycle, one APB access whose access phase is in a
       given cycle, and a sink that is ready in one given cycle only. It records the cycle of
       every input handshake, the APB completion and its read data, the first output handshake,
       and the cycles in which ``irq_o`` rises and falls.
   * - monitors
     - At every edge out of reset, in this order: an accepted input beat goes to
       ``model.push_beat``, a completed ``COMMIT`` write with ``pstrb_i[0]`` and ``pwdata_i[0]``
       goes to ``model.commit``, and an accepted output beat goes to ``sb.out_beat``. A
       reset assertion calls ``model.reset`` and ``sb.flush_reset`` at once.
   * - staging tracker
     - Rebuilds the staged registers and ``IRQ_EN`` from the completed writes, with reset
       values, byte strobes, unused bits and the ``VP_SIZE`` saturation. It supplies the set
       passed to ``model.commit`` and the expected read data.
   * - closed-mesh checker
     - Counts the coverage of every sample of the region's pixels from the quad masks.
   * - watchdog
     - Ends the test with an error when no output beat is valid for 20,000 cycles while the
       scoreboard still expects packets, or when the cycle count passes 2,000,000.

Every test starts with the clock running and ``rst_ni`` asserted asynchronously before the
first edge, and releases it after a clock edge. The testbench never reads a DUT flop or relies
on the DUT's initial values. A random two-state start is given by the simulator options.

Checks made in every test
-------------------------

- The scoreboard compares every output beat with the model, including order, packet framing,
  values and accuracy bounds. At the end, ``sb.outstanding()`` must be 0 and ``sb.errors`` 0.
- After the final drain and 80 idle cycles, the six counters and ``ERR`` read over APB must equal
  the model's, ``STATUS`` must read 0, and ``irq_o`` must equal any bit of the model's ``ERR``
  ANDed with the tracked ``IRQ_EN``.
- Every APB completion is checked for ``pslverr_o`` (unmapped address, or a write to a
  read-only register). Reads of ``ID``, ``COMMIT``, the staged registers, ``IRQ_EN`` and
  unmapped addresses are checked against the tracker.
- Output protocol: ``m_axis_tvalid_o`` holds with stable ``tdata``, ``tuser`` and ``tlast`` while
  stalled; no unknown bits on a valid beat or on the handshake and interrupt outputs; kind 3
  never appears; uv beats only follow a quad beat of the same packet; a token beat has ``tlast``;
  a quad mask is never zero.
- During reset, at every edge and 0.2 ns after the assertion: ``s_axis_tready_o``,
  ``m_axis_tvalid_o``, ``pready_o`` and ``irq_o`` are low.
- From cycle 2 after a reset, an APB access phase with ``pready_o`` low is an error.

Closed-mesh invariant
~~~~~~~~~~~~~~~~~~~~~

A mesh test first drains the block, then records every quad beat until its triangles have
drained. For a region [x0, x1] by [y0, y1] in subpixels, a sample strictly inside must be covered
exactly once, a sample on the region boundary at most once, and a sample outside never. In 1x
mode only mask bit 4p may be set. The meshes are grids with jittered interior vertices (boundary
vertices move only along their edge), with a random diagonal per cell, a random first vertex and
a random winding per triangle, and a shuffled triangle order. Fans use ring points on the
region's boundary and one shared interior vertex. Cull mode is none.

First cycles after reset
~~~~~~~~~~~~~~~~~~~~~~~~

In ``reset_mid`` and ``reset_idle`` the monitor also checks the first two cycles after every
reset, the test's first reset included. Cycle 1 ends at the first edge at which ``rst_ni`` is
high. In cycle 1 ``s_axis_tready_o`` and ``pready_o`` must be low, and in cycle 2 both must be
high. The tests offer an input beat and an APB access in cycle 1 and require both to complete
in cycle 2.

Tests
-----

Counts below are at ``+SCALE=100`` (percent). ``+SCALE`` scales the random item counts and the
performance triangle counts, so the performance figures hold for the requirement only at 100.
``+SEED=<n>`` seeds the stimulus; without it the seed is drawn from the simulator's seed. The
stimulus generator is the testbench's own, so one seed gives the same stimulus under either
simulator, but tests with parallel threads can interleave differently.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - test
     - stimulus
     - direct checks beyond the common ones
   * - ``smoke``
     - Three tokens and four triangles, 1x and 4x, zero to two uv sets.
     - Three token packets, primitives 10, 11, 50 and 51 rendered.
   * - ``mesh_1x``
     - Three meshes in 1x: 12 by 8 cells with 300-subpixel jitter, a fine 24 by 12 mesh of
       cells near one pixel with random input gaps and random backpressure, and a mesh with w
       ratios up to 2^16 and two uv sets under bursty backpressure.
     - Closed-mesh invariant on each.
   * - ``mesh_4x``
     - Meshes in 4x with the default pattern, then with a pattern holding offsets 0 and 255 and
       two samples in one column, then with a random pattern.
     - Closed-mesh invariant on each.
   * - ``fan_vertex``
     - Closed fans whose shared vertex sits on a 1x pixel center, off the grid, and on each 4x
       sample position.
     - Closed-mesh invariant, so the shared vertex is covered exactly once.
   * - ``edges_exact``
     - 1x meshes with every vertex on a pixel center (cells of 2 by 2, 3 by 3, 4 by 2 and 1 by 1
       pixels), and 4x meshes with every vertex on sample s of its pixel, for each s.
     - Closed-mesh invariant with samples exactly on shared edges and vertices.
   * - ``slivers``
     - Meshes 2 to 3 subpixels wide around a row or column of pixel centers, a 400 by 1.8 pixel
       mesh of slivers, 60 random slivers up to 300 pixels long and 0.004 to 1 pixel wide, and 40
       one-subpixel-wide triangles, half of them on a pixel-center column.
     - Closed-mesh invariant on the meshes.
   * - ``zero_area``
     - 40 zero-area triangles (collinear in both vertex orders, two or three equal vertices,
       horizontal) between ordinary triangles, in 4x.
     - ``CNT_CULLED`` rises by exactly 40; none of them renders; every ordinary one does.
   * - ``guard_band``
     - One triangle per case with a vertex x or y of 32767.998046875, 32767.99609375, -32768.0
       and -32768.00390625, and one with both an out-of-band x and a NaN.
     - Rendered or not as the specification says, ``ERR`` equal to 100 or 000 (010 for the NaN
       case), ``CNT_REJECTED`` step.
   * - ``invalid_vertex``
     - 22 cases: NaN and infinity in x, y, z and w; w of +0, -0, a denormal, a negative
       denormal, -1 and the smallest normal; a denormal z; NaN or infinity in a disabled set, in
       set 1 of a one-set draw, in an enabled set, and with ``uv_sets`` = 3.
     - Rendered or not, and ``ERR`` equal to 010 or 000, per case.
   * - ``cull_modes``
     - Every cull mode with both ``front_ccw`` values, two clockwise and two counterclockwise
       triangles each.
     - Culled or rendered from our own 2A sign, and the front bit of rendered quads.
   * - ``clip``
     - Viewport at x 8192 with a requested width of 20,000 (saturates to 16384) and triangles
       across each edge; a scissor staged, then committed without a token, then taken by a
       token; a zero-width viewport, an inverted scissor, and a scissor at the screen corner.
     - Every covered pixel inside the clip rectangle; the staged scissor changes nothing before
       its commit and token.
   * - ``malformed``
     - The two examples of the specification, early ``tlast`` on the first and second beat,
       packets of seven and four beats, a token after one beat, and a token with ``tlast`` low.
     - ID of the next good triangle per case, ``CNT_MALFORMED`` rises by 9, ``ERR`` 001.
   * - ``floor_perspective``
     - Both derivative modes with zero, one and two uv sets: four floors at grazing angles with
       w from 1 to 2^16, 2^12 or 2^8 and the far vertex first in half of them, and 20 random
       triangles with w ratios up to 2^16.
     - Accuracy and LOD statistics from the scoreboard (``SB-STAT`` lines).
   * - ``horizon_4x``
     - 4x, one uv set, both derivative modes: a floor whose far edge (w = 2^16) lies at y = 100.6,
       between the centers and the lower samples of pixel row 100, with the near vertex (w = 1)
       1,000 pixels below, in two vertex orders.
     - Scoreboard bounds at the covered evaluation positions of the horizon row, where a pixel
       evaluated at its uncovered center would fall back to screen-space values.
   * - ``mode_change``
     - 30 random tokens (every field), each followed by 3 to 8 triangles, with bursty
       backpressure and random input gaps, so tokens enter while quads of the previous draw
       wait.
     - Scoreboard only.
   * - ``regs_race``
     - Streaming draws while random staging writes and commits run in parallel; then four
       commit writes timed to complete in the same cycle as a token is accepted.
     - Cover point ``commit_token_collisions``: the monitor counts edges at which a ``COMMIT``
       write completes and a token is accepted, and the test fails when it stays 0. The
       colliding token renders with the old full viewport, the next token's triangle is culled
       by the new 8 by 8 viewport, and the scoreboard checks both against the model.
   * - ``regs``
     - Reset values of every register; unused bits; ``VP_SIZE`` saturation; byte strobes; 40
       random staged writes with read-back at aliased addresses; six unmapped addresses; writes
       to ``ID``, ``STATUS`` and a counter; ``COMMIT`` without ``pstrb_i[0]`` or ``pwdata_i[0]``;
       ``ERR`` write-one-to-clear with zero data and without strobes; ``irq_o`` timing against
       ``ERR`` and ``IRQ_EN``; ``STATUS.busy`` with the output held.
     - Listed values; ``irq_o`` changes exactly one cycle after the register write that causes
       it; ``STATUS`` reads 1 while a quad is held and 0 when idle.
   * - ``reset_mid``
     - Three resets in traffic: with the output held and an APB write in its access phase,
       in the middle of an input packet, and with the sink always ready. A token beat and the
       APB write are held through reset and cycle 1.
     - The first-cycle checks after every reset; the beat is accepted and the write
       completes in cycle 2; ``SC_MIN`` holds the written value; ``CNT_TOKENS`` is 0; traffic
       after the reset is checked in full.
   * - ``reset_idle``
     - Twelve resets of 2 to 6 cycles from idle. Each offers a token beat in cycle 1 (valid from
       the reset or from cycle 1) and an APB read of ``ID`` or write of ``SC_MAX`` with its
       access phase in cycle 1, its setup phase in cycle 1, or none. Ten triangles follow.
     - The first-cycle checks; the beat is accepted and the access completes in cycle 2;
       the read data and ``SC_MAX`` are correct; the common register checks after each reset.
   * - ``err_clear_race``
     - For each ``ERR`` flag, with only its ``IRQ_EN`` bit set, a packet that raises it (one
       vertex beat with ``tlast``, a NaN z, an x of 32768) and a write of one to that bit,
       swept from 1 cycle before to 66 cycles after the beat that raises it. Three more trials
       per flag aim the write at the measured event cycle while the flag is already set.
     - Event cycle from ``irq_o``; ``ERR`` read back against ``err_after`` of the model;
       ``irq_o`` falls two cycles after the clear only when the event came first; the flag is
       set within 64 cycles of its beat.
   * - ``cnt_read_race``
     - For each counter, a read swept from 1 cycle before to 66 cycles after its event: a
       one-quad triangle (``CNT_TRI_IN``), a one-beat damaged packet (``CNT_MALFORMED``), a
       token and a one-quad triangle whose output beat waits until the sink is ready in one
       chosen cycle (``CNT_TOKENS``, ``CNT_QUADS``), a zero-area triangle (``CNT_CULLED``) and
       a triangle with a NaN y (``CNT_REJECTED``).
     - A read up to and including the event's cycle returns the model's count before the
       event, a read more than 64 cycles after a port event returns the count after it, and
       every other read returns one of the two. Prints the last offset with the old count.
   * - ``lod_range``
     - Two uv sets with u and v of magnitude 2^-100, 2^-90, 2^-60, 2^60, 2^62, 2^64, 2^70,
       2^80, 2^90, 2^100 and 2^126, w from 1 to 4, in both derivative modes, four triangles of
       30 to 60 pixels each. For a positive exponent e the coordinates are random in
       [-2^e, 2^e]. For a negative one vertex i gets 2^e (1 + 2i + r) with r in [0, 1), so every
       difference is at least 2^e and the sets of 2^-100 sit on the lower limit of the uv range.
     - Scoreboard bounds; prints every LOD miss and one ``TB-LOD`` line per magnitude and
       mode, and fails when fewer than 99 % of that case's bounded pixels are within 1/32 or
       when the model puts any pixel of it outside the uv range.
   * - ``uv_anchor_span``
     - One set with u = (0, s, -s) on a 40-pixel triangle, so that u2 - u1 = -2s decides the
       side of the limit: s = 1.5 * 2^127 and 2^127 (outside) and 2^127 - 2^103, where u2 - u1
       is the largest finite FP32 value (inside). Each with the smallest w at vertex 0 and at
       vertex 1, in both derivative modes.
     - Scoreboard bounds inside the range and finite u and v outside it; one ``TB-SPAN`` line
       per case. A case that the model places on the other side of the uv bound fails the
       test. In quad-difference mode the product
       condition also takes the LOD bound from a few helper-pixel quads of the inside case
       (4 of 796 pixels with seed 26).
   * - ``uv_helper_span``
     - One set in both derivative modes. The review's triangle 0.4 pixel wide (apex at
       (100.5, 99), base along y = 101 from x = 100.5 - 51/256 to 100.5 + 51/256, where 100.3
       and 100.7 snap), with u = (0, d, d): the control d = 1.875, the review's d = 1.875 * 2^126
       of row D2, and d with the largest product b_i d at the helper pixel (101, 101) a factor
       2^-12 below and above 2^128. Then a base 20 pixels wide, where no \|b_i\| exceeds 1.3, with
       u = (c, c + 2^126, c + 2^126) and c chosen so that u at every helper pixel of row 101 is
       2^128 (1 - 2^-12) and 2^128 (1 + 2^-12). Last, the narrow triangle with
       u = (2^127, 2^127 + d, 2^127 + d) and d = 0.3 * 2^128, inside the range although
       u_A + b_R d at the helper pixel exceeds the FP32 range.
     - Scoreboard bounds; one ``TB-HELPER`` line per case. In quad-difference mode the
       review's case, the product above 2^128 and u above 2^128 must fall outside the range for
       the LOD, and every other case, analytic mode included, inside.
   * - ``uv_tiny``
     - One set, four triangles of 30 to 60 pixels per case: u = (0, 2^-100, 0) and
       v = (0, 0, 2^-100), the smallest nonzero set inside the range; the review's set of row D3
       with a difference of 2^-127; u = (0, 2^-110, 2^-99), outside by its difference of 2^-110
       alone; and u = (2^-101, -2^-101, 2^-101), outside by its largest coordinate alone.
     - Scoreboard bounds inside the range and finite u and v outside it; one ``TB-TINY`` line
       per case.
   * - ``uv_mixed_sets``
     - Two sets, four triangles of 30 to 60 pixels per case, w = (1, 2^16, 2^16): set 0 with
       u = (0, s, -s) and v = (0, -s/2, s). With s = 2^-99, whose smallest difference is exactly
       2^-100, beside an ordinary set 1 and beside a set 1 that spans 2^127; with the review's
       s = 2^-106 of row D4, outside the range, beside the span of 2^127.
     - Scoreboard bounds on each set inside the range; one ``TB-MIXED`` line per case and set,
       from the scoreboard's counts of that set. Set 1 must be inside in every case.
   * - ``random``
     - 1500 items: tokens with every field random, small and medium triangles with random z, w
       (ratios up to 2^16), u and v, slivers, guard-band and invalid triangles, damaged packets
       and small meshes; sink and driver modes change every 50 items; in parallel, staging
       writes, commits, ``ERR`` and ``IRQ_EN`` writes and random reads.
     - Scoreboard and the common checks.
   * - ``perf_single``
     - 10,000 triangles each covering one quad, back to back, sink always ready, in 1x and 4x
       with zero, one and two uv sets.
     - Prints ``PERF single``; fails when a no-uv mode needs more than three cycles a triangle.
   * - ``perf_large``
     - 100 triangles of 64 to 80 pixels and 100 of 64 to 1024 pixels per mode, 1x and 4x, zero
       to two uv sets, sink always ready.
     - Prints ``PERF large``; fails when a no-uv mode gives fewer than 0.9 quads a cycle.
   * - ``perf_tokens``
     - 1000 tokens back to back, sink always ready.
     - Prints ``PERF tokens``; fails below one token a cycle at the input.

Edge cases
----------

These tests aim at corners that the tests above reach rarely or not at all. Where they check
coverage or quad counts directly, the expected value is our own count from the edge functions and
the top-left rule, independent of the model, and the scoreboard checks the same beats against the
model as well. Each prints a ``TB-CHECKS`` line with its count of direct checks.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - test
     - stimulus
     - direct checks beyond the common ones
   * - ``fill_rect``
     - Rectangles as two triangles (random diagonal, first vertex and winding) with every edge on
       a sample line or one subpixel off it, in 1x, 4x with the default pattern and 4x with
       offsets 0, 1, 128, 254 and 255: at tile and quad borders over the full surface, one
       subpixel wide or high, across viewports one or five pixels wide or high (the last at
       origin 16383), under one-pixel scissors at the far edge of the largest viewport, under bin
       clips at the far edge, and band-sized rectangles reaching a small scissor.
     - Every sample of the rectangle's pixels within the clip is covered exactly once when it
       lies in the half-open rectangle and never otherwise; nothing is covered elsewhere.
   * - ``w_scale``
     - Two uv sets, 1x and 4x, both derivative modes: triangles whose w share a scale 2^k, for k
       from -126 to 111, with ratios of 1, up to 2^8, up to 2^16 and exactly 2^16, and z of
       magnitude 1, 10^30, 10^-30 and 10^20.
     - Scoreboard bounds; a ``TB-WSCALE`` line per scale and mode.
   * - ``depth_range``
     - 1x and 4x triangles with z near the top of the FP32 range: all three of one sign with
       finite differences, z_1 - z_0 or z_2 - z_0 beyond the FP32 range, and random z in
       [-3e38, 3e38].
     - Scoreboard depth bound and finite values at every pixel; a ``TB-DEPTH`` line per case.
   * - ``pre_token``
     - After a reset, a committed 4 by 4 viewport, scissor, sample pattern and ``BIN_CTRL``
       before any token, then triangles, then a token; the same after a second reset; a reset
       with a viewport staged and a commit after it.
     - The triangles before the token use the reset registers, 1x and IDs from 0; the token's
       draw uses the committed set; ``CNT_CULLED`` unchanged.
   * - ``prim_wrap``
     - Tokens with bases 0xfffffffe and 0xffffffff, a damaged packet of six beats, a token
       inside a packet and a bin token inside a packet, all across the ID wrap.
     - IDs of the rendered triangles and of the next good triangle after each damaged packet.
   * - ``cull_zero``
     - Every cull mode with both ``front_ccw`` values: clockwise and counterclockwise triangles,
       collinear, repeated and snapped-equal vertices, 2A of +1 and -1, and long slivers.
     - Culled or rendered and the front bit from our own 2A; ``CNT_CULLED`` step equal to our
       own count.
   * - ``lod_clamp``
     - Two uv sets on 2^15 textures, 1x and 4x, both derivative modes: set 0 spans 2^127 over 6
       to 12 pixels, set 1 is constant.
     - Scoreboard bounds; in analytic mode at least 99 % of covered pixels of set 0 within 1/32
       of the top clamp 0x7fff.
   * - ``sink_pulses``
     - 150 items of tokens (some back to back), triangles and damaged packets with tokens on
       either side, under a sink that alternates single-cycle ready pulses, stalls of 200 to
       1,500 cycles, ready toggling every cycle and ready bursts, with staging writes, commits,
       ``IRQ_EN`` and ``ERR`` writes in parallel.
     - ``STATUS.busy`` reads 1 while a beat is held for 20 cycles or more.
   * - ``commit_stall``
     - With the sink stalled: a token and a triangle, then a commit of a small viewport, scissor
       and random pattern, the same triangle without and with a new token, and a staged but
       uncommitted viewport before a further token.
     - Quad count of each triangle equal to our own count under the set its token took.
   * - ``framing_fuzz``
     - 600 items: good triangles, ordinary tokens with ``tlast`` random, bin tokens and runs of
       one to four vertex beats with random ``tlast``, with ``BIN_CTRL`` switched on and off,
       random input gaps and random backpressure.
     - Scoreboard; cover of damaged packets and bin tokens.
   * - ``far_interp``
     - Two uv sets, both derivative modes, w ratios up to 2^16: triangles near the far corner of
       the largest viewport and band-sized triangles seen through scissors of 4 to 24 pixels.
     - Scoreboard bounds.
   * - ``snap_ties``
     - Rectangles in 1x and 4x whose edges lie a quarter, a half or three quarters of a subpixel
       from a sample line, below 16384 pixels, and a half subpixel from it beyond, where FP32
       holds no finer step.
     - The coverage check of ``fill_rect``, with the rectangle snapped by our own
       round-to-nearest-even, so a tie rounded up or away from zero is caught.
   * - ``reset_packet``
     - One or two vertex beats of a packet accepted, with the sink ready or stalled, then a reset
       of 2 to 6 cycles; after it either the rest of the old packet and a triangle, or a whole
       triangle.
     - The rest of the old packet is one damaged packet (``CNT_MALFORMED`` 1, next good ID 1),
       otherwise the triangle gets ID 0 and ``CNT_MALFORMED`` stays 0.
   * - ``reset_short``
     - Six resets held low over exactly one rising edge: from idle, after a partial packet, and
       with the output held, each followed by a token and 20 triangles.
     - The first-cycle checks of ``reset_mid`` after each of them and the common register
       checks; the simulation must end without an error, the design's own assertions included.
   * - ``status_lag``
     - 40 trials, sink always ready: a token, a triangle, or a token and a one-quad triangle with
       two uv sets; then a token held at a stalled output.
     - ``STATUS`` reads 0 in a read that completes 9 to 18 cycles after the last output beat of
       an idle block, and 1 while the token is held.

Bin tokens
----------

A tile binner replays each bin behind a bin token, and the block clips the bin's triangles to
the bin rectangle while the committed ``BIN_CTRL`` enable is set. The model keeps the enable of
the committed set and of each token's snapshot, and the bin clip, and applies the rules of the
interface specification (section "Bin token"): a bin token loads the clip and takes the
snapshot but keeps the draw modes and the ID counter, an ordinary token under an enabled
snapshot keeps the clip, and any token under a disabled snapshot turns it off. The staging
tracker follows ``BIN_CTRL`` like the other staged registers and passes the committed enable to
``model.commit``.

The monitor keeps its own record of the clip as seen at the output. It notes for every accepted
token whether it is a bin token, from the enable committed before that edge, and takes the record
when the token packet leaves. Every covered pixel of a quad that leaves while the clip is on must
lie inside the rectangle of the last bin token before it. This check runs in every test.

Bin tokens are built in two ways. A binner-like token has every field that the block ignores at
zero apart from the flags, the bin index, the frame and the pass, which are random. A noisy token
has random bits everywhere except bit 7 and the four edges, so the check also covers the bits that
the specification marks as zero and ignored.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - test
     - stimulus
     - direct checks beyond the common ones
   * - ``bin_mesh``
     - Closed meshes and fans in 1x and 4x (default and random pattern), each replayed bin by bin
       over a grid with bins of 16 by 16, 16 by 8, 11 by 5, 32 by 16, 16 by 32 and 7 by 9 pixels,
       with its origin on odd pixels in all but the first. Three replays: every triangle to every bin behind the bin
       token alone, so the IDs run on across bins; only the triangles whose box touches the bin,
       each behind an ordinary token with its immediate-mode ID where the IDs are not
       consecutive, as the binner sends them; and the second with the same bin token repeated or
       an ordinary token inserted between triangles.
     - Closed-mesh invariant over all bins of a mesh, so a sample on a bin edge is covered exactly
       once; cover of quads under a bin clip.
   * - ``bin_clip``
     - A triangle under a bin over it, a one-pixel bin, bins with x1 = x0 and y1 < y0, and a bin
       over the whole screen; then 80 bins of random position and size (one in five empty), each
       with two to five random triangles around its edges, half of them noisy, with ordinary
       tokens among them, under the full viewport and under a viewport and scissor that cut the
       bins.
     - Rendered or not per directed case, one quad for the one-pixel bin, the same quads under
       the screen bin as under the triangle's bin; the model's bin token count equals the
       monitor's; cover of empty bins.
   * - ``bin_ids``
     - An ordinary token with 4x and two uv sets, then triangles before, between and after bin
       tokens (two bin tokens back to back among them), an ordinary token under a narrow bin, and
       the interface's damaged-packet example with a bin token in place of the token.
     - IDs 7000 to 7006 rendered in sequence, the triangle outside the narrow bin culled, the
       ordinary token loads its ID, two uv beats per quad throughout, and the next good triangle
       after the split packet gets n + 2.
   * - ``bin_off``
     - Enable off: 30 random tokens with bit 7 random and a rectangle of at most 3 by 3 pixels in
       the bin token's edge fields, each followed by four triangles, and a mesh behind a token
       with bit 7 set.
     - Every triangle rendered with its token's ID, the closed-mesh invariant, no token taken as
       a bin token.
   * - ``bin_ordinary``
     - Enable on: 60 tokens with every bit random, so that bit 7 decides their kind, half of the
       bin tokens with a rectangle near the triangles, each followed by two to eight triangles,
       under bursty backpressure.
     - Scoreboard; cover of both token kinds and of quads under a bin clip.
   * - ``bin_enable``
     - ``BIN_CTRL`` staged but not committed, committed between tokens, and cleared by a commit
       while the clip is on; then eight commits of a changed enable timed to complete at the edge
       that accepts a bin token, alternately enabling and disabling.
     - Quad counts show that the clip changes only at a token and by that token's own snapshot;
       at a same-edge commit the token is a bin token exactly when the enable was set before the
       write (otherwise it loads its edge fields as the ID base); cover of same-edge commits.
   * - ``bin_random``
     - The ``random`` item mix with a bin token as 8 % of the items, while ``BIN_CTRL`` writes with
       random strobes (the enable set in 70 % of them), staging writes and commits run in
       parallel until the last item is queued.
     - Scoreboard and the common checks; cover of bin tokens.
   * - ``perf_bin_tokens``
     - 1000 noisy bin tokens back to back with the enable on, sink always ready.
     - Prints ``PERF bin_tokens``; fails below one token a cycle at the input.

The ``regs`` test also checks the reset value, unused bits and byte strobe of ``BIN_CTRL``.

Performance measurements
------------------------

The figures are measured by ``make top TEST=perf_single``, ``make top TEST=perf_large`` and
``make top TEST=perf_tokens``.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - figure
     - window
     - requirement
   * - ``cycles_per_tri``
     - From the edge that accepts the first input beat of the mode's triangles to the edge that
       accepts the last, inclusive, divided by the triangle count.
     - 3.0 or less in the no-uv modes; the uv modes are reported only.
   * - ``quads_per_cycle``
     - Quad packets sent, divided by the cycles from the first quad beat to the last,
       inclusive.
     - 0.9 or more in the no-uv modes. With one or two uv sets the 256-bit port caps the rate
       at 0.5 or 0.33, so these are reported only.
   * - ``tokens_per_cycle``
     - Accepted token beats, divided by the cycles from the first to the last.
     - 1.0.

Readings of the specification
-----------------------------

Where the specification leaves a choice, we test this reading:

- The ``VP_SIZE`` saturation applies to each 15-bit field after the byte lanes are merged.
  Only ``regs`` (full-word writes) and ``random`` (random strobes) depend on this.
- A ``COMMIT`` write sets the committed set at its completing edge, so a token accepted at the
  same edge takes the set from before the write.
- A counter's event is the handshake it counts where one exists at the ports: the accepted
  ``tlast`` beat of the triangle or damaged packet for ``CNT_TRI_IN`` and ``CNT_MALFORMED``,
  and the output beat taken for ``CNT_QUADS`` and ``CNT_TOKENS``. A read completing in that
  cycle or earlier must return the count before the event.
- A flag's event cycle is the cycle at whose end ``ERR`` would be set, two cycles before
  ``irq_o`` is first high with the flag enabled.
- ``irq_o`` changes at the edge after the one at which ``ERR`` or ``IRQ_EN`` changes.
- A u or v equal at all three vertices is that value at every pixel, because the barycentrics sum
  to one. The model uses the value itself, so the exact derivatives are zero and the LOD of a
  set with constant u and v is -128. Evaluating the weighted sum in double precision instead
  gives derivatives of rounding size and a LOD near -40 to -90.

Not covered
-----------

- The cycle in which ``CNT_CULLED`` or ``CNT_REJECTED`` counts is not visible at the ports,
  so ``cnt_read_race`` sweeps those reads over every cycle from the ``tlast`` beat to 64 cycles
  after it, and cannot tell which read met the count in its cycle. The same holds for the
  cycle in which ``CNT_TRI_IN`` and ``CNT_MALFORMED`` count after their beat: a read of the
  old value in the counting cycle and a read of the new value one cycle earlier look the same.
- In ``err_clear_race`` the trials with the flag already set cannot see the event on
  ``irq_o``, so they rely on the event latency measured by the sweep, which must be the same
  in every trial of that flag.
- The 64-cycle bound on flag and counter visibility is checked only at idle points, not cycle
  by cycle. The 8-cycle bound on ``STATUS.busy`` is checked by ``status_lag`` after output beats
  only, since the cycle in which a culled, rejected or damaged input is discarded is not visible.
- Counter wrap at 2^32.

Known issues
------------

- Under Verilator (``make vtop``), whose flops start from random values, ``SIM_SEED=7``, 8 and 11
  stop ``smoke`` at time 0, before the first reset, on a unique-case assertion with multiple
  matches in ``car_setup_edge``. Seeds 1 to 6, 9, 10 and 12 pass. The simulator's runs are not
  affected.

``reset_short`` found that the skid assertion of ``car_setup_front`` fired on a reset held low
over a single rising edge. The assertion now also requires the reset to be high at the sampled
edge, as the binner's copies of it already did, and the test passes.

Testbench cover points
----------------------

These are counted by the testbench, and the test fails when one is never hit.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - test
     - cover point
     - situation
   * - ``regs_race``
     - ``commit_token_collisions``
     - a ``COMMIT`` write completes at the edge that accepts a token
   * - ``err_clear_race``
     - same-cycle clears, per flag
     - the write of one to the flag completes in its event cycle
   * - ``cnt_read_race``
     - same-cycle reads, per counter
     - a read of ``CNT_TRI_IN``, ``CNT_MALFORMED``, ``CNT_TOKENS`` or ``CNT_QUADS`` completes
       at the edge of its event
   * - ``cnt_read_race``
     - read offsets of ``CNT_CULLED`` and ``CNT_REJECTED``
     - a read completes at every offset from 0 to 64 cycles after the ``tlast`` beat
   * - ``reset_mid``, ``reset_idle``
     - ``reset_cycle_checked``
     - cycles 1 and 2 were checked after every reset of the test, the first included
   * - ``uv_anchor_span``, ``uv_helper_span``, ``uv_tiny``, ``uv_mixed_sets``
     - both sides of the uv range
     - at least one case has every covered pixel and set inside the range, and at least one has
       covered pixels outside it (for ``uv_helper_span``, the LOD bound in quad-difference
       mode, and for ``uv_mixed_sets``, set 0). Every case must also land on the side it was
       written for.

RTL cover points
----------------

The cover points of this plan are also the cover properties in the RTL, one for each situation that
a test must reach. ``make coverage`` collects them with line and branch coverage over every test
of the regression and fails when any of them is never hit.

.. list-table::
   :header-rows: 1

   * - module
     - cover point
     - situation
   * - ``car_setup_front``
     - ``slot_stall_c``
     - a kept triangle waits because every triangle slot is in use
   * - ``car_setup_front``
     - ``token_full_stall_c``
     - a token waits for space in the token FIFO
   * - ``car_setup_front``
     - ``malformed_seen_c``
     - a damaged packet is detected
   * - ``car_setup_front``
     - ``input_refused_c``
     - the input stream is held off
   * - ``car_setup_weight``
     - ``out_stall_c``
     - the triangle record waits for coarse
   * - ``car_setup_weight``
     - ``entry_blocked_c``
     - a triangle is held by the three-cycle interval
   * - ``car_coarse``
     - ``backpressure_c``
     - fine holds off a tile item
   * - ``car_coarse``
     - ``end_item_c``
     - a kept triangle without a tile sends an end item
   * - ``car_coarse_prep``
     - ``sample_inside_box_c``
     - a best sample lies inside the sample box (4x)
   * - ``car_coarse_test``
     - ``mask_empty_c``
     - a tile passes the reject test with an empty quad mask
   * - ``car_coarse_walk``
     - ``jump_c``
     - the walk jumps back right of the row start
   * - ``car_coarse_walk``
     - ``row_saved_c``
     - a row starts from saved values
   * - ``car_coarse_walk``
     - ``stop_left_c``
     - the left search stops on a monotone reject before the box edge
   * - ``car_fine``
     - ``skid_full_c``
     - the input skid buffer holds a second tile
   * - ``car_fine_test``
     - ``test_full_step_c``
     - sixteen tests all pass in a tile that is not accepted
   * - ``car_fine_test``
     - ``test_empty_step_c``
     - a tested step has no covered sample
   * - ``car_fine_walk``
     - ``walk_empty_tile_c``
     - a tile has no step to test
   * - ``car_fine_pack``
     - ``absorb_c``
     - the held quad is replaced by a later quad of its primitive
   * - ``car_fine_pack``
     - ``end_from_close_c``
     - a primitive without quads becomes an end item
   * - ``car_fine_pack``
     - ``skid_used_c``
     - the output skid register is used
   * - ``car_bary``
     - ``fallback_pixel_c``
     - a pixel falls back to screen-space barycentrics
   * - ``car_bary``
     - ``token_written_c``
     - a token beat is written to the quad queue
   * - ``car_bary``
     - ``end_passed_c``
     - an end item passes to lod
   * - ``car_lod``
     - ``two_sets_c``
     - a quad with two uv sets takes its second cycle
   * - ``car_lod``
     - ``quad_mode_c``
     - quad-difference derivatives are used
   * - ``car_lod``
     - ``fallback_c``
     - analytic derivatives at a fallback pixel
   * - ``car_lod``
     - ``end_item_c``
     - an end item frees its slot
   * - ``car_lod``
     - ``token_item_c``
     - a token passes lod
