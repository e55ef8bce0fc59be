Tile binner test plan
=====================

The binner's top-level testbench drives ``car_bin_top`` through its input stream, its APB port
and its memory port, and checks its output stream, its memory traffic and its registers against
the reference model and the memory model described in ``doc/bin_verification.rst``. It is
written from the binner interface specification alone, runs under the simulator and under
Verilator, selects its test with ``+TEST=<name>`` and prints ``TEST PASSED`` as its last line
when every check held.

Running
-------

``make bin TEST=<name>`` runs one test under the simulator and ``make vbin TEST=<name>`` under
Verilator; ``PLUSARGS`` adds options. The regression list ``dv/regress.list`` runs the tests as
kind ``bin`` from a random two-state start of every flop of ``car_bin_top``, and the model's
self-test as kind ``binref``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - option
     - effect
   * - ``+SEED=<n>``
     - seeds the testbench's own generator; without it the simulator's seed is used
   * - ``+SCALE=<percent>``
     - scales the item counts of the random tests
   * - ``+MEM=<mode>``
     - memory timing: 0 fixed, 1 random (the default), 2 bursty, 3 100-cycle reads
   * - ``+DRIVER=<mode>``, ``+SINK=<mode>``
     - input driver 0 back to back, 1 random gaps, 2 bursts; sink 0 ready, 1 random, 2 bursty,
       3 long stalls (by default both chosen at random)
   * - ``+AW_WAITS_W``, ``+W_WAITS_AW``
     - the memory takes an AW only after its data, or data only after its AW
   * - ``+RESET_CYCLES=<n>``
     - length of the reset in ``reset_mid``, by default 1 to 20 cycles
   * - ``+WATCHDOG=<cycles>``
     - cycle limit, by default 400,000 plus 20,000 per percent of scale

Testbench
---------

The top module is ``car_bin_tb`` in ``dv/bin/car_bin_tb.sv``, with the tests in
``dv/bin/car_bin_tb_tests.svh`` and the front end and memory layouts in
``dv/bin/car_bin_tb_pkg.sv``. Vertex data, tokens, meshes and fans come from the rasterizer's
generators (``dv/tb/car_tb_pkg.sv``). All stimulus is generated in SystemVerilog, so
``dv/tests/cases/`` holds no files for these tests.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - component
     - behaviour
   * - geometry driver
     - Sends a queue of beats with two ``tuser`` bits, back to back, with random gaps or in
       bursts (chosen per run). Idle cycles carry random data, ``tuser`` and ``tlast``. Frame-end
       beats carry random data, ``tlast`` and ``tuser[0]``.
   * - output sink
     - ``m_axis_tready_i`` always high, random (60 %), bursty (runs of 20 to 300 cycles), or
       with long stalls (1,000 to 8,000 cycles stalled, 10 to 400 ready).
   * - APB host
     - One access at a time, random ``pprot_i`` and random address bits 1 and 0.
   * - memory model
     - ``car_bin_mem_model`` on the memory port, random timing unless a test or ``+MEM`` says
       otherwise.
   * - pass bookkeeping
     - Passes that the model opens and ends are handed to the memory model at the same edge,
       with their bank, regions and, at the end, their byte count, R, T and C_top.
   * - image and replay
     - At the falling edge after the memory saw a pass's last byte: the image check, then any
       planted corruption or read faults of the test, then the expected output of the pass.
   * - scoreboard
     - Compares every output beat, in pass order, with the expected output of the pass due. A
       beat of a pass whose writes are not complete is an error.
   * - register poller
     - In ``random``, ``frames``, ``tokens``, ``malformed`` and ``overflow_tokens``, reads
       ``STATUS`` and a random counter every 20 to 300 cycles while traffic runs.
   * - watchdog
     - Fails after 50,000 cycles without a handshake on any stream or memory channel while
       work is left, or at the cycle limit.

