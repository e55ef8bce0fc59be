Texture unit interface specification
====================================

The texture filtering unit ``car_tex_top`` takes texture requests for 2x2 pixel quads from a
shader array and returns one filtered RGBA color per pixel. For each pixel it finds the
footprint from the derivatives of its texture coordinates, takes up to 16 probes along the
footprint's major axis, filters each probe bilinearly on one or two mip levels from a texel cache,
and averages the probes. The cache fetches 4x4-texel blocks over a 256-bit AXI4 read port.
Requests arrive on a 256-bit AXI4-Stream and responses leave, one beat a request and in request
order, on a second one. An APB4 port holds eight texture descriptors, control, status, error
flags and counters.

This document fixes everything that can be observed at the ports and registers, including every
arithmetic step from a request to its colors, so that a bit-exact reference model can be written
from it alone.

Clock and reset
---------------

The unit has one clock, ``clk_i``, and one reset, ``rst_ni``, active low, asserted
asynchronously and deasserted synchronously to ``clk_i`` by the integrator. There is one clock
domain, so a reset always resets the whole unit.

While ``rst_ni`` is low, ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``m_axi_arvalid_o``,
``pready_o`` and ``irq_o`` are low. ``m_axi_rready_o`` is also low in reset. A reset discards every
request in flight, every cache line and every queued response. Registers, counters, error flags,
the staged and committed descriptors return to their reset values, so every slot is invalid after
a reset. A read burst that was issued before the reset and has not completed is the
interconnect's to drain; the unit must not be reset while a read is outstanding unless the
interconnect is reset with it.

Cycle 1 is the first cycle that ends with a rising edge of ``clk_i`` at which ``rst_ni`` is high.
In cycle 1 ``s_axis_tready_o`` and ``pready_o`` are still low. From cycle 2 on the unit accepts a
request beat and completes an APB access in its access phase, and ``m_axi_rready_o`` is high from
cycle 2 on and never drops again until the next reset. An APB access whose access phase falls in
cycle 1 is extended by one wait state and completes in cycle 2.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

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
     - request beat valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - request beat accepted when both are high at a rising edge
   * - ``s_axis_tdata_i``
     - in
     - 256
     - coordinates or gradients
   * - ``s_axis_tuser_i``
     - in
     - 105
     - request header, read on the first beat of a packet
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last beat of a request packet
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - response beat valid, driven from a flop
   * - ``m_axis_tready_i``
     - in
     - 1
     - response beat taken when both are high at a rising edge
   * - ``m_axis_tdata_o``
     - out
     - 256
     - four RGBA FP16 colors
   * - ``m_axis_tuser_o``
     - out
     - 26
     - tag, pixel mask and error bits
   * - ``m_axis_tlast_o``
     - out
     - 1
     - always high with ``m_axis_tvalid_o``
   * - ``m_axi_arvalid_o``
     - out
     - 1
     - read address valid
   * - ``m_axi_arready_i``
     - in
     - 1
     - read address accepted
   * - ``m_axi_araddr_o``
     - out
     - 40
     - byte address of the burst
   * - ``m_axi_arlen_o``
     - out
     - 8
     - beats minus one, 0 or 1
   * - ``m_axi_arsize_o``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``m_axi_arburst_o``
     - out
     - 2
     - always 1 (INCR)
   * - ``m_axi_rvalid_i``
     - in
     - 1
     - read data valid
   * - ``m_axi_rready_o``
     - out
     - 1
     - high from cycle 2 after reset
   * - ``m_axi_rdata_i``
     - in
     - 256
     - read data
   * - ``m_axi_rresp_i``
     - in
     - 2
     - read response, OKAY is 0
   * - ``m_axi_rlast_i``
     - in
     - 1
     - last beat of the burst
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
     - low in reset and in cycle 1, high from then on
   * - ``pslverr_o``
     - out
     - 1
     - error response, see the register map
   * - ``irq_o``
     - out
     - 1
     - level interrupt, driven from a flop

The read port has no ID signals. Every read uses one ID, so the memory returns bursts in the
order they were issued. The two beats of a burst arrive in order and are not interleaved with
another burst, and ``m_axi_rvalid_i`` may drop between them. The unit never writes memory and
has no write channels. ``arcache``, ``arprot``, ``arlock``, ``arqos`` and ``arid`` are the
integrator's to tie.

