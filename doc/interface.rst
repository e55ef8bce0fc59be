Caorle-RAST interface specification
===================================

Caorle-RAST turns a stream of screen-space triangles into a stream of 2x2 pixel quads with
coverage, perspective-correct barycentrics, depth and, where a draw asks for them, texture
coordinates and a mip level of detail. Triangles and state tokens arrive on a 256-bit AXI4-Stream
and leave, in the same order, on a second 256-bit AXI4-Stream. An APB4 port holds the viewport,
the scissor rectangle, the 4x sample pattern, the bin token enable, error flags and counters.

This document fixes everything that can be observed at the ports and registers. A testbench and
a reference model are written from it alone.

Clock and reset
---------------

The block has one clock, ``clk_i``, and one reset, ``rst_ni``. The reset is active low and is
asserted asynchronously. It must be deasserted synchronously to ``clk_i``; the integrator
provides that synchronizer. There is one clock domain, so a reset always resets the whole block.

While ``rst_ni`` is low:

- ``s_axis_tready_o`` is low, so no input beat is accepted,
- ``m_axis_tvalid_o`` is low,
- ``pready_o`` is low, so no APB access completes,
- ``irq_o`` is low.

A reset discards every item in flight, including a partially received triangle and every queued
output beat. Registers, counters, error flags, the draw state and the primitive ID counter return
to the reset values given below.

No port reads ``rst_ni`` combinationally. Cycle 1 is the first cycle that ends with a rising
edge of ``clk_i`` at which ``rst_ni`` is high. In cycle 1 ``s_axis_tready_o`` and ``pready_o`` are
still low, so no input beat is accepted and no APB access completes. From cycle 2 on the block
accepts an input beat (``s_axis_tready_o`` is high while nothing holds it back) and completes an
APB access in its access phase. An APB access whose access phase falls in cycle 1 is extended
by one wait state and completes in cycle 2.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - core clock, 400 MHz in the reference flow
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - input beat valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - input beat accepted when both are high at a rising edge
   * - ``s_axis_tdata_i``
     - in
     - 256
     - vertex or token payload
   * - ``s_axis_tuser_i``
     - in
     - 1
     - one for a token beat, zero for a vertex beat
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last beat of a triangle packet
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - output beat valid, driven from a flop
   * - ``m_axis_tready_i``
     - in
     - 1
     - output beat taken when both are high at a rising edge
   * - ``m_axis_tdata_o``
     - out
     - 256
     - barycentrics, texture coordinates or token payload
   * - ``m_axis_tuser_o``
     - out
     - 208
     - beat kind and per-beat sideband
   * - ``m_axis_tlast_o``
     - out
     - 1
     - last beat of an output packet
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1 and 0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - byte lane strobes
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``prdata_o``
     - out
     - 32
     - read data
   * - ``pready_o``
     - out
     - 1
     - low in reset and in the first cycle after it, high from then on
   * - ``pslverr_o``
     - out
     - 1
     - error response, see the register map
   * - ``irq_o``
     - out
     - 1
     - level interrupt, driven from a flop

Both streams follow the AXI4-Stream handshake. Once ``m_axis_tvalid_o`` is high it stays high,
with ``tdata``, ``tuser`` and ``tlast`` stable, until the beat is taken. The block never waits
for ``m_axis_tready_i`` before raising ``m_axis_tvalid_o``.

Input stream
------------

Vertex beat
~~~~~~~~~~~

A vertex beat (``s_axis_tuser_i`` = 0) carries eight FP32 fields.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - screen x, in pixels
   * - 63:32
     - screen y, in pixels, pointing down
   * - 95:64
     - z, interpolated linearly in screen space
   * - 127:96
     - w, the eye-space depth used for perspective correction
   * - 159:128
     - u of set 0
   * - 191:160
     - v of set 0
   * - 223:192
     - u of set 1
   * - 255:224
     - v of set 1

A triangle is a packet of three vertex beats, vertex 0 first, with ``tlast`` on the third beat
only. Vertex indices 0, 1 and 2 name the vertices in this order everywhere below.

