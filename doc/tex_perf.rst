Texture unit accuracy and performance checks
============================================

The texture unit's testbench (``car_tex_tb``) checks every response bit for bit against the
reference model. Two further groups of tests run on the same testbench: the accuracy tests hold
the model's answers to the double-precision bounds of the interface specification
(``doc/tex_interface.rst``, section Accuracy), and the performance tests time the unit against
the rates of the requirements and the costs of the section Timing and order. They are run with
``make tex TEST=<target>`` and ``make vtex TEST=<target>``, where the target is the test's name
without ``tex_``.

Double-precision model
----------------------

The package ``car_tex_dp_pkg`` (``dv/tex/car_tex_dp_pkg.sv``) reads the trace that the bit-exact
model keeps for every active pixel. It takes the discrete choices, the level fraction f and the
texel indices of every probe from that trace and recomputes in double precision, from the
sanitized inputs:

- the LOD before the clamps, 0.5 log2(max(Lx, Ly)) - log2(N) plus both biases, with Lx and Ly
  from the unscaled FP32 derivatives times W and H, against the model's R plus the biases,
- each probe's position, u + c (du) with c = (2k + 1 - N) / (2N) exactly, wrapped in double
  precision and times the level's size, less 1/2 for the linear filter, against the model's P on
  both axes, with the repeat period removed where the two sit on either side of the wrap,
- each channel as the weighted sum of the model's texels with exact bilinear weights from that
  position, the level weights from f, the sum over the probes divided by N, and the sRGB curve
  evaluated exactly, against the model's FP16 result.

The bounds are the specification's: 1/64 for the LOD, 1/256 texel for a position and 2^-8 of full
scale for a color. A pixel is held to them only inside the specification's range (finite
coordinates, normal Lx and Ly for the gradient modes, every probe within 2^13 texels of zero on
its level); the others are counted and not checked.

The model also makes its own discrete choices, with the specification's rules on the
double-precision values:

- N, from the real log difference against T_n,
- the major axis, compared only where the model's N is above 1,
- magnification against minification, from the real LOD after the clamps,
- the level, or the lower level of a pair, from the real LOD,
- the texel of a nearest-filter probe, from the floor of the real position.

A pixel counts as equal when every choice matches, and the test fails when fewer than 99% of the
pixels in range are equal. The fraction f and the texel indices of a linear probe are not
choices. Their differences are counted and printed for information only, because a step in
either moves the color only within the bounds. Every miss is printed with both values and the
choices it missed, the first 20 a test. For information the summary also gives the share that
matches once the specification's own 1/256 grids (the floored log2, the C_N table and the
rounding of P) are applied to the exact values first.

We read "the level or level pair" as the lower level: a level taken alone at f = 0 is the pair
whose upper level has weight zero, so the two differ by f and not by a whole level.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - stimulus
   * - ``tex_accuracy_cases``
     - Review row T3: explicit gradients on a 256 x 256 texture with anisotropy 16, a footprint of
       16 + 2^-18 by 8 texels. The model must give N = 2 and LOD 768, and the double-precision
       check must report the N of all four pixels as a miss (its D lies just above 512). Row T4:
       R8 texels 0 and 254, bilinear magnification at 144/256 + 255/65536 of a texel, where the
       model must take texel 2 with a fraction of 145. Then 500 requests of four independent
       pixels at random positions and fractions, magnified, on R8, RGBA8, sRGB RGBA8 and RGB565
       textures with random wrap modes.
   * - ``tex_accuracy_floor``
     - 400 quads of a perspective floor at anisotropy 16, trilinear, 256 x 256 with 9 levels, the
       quad's top row from 0.5 to 40 pixels below the horizon, half implicit and half with the
       analytic gradients.
   * - ``tex_accuracy_random``
     - 600 quads on eight random textures up to 2,048 texels, in all three modes, footprints from
       1/16 to 256 texels with ratios up to 22.
   * - ``tex_perf_*``
     - See below.

At their list seeds (``make test`` and ``make coverage``, which draw the same stimulus) the
choices are equal for 99.65% of the floor's 1,433 pixels (four misses of N and one of the level)
and for every pixel of the random scenes (2,141) and of the cases sweep (1,938). The level miss
takes level 2 at f = 255 where double precision takes level 3 alone. The fraction differs on 188
of the floor's pixels, which an earlier count took as misses. The bounds hold in every run.

Performance
-----------

Every performance test offers its requests back to back and keeps the response sink always
ready. It prints one line in a fixed format, ``perf <name>: <figure> <unit> (target <target>)``,
and fails when the target is missed.

A run is a list of requests sent after every earlier request has been answered. Its probes are
counted as the specification's ``CNT_PROBES`` counts them, each probe on each level once, taken
from the model. The rate of a run is the probes of its requests after the first, divided by the
cycles from the handshake of the run's first response to that of its last. The first request's
probes are left out, because its response opens the window, so the rate does not include the
pipeline's latency.

