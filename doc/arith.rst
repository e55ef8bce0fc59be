Arithmetic
==========

The arithmetic of the block is built from four shared FP32 pipelines (``car_fp_mul``,
``car_fp_add``, ``car_int2fp`` and ``car_recip``) and from the per-pixel datapath of
``car_bary``. Every pipeline accepts one operation a cycle and carries a valid bit beside it.
Its latency is set in ``car_pkg`` and each module checks the value it was built for at
elaboration.

FP32 pipelines
--------------

All blocks round to nearest even. Denormal inputs are read as zero. A result whose exponent,
after rounding with an unbounded exponent, falls below the smallest normal becomes a signed
zero, and one above the largest finite value becomes a signed infinity. A NaN input, inf - inf
and 0 * inf give the quiet NaN ``0x7fc00000``. An exact cancellation in the adder gives +0, and
-0 + -0 gives -0.

.. list-table::
   :header-rows: 1

   * - block
     - latency
     - stages
   * - ``car_fp_mul``
     - ``CarFmulLat`` = 5
     - operand register and classification; nine 8x8 mantissa partial products; the products
       as five rows, lower and upper 24 bits added side by side; lower carry added to the upper
       half, normalize, exponent prepared for each normalize and rounding carry; round and pack
   * - ``car_fp_add``
     - ``CarFaddLat`` = 5
     - magnitude compare and both exponent differences; swap and alignment shift with sticky;
       28-bit add or subtract as two carry-selected halves; leading-zero count, normalize and
       exponent with and without the rounding carry; round and pack
   * - ``car_int2fp``
     - ``CarI2fLat`` = 4
     - magnitude, negated by inverting the bits above the lowest set bit, found by a prefix OR;
       leading-zero count; normalizing shift with guard and sticky; round and pack
   * - ``car_recip``
     - ``CarRecipLat`` = 11
     - see below

In the multiplier, products whose weights differ by 16 bits do not overlap, so the nine
partial products are concatenated into five rows. The adder only shifts left by more than one
bit after a near cancellation, where the aligned operand has no bits below its guard bit, so
that shift is exact. ``car_int2fp`` takes a signed input of ``InW`` bits, from 2 to 128, and is
used at 50, 90 and 92 bits.

The rounding stage of the multiplier and the adder only selects among exponents that the stage
before has formed, together with their overflow and underflow flags, so the rounding increment
is the only carry chain in it. Every operand of a block is registered before the first wide
product or compare that it drives. The multiplier normalizes in stage 4, after adding the small
lower carry to the upper half, so the top product bit, which has many loads, does not sit at
the start of the rounding carry chain.

Valid bit and reset
-------------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``valid_i``
     - in
     - the operands on ``a_i`` and ``b_i`` (``x_i`` for the reciprocal) form an item
   * - ``valid_o``
     - out
     - ``valid_i`` delayed by the block's latency; the result port holds that item's result
   * - result (``p_o``, ``s_o``, ``f_o``, ``r_o``)
     - out
     - undefined while ``valid_o`` is low (X in a four-state simulation)

Only the valid chain is reset. The data registers have no reset, and a stage loads only when
the item entering it is valid, so an idle pipeline does not toggle and synthesis can gate the
clocks of each stage. The pipelines cannot be held: an item leaves exactly the latency after it
entered, whatever follows it.

The assertions on results are qualified by the stage's valid bit. They also require that the
item's operands were known when it entered. A caller that ties ``valid_i`` high sends undefined
operands while its own pipeline fills after reset, and its result is then undefined too.

``make unit UNIT=fp_extra`` resets the adder and multiplier 40 times in the middle of traffic,
with operands and ``valid_i`` driven during reset and from the first cycle after the release.
No item sent before a reset may come out, ``valid_o`` must follow ``valid_i`` by exactly the
latency, and each result must match an exact model. The operands are negative integers and -0,
so a wrong sign shows, and every sum and product of them is an integer below 2^24.

``car_setup_weight`` uses the four blocks as they are, valid bits included. Its shared units are
not held while its output is stalled. They run on, and each result is written into the context
of its triangle, which reads it on reaching the stage that needs it (Setup weighting stage,
section Stall behaviour).

Reciprocal
----------

``car_recip`` works on the mantissa m in [1, 2) as a 24-bit integer M. The seed y0 is read
from a constant table of 256 entries of 12 bits, indexed by the top 8 fraction bits. Entry i
is 2 / (m_lo + m_hi) for its segment, which balances the relative error at both ends, so
\|1 - m y0\| < 2^-8. The table is written by ``rtl/gen/recip_table.py``.

Two Newton-Raphson steps follow, each written as e = 1 - m y and y' = y + y e. Products are
split so that no stage holds more than a 12x12 or a 16x8 product:

