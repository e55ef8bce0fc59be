Reference model and scoreboard
==============================

Every output beat of Caorle-RAST is checked against a single transaction-level reference
model, written from the Caorle-RAST interface specification alone. The model and the
scoreboard live in ``dv/ref/`` as the package ``car_ref_pkg``. The testbench feeds the model
every accepted input beat and every commit of the register set, and feeds the scoreboard every
accepted output beat. Nothing in the model is taken from the RTL, apart from the type and width
definitions of ``car_pkg``. The reset values and the sample pattern from ``car_pkg`` are checked
against the register map by the model's self-test.

Model
-----

The model keeps the register-visible state that the input stream changes and a queue of
expected output items, one per token and one per kept triangle that covers at least one sample.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - call
     - effect
   * - ``reset()``
     - counters, error flags, the primitive ID counter, the parser, the draw state and the
       committed register set return to their reset values, and the expected queue is emptied
   * - ``commit(regs, bin_en)``
     - the committed register set becomes ``regs`` (a viewport size above 16384 is stored as
       16384) with the ``BIN_CTRL`` enable ``bin_en``; tokens accepted later snapshot it
   * - ``push_beat(data, token, last)``
     - one accepted input beat, in acceptance order
   * - ``clear_err(mask)``
     - software wrote ones to ``ERR``
   * - ``err_after(start, events, event_cycle, clear, clear_cycle)``
     - returns ``ERR`` after flag events and a write-one-to-clear at the given cycles, where an
       event in the same cycle as the clear keeps its bit set

The testbench calls ``push_beat`` before ``commit`` for the same clock edge, so a token accepted
in the cycle in which a commit completes takes the old set.

A token whose snapshot has the enable set and whose bit 7 is set is a bin token. It takes the
snapshot and loads the bin clip from its edges, and leaves the draw modes and the primitive ID
counter as they were. Any other token loads both, keeps the bin clip when its snapshot has the
enable set and turns it off when not. The bin clip is intersected with the viewport and the
scissor in the box test. ``bin_tokens`` counts the bin tokens taken.

Triangles are handled in this order: parsing and primitive IDs, rejection (invalid vertex before
guard band), snapping, orientation and zero area, facing, the pixel box against the clip
rectangle, and coverage. Snapping is done on the FP32 bits in integers, with ties to even.
Edge functions, the top-left rule and every coverage decision use exact 64-bit integers, which
hold the 50-bit edge values with margin.

Coverage is found one span per pixel row and sample. The sign of an edge's alpha decides
whether the edge bounds the span on the left or on the right, and the bound is an exact floor
or ceiling division. The cost is one step per row and sample plus one per covered sample. The self-test compares the spans with a
per-sample test on 300 random triangles.

Interpolated values are not stored. When a quad arrives, the model evaluates its four pixels
from the triangle in double precision, following the formulas of the specification: the
evaluation position, b0 to b2 with the fallback to E/2A where S is not positive, depth, u and v
of each enabled set, the derivatives in the draw's mode scaled to texels, and the clamped LOD.

Scoreboard
----------

Output beats are assembled into packets by ``tlast``. A quad or token beat that arrives while
a packet is open, a third beat without ``tlast``, a uv beat outside a quad packet and a beat of
kind 3 are each reported, and assembly resynchronizes on the next beat.

The following are compared exactly:

- beat kinds, ``tlast`` placement and the beat count of each packet,
- qx, qy, the coverage mask, the primitive ID and the front bit,
- ``prim_last``, which must be set on the quad packet that completes its primitive's set as
  received and clear on every other,
- the uv set index of each uv beat (set 0 first) and the zero bits ``tuser[207:67]``,
- the token payload, and ``tuser`` of a token beat (kind 2, all else zero),
- the absence of X or Z on any bit of an accepted beat.

Values are checked at pixels whose evaluation position passes the triangle's coverage test, for
triangles whose largest w is at most 2^16 times their smallest. The clip rectangle is not part
of this test, so a helper pixel outside the clip rectangle whose position lies inside the
triangle is checked as well.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - quantity
     - bound
   * - b1, b2 and 1 - b1 - b2
     - 2^-18 absolute against b1, b2 and b0 of the model
   * - depth
     - 2^-18 max(\|z_0\|, \|z_1\|, \|z_2\|)
   * - u and v of each set
     - 2^-16 of the largest magnitude of that coordinate over the three vertices
   * - LOD
     - 1/32, counted, with at least 99% of checked pixels within (``set_lod_min_pct`` can
       raise the percentage for a directed test, and refuses a value below 99)

The u, v and LOD bounds also depend on the uv range, which the model decides in double
precision from the snapped positions and the flushed input values:

- A set is inside the range when the largest magnitude of its u coordinates, and that of its v
  coordinates, is zero or at least 2^-100, and each of its six vertex differences (u_1 - u_0,
  u_2 - u_0, u_2 - u_1 and the same for v) is zero or at least 2^-100 in magnitude and rounds to
  nearest to a finite FP32 value. Each set is judged alone, once per triangle. These differences
  are exact in double wherever either limit is close, so the model tests the exact difference.