Both streams follow the AXI4-Stream handshake. Once ``m_axis_tvalid_o`` or ``m_axi_arvalid_o``
is high it stays high, with its payload stable, until the transfer is taken.

Requests
--------

A request is a packet of one or three beats, ``tlast`` on the last. The header is taken from
``tuser`` of the first beat; ``tuser`` of later beats is ignored.

.. list-table:: request header, ``s_axis_tuser_i`` of the first beat
   :header-rows: 1

   * - bits
     - field
   * - ``[16p+15:16p]``
     - lod_p, the LOD of pixel p for explicit-LOD mode, signed, 8 fractional bits
   * - ``[66:64]``
     - slot, the descriptor slot 0 to 7
   * - ``[70:67]``
     - mask, bit p set for an active pixel p
   * - ``[72:71]``
     - mode: 0 implicit, 1 explicit gradients, 2 explicit LOD, 3 reserved
   * - ``[88:73]``
     - bias, a LOD bias, signed, 8 fractional bits
   * - ``[104:89]``
     - tag, returned with the response

Pixels are numbered p = 0 to 3 in the rasterizer's quad order: (0, 0), (1, 0), (0, 1), (1, 1)
from the top-left pixel of the quad.

.. list-table:: request beats
   :header-rows: 1

   * - beat
     - ``tdata[64p+31:64p]``
     - ``tdata[64p+63:64p+32]``
   * - 0
     - u of pixel p, FP32, normalized (1.0 is the texture width)
     - v of pixel p, FP32, normalized
   * - 1 (mode 1 only)
     - du/dx of pixel p, FP32, normalized units per pixel
     - dv/dx of pixel p
   * - 2 (mode 1 only)
     - du/dy of pixel p
     - dv/dy of pixel p

The first beat has the layout of the rasterizer's uv beat, and lod_p sits at bits [16p+15:16p],
which are the rasterizer's uv beat ``tuser[16p+18:16p+3]``. A uv beat is therefore forwarded as
an explicit-LOD or implicit request by shifting its ``tuser`` down by three bits and adding the
header fields above it. Note that the rasterizer measures its LOD against the texture size given
in its draw token, so the two sizes must agree.

Modes:

- Implicit (0, one beat): the derivatives are quad differences of the request's u and v, formed
  as the rasterizer's quad-difference mode forms them (see Arithmetic).
- Explicit gradients (1, three beats): the derivatives are taken from beats 1 and 2.
- Explicit LOD (2, one beat): the LOD before biases is lod_p, and sampling is isotropic.

Pixels outside the mask give their coordinates to the quad differences, but are not sampled and
return zero.

Malformed packets
~~~~~~~~~~~~~~~~~

A packet ends at ``tlast``. It is malformed when its number of beats is not the one its mode
needs (1, 3, 1) or its mode is 3. Every packet, malformed or not, gets exactly one response. A
malformed packet gets a response with the tag and mask of its first beat, zero colors and the
malformed bit. It sets the malformed error flag, counts once in ``CNT_MALFORMED`` and causes no
memory read. A packet may have any number of beats; the unit keeps accepting beats of a malformed
packet up to its ``tlast``.

A well-formed request whose slot is not valid in the committed set (never committed, not
enabled, or failed the descriptor check) gets a response with zero colors and the invalid bit. It
sets the invalid-slot error flag, counts in ``CNT_INVALID`` and causes no memory read. A packet
that is both malformed and addressed to an invalid slot counts as malformed only.

Responses
---------

Each request gets one response beat, with ``tlast`` high. Responses leave in the order in which
the requests' first beats were accepted.

.. list-table:: response beat
   :header-rows: 1

   * - bits
     - field
   * - ``tdata[64p+15:64p]``
     - R of pixel p, FP16
   * - ``tdata[64p+31:64p+16]``
     - G of pixel p
   * - ``tdata[64p+47:64p+32]``
     - B of pixel p
   * - ``tdata[64p+63:64p+48]``
     - A of pixel p
   * - ``tuser[15:0]``
     - tag of the request
   * - ``tuser[19:16]``
     - mask of the request
   * - ``tuser[23:20]``
     - memory error, bit p set when pixel p read a line filled with an error response
   * - ``tuser[24]``
     - malformed packet
   * - ``tuser[25]``
     - invalid slot