Token beat
~~~~~~~~~~

A token beat (``s_axis_tuser_i`` = 1) is a packet of its own and carries the draw state of the
triangles that follow it. Its ``tlast`` is ignored.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``msaa4x``
     - 0 for one sample a pixel, 1 for four
   * - 2:1
     - ``cull``
     - 0 none, 1 cull front-facing, 2 cull back-facing, 3 treated as none
   * - 3
     - ``front_ccw``
     - winding of front-facing triangles, see orientation below
   * - 4
     - ``deriv_quad``
     - 0 for analytic derivatives, 1 for quad differences
   * - 6:5
     - ``uv_sets``
     - number of uv sets, 0, 1 or 2; 3 is treated as 2
   * - 7
     - ``is_bin``
     - 1 for a bin token when ``bin_en`` is 1 (see Bin token), otherwise ignored
   * - 11:8
     - ``log2_w0``
     - log2 of the texture width of set 0, in texels
   * - 15:12
     - ``log2_h0``
     - log2 of the texture height of set 0
   * - 19:16
     - ``log2_w1``
     - log2 of the texture width of set 1
   * - 23:20
     - ``log2_h1``
     - log2 of the texture height of set 1
   * - 31:24
     - reserved
     - ignored
   * - 63:32
     - ``prim_base``
     - primitive ID of the next triangle
   * - 255:64
     - pass-through
     - ignored by the block, delivered with the token

When a token is accepted the block also takes a snapshot of the committed register set
(viewport, scissor, sample pattern and ``BIN_CTRL``). The token's fields and that snapshot form
the draw state of every triangle after it, up to the next token. Until the first token after a
reset the draw state is all token fields zero with the reset values of the registers. A token
whose snapshot has ``bin_en`` 1 and whose bit 7 is 1 is a bin token, which changes only part of
the draw state, as described next. Every other token is an ordinary token.

Bin token
~~~~~~~~~

A tile binner replays a frame into the block bin by bin and sends a bin token ahead of each
bin's triangles, so that the block clips them to the bin. The bin token has its own layout
(``car_bin_token_t`` in ``rtl/car_pkg.sv``).

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 6:0
     - zero
     - ignored
   * - 7
     - ``is_bin``
     - 1
   * - 8
     - ``first_pass``
     - first pass of the frame, ignored
   * - 9
     - ``last_pass``
     - last pass of the frame, ignored
   * - 10
     - ``empty``
     - the bin holds no triangle, ignored
   * - 11
     - ``frame_end``
     - end of the frame, ignored
   * - 15:12
     - zero
     - ignored
   * - 27:16
     - ``bin``
     - bin index, ignored
   * - 31:28
     - zero
     - ignored
   * - 46:32
     - ``x0``
     - left edge of the bin, in pixels
   * - 47
     - zero
     - ignored
   * - 62:48
     - ``y0``
     - top edge of the bin
   * - 63
     - zero
     - ignored
   * - 78:64
     - ``x1``
     - right edge of the bin, exclusive
   * - 79
     - zero
     - ignored
   * - 94:80
     - ``y1``
     - bottom edge of the bin, exclusive
   * - 95
     - zero
     - ignored
   * - 111:96
     - ``frame``
     - low 16 bits of the frame number, ignored
   * - 119:112
     - ``pass``
     - pass number within the frame, ignored
   * - 255:120
     - zero
     - ignored

The block reads bit 7 and the four edges only. The binner sends every bit marked zero as zero.

A bin token sets the bin clip to the pixels [x0, x1 - 1] by [y0, y1 - 1]. When x1 <= x0 or
y1 <= y0 the bin clip is empty, and every triangle up to the next token is culled. The bin clip
is held from token to token as follows:

- a bin token loads it,
- an ordinary token whose snapshot has ``bin_en`` 1 keeps it,
- a token whose snapshot has ``bin_en`` 0 turns it off.

