Texture unit test plan
======================

The texture unit's top-level testbench drives ``car_tex_top`` through its request stream, its
APB port and its read port, and checks its responses, its reads and its registers against the
reference model and the memory model described in ``doc/tex_verification.rst``. It is written
from the texture interface specification alone, runs under the simulator and under Verilator,
selects its test with ``+TEST=<name>`` and prints ``TEST PASSED`` as its last line when every
check held.

Running
-------

``make tex TEST=<name>`` runs one test under the simulator and ``make vtex TEST=<name>`` under
Verilator; ``PLUSARGS`` adds options. The regression list ``dv/regress.list`` runs the tests as
kind ``tex`` from a random two-state start of every flop of ``car_tex_top``, with ``+SEED`` set
to the list's seed so that both simulators draw the same stimulus, and the model's self-test as
kind ``texref``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - option
     - effect
   * - ``+SEED=<n>``
     - seeds the testbench's own generator; without it the simulator's seed is used
   * - ``+SCALE=<percent>``
     - scales the request counts
   * - ``+MEM=<mode>``
     - memory timing: 0 fixed 100 cycles, 1 random 1 to 200, 2 bursty, 3 fast (by default
       chosen at random)
   * - ``+DRIVER=<mode>``, ``+SINK=<mode>``
     - request driver 0 back to back, 1 random gaps, 2 bursts; sink 0 ready, 1 random, 2
       bursty, 3 long stalls (by default both chosen at random, the sink from 0 to 2)
   * - ``+WATCHDOG=<cycles>``
     - cycle limit, by default 1,000,000 plus 20,000 per percent of scale

