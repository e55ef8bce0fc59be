Arithmetic
==========

The arithmetic of the block is built from four shared FP32 pipelines (``car_fp_mul``,
``car_fp_add``, ``car_int2fp`` and ``car_recip``) and from the per-pixel datapath of
``car_bary``. Every pipeline accepts one operation a cycle, advances only while ``en_i`` is high
and carries no valid bits. Its latency is set in ``car_pkg`` and each module checks the value
it was built for at elaboration.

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
     - ``CarFmulLat`` = 3
     - four mantissa partial products (16x16, 16x8, 8x16, 8x8); one three-operand 32-bit add
       for product bits 47:16; normalize, round and pack
   * - ``car_fp_add``
     - ``CarFaddLat`` = 4
     - magnitude compare and swap; alignment shift with sticky; 28-bit add or subtract;
       leading-zero count, normalize, round and pack
   * - ``car_int2fp``
     - ``CarI2fLat`` = 4
     - magnitude; leading-zero count; normalizing shift with guard and sticky; round and pack
   * - ``car_recip``
     - ``CarRecipLat`` = 10
     - see below

In the multiplier the high-high product and the top half of the low-low product do not
overlap, so they are concatenated and only the two cross products are added to them. The
adder only shifts left by more than one bit after a near cancellation, where the aligned
operand has no bits below its guard bit, so that shift is exact. ``car_int2fp`` takes a
signed input of ``InW`` bits, from 2 to 128, and is used at 50, 90 and 92 bits.

Reciprocal
----------

``car_recip`` works on the mantissa m in [1, 2) as a 24-bit integer M. The seed y0 is read
from a constant table of 256 entries of 12 bits, indexed by the top 8 fraction bits. Entry i
is 2 / (m_lo + m_hi) for its segment, which balances the relative error at both ends, so
\|1 - m y0\| < 2^-8. The table is written by ``rtl/gen/recip_table.py``.

Two Newton-Raphson steps follow, each written as e = 1 - m y and y' = y + y e:

.. list-table::
   :header-rows: 1

   * - stage
     - operation
   * - 1
     - table read, operand classification, result exponent 253 - E
   * - 2
     - M y0 as two products (16x12 and 8x12)
   * - 3
     - e0 from the low 32 bits of M y0, which is within 2^-8 of one
   * - 4
     - y0 e0 (12x16)
   * - 5
     - y1 = y0 + y0 e0, kept to 2^-24
   * - 6
     - M y1, low 32 bits only, from three 16-bit products
   * - 7
     - e1, kept to 2^-31
   * - 8
     - y1 e1 (16x16)
   * - 9
     - y2 = y1 + y1 e1, kept to 2^-30
   * - 10
     - round to 24 bits, specials, underflow to signed zero

Before rounding, y2 is within 1.7 * 2^-30 of 1/m, so the rounded result is within 0.525 ulp
of the exact reciprocal, and 1/(1.0) comes out exact through the rounding carry. The
specification allows 1 ulp. An operand with exponent field 253 or more and a non-zero fraction
has a reciprocal below the smallest normal and returns a signed zero. 1/(+-0) is +-inf,
1/(+-inf) is +-0 and a NaN gives the quiet NaN.

Barycentrics and depth
----------------------

``car_bary`` reads the slot RAM in the issue cycle and starts the four pixel datapaths
(``car_bary_pixel``) one cycle later. Every item leaves 25 cycles after it was issued, and
tokens, end items and idle cycles feed zeros to the datapath so that unwritten slot entries
never reach the arithmetic. The weighted and edge terms are evaluated exactly in
``car_bary_eval``. It splits W alpha and W beta into 16-bit chunks times the 9-bit position,
adds the alpha and beta chunk products, joins the even and the odd chunks into one row each,
and adds the two rows and the quad-origin value in ``car_bary_add3``. That adder compresses
three rows in carry-save form, adds each 32-bit segment with carry-in zero and one, and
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
   * - 11
     - e_i = FP32(E_i) * 1/(2A)
   * - 20
     - recip(FP32(S))
   * - 22
     - depth, (z0 + e1 dz1) + e2 dz2
   * - 23
     - FP32(A-hat_i) * recip(FP32(S))
   * - 24
     - b_i and 1/S selected on S > 0, registered

The error budget of a perspective-correct barycentric at a covered pixel is the sum of the
relative errors of the rounded A-hat_i, of the rounded S, of the reciprocal and of the final
product, about 3.6 * 2^-24 of b_i. The truncation of the w products to 40 bits in setup adds
at most 4 * 2^-24, because the w products differ by at most the w ratio of 2^16 and the
smallest keeps 24 bits. Because 0 <= b_i <= 1 there, the absolute error stays below 2^-21,
and the implied b0 = 1 - b1 - b2 below twice that, a margin of more than 2^2 to the
specification's 2^-18. Each A-hat_i is converted on its own, so a small barycentric near an
edge keeps its full relative precision. The depth error is set by the rounding of e_i, dz_i and the two adds, and
stays within about 2^-21 of max \|z_i\| when the depth differences are not themselves
rounded far from their exact values.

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
       screen-space fallback
     - 0 errors, worst barycentric error 1.6e-7, worst depth error 1.6e-7 of max \|z_i\|

All three also run under Verilator (``make vunit``). The bounds in the bary testbench are the
specification's. Synthesis and timing of these blocks have not been run, so the stage split
above is an estimate against the 2.5 ns budget and not a measured result.