The bin clip is off after reset. Whether a token is a bin token, and which of these rules
applies, is decided by the ``bin_en`` of the token's own snapshot, so a commit that completes in
the cycle in which the token is accepted does not count for it (see Collisions).

A bin token takes the register snapshot like every token, but it does not load the draw modes
(bits 6:0 and 23:8 of an ordinary token) and does not load the primitive ID counter. The
triangles after a bin token therefore use the draw modes of the last ordinary token before it,
the registers of the bin token's own snapshot and the bin token's clip. In every other respect a
bin token is a token: it ends an open packet as damaged, it leaves on the output as a token
packet whose ``tdata`` is exactly the token as it arrived, bit 7 included, in stream order, and
it is counted in ``CNT_TOKENS``.

Primitive IDs and malformed packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block keeps a 32-bit primitive ID counter, zero after reset. An ordinary token loads it
with ``prim_base``, and a bin token leaves it unchanged. A well-formed triangle takes the current
value as its ID and increments the counter, whether it is later kept, culled or rejected.

A packet is damaged when it does not have exactly three vertex beats with ``tlast`` on the third
only, or when a token beat arrives between its first beat and its ``tlast``. We handle damage as
follows:

- A token arriving inside a packet ends that packet as damaged. The token itself is processed
  normally. The vertex beats after the token, up to and including the next vertex beat with
  ``tlast``, form a second damaged packet. A further token that arrives after at least one of
  those beats ends that packet as damaged in the same way, and the beats after it form another.
- A vertex beat with ``tlast`` as the first or second beat ends a damaged packet.
- A third vertex beat without ``tlast`` makes the packet damaged, and it continues up to and
  including the next vertex beat with ``tlast``.
- A damaged packet of k vertex beats consumes ceil(k/3) primitive IDs, produces no output, sets
  the malformed error flag and increments the malformed counter once.

For example, with the counter at n, the beats V0 V1 V2 (no ``tlast``) A0 A1 A2 (``tlast`` on
A2) form one damaged packet of six beats, so the next good triangle gets n+2. The beats V0 V1, a
token with base m, then V2 with ``tlast``, give a damaged packet that consumes n, the token, and
a damaged packet that consumes m, so the next good triangle gets m+1. Had that token been a
bin token, the second damaged packet would consume n+1 and the next good triangle would get n+2.

Coordinates
-----------

Snapping and the guard band
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every FP32 input field that is denormal is first flushed to zero of the same sign. Screen x and
y are then snapped to signed 16.8 fixed point: the snapped value is x times 256, rounded to the
nearest integer with ties to even. A position is inside the guard band when both snapped values
lie in [-2^23, 2^23 - 1], so the band is [-32768, +32768) pixels measured after rounding. For
example x = 32767.998046875 rounds to 2^23 and is outside, while 32767.99609375 is inside, and
-32768.0 is inside while -32768.00390625 (0xC7000001) becomes -2^23 - 1 and is outside. The value
-32768.001953125 has no FP32 encoding; it converts to -32768.0.

All coverage arithmetic uses these snapped integers, in units of 1/256 pixel (subpixels). Pixel
(px, py) covers subpixels [256 px, 256 px + 256) by [256 py, 256 py + 256).

Sample positions
~~~~~~~~~~~~~~~~

In 1x mode a pixel has one sample, at its center (256 px + 128, 256 py + 128). In 4x mode pixel
(px, py) has four samples s = 0 to 3 at (256 px + sx[s], 256 py + sy[s]), where sx and sy are
the 8-bit offsets of the draw's sample pattern. The reset pattern is a rotated grid.

.. list-table::
   :header-rows: 1

   * - sample
     - x offset
     - y offset
   * - 0
     - 96
     - 32
   * - 1
     - 224
     - 96
   * - 2
     - 32
     - 160
   * - 3
     - 160
     - 224

Triangle processing
-------------------

Rejection
~~~~~~~~~