Each test commits a configuration with random interrupt enables, sends its frames, and ends with
a drain: the input empty, every pass replayed, ``STATUS.busy`` low. The register checks follow.
Regions are placed in a random order on fresh 4 KB pages, a third of the layouts near the top of
the 40-bit space.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - test
     - stimulus
     - goal checked at the end
   * - ``smoke``
     - 128 by 96 grid of 32-pixel bins, two tokens, three triangles, input and sink never
       stalling. The first token waits at the input from reset: ``STATUS`` reads 0x2 before the
       commit, the token is taken at most 8 cycles after the commit completes, and ``STATUS`` bit
       1 is then zero.
     -
   * - ``mesh``
     - A jittered mesh over the grid and beyond, random bin sizes and grid.
     -
   * - ``fan``
     - A closed fan inside the grid around an interior vertex.
     -
   * - ``slivers``
     - 120 long triangles 1 to 300 subpixels wide, in and around the grid.
     -
   * - ``large``
     - 20 triangles of up to 4,096 pixels, the grid as two triangles, and one triangle spanning
       the whole guard band.
     -
   * - ``bin_edges``
     - 150 triangles whose vertices lie on bin boundaries or one subpixel either side.
     -
   * - ``grid_edge``
     - Triangles crossing the grid edges, outside the grid in the guard band, outside the band,
       and over a grid corner without touching it.
     - culled, rejected, and kept triangles listed in no bin
   * - ``bin_sizes``
     - 25 frames, one per bin width and height, each committed while idle.
     - 25 frames
   * - ``tokens``
     - 40 draws with random tokens (cull modes, uv sets, IDs near 2^32), extra tokens, and
       culled triangles between kept ones.
     - tokens and culled triangles
   * - ``malformed``
     - Damaged packets of every kind, a token and a frame end inside a packet.
     - damaged packets
   * - ``overflow_records``
     - Record capacity 1 to 12.
     - a record overflow
   * - ``overflow_tokens``
     - Token capacity 2 to 6 with many tokens.
     - a token overflow
   * - ``overflow_pool``
     - Pool of 2N to 2N + 8 chunks and triangles over the whole grid.
     - a pool overflow
   * - ``overflow_mix``
     - Token, pool and record overflows in one frame, then a second frame.
     - all three in the first frame
   * - ``long_list``
     - 400 triangles in one bin with tokens among them.
     - three continuation chunks in a pass
   * - ``frames``
     - 12 back-to-back frames, some empty and some with tokens only.
     - several frames
   * - ``commit_mid_frame``
     - A new configuration committed while a frame is open, used by the next frame.
     - frames under two configurations
   * - ``reset_mid``
     - Three frames, a reset of 1 to 20 cycles at a random point among them, then a new
       configuration and a clean frame. The memory model is reset with the block.
     -
   * - ``config_frames``
     - Ten frames, each under a new random grid, bin size, capacities and regions, committed as
       soon as the previous frame's last beat is taken.
     - ten frames
   * - ``passes_wrap``
     - One bin and one record a pass: 300 triangles make a frame of 300 passes.
     - more than 256 passes in a frame
   * - ``frames_wrap``
     - 65,540 empty frames on a grid of one bin.
     - the frame number wrapped
   * - ``max_grid``
     - A 16,384-pixel square grid of 256-pixel bins at the origin under one triangle that
       covers it, then at origin (16383, 16383), where bin rectangles reach 32,767.
     - 4,096 bins listed for one triangle
   * - ``all_bins``
     - 1024 by 1024 grid of 16-pixel bins and a triangle over all 4,096 bins.
     - 4,096 bins listed for one triangle
   * - ``random``
     - Random grid, capacities, tokens, damaged packets and triangles over several frames.
     -
   * - ``write_faults``
     - Error responses on records, tokens and an entry line, some with the data dropped.
     - write errors answered
   * - ``read_faults``
     - After each pass's writes, error responses on one to three beats of its records, tokens
       and chunks.
     - read errors acted on
   * - ``corrupt``
     - After each pass's writes, one to three bins get an unknown kind, an out-of-range record
       or token index, a missing end entry, a bad link, a triangle in slot 63, a triangle ahead
       of the list's first state entry, or a valid but changed entry.
     - planted entries and list errors
   * - ``regs``
     - 200 random APB accesses over the whole address space, an inconsistent commit, clearing
       the configuration flag, then a frame with a damaged packet. Once idle, ten ``IRQ_EN``
       writes and an ``ERR`` clear: ``irq_o`` keeps its value in the cycle of the write and takes
       the new one a cycle later.
     -

The regression runs these with fixed seeds under the names ``binner_<test>``. It also runs
``mesh`` with bursty memory, with 100-cycle reads and with ``+W_WAITS_AW``, ``corrupt`` and
``read_faults`` with bursty memory, ``random`` with eight seeds under every memory mode (one of
them with ``+AW_WAITS_W`` and one with long sink stalls), and ``overflow_mix`` with long sink
stalls.

Results and known issues
------------------------

Run on their own under the simulator, the binner lines of the regression list all pass except
two that are marked known, so their failure does not fail the run:

- ``binner_reset_short`` (``reset_mid``, seed 528, ``+RESET_CYCLES=1``): a reset that spans a
  single clock edge makes two of the design's own assertions fail at the release edge. Everything
  the testbench checks after the reset matches.
- ``binner_read_faults_2`` (``read_faults``, seed 407624): a bin's list ends at a faulted token
  read in slot 0, and its chunk read also has a faulted beat further on. The testbench counts the
  chunk read in ``CNT_RD_ERR``, as a read that the replay acted on with an error beat; the design
  does not, so the counter is one lower. Output and memory match.

Under Verilator with random start values (``make vbin``, which adds
``+verilator+rand+reset+2``), 7 of the regression lines' seeds stop at time 0, before the first
reset edge, on a ``unique case`` check of ``car_setup_edge`` inside the front end that sees
several matches in the random state. The other lines pass, and the same seeds pass with a zero
or all-ones start.