- In quad-difference mode the LOD bound of a quad also needs, at the evaluation positions of all
  four pixels, u and v of that set below 2^128 in magnitude and every product of a barycentric
  b_i with a vertex difference of the set below 2^128. The model compares the largest |b_i| of
  each pixel times the largest difference of the set, which is the largest of these products.
  This is decided per quad and set. Analytic mode has no such condition.

At a checked pixel of a set outside the range, u and v must be finite and the LOD is not
compared. The specification's clamp of the LOD is the whole range of its 16-bit field, so a sent
LOD can only break it with unknown bits, which the beat check reports. These pixels are counted
as unbounded, separately for uv and LOD, so a directed test can tell which side of the range it
reached. The uv and LOD counts are also kept for each set (``uv_checked_set``,
``uv_unbounded_set``, ``lod_checked_set`` and the like), so a test with two sets can tell them
apart.

At every other pixel b1, b2, depth, u and v must be finite. A miss of a bary, depth or uv bound
and a value that is not finite are mismatches. A LOD outside 1/32 is not a mismatch on its own:
it is printed as an ``SB-LOD-MISS`` line with the primitive, quad, pixel, set, received and
expected value, and it counts against the percentage.

Order and loss
--------------

The expected queue holds tokens and primitives in input order. A quad packet is matched by its
position against the quads of the oldest pending primitive, so the order within a primitive is
free. When it does not match there, the scoreboard searches the next 256 items for a primitive
with the received ID that holds that quad, and reports the packet as out of order before it is
consumed. A quad already received for the oldest primitive is reported as duplicated, and a quad
that matches nothing as unexpected. Tokens are matched to the first pending token, and a token
that overtakes pending quads is reported the same way. A primitive is complete when its last
quad is received, which is also where ``prim_last`` is expected.

Lost packets are found at the end. ``outstanding()`` returns the number of expected packets not
yet received, and ``final_report()`` reports each one that is still pending, as well as an open
packet without ``tlast``.

On a block reset the testbench calls ``reset()`` on the model and ``flush_reset()`` on the
scoreboard, which drops the partial packet and every expectation.

Report
------

Every mismatch prints one line starting with ``SB-ERROR`` and increments ``errors``.
``final_report()`` then prints five machine-readable lines followed by a two-line summary:

.. code-block:: text

   SB-STAT bary checked=<n> miss=<n> worst_log2=<x>
   SB-STAT depth checked=<n> miss=<n>
   SB-STAT uv checked=<n> miss=<n>
   SB-STAT lod checked=<n> within=<n> pct=<x.xx>
   SB-STAT unbounded uv=<n> lod=<n>

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - line
     - counts
   * - bary
     - checked pixels, pixels with any of b0, b1 or b2 out of bound, and log2 of the largest
       absolute error of the three at a checked pixel (``-inf`` when no error was seen)
   * - depth
     - checked pixels and misses
   * - uv
     - checked pixel and set pairs, and pairs where u or v missed
   * - lod
     - checked pixel and set pairs, pairs within 1/32, and the percentage (100.00 when nothing
       was checked, so a test that must check LOD also needs ``checked`` above zero)
   * - unbounded
     - pixel and set pairs at checked pixels where the uv bound, or the LOD bound, did not
       apply because of the uv range

``final_report()`` raises ``$error`` when any mismatch was counted, when a bound was missed,
when the LOD percentage is below 99.00 with at least one pixel checked, or when anything is
outstanding. It must be called once, at the end of the test.

Shared testbench code
---------------------

The top-level testbenches of the rasterizer (``dv/tb``), the binner (``dv/bin``) and the system
(``dv/sys``), the unit testbenches and the model self-tests take their common parts from
``dv/common/``:

- ``car_tb_common_pkg`` holds the random number generator, the error count, the handshake pacer,
  the stream hold check, the plusargs every test reads, the watchdog and verdict of the unit
  testbenches, the check count and verdict of the model self-tests, the edge functions of a
  triangle, the FP32 helpers (class tests, value, rounding) and the packer of a bin token's
  rectangle,
- ``car_tb_apb_host`` is the APB requester, with ``car_tb_apb.svh`` adding it and the
  ``apb_access``, ``apb_write`` and ``apb_read`` tasks to a single-block testbench,
- ``car_tb_axis_driver`` offers the input stream, back to back, with random gaps or in bursts.

Both modules take the testbench's own wires by reference, so a test can still drive the bus or
the stream by hand. The driver has no process of its own. The testbench calls it from its
always block, which keeps the order of the random draws and so the stimulus of every seed.

The system testbench holds the binner's configuration in ``car_bin_cfg``, the class of the
binner's model, so the grid and bin arithmetic is written once.

Self-test
---------

