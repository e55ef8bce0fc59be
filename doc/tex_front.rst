Texture unit front end
======================

The front end of ``car_tex_top`` turns the request stream into one item per probe on one level,
with every texel of the probe's footprint addressed. It is four units in a chain, each with a
valid/ready link on either side: ``car_tex_in`` parses packets into pixels, ``car_tex_lod`` finds
each pixel's footprint, ``car_tex_probe`` expands a pixel into its probes and ``car_tex_addr``
forms the texel positions. The arithmetic is that of the interface specification, section
Arithmetic, bit for bit.

Every unit that uses the shared FP32 pipelines (``car_fp_add``, ``car_fp_mul``) issues an item
only with a credit for a place in its own output FIFO. The pipelines never stall, so an item in
flight always has somewhere to land, and the output can be held for any time without loss.
``car_tex_addr`` has no FP32 block but works the same way, so no ready signal crosses more than
one FIFO. An item holds its credit from its issue until the unit behind pops it: for the latency
below while the FIFO passes a push straight to its output register, and for two cycles more once
a held cycle of the output has filled that register (two items), so that pushes go through the
FIFO's RAM, a write and a read. Each FIFO is the latency plus three, the least depth at which the
unit takes one item a cycle on that longer way, so a cycle in which the unit behind holds its
ready costs no more than that cycle. The unit behind holds it for a cycle when its own credits
run out, ``car_tex_probe`` until it sends a pixel's last probe, and ``car_tex_tag`` for each
pass of a split probe after the first (one cycle for two passes, three for four).

The depth below is the count of credits. Each FIFO's RAM has the next power of two of entries
(16, 32, 16 and 8), because the reference of the layout's equivalence check reads x past the end
of a RAM whose depth is not a power of two, and the check then has to prove the pointers in range
(see the layout note, section Texture unit). The entries above the credits are written and read in
turn as the pointers wrap, but never hold more items than the credits allow.

.. list-table::
   :header-rows: 1

   * - unit
     - input item
     - output item
     - latency to the FIFO head (cycles)
     - FIFO depth
   * - ``car_tex_in``
     - request beat
     - ``car_tex_pixel_t``
     - 7 from issue, 8 from the ``tlast`` beat
     - 10
   * - ``car_tex_lod``
     - ``car_tex_pixel_t``
     - ``car_tex_foot_t``
     - 22
     - 25, as two FIFOs of half the item's width, so that each stays in flops (at most 4,096 bits,
       2,816 in each RAM of 32 entries)
   * - ``car_tex_probe``
     - ``car_tex_foot_t``
     - ``car_tex_probe_t``
     - 12
     - 15
   * - ``car_tex_addr``
     - ``car_tex_probe_t``
     - ``car_tex_fetch_t``
     - 5
     - 8

A request without an active pixel, a malformed packet and a request to an invalid slot become one
marker item, which passes every unit as one item with ``marker`` and ``req_last`` set, one probe,
level 0, level weight 256, zero coordinates and no texels. Each unit's ``busy_o`` is high while
it holds or expects an item.

car_tex_in
----------

The parser has four packet buffers, filled and emptied in turn. One fills from the stream while
the oldest complete one issues its pixels, and a buffer is free again once its last item has
issued. A buffer holds the header of the first beat and the first three beats, sanitized as they
are written. Beats past the third can only belong to a malformed packet and are dropped. ``s_axis_tready_o`` is a flop that looks one
cycle ahead: it is high when the buffer that will be filling next cycle is free and, at a packet
boundary, ``hold_i`` is low. It is low in reset and in cycle 1.

At ``tlast`` the packet is classified from its first beat's mode and its beat count. A malformed
packet or a well-formed one to a slot whose ``desc_i[slot].valid`` is low gets a marker, and
``malformed_o`` or ``invalid_o`` pulses for one cycle after the edge that accepted ``tlast``. The
top uses each pulse both for its ``ERR`` flag and for its counter.