A pixel outside the mask, a pixel with its memory error bit, and every pixel of a malformed or
invalid-slot request is +0 (0x0000) in all four channels.

Textures
--------

Descriptors
~~~~~~~~~~~

A texture is described by a descriptor in one of eight slots. Software writes the staged
descriptors over APB and commits them (see Registers). Every request is served with the
descriptor of its slot in the set that was committed when the request's first beat was accepted.

.. list-table:: descriptor words, slot s at byte address 0x100 + 32 s + 4 k
   :header-rows: 1

   * - k
     - bits
     - field
   * - 0
     - [31:0]
     - base[31:0], byte address of level 0
   * - 1
     - [7:0]
     - base[39:32]
   * - 2
     - [14:0], [30:16]
     - width W and height H of level 0, 1 to 16384
   * - 3
     - [0]
     - enable
   * - 3
     - [3:1]
     - format: 0 RGBA8, 1 RGB565, 2 RGBA4444, 3 RGBA5551, 4 RG8, 5 R8
   * - 3
     - [4]
     - sRGB, decode the color channels of RGBA8 through the sRGB curve
   * - 3
     - [6:5], [8:7]
     - wrap mode of u and of v: 0 repeat, 1 mirrored repeat, 2 clamp to edge, 3 clamp to border
   * - 3
     - [9]
     - magnification filter: 0 nearest, 1 linear
   * - 3
     - [10]
     - minification filter: 0 nearest, 1 linear
   * - 3
     - [12:11]
     - mip mode: 0 none, 1 nearest, 2 linear
   * - 3
     - [16:13]
     - L, the number of mip levels, 1 to 15
   * - 3
     - [21:17]
     - A, the maximum anisotropy, 1 to 16
   * - 4
     - [15:0]
     - descriptor LOD bias, signed, 8 fractional bits
   * - 5
     - [15:0], [31:16]
     - minimum LOD and maximum LOD, signed, 8 fractional bits
   * - 6
     - [31:0]
     - border color, R [7:0], G [15:8], B [23:16], A [31:24], 8-bit UNORM
   * - 7
     - [31:0]
     - reserved, reads zero

Unused bits read as zero and ignore writes. Every word resets to zero, so every slot is disabled
after reset.

Level l has width W_l = max(1, W >> l) and height H_l = max(1, H >> l) for l = 0 to L - 1.

Formats
~~~~~~~

Texels are stored little-endian. Within a 16-bit texel, bit 15 is the most significant.

.. list-table::
   :header-rows: 1

   * - format
     - bytes
     - layout
     - RGBA8 after decoding
   * - RGBA8
     - 4
     - byte 0 R, byte 1 G, byte 2 B, byte 3 A
     - as stored
   * - RGB565
     - 2
     - R [15:11], G [10:5], B [4:0]
     - R = (r << 3) | (r >> 2), G = (g << 2) | (g >> 4), B like R, A = 255
   * - RGBA4444
     - 2
     - R [15:12], G [11:8], B [7:4], A [3:0]
     - each channel c becomes 17 c
   * - RGBA5551
     - 2
     - R [15:11], G [10:6], B [5:1], A [0]
     - R, G, B as the 5-bit channels of RGB565, A = 255 a
   * - RG8
     - 2
     - byte 0 R, byte 1 G
     - B = 0, A = 255
   * - R8
     - 1
     - byte 0 R
     - G = B = 0, A = 255

Memory layout
~~~~~~~~~~~~~

Each level is stored as 4x4-texel blocks, blocks in row-major order, texels row-major inside a
block. Level l has BX_l = ceil(W_l / 4) blocks per row and BY_l = ceil(H_l / 4) rows of blocks.
Blocks at the right and bottom edges are stored whole, so a level takes
BX_l BY_l K bytes, where the block size K is 64 bytes for RGBA8, 32 for the 16-bit formats and
16 for R8. Texel (x, y) of a level is in block (x >> 2, y >> 2), at byte
((y & 3) 4 + (x & 3)) times the texel size within the block.