A well-formed triangle is rejected when any vertex has a NaN or infinity in x, y, z or w, or in
the u or v of a uv set that its draw enables, or when any w is not greater than zero after the
flush (so -0.0, +0.0 and a denormal w are rejected). Fields of a disabled uv set are never looked
at. Such a triangle sets the invalid-vertex error flag. A triangle with no such field but a
vertex outside the guard band sets the guard-band error flag instead. Either way it is rejected
whole, counted once in the rejected counter, and produces no output. Rejection comes before
culling, so a rejected triangle of zero area is counted as rejected and never as culled.

Edge functions
~~~~~~~~~~~~~~

For edge i opposite vertex i, with j = i+1 and k = i+2 modulo 3 and (x, y) the snapped
positions:

- alpha_i = y_j - y_k
- beta_i = x_k - x_j
- gamma_i = x_j y_k - x_k y_j
- E_i(X, Y) = alpha_i X + beta_i Y + gamma_i at the subpixel point (X, Y)
- 2A = gamma_0 + gamma_1 + gamma_2, which equals E_0 + E_1 + E_2 at every point

All of these are exact integers.

Orientation, culling and facing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A triangle with 2A = 0 is culled. With y pointing down, 2A > 0 means the vertices run clockwise
on the screen. When ``front_ccw`` is 0 a triangle with 2A > 0 is front-facing; when it is 1 a
triangle with 2A < 0 is front-facing. The cull mode then culls front-facing or back-facing
triangles. Culled triangles are counted in the culled counter and produce no output.

For a kept triangle with 2A < 0 every alpha, beta and gamma is negated, so that inside is always
E_i >= 0. Below, alpha, beta, gamma and E are these oriented values.

Fill rule and coverage
~~~~~~~~~~~~~~~~~~~~~~

Edge i is top-left when alpha_i > 0, or alpha_i = 0 and beta_i > 0. A sample is covered by the
triangle when, for each of the three edges, E_i > 0, or E_i = 0 and edge i is top-left. Two
triangles that share an edge and lie on opposite sides of it therefore cover every sample on
that edge exactly once, and a vertex shared by a closed fan is covered by exactly one of them.

Bounding box and clipping
~~~~~~~~~~~~~~~~~~~~~~~~~

The clip rectangle is the viewport, [vp_x0, vp_x0 + vp_w - 1] by [vp_y0, vp_y0 + vp_h - 1],
intersected, when the scissor is enabled, with [sc_x0, sc_x1 - 1] by [sc_y0, sc_y1 - 1], and,
when the bin clip is on, with the bin clip. Only pixels inside the clip rectangle can have
covered samples.

The triangle's pixel box is [floor(min x / 256), floor(max x / 256)] by the same for y, over the
three snapped positions. When the pixel box and the clip rectangle have no pixel in common, the
triangle is culled and counted in the culled counter. A triangle that passes this test but covers
no sample is kept: it is neither counted as culled nor sends any output.

Output stream
-------------

Packets
~~~~~~~

Every output beat has its kind in ``tuser[1:0]``: 0 for a quad beat, 1 for a uv beat, 2 for a
token beat. A token packet is one token beat. A quad packet is one quad beat followed by one uv
beat for each uv set the draw enables, set 0 first. ``tlast`` is high on the last beat of every
packet and low on every other beat.

A quad is the 2x2 pixel block with pixels (2 qx, 2 qy) to (2 qx + 1, 2 qy + 1). Its pixels are
numbered p = 0 to 3 in the order (0, 0), (1, 0), (0, 1), (1, 1) from its top-left pixel. A quad
packet is sent for every quad that has at least one covered sample, exactly once. A pixel without
a covered sample is a helper pixel; it has zero mask bits but carries values like every other
pixel.

