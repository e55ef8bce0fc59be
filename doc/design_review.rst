Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and
worked concrete cases through it. A second review of the plan added cases C1 to C5. Each row
gives the failing case, its severity, the fix now in the design or the reason for none, and the
test or run that covers it. Test names are top-level tests (``make top TEST=name``) or unit
testbenches (``make unit UNIT=name``), all run by ``make test``.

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