Every test checks every response, the counters and flags at the end, and the memory model's
rules (``doc/tex_verification.rst``). The table gives what each test drives and what it checks
in addition. A cover goal that a test does not reach fails it.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - test
     - stimulus
     - own checks and cover goals
   * - ``smoke``
     - one 64x64 RGBA8 texture, seven levels, trilinear, repeat; implicit requests of 1/4 to 8
       texels a pixel
     - responses and counters
   * - ``magnify``
     - eight random textures up to 512 texels; footprints of 2^-6 to 1 texel, ratio up to 4,
       every mode
     - more magnified than minified pixels
   * - ``minify``
     - the same with footprints of 1 to 4096 texels
     - more minified pixels, some on two levels
   * - ``floor``
     - a perspective floor with the quad's top row 0.02 to 40 pixels below the horizon, at a
       random yaw; 256x256, nine levels, anisotropy 16, implicit
     - N = 16 reached, at least eight probe counts
   * - ``rotated``
     - quads at every angle with ratios up to 16, and slivers that cover one or two pixels of a
       quad
     - responses
   * - ``formats``
     - all six formats and RGBA8 with sRGB, random sizes and filters
     - every format and sRGB sampled
   * - ``sizes``
     - every width and height from 1 to 5, every level, repeat on half of the slots; the four
       corners of each, then random coordinates
     - two- and four-pass probes and border texels
   * - ``wrap_edges``
     - 5x5, 20x20, 25x15, 3x3, 4x4, 1x1, 2x2, 7x9, 8x8, 12x17, 13x6 and 40x80 with all levels;
       repeat on four slots and random wraps on four; the four corners of every level exactly,
       then coordinates on, just inside and just outside each edge, explicit LOD
     - two- and four-pass probes, border texels, and ``CNT_LOOKUPS`` against the passes
   * - ``border``
     - clamp to border on both axes (one slot mixes edge and mirror), random border colors,
       sRGB on one RGBA8 slot, coordinates around the edges
     - border texels
   * - ``lod_bias``
     - descriptor biases of -8 to 8 levels, request biases up to the full range, minimum and
       maximum LOD, one slot with the minimum above the maximum
     - both clamps reached
   * - ``grad_modes``
     - the same quad sent in implicit, explicit-gradient and explicit-LOD mode
     - every mode
   * - ``aniso``
     - maximum anisotropy 1 to 16 on two sets; footprint ratios just above each probe count's
       threshold, minified, and random ones
     - every N from 2 to 16
   * - ``thrash``
     - eight textures of 512 to 4096 texels on one set, scattered small footprints
       (``thrash_read100`` with 100-cycle reads)
     - responses, misses against reads
   * - ``malformed``
     - every mode with one to six beats, mode 3 included, to valid and invalid slots, among
       well-formed requests
     - malformed responses, ``CNT_MALFORMED``, a malformed request to an invalid slot counted
       as malformed only
   * - ``invalid_slot``
     - requests before any commit; a set with a disabled slot, a failing slot and never written
       slots; a second commit that disables slot 0
     - invalid responses, no read for them, ``CNT_INVALID``
   * - ``desc_check``
     - seventeen commits, each with one slot failing one check: width or height 0 or above
       16384, format 6 or 7, sRGB on a 16-bit or R8 format, mip mode 3, no level or too many,
       anisotropy 0 or above 16, a misaligned base, a texture past 2^40 by 64 bytes to 4 KB;
       an R8 texture that ends exactly at 2^40, an RGBA8 one at 2^40 - 64 that ends 64 bytes
       above it, 15 levels and one disabled slot; then a clean commit
     - ``DESC_ERR``, ``SLOT_OK`` and ``ERR`` after each sequence, the failing bit set, the
       texture ending at 2^40 valid and the one 64 bytes above it failing, ``DESC_ERR``
       cleared by the clean commit; ``SLOT_OK`` read throughout each commit shows the old
       bits, zero and the new bits in that order, and zero in at least one commit
   * - ``read_errors``
     - persistent error responses on six blocks of each of an RGBA8 (first and second beat), an
       RGB565 and an R8 texture, planted before the commit; groups of eight requests on one
       faulted block, so that their probes wait for one fill; random requests
       (``read_errors`` with 100-cycle reads, ``read_errors_bursty`` bursty)
     - error bits and zero colors on every pixel that reads such a block, ``ERR`` bit 3,
       ``CNT_MEM_ERRORS`` equal to the failed bursts
   * - ``read_error_once``
     - one-shot error responses on the next read of random blocks, first or second beat, each
       round after an invalidate
     - faults fired, pixels with either their colors or the bit and zero, at least one error
       bit
   * - ``nan_inf``
     - NaN, infinities, MAXF, denormals, huge and tiny values and zeros in coordinates and
       gradients, every mode
     - responses
   * - ``commit_inflight``
     - a 16x16 texture made resident, then misses outstanding on a 2048x2048 texture, the small
       texture rewritten in memory while no request to it is in flight, and a commit or an
       invalidate written with the large texture's requests in flight (the sink held on half of
       the rounds); the small texture sampled again. Every rewrite is followed by the commit or
       invalidate, as the specification requires of software.
     - new colors after the sequence, ``STATUS`` bits 1 and 2 while the held sequence waits
   * - ``commit_pending``
     - with the sink held and requests in flight: a commit or invalidate, a staging change, a
       second commit and sometimes an invalidate; more requests behind them
     - ``STATUS`` bits 1 and 2, every later request served with the final set
   * - ``invalidate_full``
     - the memory holds every response while requests miss on eight large textures; a commit
       or invalidate written once 32 reads are outstanding, more requests behind it, then the
       memory released
     - ``STATUS`` bit 1 still set while the reads are held, 32 reads outstanding reached
   * - ``reset_mid``
     - resets of 1 to 10 cycles in mid-traffic; an APB access (a read of ``ID`` or a read or
       write of a descriptor word) in its access phase and a request beat offered in cycle 1
     - outputs low in reset, both completed in cycle 2, responses after the reset only, all
       slots invalid until the next commit, counters since the reset
   * - ``overhead``
     - sink always ready, driver back to back, fast memory; each run is sent once to make its
       texture resident and then timed: one-pixel explicit-gradient requests, four pixels at the
       repeat corner of 4x4, 5x5 and 20x20 textures, four pixels on two levels, and empty and
       invalid requests
     - the responses of each run span at most the sum of max(beats, passes) over its requests
       after the first, plus 4 cycles, and so do its first beats
   * - ``regs``
     - writes and reads of unmapped addresses, writes to read-only registers, descriptor words
       with random strobes, ``CTRL`` writes that start nothing, ``IRQ_EN`` and ``ERR`` writes
       with random strobes, malformed and invalid requests between them
     - ``pslverr_o`` and read data of every access, no effect of an erroring write, ``irq_o``
       one cycle after each change
   * - ``random``
     - eight random textures up to 2048 (rarely 16384); every mode, mask, malformed length and
       special value; commits of new descriptors, disabled slots and invalidates among the
       traffic; one-shot faults planted among requests in flight (three seeds, one bursty, one
       fast with long sink stalls; ``random_fault_in_flight`` has a fault planted on a block
       that an accepted request waits for behind a stalled sink)
     - responses

Cover points
------------

The RTL carries the cover points of the texture unit's plan (``CAR_COVER``), and the coverage
report (``make coverage``) counts each as hit when any test reaches it. The table gives the tests
of this testbench that reached each point in ``make coverage`` at their list seeds, where the
tests run at 30% of their size. Every point was also reached by a unit testbench (``tex_front``,
``tex_tag``, ``tex_filter`` or ``tex_regs_unit``).