Quad beat
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - ``tdata[64p+31:64p]``
     - b1 of pixel p, FP32
   * - ``tdata[64p+63:64p+32]``
     - b2 of pixel p, FP32
   * - ``tuser[1:0]``
     - 0
   * - ``tuser[15:2]``
     - qx, the quad's absolute screen position in quads
   * - ``tuser[29:16]``
     - qy
   * - ``tuser[45:30]``
     - coverage mask, bit 4p+s for sample s of pixel p; in 1x mode only bit 4p is used
   * - ``tuser[77:46]``
     - primitive ID
   * - ``tuser[78]``
     - one when the triangle is front-facing
   * - ``tuser[79+32p+31:79+32p]``
     - depth of pixel p, FP32
   * - ``tuser[207]``
     - one on the last quad packet of its primitive

UV beat
~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - ``tdata[64p+31:64p]``
     - u of pixel p, FP32
   * - ``tdata[64p+63:64p+32]``
     - v of pixel p, FP32
   * - ``tuser[1:0]``
     - 1
   * - ``tuser[2]``
     - uv set index
   * - ``tuser[3+16p+15:3+16p]``
     - LOD of pixel p, signed, 8 fractional bits
   * - ``tuser[207:67]``
     - zero

Token beat
~~~~~~~~~~

``tdata`` is the token's 256-bit payload as it arrived, ``tuser[1:0]`` is 2, the rest of
``tuser`` is zero and ``tlast`` is high.

Order
~~~~~

Output packets leave in the order of the input packets that caused them. All quad packets of a
triangle leave after every packet of earlier input and before any packet of later input. The
order of the quad packets within one triangle is free. A token packet leaves after all quads of
earlier triangles and before any quad of later ones. Culled, rejected and damaged input, and kept
triangles without a covered sample, produce nothing.

Interpolation
-------------

Evaluation position
~~~~~~~~~~~~~~~~~~~

Each pixel of a quad is evaluated at one subpixel point P. In 1x mode P is the pixel center. In
4x mode P is the pixel center when all four samples are covered or none is, and otherwise the
position of the lowest-numbered covered sample. This keeps a partly covered pixel at a covered
position, where the center can lie outside the triangle. Barycentrics, depth, uv and the
analytic derivatives are all evaluated at P.

Barycentrics
~~~~~~~~~~~~

With E_i the edge values at P and w_i as received (denormals flushed),
S = w_1 w_2 E_0 + w_2 w_0 E_1 + w_0 w_1 E_2 and b_i = w_j w_k E_i / S. The quad beat carries b1
and b2; b0 is 1 - b1 - b2. Where S <= 0, which can only happen at a helper pixel or with a w
ratio above 2^40, the pixel gets the screen-space values b_i = E_i / 2A instead. No NaN or
infinity is ever sent.

Depth
~~~~~

Depth is linear in screen space: z = z_0 + e_1 (z_1 - z_0) + e_2 (z_2 - z_0), with
e_i = E_i / 2A at P.

Texture coordinates
~~~~~~~~~~~~~~~~~~~

For each enabled set, u = b_0 u_0 + b_1 u_1 + b_2 u_2 and v likewise, with the barycentrics
above.

Level of detail
~~~~~~~~~~~~~~~

For each enabled set and pixel, the derivatives are measured in texels per pixel: the
derivative of u is multiplied by 2^log2_w of the set and that of v by 2^log2_h.

- Analytic mode: du/dx, du/dy, dv/dx and dv/dy are the exact derivatives of the perspective-correct
  u and v at P with respect to the screen position in pixels. At a pixel that falls back to
  screen-space barycentrics they are zero.
- Quad-difference mode: du/dx of pixels 0 and 1 is u(1) - u(0), of pixels 2 and 3 it is
  u(3) - u(2); du/dy of pixels 0 and 2 is u(2) - u(0), of pixels 1 and 3 it is u(3) - u(1);
  likewise for v. The values are taken at each pixel's own evaluation position, and the
  difference counts as one pixel of spacing even where a position has moved.

LOD = 0.5 log2(max(dudx^2 + dvdx^2, dudy^2 + dvdy^2)), sent as a 16-bit two's complement value
with 8 fractional bits, clamped to [-128, 127 + 255/256]. A zero maximum gives -128 (0x8000).

Accuracy
~~~~~~~~

