Texture unit design review
==========================

The texture unit's plan was reviewed before design work by a reviewer who had no part in it and
who read the requirements, the rasterizer's interface for its uv beat and LOD, and the texture
unit plan. The reviewer worked concrete cases through ordinary operation, limits, errors, mode
changes and the budgets. Each row gives the failing case, its severity, the fix now in the design,
and the tests or runs that cover it. Tests named ``tex_*`` run the texture unit's testbench
(``make tex``), ``texsys_*`` the texture system testbench (``make texsys``), and unit names the
unit testbenches (``make unit``); all are in ``dv/regress.list`` and run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - T1
     - a 5 x 5 level (level 2 of 20 x 20) under repeat in u and v with the linear filter at
       u = v = 0: x0 = y0 = 4 and x1 = y1 = 0, so all four texels have texel parity (0, 0) and
       lie in four lines, and at 20 x 20 their four blocks share tag bank (0, 0); a split into
       two passes still reads one bank at two lines, and the first rule also split at sizes up
       to 4, where both texels share one word
     - data corruption
     - a probe splits per axis only where that axis really conflicts (texels: odd size of at
       least 5; tags: odd block count of at least 3); a corner that conflicts in both axes takes
       four passes, one a texel
     - unit ``tex_front`` (5 x 5, 20 x 20 and 25 x 15 at the four corners carry both marks,
       3 x 3 and 4 x 4 none); ``tex_wrap_edges`` and ``tex_sizes`` against the reference model;
       the cache's assertion that no pass reads one data bank at two lines or looks up one tag
       bank twice
   * - T2
     - mantissas 1.0079, 1.0090 and 1.0110 share the top-8-bit index 2 but need
       floor(256 log2 m) of 2, 3 and 4; 22 of the 256 intervals below 1.44 hold two thresholds,
       so one table read and one compare is one step off, which feeds N and the trilinear
       fraction
     - data corruption
     - a table indexed by nine mantissa bits, 512 entries of a candidate and one threshold, and
       one compare
     - unit ``tex_log2`` (every one of the 2^23 mantissas, an exponent sweep, zero and
       infinity, against an independent log); ``texture_ref_selftest``
   * - T3
     - explicit gradients, W = 256, anisotropy 16, Px = 16 + 2^-18 texels and Py = 8: in FP32
       the log difference equals that of Px = 16, so the table gives N = 2 and LOD 3.0 where
       double precision gives N = 3 and LOD 2.415; the same at the magnification switch, at
       nearest texels and at levels
     - target missed (bounds unreachable)
     - the double-precision model takes the discrete choices from the bit-exact reference model
       and bounds the continuous values; the choices themselves must equal double precision's
       for at least 99% of pixels, with the misses printed
     - unit ``tex_front`` (N = 2 and LOD 3.0 bit-exact); ``tex_accuracy_cases`` (this request
       through the double-precision check); ``tex_accuracy_floor`` and ``tex_accuracy_random``
       (the 99% figure)
   * - T4
     - R8 texels 0 and 254, bilinear magnification, exact fraction 144/256 + 255/65536:
       truncation to 8 bits weights 144/256 and gives 0.560059 after FP16 rounding against
       0.564170 in double precision, an error of 1.05 x 2^-8
     - target missed (color bound)
     - the texel position is rounded to nearest at 8 fractional bits
     - unit ``tex_filter``; ``tex_accuracy_cases`` (this case and a sweep of fractions through
       the double-precision check)
   * - T5
     - a one-pixel bilinear explicit-gradient request has one probe and three beats, so it costs
       three cycles; a bilinear quad on a 4 x 4 repeat texture near u = 0 was split needlessly
       into eight cycles
     - target missed (request overhead)
     - the overhead target is max(beats, probes plus extra passes) cycles, with the T1 split
       rule
     - ``tex_overhead``, ``tex_perf_overhead``

Decisions of the protocol models
--------------------------------

The two Murphi models (``doc/tex_model.rst``) were written before the RTL of the tag, fill and
data units. Both passed at their first complete run, so they found no fault in the plan, but
three rules had to be decided for them, and each trace that needs one of those rules is a
directed case of the cache testbench.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - id
     - case
     - severity without the rule
     - rule
     - test or run
   * - M1
     - two probes back to back miss on one block, and the second is compared before the first's
       allocation reaches the tags
     - a second line and a second read of the block
     - stage 2's allocation is forwarded to stage 1, so the second probe hits the line being
       filled
     - ``model/car_tex_lookup.m``; unit ``tex_tag`` (directed case: one read, both probes get
       its data); counter check ``CNT_MISSES`` against the reads in every ``tex_*`` test
   * - M2
     - a probe waits in stage 2 with a hit on a line whose fill fails, while another of its
       lookups waits for a set without a free way
     - the waiting probe keeps a hit on a line that has been dropped and reads another block's
       data or a stale error
     - a probe waiting in stage 2 loses its hit on a line dropped at that edge and misses
       instead; an error line is dropped only when its count reaches zero
     - ``model/car_tex_miss.m``, ``model/car_tex_lookup.m``; unit ``tex_tag`` (directed case and
       the assertion ``tag_hit_holds_block_a``); ``tex_read_errors``, ``tex_read_error_once``
   * - M3
     - a release, a fill and an allocation of one line in one cycle, with a probe compared in
       the cycle in which the line's last waiting probe releases it
     - a line replaced while a probe still counts on it, or a probe that hits a dropped line
     - the victim choice sees the counts before the edge, so a released line is a victim from
       the next cycle on, and a line dropped at the edge is no hit (interface, Collisions)
     - ``model/car_tex_lookup.m``; proof ``formal/car_tex_tag.sby``; unit ``tex_tag`` (directed
       case swept until the compare falls in the drop cycle)