A resident run follows a run that reads every block the measured run will touch, and fails if
the memory model sees any read during it.

.. list-table::
   :header-rows: 1
   :widths: 20 46 16 18

   * - test
     - run
     - memory
     - target
   * - ``tex_perf_bilinear``
     - 10,000 implicit quads of 0.5 to 1 texel a pixel on a 32 x 32 RGBA8 texture of one level,
       bilinear, one probe a pixel, resident
     - 1 to 4 cycles, never stalling
     - at least 0.95 probes a cycle
   * - ``tex_perf_aniso``
     - 3,000 implicit quads on a 32 x 32 RGBA8 texture with 3 levels, trilinear, anisotropy 16,
       ratios from 1 to 16 and a minor axis of 1.05 to 3.9 texels, so that N runs from 1 to 16 and
       most pixels take two levels, resident
     - 1 to 4 cycles, never stalling
     - at least 0.95 probes a cycle
   * - ``tex_perf_stream``
     - 8 rows of 512 implicit quads at one texel a pixel across a 1,024 x 1,024 RGBA8 texture,
       bilinear, one level, each texel row once, starting cold
     - 100 cycles, never stalling
     - at least 0.9 probes a cycle
   * - ``tex_perf_floor``
     - 24 rows of 48 implicit quads of a perspective floor in screen order, 1,024 x 1,024 RGBA8
       with 11 levels, trilinear, anisotropy 16, starting cold
     - 100 cycles, never stalling
     - none, the figure is reported

``tex_perf_overhead`` times runs of 64 equal requests on resident textures. A request costs
max(its beats, its passes) cycles, or one cycle when it has no pass, and the model gives that
cost for each request. Only a run of equal requests has an exact total, so each run must show
exactly 63 times the cost from its first response to its last. It prints
``perf tex_perf_overhead.<run>: <cycles> cycles (target <cycles>)``.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - run
     - requests
     - cost
   * - ``one_pixel_grad``
     - explicit gradients, one active pixel, bilinear on one level
     - 3 (beats)
   * - ``t5_4x4_corner``
     - review row T5: a quad at the repeat corner of a 4 x 4 texture, bilinear
     - 4
   * - ``corner_5x5``
     - a quad at the repeat corner of 5 x 5, both axes split by the data banks
     - 16
   * - ``corner_20x20``
     - the same on 20 x 20, both axes split by the tag banks
     - 16
   * - ``u_edge_5x5``
     - a quad at the u repeat edge of 5 x 5, the v position inside
     - 8
   * - ``u_edge_12x12``
     - the same on 12 x 12, split by the tag banks only
     - 8
   * - ``corner_25x15``
     - the repeat corner of 25 x 15
     - 16
   * - ``two_levels``
     - explicit LOD 1.5 on a mipmapped 16 x 16 texture, four pixels on two levels
     - 8
   * - ``empty_mask``
     - a quad with no active pixel
     - 1
   * - ``invalid_slot``
     - a quad addressed to a slot that was never written
     - 1

``tex_perf_pairs`` and ``tex_perf_split`` time resident runs of requests whose costs differ, for
which the specification gives a bound and not an exact total: a run may take at most the sum of
its requests' costs. Each run is sent once to make its lines resident and then timed. The first
requests of the timed run are left out, because their responses come while the unit fills up.
The window runs from the response of the last request left out to the run's last response, and
its bound is the sum of the model's costs of the requests answered after the one that opens it. Both tests
print ``perf <test>.<run>: <cycles> cycles (target <cycles>)`` and fail when the cycles exceed
the target. The descriptors of ``tex_perf_split`` are given word by word in the test and its
coordinates as FP32 bits, because its splits depend on the exact texel positions.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - run
     - requests
     - target
   * - ``grad_empty``
     - 8 x 8 RGBA8 with 4 levels, trilinear, anisotropy up to 4, repeat. Explicit gradients at
       u = 0.30 or 0.32 and v = 0.40 or 0.42 by pixel, du/dx = dv/dy = 0.02, every pixel
       magnified (3 beats, 4 passes), each followed by an implicit request with no active pixel
       (1 cycle). 68 requests, the first 8 left out.
     - 150, 30 pairs of 5
   * - ``grad_invalid``
     - the same, with the second request of each pair sent to the invalid slot 7 with all four
       pixels active
     - 150
   * - ``aniso_empty``, ``aniso_invalid``
     - the same two with du/dx = 0.5, so that the pixels are anisotropic, still magnified at
       LOD 0 and so still 4 passes
     - 150
   * - ``r8_7x9``
     - 7 x 9 R8, one level, linear, anisotropy up to 6, repeat in u and clamp to edge in v. An
       implicit request of mask 0x7 whose probes split at the u repeat edge (9 probes,
       11 passes). 40 requests, the first 9 left out.
     - 341, 31 of 11
   * - ``rgba4444_9x7``
     - 9 x 7 RGBA4444, repeat in u and v, mask 0xA (12 probes, 19 passes), counted the same way
     - 589, 31 of 19