A full buffer issues one item a cycle: its lowest remaining active pixel, or the marker. A
request therefore costs max(its beats, its items) cycles, since the free buffers take the packets
behind it meanwhile. Four buffers hide a three-beat request behind any three requests ahead of
it, which issue for at least a cycle each. The issued pixel's four derivatives go through four
``car_fp_add`` blocks:

.. list-table::
   :header-rows: 1

   * - mode
     - adder operands
   * - implicit
     - the pixel's quad differences, for example dudx = u[p | 1] + (-u[p & 2]) and
       dudy = u[p | 2] + (-u[p & 1]), on sanitized coordinates
   * - explicit gradients
     - g + (-0), which is g exactly, so both modes share one path
   * - explicit LOD, marker
     - +0 + (-0) = +0

Each pixel forms its own four differences, so a difference that two pixels share is computed
twice, with the same result. The sums are sanitized as they enter the output FIFO.

car_tex_lod
-----------

One pixel a cycle goes through these stages.

.. list-table::
   :header-rows: 1

   * - stage
     - operation
   * - operand
     - W and H of the slot converted to FP32 (exact), request and descriptor bias added
   * - scale (5)
     - gxu, gxv, gyu, gyv on four multipliers
   * - square (5)
     - their squares on four multipliers
   * - length (5)
     - Lx and Ly on two adders
   * - log
     - the log2 table entries of Lx and Ly
   * - major
     - Qx = lg(Lx) and Qy = lg(Ly) from the table compares, major axis, Qx - Qy, Qmax >> 1,
       whether anisotropy is enabled
   * - count
     - N0 from D = Qmax - Qmin, the magnitude of Qx - Qy, and the 15 thresholds as a
       thermometer code, N = min(N0, A)
   * - bias
     - B = R + both biases, with C_N from a 16-entry constant
   * - clamp
     - LOD = min(max(B, minimum), maximum)
   * - levels
     - filter, level or level pair, fraction f, N = 1 under magnification
   * - (FIFO)
     -

The coordinates and the four derivatives ride beside the FP32 blocks in a ``car_delay``, and only
the major pair (du, dv) goes on after the major stage. The descriptor fields of the last two
stages are read into flops at the bias stage.

``car_tex_lod_log2`` forms lg(x) from the exponent and the table ``car_tex_lod_log2_table``,
written by ``rtl/gen/tex_log2_table.py``. Entry i (the top nine fraction bits) holds the
candidate c_i and the offset of the threshold 2^((c_i + 1)/256), rounded up to 2^-23, from the
start of the interval, in units of 2^-23. When the threshold lies beyond the interval the offset is
written as 2^14, which no remainder reaches, so one compare of the low 14 fraction bits decides
c_i or c_i + 1. The generator works in integers only. Because the steps are a concatenation,
lg(x) = {exponent - 127, steps} for a normal x. The table read and the compare meet at a pair
of ports, and ``car_tex_lod`` registers between them, because in one cycle after the adder's
output register the two missed the clock at the slow corner (see Texture unit synthesis, Timing
closure). The unit test connects the ports directly.

car_tex_probe
-------------

The unit holds the pixel at its input and issues one probe a cycle, k from 0 to N - 1 and, for
each k, the first and then the second level. ``in_ready_o`` is high only in the cycle that issues
the pixel's last probe. A probe's offset is c(N, k) times du and dv on two multipliers, from the
constant table ``car_tex_probe_coef_table`` (indexed by N - 1 and k, written by
``rtl/gen/tex_probe_table.py`` with exact fractions), and then u + offset and v + offset on two
adders. For N = 1 the adders get -0 in place of the product, which leaves u and v exactly as they
were, signed zeros included. Level, level weight (256, 256 - f or f), first and last probe of the
pixel and last probe of the request are set at issue and delayed beside the FP32 blocks.

car_tex_addr
------------

Both axes go through the same five steps, u with the level's width and v with its height.

