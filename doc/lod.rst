car_lod engineering note
========================

``car_lod`` turns the barycentrics of a quad into texture coordinates and a level of detail for
each enabled uv set. It takes one set of four pixels a cycle, keeps no state across quads other
than its slot RAM, and writes each result into the uv queue of ``car_order`` at a fixed latency.
The arithmetic follows "Barycentric Coordinates as Interpolants" (Russ Brown), the section on
partial derivatives and mip-map depth, anchored at the nearest vertex as described in
``architecture.rst`` (car_setup).

Datapath per set
----------------

An item from ``car_bary`` is registered and its slot is read from the lod slot RAM in the same
cycle. The next cycle issues set 0 into the operand registers. For a quad with two sets the
issue point leaves the following input cycle empty, so set 1 is issued then from the same input
register and the held RAM read data. Every later stage is a fixed pipeline with no stall.

With n the anchor vertex, j = n+1 and k = n+2 (mod 3), and b the barycentrics of one pixel, each
pixel and coordinate (u shown) goes through these stages:

.. list-table::
   :header-rows: 1

   * - stage
     - operation
     - blocks
   * - terms
     - b_j du_j and b_k du_k, with du_j and du_k lifted by 2^lift
     - 2 multipliers
   * - delta
     - du = b_j du_j + b_k du_k (times 2^lift)
     - adder
   * - coordinate
     - u = u_n + du, with du scaled back by 2^-lift, then infinity and NaN replaced by finite
       values
     - adder
   * - slope
     - du qx and du qy (analytic mode)
     - 2 multipliers
   * - difference
     - gx_u - du qx and gy_u - du qy, or neighbour differences of du
     - 2 adders
   * - level
     - scale, squares, sums, larger sum, log2, times 1/S in the log
     - 4 multipliers, 2 adders per pixel

The anchor barycentrics b_j and b_k are picked by an explicit decode of n, so no index can pass
the end of the three-entry array. Both modes use the same adders and multipliers, so the latency
does not depend on the mode. The unit holds 32 multipliers and 32 adders for the coordinates and
derivatives plus 16 multipliers and 8 adders in the four level blocks.

The latency from ``bary_valid_i`` to ``uvq_we_o`` is 9 + 4 CarFmulLat + 3 CarFaddLat cycles
(44) for set 0 and one more for set 1. The level block finishes four cycles before the uv beat
is due, and its result waits in a delay line, so that the latency the queue sizes were set for
stays as it was. The unit testbench prints the latency it measured. The slot free pulse follows
its last quad or end item by two cycles. The read of the slot happens in the item cycle, and the
second set only uses the RAM's output register, which a write cannot disturb.

Valid bits and resets
---------------------

A valid bit travels with each set from the operand registers to the uv beat. Only the valid bits
and the control state (input valid, second-set flag, free pulse, ``uvq_we_o``) are reset. Every
data register has no reset and loads only in a cycle in which the item entering it is valid,
which synthesis can turn into clock gating. The FP32 blocks take the same valid bit on
``valid_i``. The slot constants that later stages need (u_n, Q, G, 1/S, fallback flags, shift
counts and the set index) travel in ``car_delay`` lines beside the FP32 pipelines, chained so that
each line's valid output starts the next.

Every assertion on data is qualified by a valid bit. The module checks that the FP32 blocks'
``valid_o`` agree with the delay lines at every stage, that the level blocks finish together and
in step with the uv beat, and that every uv beat is known and finite. ``busy_o`` still reads a
41-bit shift register of the operand valid bit.

Derivative modes
----------------

In analytic mode (``deriv_quad`` = 0) the derivative of u per subpixel is
(G - du Q) / S, where G = gx_u or gy_u and Q = qx or qy are sums of weighted edge coefficients
from setup and 1/S comes from ``car_bary`` at the same scale. The difference G - du Q is formed
in FP32, and the level block applies 1/S (see below). A fallback pixel has 1/S = 0. Its
difference operands are forced to zero, so an overflowed product cannot turn into NaN, and its
derivatives are zero.