Level 0 starts at the base. Level l + 1 starts where level l ends, rounded up to 64 bytes. In
64-byte units, O_0 = 0 and O_{l+1} = O_l + ceil(BX_l BY_l K / 64). Block (bx, by) of level l
starts at byte address base + 64 O_l + (by BX_l + bx) K. The texture occupies the bytes from
base to base + 64 O_L - 1.

The unit reads a block with one burst: two beats at the block's address for RGBA8, and one beat
at the block's address rounded down to 32 bytes for the other formats. An R8 block is then the
low or the high half of the beat, as bit 4 of its address says. Beat byte k is
``rdata[8k+7:8k]``. Every read lies inside the texture, because levels start at 64-byte
boundaries.

Descriptor check
~~~~~~~~~~~~~~~~

At a commit each enabled staged descriptor is checked. It fails when any of the following holds:

- W or H is 0 or above 16384,
- the format is 6 or 7, or sRGB is set with a format other than RGBA8,
- the mip mode is 3,
- L is 0 or above 1 + floor(log2(max(W, H))),
- A is 0 or above 16,
- base[5:0] is not zero,
- base + 64 O_L is above 2^40.

An enabled descriptor that passes is valid in the committed set. A descriptor that is not enabled
is invalid without an error. A descriptor that fails is invalid, its bit is set in ``DESC_ERR``
and the descriptor error flag is set.

Registers
---------

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43415401
     - block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - [0] busy, [1] maintenance pending, [2] input held
   * - 0x008
     - ``CTRL``
     - WO
     - 0
     - [0] write one to commit, [1] write one to invalidate; reads zero
   * - 0x00C
     - ``SLOT_OK``
     - RO
     - 0
     - [7:0] slot s valid in the committed set; zero from the copy of a commit to the end of its
       descriptor check
   * - 0x010
     - ``DESC_ERR``
     - RO
     - 0
     - [7:0] slot s was enabled and failed the check at the last commit
   * - 0x014
     - ``ERR``
     - RW1C
     - 0
     - [0] malformed packet, [1] invalid slot, [2] descriptor check, [3] memory error
   * - 0x018
     - ``IRQ_EN``
     - RW
     - 0
     - [3:0] enable of each error flag
   * - 0x040
     - ``CNT_REQUESTS``
     - RO
     - 0
     - responses sent
   * - 0x044
     - ``CNT_PROBES``
     - RO
     - 0
     - probes, each probe on each level counted once
   * - 0x048
     - ``CNT_LOOKUPS``
     - RO
     - 0
     - probe passes through the tag lookup
   * - 0x04C
     - ``CNT_MISSES``
     - RO
     - 0
     - lines allocated and fetched
   * - 0x050
     - ``CNT_FILL_BEATS``
     - RO
     - 0
     - read data beats received
   * - 0x054
     - ``CNT_STALL_SET``
     - RO
     - 0
     - cycles in which a lookup waits because a set it needs has no way with a zero reference count
   * - 0x058
     - ``CNT_MALFORMED``
     - RO
     - 0
     - malformed packets
   * - 0x05C
     - ``CNT_INVALID``
     - RO
     - 0
     - requests to an invalid slot
   * - 0x060
     - ``CNT_MEM_ERRORS``
     - RO
     - 0
     - lines filled with an error response
   * - 0x100 to 0x1FC
     - ``DESC``
     - RW staged
     - 0
     - eight descriptors of eight words, see Descriptors

An access to an address not in the table, or a write to a read-only register, completes with
``pslverr_o`` high and has no effect; such a read returns zero. The counters are 32 bits and wrap.
``CNT_REQUESTS``, ``CNT_PROBES``, ``CNT_LOOKUPS``, ``CNT_MALFORMED`` and ``CNT_INVALID`` follow
from the requests alone (see Timing and order). ``CNT_MISSES``, ``CNT_FILL_BEATS``,
``CNT_STALL_SET`` and ``CNT_MEM_ERRORS`` depend on the cache's history, and
``CNT_FILL_BEATS`` is two per RGBA8 miss and one per other miss.