.. list-table::
   :header-rows: 1

   * - stage
     - operation
   * - 1
     - table read, operand classification, result exponent 253 - E
   * - 2
     - M y0, low 28 bits only, as two 12x12 products
   * - 3
     - e0 from bits 27:12 of the negated product, which is within 2^-8 of one
   * - 4
     - y0 e0 as two 12x8 products, one for each byte of e0
   * - 5
     - y1 = y0 + y0 e0, kept to 2^-24
   * - 6
     - M y1, low 32 bits only, from four 12x12 products
   * - 7
     - e1, kept to 2^-31
   * - 8
     - y1 e1 as two 16x8 products, one for each byte of e1
   * - 9
     - y1 e1 shifted down by 8
   * - 10
     - y2 = y1 + y1 e1, kept to 2^-30
   * - 11
     - round to 24 bits, specials, underflow to signed zero

The shift by 16 of y1 e1 is split over stages 9 and 10. Because the low byte is dropped before
the second shift, the floor is the same as that of a single shift.

Before rounding, y2 is within 1.7 * 2^-30 of 1/m, so the rounded result is within 0.525 ulp
of the exact reciprocal, and 1/(1.0) comes out exact through the rounding carry. The
specification allows 1 ulp. An operand with exponent field 253 or more and a non-zero fraction
has a reciprocal below the smallest normal and returns a signed zero. 1/(+-0) is +-inf,
1/(+-inf) is +-0 and a NaN gives the quiet NaN.

Barycentrics and depth
----------------------

``car_bary`` reads the slot RAM in the issue cycle and starts the four pixel datapaths
(``car_bary_pixel``) one cycle later. Every item leaves 30 cycles after it was issued. Only
primitive quads enter the pixel datapaths. Tokens and end items travel in the control delay
line alone, and an idle cycle loads nothing. The weighted and edge terms are evaluated exactly in
``car_bary_eval``. It splits W alpha and W beta into 12-bit chunks times the 9-bit position,
adds the alpha and beta chunk products, joins the even and the odd chunks into one row each,
and adds the two rows and the quad-origin value in ``car_bary_add3``. That adder compresses
three rows in carry-save form, adds each 24-bit segment with carry-in zero and one, and
selects on the segment carries in the next cycle. S is formed from the three A-hat values by
the same adder.

.. list-table::
   :header-rows: 1

   * - cycle after the slot read
     - result
   * - 4
     - A-hat_i (90 bits) and E_i (50 bits)
   * - 6
     - S (92 bits) and its sign
   * - 8
     - FP32(A-hat_i) and FP32(E_i)
   * - 13
     - e_i = FP32(E_i) * 1/(2A)
   * - 21
     - recip(FP32(S))
   * - 26
     - FP32(A-hat_i) * recip(FP32(S))
   * - 28
     - depth, (e0 z0 + e1 z1) + e2 z2
   * - 29
     - b_i and 1/S selected on S > 0, registered

The depth is the later of the two results, so the barycentrics wait two cycles for it.

We form the depth from the three shares e_i z_i rather than as z0 + e1 (z1 - z0) + e2 (z2 - z0).
With z near the top of the FP32 range a difference z_i - z_0 can exceed it, and the old form then
sent an infinity at covered pixels whose exact depth is finite. At a covered position every e_i
lies in [0, 1] and the three sum to one, so no share and no partial sum exceeds max \|z_i\| by
more than the rounding of e_i. Only where that rounding lifts a share of a z_i at the top of the
range past the largest finite value can a share become infinite. The other two shares are then
within a few ulps of zero, and the exact depth is within those few ulps of the largest value.

The output register saturates the depth. An infinity leaves as the largest finite value of its
sign and a NaN as zero. A NaN needs two opposite infinite shares, which happens only at a helper
pixel, where the e_i extrapolate and no bound applies. The assertion ``depth_finite_a`` checks
that no infinity or NaN leaves a pixel datapath.

A valid bit, reset, travels with each quad through every block and delay line of the pixel
datapath, and the control fields travel beside their own valid bit in a ``car_delay`` line.
Data registers have no reset and load only when their stage holds a valid item. The occupancy
count behind ``busy_o`` and the valid bits are the only reset state. Assertions check that the
valid bits of all paths agree where they meet, that they match the primitive quads leaving
the control line, and that every result is known when its valid bit is high.
``make unit UNIT=bary`` starts from unknown register values, so a data register that leaked
into a valid result would fail an assertion. We also ran it once with every register of
``car_bary`` started from random values, where such a leak would show as a mismatch against
the model, and it passed.