In quad mode (``deriv_quad`` = 1) the x derivative of pixels 0 and 1 is du(1) - du(0), of
pixels 2 and 3 du(3) - du(2). The y derivative of pixels 0 and 2 is du(2) - du(0), of pixels 1
and 3 du(3) - du(1). Differences of du rather than of u keep the bits that u_n would cancel.

Units and scaling
-----------------

Setup stores gx and gy of each set multiplied by 2^-deriv_exp of that set (``deriv_exp``, 8 bits,
in ``car_lod_set_t``), chosen so that nothing on the analytic path of the set overflows FP32.
qx and qy are stored unscaled. When the operands of a set are registered, Q is multiplied by
2^-deriv_exp of that set by subtracting the offset from its exponent field. The analytic
difference of the set therefore comes out scaled by its own 2^-deriv_exp. A nonzero Q is an
integer and setup's offset is at most 69, so the scaled Q is at least 2^-69. Q is still flushed
to zero when its exponent field is not above the offset, as a guard against slot data that
setup would not send.

The weighted terms step per subpixel, so the analytic derivative is multiplied by 256 to get
units per pixel. Both modes then multiply the u derivatives by 2^log2_w and the v derivatives by
2^log2_h of the set. In analytic mode the shift of a coordinate is log2_w (or log2_h) + 8 +
deriv_exp of the set, up to 278, and in quad mode log2_w (or log2_h) alone. Quad mode ignores
``deriv_exp``.

The level block never forms the scaled derivatives in FP32. It adds the shift and the unbiased
exponent of 1/S into a 12-bit signed exponent and scales all four derivatives of a pixel by a
common power of two, so that the largest lies in [1, 2). The squares and sums then stay in
[2^-252, 8), and the common exponent is added back after the log. Derivatives more than 2^126
below the largest are flushed, which moves the squared length by less than 2^-250 of itself.
The two squared lengths are compared as integers and the larger one goes to the log. The log2 of
the mantissa of 1/S enters the log of the squared length twice, in a stage of its own. In quad
mode the level block sees 1/S = 1.

Because 1/S is applied as a log, the derivative never has to hold the product (G - du Q) / S in
FP32, so a small 1/S cannot flush it to zero and a large one cannot make it infinite.

Difference lift
---------------

The interface bounds hold down to vertex differences of 2^-126. A set with differences near
2^-106 and a w ratio of 2^16 has terms b_j du_j near 2^-122 at most pixels, and some of them
fall below 2^-126 and are flushed by the FP32 multipliers. du is then wrong by up to 2^-125, and
in analytic mode G - du Q amplifies that. Without the lift, 184 of 7,138 pixels of case 1 of
``make top TEST=uv_tiny`` (seed 28) missed the LOD, by up to 0.095.

We therefore lift a set whose differences are all below one. With t the largest exponent field
of du_j, du_k, dv_j and dv_k of the set, lift = 127 - t for 0 < t < 127 and a deriv_exp of zero,
and lift = 0 otherwise. The operand registers take:

- du_j, du_k, dv_j and dv_k times 2^lift, by adding lift to each nonzero exponent field, which
  puts the largest difference in [1, 2),
- Q times 2^-deriv_exp of the set, or 2^-lift when the offset is zero,
- in quad mode, a common factor of 2^-lift (exponent field 127 - lift) in place of one.

The terms and the delta are then at 2^lift scale, the slope products du Q come out at the same
scale as before, and the quad differences are scaled back in the level block. The coordinate
adder takes du times 2^-lift, by subtracting lift from the exponent field of the delta and
flushing to zero below 2^-126. Infinity and NaN pass unchanged. lift travels beside the FP32
pipeline in the delay line of the delta stage.

lift is at most 126, so a nonzero Q is at least 2^-126 after scaling. A set with a nonzero
deriv_exp has a difference of at least 2^59 and is never lifted. Scaling by a power of two is
exact in the FP32 blocks while every value stays in the normal range, so results change only
where a term, delta or slope of the unlifted path would have fallen below 2^-126. The lift is one
per set, so a set whose u differences are one or more and whose v differences are near 2^-110 is
not lifted, and its v terms can still flush. Its LOD is set by u.

