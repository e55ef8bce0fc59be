Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and
worked concrete cases through it. A second review of the plan added cases C1 to C5. A review of
four later changes to the architecture (the context store of the setup weighting stage, the
derivative exponent offset with 1/S applied in the log of the level block, valid bits on the
datapath pipelines and ready outputs driven from flops after reset) added cases D1 to D4. Each row gives the failing case, its severity, the fix now in the design, the reason for
none or "open" where the fault stands, and the test or run that covers it. Test names are
top-level tests (``make top TEST=name``) or unit testbenches (``make unit UNIT=name``), all run
by ``make test``. A test of an open fault fails and is listed as a known failure, which
``make test`` reports without failing.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 30 18

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - x = 32767.998046875 (FP32 0x46FFFFFF) is inside the band as a float, but x times 256
       rounds to 2^23, which wraps to -32768.0 in 24 bits, so the triangle flips
     - data corruption
     - the range check is made on the rounded value held one bit wider; the band is
       [-32768, +32768) after rounding
     - ``guard_band``, unit ``setup_front``
   * - R2
     - bary passed 1/S of a per-pixel normalized sum, so analytic du/dx came out about 2^28 too
       large with W = 2^39 and 2A = 2^28, and the scale differed between pixels of a quad
     - data corruption (analytic LOD)
     - each A-hat and S is converted to FP32 on its own, so 1/S is at the true scale of the
       weighted terms; the factor of 256 per pixel is applied in lod
     - ``floor_perspective``, unit ``lod``
   * - R3
     - floor with the far vertex as vertex 0 (w = 2^13 against 1): G and du Q cancel, so a short
       derivative path gives LOD errors of 0.4 to 3
     - LOD target missed
     - uv anchored at the vertex with the smallest w, derivative path in full FP32 in both modes
     - ``floor_perspective``, unit ``lod``
   * - R4
     - viewport origin and size span two registers; a token accepted between the writes
       snapshots a new origin with an old size
     - data corruption at a mode change
     - staging registers and a commit that copies the whole set in one cycle; tokens snapshot
       only the committed set
     - ``regs_race``
   * - R5
     - a depth-only draw whose front end leaves NaN in the unused uv lanes has every triangle
       rejected
     - draw lost
     - NaN, infinity and denormal checks cover only the uv sets the draw enables
     - ``invalid_vertex``, unit ``setup_front``
   * - R6
     - with one uv set a quad is two beats, so the 256-bit port gives at most 0.5 quads a cycle
       against the 0.9 target, and 0.33 with two sets
     - target missed with uv
     - none at a 256-bit port; the target is measured in every mode and the uv modes stand as
       known misses with the port bound as reason
     - ``perf_large``
   * - R7
     - 4x on 64-pixel triangles: a quad mask over whole pixels passes 37.9 candidates for 31.7
       covered quads, capping fine at 0.84 quads a cycle
     - target missed
     - tile and quad tests on the box around the sample positions used; fine has no bubble
       between tiles or triangles
     - ``perf_large``, unit ``coarse``
   * - R8
     - vertices off the subpixel grid: snapping alone moves b1 by about 2^-16.3 against a model
       that uses the raw floats
     - false failures
     - the reference model interpolates from the snapped x and y; the bound is defined there
     - ``random``, ``floor_perspective``
   * - R9
     - the plan said fine spends at least four cycles on a fully covered 1x tile; it spends
       sixteen, one quad a cycle
     - none
     - text corrected
     - none needed
   * - C1
     - 4x, horizon of a floor: a pixel with a covered sample but an uncovered center gets S < 0
       at its center, falls back to screen-space values and sends b about 0 where the covered
       sample has about 0.95
     - data corruption (visible pixels)
     - in 4x a partly covered pixel is evaluated at its lowest-numbered covered sample, a fully
       covered or helper pixel at its center; quad differences use those positions
     - ``horizon_4x``, ``floor_perspective``, unit ``fine``
   * - C2
     - a triangle that reaches only the far corner of a large clipped box: every row scans the
       whole width, 15,616 cycles for about 300 quads, 4.2 million cycles at 16,384 pixels
     - throughput collapse
     - after an empty row the next row starts below the tile where the longer search ended, so
       each empty row after the first costs about two cycles
     - unit ``coarse``
   * - C3
     - shared 32-bit block normalization of the three A-hat values quantizes the small
       barycentric near an edge to 2^-31, so quad-difference LOD misses by about 0.13 over much
       of a floor
     - LOD target missed
     - each A-hat converted to FP32 with its own normalization, S formed exactly from the wide
       values
     - ``floor_perspective``, unit ``lod``
   * - C4
     - viewport origin 8192 with width 16384: quad x reaches 10000, which needs 14 bits, so a
       13-bit field wraps
     - data corruption
     - quad x and y are 14 bits and absolute screen positions
     - ``clip``
   * - C5
     - primitive IDs after malformed packets were not defined, so the triangle after a damaged
       six-beat packet could get n, n+1 or n+2
     - wrong IDs until the next token
     - a damaged packet of k vertex beats consumes ceil(k/3) IDs; the example gives n+2
     - ``malformed``, unit ``setup_front``
   * - D1
     - u = (0, 1.5 * 2^127, -1.5 * 2^127) with w = (2, 1, 2): u1 - u0 and u2 - u0 are finite, as
       the interface asks, but setup anchors at vertex 1 and forms u2 - u1, which overflows to
       -inf. Every covered pixel then gets u = -3.4e38 instead of about 1e37 and LOD 127.996
       instead of about 123.3, in both derivative modes. With the smallest w at vertex 0 the
       same triangle passes
     - data corruption (uv and LOD)
     - the interface (Accuracy) now names all three differences, u2 - u1 included, because the
       anchor can be any vertex, and states that values outside the range stay finite
     - ``uv_anchor_span``, which passes. A u2 - u1 that rounds to infinity is outside the
       range, and the largest finite u2 - u1 is inside and within its bounds with either anchor
   * - D2
     - quad-difference mode, u = (0, D, D) with D = 1.875 * 2^126, w = 1, a triangle 0.3 pixel
       wide whose edge 0 runs along x: at the helper pixel right of the covered one b1 is about
       2.9, so b1 du1 overflows although u there equals u at the covered pixel. The covered
       pixel's x difference becomes infinite and its LOD 127.996 instead of 125.9. Analytic mode
       passes, because a covered pixel uses only its own du
     - LOD target missed
     - the interface now excludes such quads: in quad-difference mode the LOD bound also needs
       each b_i times each difference below 2^128 at the quad's four positions. No offset was
       added to the quad-difference path, because only coordinates within a factor of a few of
       the FP32 limit are affected
     - ``uv_helper_span``, which passes. The review's case is outside the range for the LOD
       by the product condition, and cases with b_i d or u at a helper pixel 2^-12 below 2^128
       are inside and within 1/32 in quad-difference mode (seed 27)
   * - D3
     - u = (2^-125, 1.25 * 2^-125, 1.5 * 2^-125): u1 - u0 = 2^-127 is a finite FP32 value, so the
       interface bounds apply, but the FP32 subtract in setup flushes it to zero. u misses its
       2^-16 bound and LOD misses 1/32 at every covered pixel. The lod note lists loss near
       2^-126 as a known limit, while the interface states no lower limit
     - uv and LOD targets missed
     - the interface now gives the smallest largest-coordinate and difference magnitude, 2^-100,
       where the u and v bound of 2^-16 max|u_i| stays clear of the FP32 normal range
     - ``uv_tiny``, which passes. The review's set is outside the range, and the smallest set
       inside it, with coordinates and differences of exactly 2^-100, is within its bounds at
       4,250 of 4,250 pixels (seed 28)
   * - D4
     - deriv_exp is one per triangle. Set 1 with u = (0, 2^127, -2^126) raises it to about 58 on
       a 30 to 60 pixel triangle with w = (1, 2^16, 2^16). Set 0 with differences of 2^-106 then
       has every lane product of its far edges below 2^-126 after scaling, so gx and gy flush to
       zero. Half of its covered pixels (2,163 of 4,359) get LOD -128 against about -112. The
       same set 0 beside an ordinary set 1 misses at 5 % of its pixels, by at most 0.1. The setup
       weighting note compares the lost error with constants near 2^122, but the constants that
       lose it are those of the small set
     - LOD target missed
     - deriv_exp is one per uv set, in ``car_lod_set_t``, from that set's differences alone.
       qx and qy are sent unscaled and lod scales them by the set's offset at its operand
       registers. The 5 % case came from terms b_j du_j flushed near 2^-126 in lod, so lod also
       lifts a set whose differences are all below one into [1, 2) at the term multipliers and
       scales Q and the coordinate back (setup weighting note and lod note)
     - ``uv_mixed_sets``, which passes. Set 0 with its smallest difference at 2^-100 has
       4,097 of 4,097 LODs within 1/32 beside an ordinary set 1 and 3,253 of 3,253 beside the
       span of 2^127 (seed 29). The review's set 0 of 2^-106 is now outside the range, and the
       span beside it keeps its bounds. Units ``setup_weight`` and ``lod`` (directed triangles)

We worked these cases of the same changes and found them sound: a context reused while a result of
its previous occupant is in flight (issue happens only when a stage advances, every result is
written by stage 29, a new index is taken only after the triangle ten ahead has left stage 29, and
no working value lives longer than 14 stages against the five-entry spacing of 15), an output stall
with all ten contexts in use, a reset with results in the shared units (their valid bits and tag
lines are reset), the overflow end of the deriv_exp rule (the bound on G - du Q has a factor of two
in hand and the offset fits 8 bits even with an infinite difference), helper pixels in analytic
mode (u is replaced by a finite value and the LOD saturates, which the interface allows there), a
data register holding X while its valid bit is low (unit ``bary`` starts from unknown values), 1/S
in the log at fallback pixels (the derivatives are forced to zero, so the LOD is CarLodMin), the
log table budget (0.0015 + 0.0029 + 1/512 against 1/32), the latency of 31 cycles and the store
sizes of 10, 5 and 2, and the first beat and APB access after reset, with ``reset_idle``,
``reset_mid``, ``lod_range`` and units ``setup_weight``, ``lod``, ``bary`` and ``fp_extra`` run and
passing.