The reference for every bound below is double-precision evaluation of the formulas above from
the snapped x and y and from z, w, u and v as received. The bounds hold at every pixel whose
evaluation position P is covered by the triangle (the coverage test above, applied at P),
whether or not the pixel is inside the clip rectangle, for triangles whose largest w is at most
2^16 times their smallest.

.. list-table::
   :header-rows: 1

   * - quantity
     - bound
   * - b1, b2 and the implied b0 = 1 - b1 - b2
     - within 2^-18 of the reference
   * - depth
     - within 2^-18 max(\|z_0\|, \|z_1\|, \|z_2\|)
   * - u, v
     - within 2^-16 max(\|u_0\|, \|u_1\|, \|u_2\|), likewise for v
   * - LOD
     - within 1/32 of the reference for at least 99% of such pixels

The bounds on u, v and LOD hold for a set whose coordinates are finite FP32 values, whose
largest coordinate magnitude (for u, and likewise for v) is zero or at least 2^-100, and whose
three differences between vertices (u_1 - u_0, u_2 - u_0, u_2 - u_1 and likewise for v), taken
exactly, are each either zero or at least 2^-100 in magnitude and round to nearest to a finite
FP32 value. The coordinates are taken after denormals are flushed. Each set is judged on its own, so the size
of one set never limits the other. Within this range the analytic derivatives are not limited by
the size of u or v.

In quad-difference mode the LOD bound also needs, at the evaluation position of each of the four
pixels of the quad (helper pixels included), u and v below 2^128 in magnitude and each product of
a barycentric b_i (as in Barycentrics, including the screen-space values at a fallback pixel)
with each of the six differences of the set below 2^128 in magnitude.

For a set outside this range, u, v and LOD are still sent as finite values (u and v within the
FP32 range, LOD within its clamp), but they are not otherwise bounded.

At other pixels every value is finite and is not otherwise bounded.

Registers
---------

The register file is reached through APB4 with 32-bit data. Apart from the first cycle after a
reset, every access completes in its access phase without wait states. Byte lanes whose ``pstrb_i`` bit is low are left unchanged by a write.
An access to an address not in the table, or a write to a read-only register, completes with
``pslverr_o`` high and has no effect; such a read returns zero.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 18 48

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43415201
     - block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - [0] busy
   * - 0x008
     - ``COMMIT``
     - WO
     - 0
     - [0] write one to commit the staging set; reads zero
   * - 0x010
     - ``VP_ORIGIN``
     - RW staged
     - 0
     - [13:0] vp_x0, [29:16] vp_y0
   * - 0x014
     - ``VP_SIZE``
     - RW staged
     - 0x40004000
     - [14:0] vp_w, [30:16] vp_h; a field that is above 16384 after the byte lanes are merged
       is stored as 16384
   * - 0x018
     - ``SC_CTRL``
     - RW staged
     - 0
     - [0] scissor enable
   * - 0x01C
     - ``SC_MIN``
     - RW staged
     - 0
     - [14:0] sc_x0, [30:16] sc_y0
   * - 0x020
     - ``SC_MAX``
     - RW staged
     - 0
     - [14:0] sc_x1, [30:16] sc_y1, both exclusive
   * - 0x024
     - ``SAMPLE01``
     - RW staged
     - 0x60E02060
     - [7:0] sx[0], [15:8] sy[0], [23:16] sx[1], [31:24] sy[1]
   * - 0x028
     - ``SAMPLE23``
     - RW staged
     - 0xE0A0A020
     - [7:0] sx[2], [15:8] sy[2], [23:16] sx[3], [31:24] sy[3]
   * - 0x02C
     - ``BIN_CTRL``
     - RW staged
     - 0
     - [0] bin_en, bin tokens enabled
   * - 0x030
     - ``ERR``
     - RW1C
     - 0
     - [0] malformed packet, [1] invalid vertex, [2] guard band
   * - 0x034
     - ``IRQ_EN``
     - RW
     - 0
     - [2:0] enable of each error flag
   * - 0x040
     - ``CNT_TRI_IN``
     - RO
     - 0
     - well-formed triangles received
   * - 0x044
     - ``CNT_CULLED``
     - RO
     - 0
     - triangles culled (zero area, facing, empty box)
   * - 0x048
     - ``CNT_REJECTED``
     - RO
     - 0
     - triangles rejected (invalid vertex, guard band)
   * - 0x04C
     - ``CNT_MALFORMED``
     - RO
     - 0
     - damaged packets
   * - 0x050
     - ``CNT_QUADS``
     - RO
     - 0
     - quad packets sent
   * - 0x054
     - ``CNT_TOKENS``
     - RO
     - 0
     - token packets sent