log2 table
----------

The log of the larger squared length is its exponent plus log2 of its mantissa. The mantissa log
comes from ``car_lod_log2_table``, which ``rtl/gen/log2_table.py`` generates. It has 256 entries
indexed by the top eight mantissa bits, each the mean of log2 at the two ends of its interval,
with 12 fractional bits. Its worst error is 0.0029 in log2. The same table, instanced once per
pixel at the operand registers, gives log2 of the mantissa of 1/S. The LOD therefore carries at
most 0.0015 from the length and 0.0029 from 1/S, together under a seventh of 1/32. Rounding the
result to 8 fractional bits adds at most 1/512.

Clamping
--------

The LOD is half the log2, rounded to nearest with 8 fractional bits.

.. list-table::
   :header-rows: 1

   * - condition
     - LOD
   * - every derivative zero, including every fallback pixel in analytic mode
     - CarLodMin (0x8000)
   * - a derivative or 1/S is infinite or NaN
     - CarLodMax (0x7fff)
   * - result above 127 + 255/256
     - CarLodMax
   * - result below -128
     - CarLodMin
   * - otherwise
     - the rounded value

Timing
------

The unit is synthesized alone at the slow corner against ``syn/car_unit.sdc`` (2,500 ps clock,
ports at 500 ps). The figures below come from ``make synth SYNTH_TOP=car_lod``, with
``SYNTH_GOAL=balanced`` where the table says so. The earlier design is the tree before this
rework, synthesized from the same script. Registers are counted in the netlist, split by
whether the cell has an asynchronous reset.

.. list-table::
   :header-rows: 1

   * - design, goal
     - WNS (ps)
     - TNS (ps)
     - area (um^2)
     - cells
     - registers with reset
     - registers without reset
   * - earlier, balanced
     - -119.2
     - -1,997.0
     - 36,990.9
     - 211,699
     - 52,072
     - 1,959
   * - reworked, balanced
     - -269.3
     - -30,317.3
     - 33,526.0
     - 240,075
     - 46
     - 48,586
   * - earlier, speed
     - 0
     - 0
     - 42,894.9
     - 271,039
     - 52,072
     - 1,959
   * - reworked, speed
     - 0
     - 0
     - 38,960.5
     - 289,984
     - 46
     - 48,586

Under the default goal the clock is met, with a worst endpoint slack of 1,351.3 ps (earlier
1,330.2 ps). Under the balanced goal the clock is missed. In the earlier design the worst path
started at an operand register inside the four multipliers by 1/S of a pixel, which share that
operand, so synthesis merged their operand registers and the fan-out grew fourfold. Those
multipliers are gone. An intermediate tree, with the reworked lod and the FP32 blocks from before
their valid-bit change, met the clock under the balanced goal with the same script (WNS 0,
32,850.9 um^2). With the valid-gated FP32 blocks every failing endpoint lies inside a
``car_fp_mul`` instance: the upper half of the product (stage 4) of the square and slope
multipliers, and the rounding (stage 5) of the slope and term multipliers. None lies in lod's
own logic, so the remaining misses are left to the FP32 blocks. The synthesis script does
not use the library's clock-gating cells, so each load enable is built as a multiplexer in front
of its flop.

Since then the FP32 blocks have changed and the balanced goal has become the default. On the
tree before the latest change, ``make synth SYNTH_TOP=car_lod`` met the clock with a worst endpoint
of 94.2 ps (32,550.4 um^2), and every endpoint under 130 ps was a partial product of a multiplier
whose ``b`` operand is shared by the four pixels (the term and slope multipliers). Synthesis
merged the four operand registers, so one flop drove the partial products of every pixel. In the
whole design one of them missed by 0.5 ps. ``car_fp_mul`` now clears each mantissa register where
the other operand is zero (``doc/arith.rst``), which keeps the registers of the pixels apart.
After that change the unit alone meets the clock with a worst endpoint of 186.8 ps (the term
products, 128.4 ps before) and 33,209.6 um^2, and none of its endpoints is among the 100 worst of
``make synth`` on the whole design, the 100th of which is at 122.1 ps.