``STATUS.busy`` is one while any accepted request beat has not left in a response, a read is
outstanding, or a response is held, and may lag by up to 8 cycles. ``STATUS`` bit 1 is one from the
write of a commit or invalidate to the end of its sequence, and bit 2 while the input is held for
it.

Commit and invalidate
~~~~~~~~~~~~~~~~~~~~~

A write of ``CTRL`` with ``pstrb_i[0]`` high and bit 0 or bit 1 of ``pwdata_i`` high starts a
maintenance sequence at the end of the access. A commit (bit 0) copies the staged descriptors; an
invalidate (bit 1) does not. Both do the rest of the sequence:

1. The input is held. A packet whose first beat has been accepted is accepted to its ``tlast``,
   and no later beat is accepted (``s_axis_tready_o`` low).
2. The unit drains: every accepted request has had its response taken by the sink, and no read
   is outstanding.
3. For a commit, the staged descriptors are copied to the committed set as they are at the start
   of the copy cycle. A staging write that completes in the copy cycle is not part of the copy.
   Each copied descriptor is checked, ``SLOT_OK`` and ``DESC_ERR`` are updated, and the level
   offsets are computed.
4. Every cache line is invalidated.
5. The input is opened again.

A commit or invalidate written while a sequence is pending and before its copy cycle is merged
into it: the sequence commits if either write asked for a commit. One written after the copy
cycle starts a second sequence as soon as the first ends, without opening the input between them.
So a request is always served with the descriptors committed when it entered, and a texture that
software rewrites in memory and then commits or invalidates is never read from a line fetched
before. Software must not change a texture in memory while requests that use it are in flight.
A sequence takes the drain time plus at most 160 cycles.

Errors and interrupt
~~~~~~~~~~~~~~~~~~~~

Each ``ERR`` bit is set by its event and stays set until software writes one to it.
``irq_o`` is high while any ``ERR`` bit and its ``IRQ_EN`` bit are both set, and follows a change
of either one cycle later. The malformed and invalid-slot flags and counters are set within 64
cycles of the edge that accepted the packet's last beat. The memory error flag and counter are
set within 8 cycles of the edge that accepted the failing read beat. The descriptor flag is set
before the sequence ends.

Arithmetic
----------

Conventions
~~~~~~~~~~~

FP32 operations are the block's shared pipelines: IEEE 754 binary32 with round to nearest even.
Denormal inputs are read as zero. A result whose exponent, after rounding with an unbounded
exponent, falls below the smallest normal becomes a signed zero, and one above the largest
finite value becomes a signed infinity. ``add(a, b)`` and ``mul(a, b)`` below are these
operations, and ``sub(a, b)`` is ``add(a, -b)``. An exact cancellation gives +0. Integer
operations are exact. ``>>`` on a signed value is an arithmetic shift, so it rounds toward minus
infinity, and ``floor`` is the mathematical floor. MAXF is the largest finite FP32 value
(0x7F7FFFFF).

Sanitized inputs
~~~~~~~~~~~~~~~~

Before any other step, every FP32 input (u, v and the explicit gradients) is sanitized: a NaN
becomes +0, +inf becomes MAXF, -inf becomes -MAXF, and a denormal becomes a zero of its sign.
The results of the quad differences are sanitized the same way.

Derivatives
~~~~~~~~~~~

In implicit mode, with u_p and v_p the sanitized coordinates of all four pixels whether active or
not:

- dudx_0 = dudx_1 = sub(u_1, u_0) and dudx_2 = dudx_3 = sub(u_3, u_2),
- dudy_0 = dudy_2 = sub(u_2, u_0) and dudy_1 = dudy_3 = sub(u_3, u_1),
- dv/dx and dv/dy likewise from v.

In explicit-gradient mode the four derivatives of each pixel come from beats 1 and 2.

Footprint
~~~~~~~~~

Per pixel, with W and H of level 0 as FP32 values (exact):