``dv/ref/car_ref_selftest.sv`` tests the model and the scoreboard without the RTL, under both
the simulator and Verilator, from ``dv/ref/selftest.f``. It prints ``TEST PASSED`` last, or ends
in ``$fatal``. It covers:

- the reset values of ``car_pkg`` against the register map,
- snapping at the band edges (0x46FFFFFF outside, 0x46FFFFFE inside, 0xC7000000 inside,
  0xC7000001 outside), ties to even and denormal flushing,
- rejection of NaN, infinite, zero, negative and denormal w, and of uv fields only where the
  set is enabled, with the invalid flag taking precedence over the guard band,
- zero area, facing in both ``front_ccw`` settings, and empty boxes against the viewport and the
  scissor, and a triangle that passes the box test with no covered sample,
- the fill rule on a diagonal and a horizontal shared edge through pixel centers, and a closed
  fan of eight triangles around a pixel center in 1x and 4x, where no sample is covered twice
  and the shared vertex is covered once,
- the damaged-packet examples of the specification and the primitive IDs that follow them,
- bin tokens: bit 7 ignored with the enable off, a bin token keeping the draw modes and the ID
  counter, the box and the coverage cut at each bin edge, boxes just outside and touching the
  bin, empty clips with x1 = x0 and y1 < y0, the clip kept across an ordinary token, the bin,
  viewport and scissor intersected, a commit alone leaving the clip and the next token with the
  enable off clearing it, the damaged-packet example with a bin token (next good ID n + 2), a
  token item for every token, and the reset,
- a perspective-correct triangle with w = (1, 2, 4), where b = (40, 6, 3)/49, depth, u, v, the
  analytic derivatives and both LOD modes are compared with values derived by hand, and the 4x
  evaluation position and the S fallback,
- u and v scaled by 2^k for k from 60 to 126 in both derivative modes, where every derivative
  must scale by exactly 2^k and the LOD rise by k, and a common offset of 2^k on every vertex,
  which must leave the LOD of the differences unchanged,
- the uv range on each side of each limit: u_2 - u_1 of -3 * 2^127 and -2^128 outside and
  -(2^128 - 2^104) inside, -(2^128 - 2^103 - 2^79) inside because it rounds to the largest
  finite value and -(2^128 - 2^103) outside because it rounds to infinity, a v difference
  counting like a u difference, differences of exactly 2^-100 and zero inside and of 2^-100
  less one FP32 step, 2^-110 and 2^-127 outside, the exact difference 2^-100 - 2^-126 outside
  although it rounds to 2^-100 in FP32, a largest coordinate of exactly 2^-100 or zero
  inside and of 2^-100 less one step or 2^-101 outside (with differences of 2^-100 or more), a
  denormal coordinate flushed to zero, and the largest v coordinate counting,
- the quad condition in quad-difference mode on a triangle 0.4 pixel wide whose largest
  barycentric is 321/104 at a helper pixel: the review's case of row D2 outside, and b_i d at
  2^128 (1 - 2^-16) inside and at 2^128 (1 + 2^-16) outside, for u_R - u_A, for u_L - u_R where
  u itself never uses b_R times it, for a v difference and with the largest barycentric as b0,
  each outside case keeping the uv bound, and analytic mode ignoring it,
- u at the helper pixels of a triangle 20 pixels wide, where no |b_i| exceeds 1.3: 2^128
  (1 - 2^-11) inside and 2^128 (1 + 2^-11) outside for the LOD only,
- the scoreboard on a set outside the range beside an ordinary set, in both derivative modes:
  a far but finite u and a LOD off by 10 in the outside set pass, an infinite u or NaN v in it
  and a u error in the ordinary set fail, and the counts of each set hold only its own pixels,
- the span rasterizer against a per-sample test on random triangles,
- the scoreboard on a clean run in reverse quad order, and on 20 runs that each carry one
  deliberate output fault (mask, ``prim_last``, lost, duplicated and reordered packets, value
  errors, token payload, reserved bits, ``tlast``, set index, ID, front bit, LOD, a NaN at a
  helper pixel, beat kind), each of which must fail.

Known limits
------------

- The model updates the malformed counter and flag when a damaged packet ends, since the number
  of IDs it consumes is known only then. A test that compares ``CNT_MALFORMED`` while a damaged
  packet is still open can see the block ahead of the model.
- Counters and flags are updated at the input beat that causes them. The specification lets the
  block show them up to 64 cycles later, so the testbench must compare them at rest or allow
  that delay. ``err_clear_race`` measures the cycle of each flag event on ``irq_o`` and then
  sets the model's ``err`` to ``err_after`` of that cycle and the clear's.
- The specification's example of a value just outside the negative band edge,
  -32768.001953125, has no FP32 encoding and rounds to -32768.0, which is inside. The self-test
  uses -32768.00390625 (0xC7000001), the first FP32 value outside.
- A token that arrives while the model is discarding the tail of a packet split by an earlier
  token, before any vertex beat of that tail, does not end the discarding. The specification
  does not say which reading is meant.