Verilator counts the instances of a cover point inside a generate loop as one point, so the
report cannot tell whether every way of every bank was taken as a victim, or every bank had a
full set. It only tells that some did.

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - cover point
     - case
     - reached by
   * - ``tag_hit_filling_c``
     - a hit on a line being filled
     - aniso, floor, wrap_edges, perf_floor, perf_stream
   * - ``tag_victim_way_c``
     - a victim taken in a way of a bank
     - aniso, floor, perf_floor, perf_stream, texsys_explicit_lod
   * - ``tag_full_set_c``
     - a set whose every way has waiting probes
     - random_1, nan_inf, aniso, accuracy_cases, texsys_explicit_lod
   * - ``tag_fifo_full_c``, ``data_fifo_full_c``
     - a full latency FIFO
     - random_3, aniso, accuracy_floor, texsys_floor, texsys_explicit_lod
   * - ``tag_miss_full_c``
     - a full miss queue
     - aniso, floor, accuracy_cases, random_2, invalidate_full
   * - ``tag_split_u_c``
     - a probe split in u at a repeat edge
     - sizes, wrap_edges, formats, perf_overhead
   * - ``tag_split_v_c``
     - a probe split in v
     - wrap_edges, nan_inf, rotated, random_2, accuracy_random
   * - ``tag_split_corner_c``, ``addr_conflict_both_c``
     - a probe split at a corner (four passes)
     - sizes, wrap_edges, overhead, perf_overhead
   * - ``tag_error_shared_c``
     - an error line read by two or more waiting passes
     - read_errors, read_errors_bursty, read_error_once
   * - ``tag_hold_misses_c``
     - a maintenance sequence pending with misses outstanding
     - commit_inflight, commit_pending, invalidate_full
   * - ``fill_error_c``, ``data_head_error_c``, ``memory_error_c``
     - a line filled with an error, read at the FIFO head and returned
     - read_errors, read_errors_bursty, read_error_once
   * - ``fill_two_beats_c``, ``fill_r8_upper_c``
     - a two-beat line, an R8 block in the upper half of its beat
     - most tests; R8 in thrash, lod_bias, accuracy_cases
   * - ``fill_ar_stall_c``
     - a read request held by arready
     - aniso, floor, accuracy_floor, texsys_explicit_lod
   * - ``data_head_waits_c``, ``data_border_c``
     - the FIFO head waiting for a fill, a border texel
     - most tests
   * - ``data_out_stall_c``, ``response_held_c``, ``skid_used_c``
     - the response stalled by the sink
     - random_3, texsys_floor, texsys_explicit_lod
   * - ``srgb_item_c``, ``marker_item_c``
     - an sRGB texel, an error or empty request through the filter
     - floor, overhead, wrap_edges; invalid_slot, malformed, reset_mid
   * - ``subnormal_c``
     - an FP16 subnormal color
     - accuracy_cases
   * - ``in_explicit_c``, ``in_back_to_back_c``
     - a three-beat request, requests back to back
     - aniso, commit_inflight, overhead, invalid_slot
   * - ``in_malformed_long_c``, ``in_invalid_c``
     - a malformed packet longer than its mode, an invalid slot
     - malformed; invalid_slot, desc_check, reset_mid
   * - ``lod_aniso_max_c``, ``probe_sixteen_c``
     - sixteen probes
     - floor, accuracy_floor, perf_aniso, perf_floor, texsys_floor
   * - ``lod_two_levels_c``, ``probe_two_levels_c``, ``lod_magnify_c``
     - two levels, magnification
     - most tests
   * - ``addr_border_c``
     - a border texel in the address stage
     - aniso, random_3, texsys_floor, texsys_explicit_lod
   * - ``merge_c``, ``queue_c``, ``back_to_back_c``
     - a maintenance write merged, queued, and two sequences back to back
     - commit_pending, random_3, read_error_once
   * - ``write_in_copy_c``
     - a staging write in the copy cycle of a commit
     - random_3 (by chance); tex_regs_unit
   * - ``desc_error_c``
     - a descriptor failing its check
     - desc_check, invalid_slot

Known issues
------------

The testbench fails every packet that starts after a ``CTRL`` write and before every earlier
request has been answered (Commit and invalidate, step 1). It found that the unit accepted the
first beat of a new packet in the cycle after the write, and where that packet addressed a slot
that the commit changed, its colors came from the old descriptor (``random`` at seed 9011,
request 568). The register file now raises the hold with the write itself, and
``commit_inflight``, ``commit_pending`` and ``random`` at seeds 9002, 9006 and 9011 pass.

Under the simulator we also ran ``random``, ``thrash``, ``read_errors``, ``read_error_once``,
``commit_inflight``, ``commit_pending`` and ``invalidate_full`` at twelve further seeds each and
the three system tests at ten further seeds each at half size. Before the register file's fix
every failure was a packet started after a ``CTRL`` write: ten seeds of ``commit_inflight``,
eleven of ``commit_pending`` and five of ``random``, where in two the packet then read the old
descriptor. Before the testbench checked the hold, ``random`` also passed at 37 more seeds with
fast memory and long sink stalls, and 48 further runs of ``random``, ``read_error_once`` and
``commit_inflight`` with bursty memory or long stalls passed.

A staging write in the copy cycle of a commit (``write_in_copy_c``) is reached through the top
only by chance (``random_3``), because the copy cycle is not visible at the ports. The unit
testbench ``tex_regs_unit`` reaches it on purpose.