1. gxu = mul(dudx, W), gxv = mul(dvdx, H), gyu = mul(dudy, W), gyv = mul(dvdy, H).
2. Lx = add(mul(gxu, gxu), mul(gxv, gxv)) and Ly = add(mul(gyu, gyu), mul(gyv, gyv)).
3. Qx = lg(Lx) and Qy = lg(Ly), with lg defined below.
4. The x axis is major when Qx >= Qy. Qmax and Qmin are the larger and the smaller of Qx and Qy.
   The major derivative (du, dv) is (dudx, dvdx) when x is major, else (dudy, dvdy), taken as
   sanitized and unscaled.

lg(x) for a non-negative FP32 value x (Lx and Ly are never negative or NaN) is a signed 16-bit
integer:

- lg(+0) = -32768 and lg(+inf) = 32767.
- For a normal x = 2^e m with 1 <= m < 2, lg(x) = 256 e + f(m), where f(m) = floor(256 log2 m),
  0 to 255. f is exact: with m as a 24-bit value 1.m[22:0], and for each index i = m[22:14] (the
  top nine fraction bits), c_i = floor(256 log2(1 + i/512)); the next threshold
  t_i = 2^((c_i + 1)/256), rounded up to 24 bits (a multiple of 2^-23), is compared with m, and
  f(m) = c_i + 1 when m >= t_i and t_i < 1 + (i + 1)/512, else c_i. No interval of nine index
  bits contains two thresholds, and since 2^(j/256) is irrational for j not a multiple of 256,
  this equals floor(256 log2 m) for every m.

So lg(Lx) = floor(256 log2 Lx), the log2 of the x axis length times 512.

Probe count and LOD
~~~~~~~~~~~~~~~~~~~

Anisotropic sampling is enabled for a pixel when the mode is not explicit LOD, the minification
filter is linear and A > 1. Without it, N = 1 and the raw LOD is R = Qmax >> 1 in implicit and
explicit-gradient modes, and R = lod_p in explicit-LOD mode.

With it:

1. D = Qmax - Qmin (0 to 65535).
2. N0 = 1 + the number of n in 1 to 15 with D > T_n, where T_n = floor(512 log2 n). The
   thresholds are 0, 512, 811, 1024, 1188, 1323, 1437, 1536, 1623, 1700, 1771, 1835, 1894,
   1949, 2000.
3. N = min(N0, A).
4. R = (Qmax >> 1) - C_N, where C_N = round(256 log2 N): 0, 256, 406, 512, 594, 662, 719, 768,
   812, 850, 886, 918, 947, 975, 1000, 1024 for N = 1 to 16.

Then, with all values signed 8.8 fixed point and the sums exact:

5. B = R + descriptor LOD bias + request bias.
6. LOD = min(max(B, minimum LOD), maximum LOD). When the minimum is above the maximum the
   maximum wins.
7. LOD <= 0 is magnification: the filter is the magnification filter, the pixel takes level 0
   alone, and N is set to 1.
8. LOD > 0 is minification: the filter is the minification filter and N stays. The levels
   depend on the mip mode:

   - none: level 0 alone,
   - nearest: level min((LOD + 128) >> 8, L - 1) alone,
   - linear: with LODc = min(LOD, 256 (L - 1)), level lo = LODc >> 8 and fraction
     f = LODc & 255. When f = 0 the pixel takes level lo alone, otherwise levels lo and lo + 1.

The level weight of a level taken alone is 256. With two levels, level lo has weight 256 - f and
level lo + 1 has weight f.

Probes
~~~~~~

Probe k of N, k = 0 to N - 1, lies at

- u_k = u and v_k = v when N = 1,
- u_k = add(u, mul(c_Nk, du)) and v_k = add(v, mul(c_Nk, dv)) when N > 1,

where u and v are the pixel's sanitized coordinates and c_Nk is the FP32 value nearest to
(2k + 1 - N) / (2N) (ties to even; the middle probe of an odd N has c = 0). Every probe is taken
on each of the pixel's levels. The probes of a pixel are visited k by k, each on its first level
and then on its second.

Texel positions
~~~~~~~~~~~~~~~

For each probe and level, and for each axis separately (u with the level's width S = W_l and the
wrap mode of u, v with S = H_l and the wrap mode of v):

1. U = floor(u_k 2^24), saturated to the signed 40-bit range [-2^39, 2^39 - 1]. An infinite u_k
   saturates.
