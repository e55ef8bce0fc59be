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
     - b_j du_j and b_k du_k
     - 2 multipliers
   * - delta
     - du = b_j du_j + b_k du_k
     - adder
   * - coordinate
     - u = u_n + du, then infinity and NaN replaced by finite values
     - adder
   * - slope
     - du qx and du qy (analytic mode)
     - 2 multipliers
   * - difference
     - gx_u - du qx and gy_u - du qy, or neighbour differences of du
     - 2 adders
   * - scale
     - times 1/S in analytic mode, times one in quad mode
     - 2 multipliers
   * - level
     - power-of-two texture scale, squares, sums, larger sum, log2
     - 4 multipliers, 2 adders per pixel

Both modes use the same adders and multipliers, so the latency does not depend on the mode.
The slot constants that later stages need (u_n, Q, G, 1/S, shift counts) travel in reset delay
lines beside the FP32 pipelines. The unit holds 48 multipliers and 32 adders for the
coordinates and derivatives plus 16 multipliers and 8 adders in the four level blocks.

The latency from ``bary_valid_i`` to ``uvq_we_o`` is 9 + 4 CarFmulLat + 3 CarFaddLat cycles for
set 0 and one more for set 1. The unit testbench prints the latency it measured. The slot free
pulse follows its last quad or end item by two cycles. The read of the slot happens in the item
cycle, and the second set only uses the RAM's output register, which a write cannot disturb.

Derivative modes
----------------

In analytic mode (``deriv_quad`` = 0) the derivative of u per subpixel is
(G - du Q) / S, where G = gx_u or gy_u and Q = qx or qy are sums of weighted edge coefficients
from setup and 1/S comes from ``car_bary`` at the same scale. A fallback pixel has 1/S = 0.
Its difference operands are forced to zero, so an overflowed product cannot turn into NaN, and
its derivatives are zero.

In quad mode (``deriv_quad`` = 1) the x derivative of pixels 0 and 1 is du(1) - du(0), of
pixels 2 and 3 du(3) - du(2). The y derivative of pixels 0 and 2 is du(2) - du(0), of pixels 1
and 3 du(3) - du(1). Differences of du rather than of u keep the bits that u_n would cancel.

Units and scaling
-----------------

The weighted terms step per subpixel, so the analytic derivative is multiplied by 256 to get
units per pixel. Both modes then multiply the u derivatives by 2^log2_w and the v derivatives by
2^log2_h of the set. Both factors are powers of two and are applied as one exponent add with a
shift of up to 23.

The level block never forms the scaled derivatives in FP32. It adds the shift into an 11-bit
exponent and scales all four derivatives of a pixel by a common power of two, so that the
largest lies in [1, 2). The squares and sums then stay in [2^-252, 8), and the common exponent
is added back after the log. Derivatives more than 2^126 below the largest are flushed, which
moves the squared length by less than 2^-250 of itself. The two squared lengths are compared as
integers and the larger one goes to the log.

log2 table
----------

The log of the larger squared length is its exponent plus log2 of its mantissa. The mantissa log
comes from ``car_lod_log2_table``, which ``rtl/gen/log2_table.py`` generates. It has 256 entries
indexed by the top eight mantissa bits, each the mean of log2 at the two ends of its interval,
with 12 fractional bits. Its worst error is 0.0029 in log2, which is 0.0015 in LOD, about a
tenth of 1/64. Rounding the result to 8 fractional bits adds at most 1/512. No interpolation is
needed at this size.

Clamping
--------

The LOD is half the log2, rounded to nearest with 8 fractional bits.

.. list-table::
   :header-rows: 1

   * - condition
     - LOD
   * - every derivative zero, including every fallback pixel in analytic mode
     - CarLodMin (0x8000)
   * - a derivative is infinite or NaN
     - CarLodMax (0x7fff)
   * - result above 127 + 255/256
     - CarLodMax
   * - otherwise
     - the rounded value, which cannot fall below -126

Timing
------

The unit is synthesized alone at the slow corner against ``syn/car_unit.sdc`` (2,500 ps clock,
ports at 500 ps). The synthesis script maps for speed, so the netlist is built for a period
shorter than the clock and keeps its slack rather than trading it into area.

.. list-table::
   :header-rows: 1

   * - target
     - WNS (ps)
     - TNS (ps)
     - worst endpoint slack (ps)
     - area (um^2)
   * - ``make synth SYNTH_TOP=car_lod``
     - 0
     - 0
     - 1,311.1
     - 42,702.4

The clock is met. The worst endpoint is the sum register of a coordinate adder. The lod slot RAM
is above 4,096 bits, so synthesis cuts it to one word and its read path is not in these figures.
An earlier run with the balanced goal met the clock with 58.5 ps to spare at 36,997.7 um^2. The
place and route flow has not been run on this unit.

Checks
------

The module carries concurrent assertions for the empty cycle after a two-set quad, the item
kinds, a write to a slot that is being read, the anchor index, finite u and v in every uv beat,
and a free pulse exactly two cycles after each last quad or end item and at no other time.

The unit testbench (``make unit UNIT=lod``) computes the slot constants, barycentrics and 1/S
as setup and bary would, in double rounded to FP32, and compares the unit against a
double-precision model written from ``interface.rst``. The model uses the true w products and
takes the analytic derivative by the quotient rule, not the anchored form. It runs 400 random
triangles with w ratios up to 2^16, both modes, zero, one and two sets, 1x and 4x evaluation
positions, injected fallback pixels, tokens and end items through four slots, plus a
perspective floor with the far vertex as vertex 0 at w ratios 2^8 and 2^16 in both modes. It
fails below 99% of covered pixels within 1/32 in either mode or in either floor, and prints
every miss.

Known limits
------------

- Setup stores G and Q in FP32 at the scale of the 40-bit w products, about 2^63 times u. With
  \|u\| or \|v\| above about 2^64 they overflow, and the analytic LOD saturates at CarLodMax. The
  testbench keeps such triangles and reports them on their own, outside the 99% figure. Storing
  G and Q with a fixed power-of-two offset that lod adds back to 1/S would remove the limit.
- Coordinates near 2^-126 lose terms to the denormal flush of the FP32 blocks, so u and v can
  miss the 2^-16 bound there. The testbench does not go below 2^-100.
- A wrongly rounded last LOD bit or a dropped fallback zeroing is not visible to the testbench,
  because both stay inside 1/32 for finite inputs.