The lod slot RAM is above 4,096 bits, so synthesis cuts it to one word and its read path is not
in these figures. Layout of this unit is in ``layout.rst``.

With the offset per set and the difference lift, ``make synth SYNTH_TOP=car_lod`` under the
balanced goal, which is now the script's default, meets the clock (WNS 0, TNS 0) with
32,738.6 um^2 and 234,796 cells, 46,581 of them registers. The tree just before, synthesized the
same way, gave WNS 0, 32,550.4 um^2 and 233,239 cells. A build with the offsets but not yet the
lift missed by 31.8 ps inside a term multiplier, on a path that neither change touches, so the
margin of this unit at the slow corner is small.

Checks
------

The module carries concurrent assertions for the empty cycle after a two-set quad, the item
kinds, a write to a slot that is being read, the anchor index, known and finite u and v in every
uv beat, the valid bits of the FP32 blocks, the level blocks and the delay lines, and a free
pulse exactly two cycles after each last quad or end item and at no other time.

The unit testbench (``make unit UNIT=lod``) computes the slot constants, barycentrics and 1/S
as setup and bary would, in double rounded to FP32, and compares the unit against a
double-precision model written from ``interface.rst``. The model uses the true w products and
takes the analytic derivative by the quotient rule, not the anchored form. It runs 400 random
triangles with w ratios up to 2^16, both modes, zero, one and two sets, 1x and 4x evaluation
positions, injected fallback pixels, tokens and end items through four slots, plus a
perspective floor with the far vertex as vertex 0 at w ratios 2^8 and 2^16 in both modes.

The testbench picks ``deriv_exp`` per set as the smallest offset that keeps that set's G, Q and
du Q at covered pixels below 2^120. Half the time it adds a random extra that keeps every nonzero
constant of the set above 2^-90, but only to a set whose largest difference is at least one,
because setup never gives a smaller set an offset and the lift applies only at offset zero. It
stores G scaled to match, Q unscaled, and sends a random offset in quad mode too. One triangle in
32, and 24 more in analytic mode, have u and v of magnitude 2^64 to 2^120. One quad-mode triangle
with the largest texture saturates the LOD. Four directed triangles of 30 to 60 pixels with
w = (1, 2^16, 2^16) put a set with differences near 2^-106 beside a set with u = (0, 2^127,
-2^126), in both modes and with either set small. The testbench fails below 99% of covered pixels
within 1/32 in either mode, in either floor, among the large coordinates, or in the small or the
large set of the directed triangles, and prints every miss. It also fails unless some triangle
gave its two sets different offsets. With seed 1 every checked pixel is within 1/32 (4,462 in
each set of the directed triangles), 314 of 433 triangles carry a nonzero offset, 123 have
different offsets in their two sets, and the largest is 107. With the lift taken out of a copy of
the RTL, 3,740 of the 4,462 pixels of the small sets were within 1/32 and the run failed.

``make unit UNIT=lod_extra`` checks that ``busy_o`` stays high while any item owes a uv beat.

Known limits
------------

- The coordinate adder takes du after the lift is taken off, so a du below 2^-126 is still
  flushed. Coordinates of magnitude below about 2^-109 can therefore miss the 2^-16 bound on u
  and v. Vertex differences below 2^-126 are flushed to zero by setup's subtract, which the
  interface places outside its bounds.
- Random triangles in the testbench do not go below 2^-100. Only the directed triangles reach
  2^-106.
- A wrongly rounded last LOD bit, a dropped fallback zeroing, or a lost log2 of the mantissa of
  1/S is not visible to the testbench, because each stays inside 1/32 for finite inputs. A wrong
  exponent of 1/S or a missing ``deriv_exp`` is caught.
- The testbench's choice of ``deriv_exp`` is its own and does not follow setup's rule. Lod runs
  with the offsets that setup actually sends only in the top-level tests.