The error budget of a perspective-correct barycentric at a covered pixel is the sum of the
relative errors of the rounded A-hat_i, of the rounded S, of the reciprocal and of the final
product, about 3.6 * 2^-24 of b_i. The truncation of the w products to 40 bits in setup adds
at most 4 * 2^-24, because the w products differ by at most the w ratio of 2^16 and the
smallest keeps 24 bits. Because 0 <= b_i <= 1 there, the absolute error stays below 2^-21,
and the implied b0 = 1 - b1 - b2 below twice that, a margin of more than 2^2 to the
specification's 2^-18. Each A-hat_i is converted on its own, so a small barycentric near an
edge keeps its full relative precision. The depth error at a covered pixel is set by the
relative error of each e_i (the conversion of E_i, 1.5 ulp of 1/(2A) and the product, about
5 * 2^-24), the rounding of each share and of the two adds. Since the shares sum to at most
max \|z_i\| in magnitude, the error stays within about 2^-21 of max \|z_i\|, a margin of
about 2^3 to the specification's 2^-18, with no condition on the differences between the z
values.

Verification
------------

.. list-table::
   :header-rows: 1

   * - testbench
     - content
     - result
   * - ``make unit UNIT=fp``
     - every pair of 24 special values, then 200,000 random operand sets with idle cycles; the
       multiplier and adder are compared with exact real arithmetic rounded bit by bit, the
       conversion with an exact integer check of half-ulp distance and ties to even, and
       against real arithmetic below 2^53
     - 0 errors
   * - ``make unit UNIT=recip``
     - 23 special values, 64 operands in each of the 256 seed segments, 100,000 random
       operands and all 2^23 mantissas at exponent 127 (stride 1, about 10 s); errors in ulps
       of the exact reciprocal from real arithmetic
     - 0 errors, worst 0.5247 ulp
   * - ``make unit UNIT=bary``
     - 3,000 random triangles with w ratios up to 2^16 and 1 to 4 quads each, tokens and end
       items, against a double model of b, implied b0, depth and 1/S, including the
       screen-space fallback; one triangle in four has z with exponent fields of 248 to 254,
       where z_1 - z_0 or z_2 - z_0 can leave the FP32 range, and the run fails unless some
       covered pixel has such a difference
     - 0 errors, worst barycentric error 1.5e-7, worst depth error 1.3e-7 of max \|z_i\|,
       411 covered pixels with a difference beyond FP32

Each also checks that ``valid_o`` follows ``valid_i`` by exactly the latency and that every
operand sent comes out. All three also run under Verilator (``make vunit``). The bounds in the bary testbench are the
specification's.

The pipelines compute the same bits as the versions with ``CarFmulLat`` = 3, ``CarFaddLat`` = 4,
``CarI2fLat`` = 4 and ``CarRecipLat`` = 10 that they replace. No rounding was changed. We
checked this by simulating old and new RTL side by side under Verilator, with the outputs
aligned by the latency difference: all 2^23 mantissas at exponent 127 for the reciprocal, with
random second operands for the multiplier and adder, then 4,000,000 random operand sets that
favour special exponents, near cancellations and all-ones fractions, and random integers of
every length at 92, 90 and 50 bits for the conversion. No output differed. That testbench
compares against the previous RTL, so it is not part of the repository.

Synthesis
---------

Each block was synthesized alone at the slow corner against ``syn/car_unit.sdc`` (2,500 ps
clock, ports at 500 ps). These runs mapped for speed (``SYNTH_GOAL=speed``), so each netlist is
built for a period shorter than the clock. The report gives WNS and TNS as zero once every path
meets the clock, so the table also gives the slack of the worst endpoint in the same report.

.. list-table::
   :header-rows: 1

   * - make target
     - WNS (ps)
     - TNS (ps)
     - worst endpoint slack (ps)
     - area (um^2)
   * - ``make synth SYNTH_TOP=car_bary``
     - 0
     - 0
     - 1,141.1
     - 47,496.0
   * - ``make synth SYNTH_TOP=car_fp_add``
     - 0
     - 0
     - 1,428.0
     - 253.6
   * - ``make synth SYNTH_TOP=car_fp_mul``
     - 0
     - 0
     - 1,436.7
     - 503.1
   * - ``make synth SYNTH_TOP=car_int2fp``
     - 0
     - 0
     - 1,383.5
     - 259.1
   * - ``make synth SYNTH_TOP=car_recip``
     - 0
     - 0
     - 1,292.5
     - 902.0

The slot RAM of ``car_bary`` is above 4,096 bits, so synthesis cuts it to one word and its read
path is not in these figures.

The balanced goal (``SYNTH_GOAL=balanced make synth SYNTH_TOP=car_bary``) spends the spare time
of each stage on area until its own estimate is close to zero. The table gives ``car_bary``
before the valid bits, after them, and after the two timing changes below. Flops are counted by
cell type in the netlist that the run writes.