.. list-table::
   :header-rows: 1

   * - stage
     - operation
   * - align
     - integer part and sticky bit of \|u\| 2^24 from a 64-bit shift, zero and saturation
       classes, level size S = max(1, size >> level)
   * - wrap
     - U = floor(u 2^24) saturated to 40 bits, then F by the wrap mode, and whether a repeat edge
       of this size conflicts
   * - product
     - F S as one row per bit of S, reduced by 3:2 compressors to a sum and a carry
   * - position
     - T + 2^15 (minus 2^23 for linear) and the same plus 2^24, so i0 and i1 come from two
       parallel adds, and the fraction a
   * - index
     - the index wrap of each mode, blocks, texels in the block, border flags and conflict marks
   * - (FIFO)
     -

The product rows take F as an unsigned number and the position stage subtracts S 2^27 for a
negative F, which only the clamp modes produce. We keep the product in carry-save form because
synthesis built the first versions, with a carry chain in the product stage, slower than the
clock.

A border index carries block 0 and texel 0 with its border flag. The nearest filter gives
x1 = x0, y1 = y0 and zero fractions. An axis conflicts when it is linear and under repeat,
x0 = S - 1, x1 = 0, and S is odd and at least 5 or ceil(S / 4) is odd and at least 3.

Tests
-----

``make unit UNIT=tex_log2`` checks lg against floor(256 log2 m) for every one of the 2^23
mantissas at exponent 0, then 4,096 mantissas at each exponent from 1 to 254, zero, denormals and
infinity. The reference walks the thresholds 2^(k/256) in double precision, and a second value
from ``$ln`` must agree wherever it is not within 10^-6 of an integer. A threshold within 10^-6
of a mantissa fails the test as undecided, and none is.

``make unit UNIT=tex_front`` chains the four units and checks every item on all four links
against a model of the specification's steps written in the testbench, with its own FP32
arithmetic (double precision rounded once), its own lg and fixed-point conversion, and the
thresholds, C_N and probe offsets computed from their definitions. It runs:

- the explicit-gradient case W = 256, A = 16, Px = 16 + 2^-18, Py = 8, which must give N = 2 and
  LOD 3.0,
- 5 x 5, 20 x 20 (levels 0 and 2) and 25 x 15 repeat textures at the four corners, which must
  carry both conflict marks, and 3 x 3 and 4 x 4, which must carry none,
- an axis log difference of exactly T_n and T_n + 1 for every threshold, and explicit LODs
  around the magnification switch,
- 3,000 random requests in three phases (input gaps, output ready 20% and 70% of cycles, random
  holds) with malformed packets of 1 to 6 beats, invalid slots, empty masks, NaN, infinity,
  denormals and saturating coordinates,
- a rate phase of 1,500 requests with no gaps and no backpressure, which must finish within 64
  cycles of the sum of max(beats, items) over its requests.

The testbench also checks that ``s_axis_tready_o`` is low in reset and in cycle 1, that no packet
starts after a cycle with ``hold_i`` high, that every error pulse comes in packet order within 64
cycles of ``tlast``, and that some unit is busy while a request is open. Under the simulator with
seed 1 the rate phase took 6,546 cycles against a sum of 7,198, and under Verilator
(``make vunit UNIT=tex_front``, another random stream) 6,628 against 7,184.

Synthesis
---------

Each unit synthesized alone by ``make synth SYNTH_TOP=<unit>`` (balanced goal, ASAP7 RVT at the
slow corner, 2,500 ps clock, ports at 500 ps). Every output FIFO is at most 4,096 bits and stays
in flops. The rows of ``car_tex_lod`` and ``car_tex_addr`` are from their RTL after the timing
closure of the whole unit (Texture unit synthesis), the other two from before it, when those
units were already as they are now.

.. list-table::
   :header-rows: 1

   * - unit
     - WNS (ps)
     - worst endpoint slack (ps)
     - area (um2)
     - cells
     - flops
   * - ``car_tex_in``
     - 0
     - +431.8
     - 3,748.1
     - 25,188
     - 6,708
   * - ``car_tex_lod``
     - 0
     - +64.9
     - 7,533.3
     - 52,780
     - 12,764
   * - ``car_tex_probe``
     - 0
     - +203.5
     - 2,592.9
     - 18,227
     - 4,177
   * - ``car_tex_addr``
     - 0
     - +423.7
     - 1,365.4
     - 9,831
     - 1,866
