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
     - sixteen commits, each with one slot failing one check: width or height 0 or above
       16384, format 6 or 7, sRGB on a 16-bit or R8 format, mip mode 3, no level or too many,
       anisotropy 0 or above 16, a misaligned base, a texture past 2^40; one that ends exactly
       at 2^40 and one disabled slot; then a clean commit
     - ``DESC_ERR``, ``SLOT_OK`` and ``ERR`` after each sequence, the failing bit set, the
       2^40 texture valid, ``DESC_ERR`` cleared by the clean commit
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
       texture rewritten in memory, and a commit or an invalidate written with those requests
       in flight (the sink held on half of the rounds); the small texture sampled again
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
       traffic; one-shot faults (three seeds, one bursty, one fast with long sink stalls)
     - responses

Known issues
------------

The tests have run against the testbench's own checks only; ``car_tex_top`` is not yet on the
branch they were written on, so no test has run against the RTL.