.. list-table::
   :header-rows: 1

   * - RTL
     - WNS (ps)
     - TNS (ps)
     - area (um^2)
     - cells
     - flops with reset
     - flops without reset
   * - every data register reset, ``en_i`` tied high
     - -113.1
     - -634.8
     - 40,424.3
     - 230,116
     - 54,884
     - 1,402
   * - valid bits, data registers without reset
     - -48.7
     - -285.3
     - 41,512.6
     - 276,717
     - 65
     - 56,098
   * - current
     - 0 (worst endpoint 22.5)
     - 0
     - 40,630.8
     - 270,636
     - 65
     - 54,370

A data register without reset needs a load enable. The synthesis script excludes clock-gating
cells, so each enable becomes a multiplexer in front of its flop, which accounts for most of the
added cells. The 65 reset flops are the valid bits and the occupancy count. Synthesis merges the
valid chains of the blocks, because they carry the same bit.

Before the valid bits, the worst path ran from the weight-sum register into the negation of
``car_int2fp``, where the sign selected the inverted input in front of a carry-selected
increment. After them, it ran from the top product bit of a multiplier through a rounding
increment that synthesis had shared behind the normalize select. The conversion now inverts the
bits above the lowest set bit, found by a prefix OR, and applies the sign last. The multiplier
now normalizes in stage 4. Both changes keep every result bit and the latency.

The depth multiplier's operand register used to be the worst path left. Synthesis merged it
across the four pixels, because dz2 is the same for all of them, so it drove some 60 loads. The
balanced goal on the blocks alone gives 205.4 um^2 for ``car_fp_add``, 352.3 for ``car_fp_mul``
and 639.9 for ``car_recip``, all meeting the clock, and 227.3 um^2 for ``car_int2fp``, which
misses by 8.2 ps on a path from its input port. These four figures predate the changes below.

Under the balanced goal the whole design (``make synth``) missed the clock by up to 29.1 ps in
these blocks, and other endpoints were within 30 ps of it. We moved logic between stages so that
each of them keeps a real margin, with every result bit and every latency unchanged:

- ``car_recip`` forms the low-low product of stage 6 as two 12x6 products, M[11:0] Y1[5:0] and
  M[11:0] Y1[11:6], and adds them in stage 7 ahead of E1.
- ``car_int2fp`` negates within 16-bit segments in stage 1. Stage 2 inverts every segment above
  the lowest set one and then counts leading zeros. Stage 1 now holds the input and its segment
  negation, which adds one register of the input width to each instance.
- ``car_fp_mul`` clears each mantissa register where the other operand is zero, whose product
  is never used. Instances that share an operand then hold different registers, which synthesis
  cannot merge, so each drives only its own partial products.
- ``car_fp_add`` forms its overflow and underflow flags in stage 4 by comparing the leading-zero
  count with thresholds taken from the exponent, with no subtraction in between.

The table gives the slack of these stages with ``car_bary`` synthesized alone under the balanced
goal, before and after. Only the 100 worst endpoints are reported, so a stage that is not among
them is given as above the 100th.

.. list-table::
   :header-rows: 1

   * - stage
     - before (ps)
     - after (ps)
   * - ``car_fp_mul`` partial products, depth multiplier
     - 22.5
     - above 292.9
   * - ``car_int2fp`` stage 1, A-hat conversion
     - 46.2
     - above 292.9
   * - ``car_fp_mul`` partial products, perspective multiplier
     - 61.3
     - 205.3
   * - ``car_fp_add`` stage 4 flags, depth adder
     - 146.3
     - above 292.9
   * - ``car_recip`` stage 6
     - above 161.6
     - above 292.9

The run after the changes (``make synth SYNTH_TOP=car_bary``) has WNS 0, worst endpoint 205.3 ps,
42,249.9 um^2 and 57,326 registers, against 40,630.8 um^2 and 54,435 registers before. Of the
2,891 added registers, 2,020 are the stage 1 registers of ``car_int2fp`` and 759 are multiplier
operand registers that are no longer merged, counted by name in the two netlists.

Forming the depth from three shares adds one multiplier per pixel and drops the z0 delay line.
With it ``make synth SYNTH_TOP=car_bary`` has WNS 0, worst endpoint 162.4 ps, 43,625.2 um^2,
293,171 cells and 58,735 registers.

Earlier, before the FP32 pipelines were deepened, runs with the balanced goal missed the clock
on every block, by 25.8 ps (``car_fp_mul``) to 270.9 ps (``car_bary``).

The synthesis report does not buffer a net with many loads, while the synthesizer plans as if
it were buffered. A product that is driven straight from an input port therefore fails in the
report even where it fits, so the multiplier registers its operands first. Synthesis also
merges registers whose inputs are equal or complementary, so a register copy cannot split the
loads of a net. Layout of the units that hold these blocks is in ``layout.rst``.