Unused bits read as zero and ignore writes. The counters are 32 bits and wrap.

Staging and commit
~~~~~~~~~~~~~~~~~~

The registers marked staged are written into a staging set, which reads back what was written.
A write to ``COMMIT`` with ``pstrb_i[0]`` and ``pwdata_i[0]`` high copies the whole staging set
into the committed set at the end of that access. Each token takes its snapshot from the
committed set only, so a draw sees either the old set or the new set whole, never part of a
multi-register update. The committed set is not readable; after reset it equals the staging
reset values.

Errors and interrupt
~~~~~~~~~~~~~~~~~~~~

Each ``ERR`` bit is set by its event and stays set until software writes one to it. ``irq_o`` is
high while any ``ERR`` bit and its ``IRQ_EN`` bit are both set, and follows a change of either
one cycle later. A flag is set at one clock edge after the edge that accepted the input beat
that caused it and before ``STATUS.busy`` next falls. ``CNT_QUADS`` and ``CNT_TOKENS`` count at
the edge at which the last beat of the packet is taken by the sink. The other counters count at
one edge after the edge that accepted the beat ending the input packet and before
``STATUS.busy`` next falls. When the block is idle as the packet arrives and the sink takes every
beat at once, the flag is set and the counters count within 64 cycles of that acceptance.

``STATUS.busy`` is one while any accepted input beat has not yet left as output or been
discarded, and zero once the block is idle. It may lag by up to 8 cycles.

Collisions
~~~~~~~~~~

- A commit completing in the same cycle as a token is accepted: the token takes the set that was
  committed before that write.
- A one written to an ``ERR`` bit in the same cycle as a new error event of that bit: the bit
  stays set.
- A counter event in the same cycle as a read of that counter: a read that completes at the edge
  at which the counter counts returns the value before the count.
- Staging writes while a draw is in flight change nothing that the draw uses until the next
  commit and the next token.

Tiled use
---------

In tiled use a tile binner sits in front of the block. It stores a frame's triangles and tokens
per bin and replays them bin by bin, each bin after its bin token, while ``bin_en`` is committed
as 1. With ``bin_en`` 0 the block works in immediate mode and bit 7 of every token is ignored.

Because the binner replays a frame's tokens long after the frame was binned, each replayed token
takes its snapshot from the set that is committed at replay time. Software must therefore write
and commit the registers (viewport, scissor, sample pattern and ``BIN_CTRL``) only while the
binner is idle, with its ``STATUS.busy`` bit zero. A scissor that changes from draw to draw
within a frame is not supported in tiled use.

A triangle that covers several bins is replayed once for each of them, and each replay sends
only the quads with covered samples inside its bin. When the bin edges lie on even pixels no quad
crosses a bin edge. Otherwise a quad on an edge is sent once from each bin, with the coverage of
that bin's pixels only.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - case
     - requirement
   * - triangles covering one quad, sink always ready
     - one triangle accepted every three cycles, sustained over 10,000 triangles
   * - triangles of 64 or more pixels, no uv, sink always ready
     - at least 0.9 quads a cycle on the output
   * - tokens, bin tokens included
     - one a cycle at the input

With uv sets enabled a quad packet has two or three beats, so the output port caps the quad rate
at 0.5 or 0.33 quads a cycle.