2. Wrap the coordinate:

   - repeat: F = U mod 2^24, in [0, 2^24).
   - mirrored repeat: with I = U >> 24 and r = U mod 2^24, F = r when I is even and
     F = 2^24 - 1 - r when I is odd.
   - clamp to edge and clamp to border: F = min(max(U, -2^24), 2^25).

3. T = F S, with 24 fractional bits. For the linear filter T' = T - 2^23, for nearest T' = T.
4. P = (T' + 2^15) >> 16, the texel position with 8 fractional bits, rounded to nearest with
   halves rounded up.
5. i0 = P >> 8. For the linear filter, i1 = i0 + 1 and the fraction is a = P & 255. For the
   nearest filter, i1 = i0 and a = 0.
6. Wrap each index i in {i0, i1}:

   - repeat: i + S when i < 0, i - S when i >= S, else i,
   - mirrored repeat: -1 - i when i < 0, 2S - 1 - i when i >= S, else i,
   - clamp to edge: min(max(i, 0), S - 1),
   - clamp to border: i in [0, S - 1] is kept, any other index is a border index.

The x axis gives columns x0, x1 and fraction a, the y axis rows y0, y1 and fraction b. The
footprint is texel 0 at (x0, y0), texel 1 at (x1, y0), texel 2 at (x0, y1) and texel 3 at
(x1, y1). A texel whose column or row is a border index is a border texel, and takes the border
color in place of memory. The nearest filter reads texel 0 alone.

Filtering
~~~~~~~~~

Texels are first decoded to RGBA8 (see Formats), and a border texel is the border color in
RGBA8. Each 8-bit channel c then becomes a 16-bit filter value:

- c 257 for alpha, for every channel without sRGB, and for every channel of a non-RGBA8 format,
- SRGB[c] for R, G and B of an RGBA8 texture with sRGB set, where
  SRGB[c] = round(65535 s(c / 255)) with s(x) = x / 12.92 for x <= 0.04045 and
  ((x + 0.055) / 1.055)^2.4 above. The border color of such a texture is decoded the same way.

For each probe on one level, per channel, with the bilinear weights
w_0 = (256 - a)(256 - b), w_1 = a (256 - b), w_2 = (256 - a) b and w_3 = a b:

- Sp = sum over the footprint's texels of w_t c_t. The nearest filter has a = b = 0, so only
  texel 0 counts, with weight 65536.

For each pixel and channel:

1. S = sum over the pixel's probes and levels of (level weight) Sp, exactly (below 2^44).
2. V = S >> 20.
3. Tn = V RN_N with RN_N = round(65536 / N): 65536, 32768, 21845, 16384, 13107, 10923, 9362,
   8192, 7282, 6554, 5958, 5461, 5041, 4681, 4369, 4096 for N = 1 to 16.
4. The channel is Tn 2^-36 rounded to the nearest FP16 value, ties to even, with FP16 subnormals
   produced below 2^-14. The value never rounds above 1.0.

Per-pixel memory errors
~~~~~~~~~~~~~~~~~~~~~~~

A pixel's memory error bit is set when a line that any of its probes reads was filled with an
error response. Every non-border texel of a probe's footprint is read, whatever its weight, so a
linear probe reads all four texels and a nearest probe texel 0 alone. The line of a failed fill
stays in the cache while probes that were waiting for it have not read it, and any probe that
finds it there in that time reads the failed line too. After the last of those has read it, the
line is dropped and its next use fetches it again. So which requests share a failed fill depends
on timing; a block whose every read fails gives the error bit to every pixel that reads it.

NaN and infinity
~~~~~~~~~~~~~~~~

Coordinates and gradients that are NaN or infinite set no error flag. Their results follow from
the steps above: NaN reads as +0 and infinity as MAXF, gradients whose scaled squares overflow
give lg = 32767 and so the largest LOD, zero gradients give lg = -32768 and so R = -16384, and a
coordinate beyond the fixed-point range saturates.

Cache and memory
----------------

The cache holds 256 lines of one block each, decoded to RGBA8. It never holds a line of a
descriptor set other than the current committed one, and a line is fetched once for all the
probes that wait for it at the same time. Which lines are resident, and so how many reads the
unit issues, depends on the request history and on timing; the reference model predicts colors
and per-request error bits, not reads.

Every read the unit issues lies inside a texture of a slot that is valid in the committed set, is
one beat at a 32-byte boundary or two beats at a 64-byte boundary, and never crosses a 4 KB
boundary. At most 32 lines are outstanding at once.

A read response other than OKAY on either beat of a line fills the line with zero texels and sets
its error bit, and the memory error flag and counter count the line once.

Timing and order
----------------

Requests are served in order, and nothing reorders them. The unit accepts one request beat a
cycle. It spends one cycle on each probe pass through the cache, where a probe on one level is
one pass, or two or four passes at a repeat edge (below), and one cycle on each request that has
no active pixel or an error. With the texture resident and the response never stalled, a request
therefore costs max(its beats, its passes) cycles, or max(its beats, 1) when it has no pass. A
run of such requests takes at most the sum of their costs, and less where the beats of one
overlap the passes of another.

Repeat edges
~~~~~~~~~~~~

The four texels of a footprint lie in four different data banks and their blocks in four
different tag banks, except at the repeat edge of a level, where x0 = S - 1 and x1 = 0 under
repeat. There texels S - 1 and 0 share a data bank at different lines when S is odd and at least
5, and their blocks share a tag bank when BX_l (or BY_l for rows) is odd and at least 3. An axis
conflicts when it is at the repeat edge and either holds. A probe that conflicts in one axis
takes two passes, one per texel column or row, and one that conflicts in both takes four, one per
texel. A level of size up to 4 never conflicts, because both texels lie in one block.

``CNT_PROBES`` counts each probe on each level once, and ``CNT_LOOKUPS`` counts its passes.

Collisions
----------

- Two probes in a row that miss on the same line: the line is allocated and fetched once, and
  both read it.
- A probe that hits a line whose fill is in flight: a hit; it reads the line after the fill.
- A release, a fill and an allocation of one line in one cycle: a hit on the line sees its
  count after the release, but the victim choice sees the count before it, so a line whose count
  returns to zero can be replaced from the next cycle on.
- A set whose every way has waiting probes: the lookup waits, and ``CNT_STALL_SET`` counts each
  cycle, until a way's count returns to zero. Nothing of the waiting probe takes effect until all
  its lookups can.
- A full miss queue or latency FIFO: the lookup waits.
- A commit or invalidate written while requests are in flight or misses outstanding: the
  sequence waits for the drain (see Commit and invalidate). A sequence written while the miss
  queue is full waits for its reads like any other.
- A commit or invalidate written while another is pending: merged or queued as above.
- A staging write in the copy cycle of a commit: not part of the copy.
- A one written to an ``ERR`` bit in the same cycle as a new event of that bit: the bit stays set.
- A counter event in the same cycle as a read of that counter: the read returns the value before
  the count.

Accuracy
--------

The colors above are the specification, and the reference model matches them bit for bit. A
second model in double precision bounds this specification's own error. It takes the discrete
choices, the level fraction f and the texel indices from the bit-exact model, computes LOD, probe
positions and colors in double precision from the sanitized inputs, and bounds:

.. list-table::
   :header-rows: 1

   * - quantity
     - bound
   * - LOD
     - within 1/64 of log2(sqrt(max(Lx, Ly))) - log2(N) plus the biases, before the clamps
   * - probe position
     - within 1/256 texel of (wrapped coordinate) S - 1/2 (linear) in each axis
   * - color
     - within 2^-8 of full scale

The discrete choices are those that move a result by a whole texel or level: N, the major axis
(where N > 1), magnification against minification, the level or level pair, and the texel that a
nearest-filter probe takes. Double precision's own choices follow the rules above applied to
double-precision values (D, the LOD and the texel position without their fixed-point grids). The
discrete choices of the bit-exact model equal double precision's for at least 99% of pixels. The
fraction f and the texel indices of a linear probe are not discrete choices, because a step in
either moves the color only within the bounds above. The bounds
hold for finite coordinates whose probe positions lie within 2^13 texels of zero on their level
(|u_k| W_l and |v_k| H_l below 2^13), for gradients whose scaled squared lengths Lx and Ly are
normal FP32 values, and for textures up to 16,384 texels.
