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
     - cycle limit, by default 400,000 plus 20,000 per percent of scale (200 cycles a frame in
       ``frames_wrap``)
   * - ``+FRAME_BUDGET=<cycles>``
     - ``frames_wrap`` fails after this many cycles without a frame-end token, by default 20,000
   * - ``+CUT=<way>``
     - ``err_read_cut`` ends its lists one way only: ``token``, ``end`` or ``check``
   * - ``+FLUSH_TRACE``
     - ``perf_flush`` prints every cycle of the flush without a W beat, and counts the cycles in
       which the memory held AW or W or kept back a due write response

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
       work is left, or at the cycle limit. ``frames_wrap`` also fails after 20,000 cycles
       without a frame-end token.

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
     - 65,540 empty frames on a grid of one bin, about 1.49 million cycles whatever the scale.
       The cycle limit becomes 200 cycles a frame, and the progress watchdog stops a run in
       which no frame-end token leaves for 20,000 cycles.
     - the frame number wrapped, 65,540 frame-end tokens out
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

Bank overlap
------------

Each bank has its own tail table, written by the flush walk of the bank's pass and read by its
replay. These tests keep one bank flushing while the other replays, and make a bank flush again
as soon as its own replay has ended, so that a table that a flush and a replay of one bank ever
shared in one cycle would show in the output. Passes are short, the grid has many bins, the sink
is slow and frames follow each other without a drain. Every replayed beat is compared with the
reference model as in every other test. The tests are in ``dv/bin/car_bin_tests_bank.svh``.

While the traffic runs, the test reads ``STATUS`` back to back (one sample every few cycles) and
records the flushes seen while the other bank replays, and for each bank the edges from its last
replaying sample to its next flushing one. From the ports it also records the passes that began
writing their bank before the output of the bank's previous pass had left, which the
specification allows for output beats still buffered.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - test
     - stimulus
     - goal checked at the end
   * - ``bank_overlap``
     - 32 by 32 grid of 16-pixel bins (1,024 bins), one record and two tokens a bank, so that
       every triangle is a pass of its own. A script of 24 passes (48 at full scale) alternates
       passes with one triangle in the first bin, in the last bin, in a random bin or over every
       bin, and empty frames, whose pass is flushed as soon as its bank is free. Consecutive
       passes of one bank differ in their first and last bins. Sink ready 25% of cycles, fixed
       memory timing, input back to back.
     - the passes and listed bins of the script; as for both tests: three in four flushes seen
       while the other bank replays, a bank flushing again after its own replay, overflow passes
       in three frames or more
   * - ``bank_overlap_random``
     - 128 to 2,048 bins of random sizes, one to four records and two to four tokens a bank,
       sometimes a pool of 2N to 2N + 8 chunks. Six to twelve frames (by scale) of up to ten
       items: tokens, small triangles near the first and the last bins, triangles anywhere,
       now and then one over the whole grid, some frames followed by one to three empty ones.
       Sink ready 15 to 50% of cycles or bursty, memory timing random.
     - as above

The regression runs ``bank_overlap`` as ``binner_bank_overlap`` and ``bank_overlap_random`` as
``binner_bank_overlap_random`` and, with bursty memory and sink, ``binner_bank_overlap_bursty``.

The three lines passed under the simulator at their list seeds from a random start state, with
every output beat matching the model:

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - line
     - passes
     - flushes seen during the other bank's replay
     - passes that began writing before the output of the bank's previous pass had left
   * - ``binner_bank_overlap``
     - 48
     - 47
     - 46 (761 beats)
   * - ``binner_bank_overlap_random`` (1,020 bins, sink ready 23%)
     - 51
     - 50
     - 49 (824 beats)
   * - ``binner_bank_overlap_bursty`` (792 bins)
     - 38
     - 37
     - 17 (168 beats)

The one flush of each line not seen during a replay is the first pass's, which has no replay
beside it. ``STATUS`` was sampled about once every 3 cycles, and in every line the soonest flush of a
bank was seen 6 edges after the last sample that showed that bank replaying. The tests check the
replayed output, not the tail tables themselves, so a one-port table is shown safe only by
running them on the RTL that has it.

Under Verilator (the coverage build at scale 30, without random start values) the three lines
passed in 10, 7 and 5 s. Below full scale the grids are smaller (256 bins in ``bank_overlap``,
up to 512 in ``bank_overlap_random``), and the lines made 24, 14 and 13 passes, all but the first
flush of each seen during the other bank's replay. ``make vbin`` was not run on them.
``make netlist-sim-bin TEST=bank_overlap`` passed as well on the binner's netlist with its
macros, from X (48 passes, 47 flushes during the other bank's replay), and so did ``sys_smoke``
after it.

Results and known issues
------------------------

Run on their own under the simulator against the first RTL, the binner lines of the regression
list all passed except two, which were marked known:

- ``binner_reset_short`` (``reset_mid``, seed 528, ``+RESET_CYCLES=1``): a reset that spans a
  single clock edge made two of the design's own assertions fail at the release edge. The
  assertions were corrected in the design, and the line now passes and is no longer marked.
- ``binner_read_faults_2`` (``read_faults``, seed 407624): a bin's list ends at a faulted token
  read in slot 0, and its chunk read also has a faulted beat further on. The model counted that
  chunk read in ``CNT_RD_ERR`` and the design did not. The interface specification counts an
  error beat only when the list reaches it, so the model now counts a chunk read when the list
  gets to one of its faulted beats, and the line is no longer marked. ``err_read_cut`` places
  this case on purpose, and the same case after an end entry and after an entry of unknown
  kind.

Under Verilator with random start values (``make vbin``, which adds
``+verilator+rand+reset+2``), 42 of the 43 lines other than the self-test and ``frames_wrap``
passed. ``binner_read_faults_2`` stopped on a testbench error in the read order check, since
fixed, and was not run again under Verilator.

With the corrected model, ``binner_read_faults``, ``binner_read_faults_2``,
``binner_err_read``, ``binner_err_read_bursty`` and ``binner_corrupt`` passed under the
simulator at their list seeds and at seeds 1001 to 1005 each, as did ``binner_err_read_cut`` at
its seed 415 and at 1001 to 1005, and ``binner_read_faults_bursty``, ``binner_corrupt_bursty``
and the model's self-test at their list seeds. Under Verilator (the coverage build, without
random start values) the same five lines and ``binner_err_read_cut`` passed at their list seeds
and at seed 1001, and ``binner_read_faults``, ``binner_read_faults_2`` and
``binner_err_read_cut`` also at 1002. With the old model, ``err_read_cut`` failed in each of its
three ways at the one seed tried, the model's ``CNT_RD_ERR`` two above the design's.

``commit_checking`` reaches the cover point ``commit_while_checking_c`` (a commit during the
three-cycle configuration check) with commits two edges apart, as the coverage run of that line
alone shows, so its exclusion is removed. ``ring_full`` never saw the front end's record and
token ring full. In every round the input stopped after at most 32 accepted beats, 35 when only
AW was held and W beats could drain into the memory, also when they were ten records and two
tokens in a row and when overflows opened passes. The proof ``formal/car_bin_ring.sby`` shows why:
the ring holds at most 25 words, the job queue's and the stages', and the pipeline stops before
the ring does. The ring's stall and its cover point ``ring_full_c`` were therefore removed from
the RTL, and so was the exclusion (``doc/formal.rst``). ``ring_full`` stays as the test of the
input held back by a held write port.

``commit_checking`` passed under the simulator at its seed 416, at 1001 to 1005 and with bursty
memory, and under Verilator (the coverage build) at 416, 1001 and 1002. ``ring_full`` passed
under the simulator at 417, at 1001 to 1005 and with bursty memory, and under Verilator at 417
and 1001.

``frames_wrap`` runs about 1.49 million cycles (1,493,204 under the simulator at seed 230)
whatever ``+SCALE`` says, while the fixed cycle limit is 400,000 plus 20,000 per percent of
scale. At the coverage target's scale of 30 that limit is 1,000,000 cycles, which the earlier
coverage run reached after 43,871 frames, so the limit and not the memory timing stopped it. The
test now sets its limit to 200 cycles a frame and fails when no frame-end token has left for
20,000 cycles. With ``+FRAME_BUDGET=30`` that watchdog stopped a run at cycle 110, before the
first frame-end token. The line passed under the simulator at seed 230. Under Verilator, the
coverage build at seed 230 and scale 30 was cut by the coverage target's 2,400 s wall-clock limit
on a machine shared with other jobs, before the test ended and without a watchdog or check
failure, and ``make vbin`` was not run because its build had not finished. The line now lives in
``dv/long.list`` and runs in ``make long``, under the simulator and then under Verilator at full
size with no time limit (the README gives its last results).

Error, configuration, reset and performance tests
-------------------------------------------------

These tests are in ``dv/bin/car_bin_tests_err.svh`` and use the same testbench, model and
memory model. Most of them run in segments. Each segment ends with a checkpoint: a drain, the
comparison of every counter, ``ERR``, ``STATUS`` and ``irq_o`` with the model, a check that the
segment set its own error flag, and then a write of ones to ``ERR``, which must read zero after
it. A flag that a segment should set is therefore seen set and cleared once per segment, and the
counters are compared at every segment boundary rather than only at the end.

Two additions to the testbench serve them. The write-error flag of the model is set at every
write response other than OKAY, in the same block that applies ``ERR`` writes, so that a flag
cleared by software comes back only with a new error. A hook runs for every pass between its
image check and the computation of its expected output, where the read and corruption tests add
their read faults and planted entries. The hook also drops the list-order read check of a pass
whose memory no longer holds what it wrote, after a planted entry, a read fault or a dropped
write, because its lists can then end early and the replay may have read ahead.

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - test
     - stimulus
     - checked at each checkpoint
   * - ``err_input``
     - Four segments, each closed by a frame end. Damaged packets of 1 or 2 beats, of 4 to 8
       beats, three beats without ``tlast`` closed by a fourth, a token inside a packet and a
       frame end inside a packet. Triangles with NaN or infinity in one field (some in a texture
       field that the token's uv sets leave unused, which is no error), a zero, negative,
       subnormal or -1 ``w``. Triangles with one
       vertex one subpixel outside the guard band, exactly on its edge, or at 10^12 pixels. Then
       all of these mixed, with primitive IDs crossing 2^32. Kept triangles between the errors
       carry the IDs that the errors consumed to the output.
     - the malformed, invalid-vertex and guard-band flags, ``CNT_MALFORMED``, ``CNT_REJECTED``,
       the IDs in the output
   * - ``err_write``
     - Error responses (SLVERR and DECERR, some with the data dropped) on both banks, two frames
       per kind: records (one whole burst, and one burst by its third beat), tokens (token 0, and
       token 2, whose slot holds an older token with bit 7 set), list lines (a line of bin 0's
       head chunk and the first line of the pass's only continuation chunk), end entries (bin
       0's end entry alone in slot 8, the last bin's in slot 63). Then a frame without faults.
     - write flag and ``CNT_WR_ERR`` per kind, replay of what memory holds
   * - ``err_read``
     - Two long lists in bins 0 and NX - 1 of row 0 that take continuation chunks in turn, other
       triangles around them. Two frames per kind: one beat of a head chunk read, and one or two
       beats of a continuation chunk read; one beat of one record and two beats of another; a
       token that a state entry uses, sometimes token 0 too. Then a frame without faults.
     - read flag, ``CNT_RD_ERR`` counted once per read, the list ended or the triangle dropped
   * - ``err_read_cut``
     - The lists of ``err_read``, two frames per way of ending a list before a faulted beat of
       the same chunk read: the token of a state entry answers its read with an error, or the
       entry is replaced by an end entry or by an entry of unknown kind, and a later beat of that
       entry's chunk read answers with an error. Then a frame without faults.
     - read flag and one count for the token read but none for the chunk beat, no read error
       after the end entry, the list flag after the unknown kind
   * - ``err_corrupt``
     - The same lists, longer, two frames per kind, one entry per pass planted once the memory
       holds every byte of the pass and before its first read: a link beyond the
       pool capacity, a record index not below R (sometimes 2^24 - 1), a token index not below
       T, an unknown kind (0 or 5 to 15), a link back to the head chunk or to a chunk in
       [N, current], a link past the list's tail to a chunk below C_top, the end entry replaced
       by a valid entry, a link in slots 0 to 62, and a valid entry in place of a link.
     - list flag, ``CNT_LIST_ERR``, the list ended at the planted entry, no read outside R, T
       and C_top (memory model)
   * - ``err_config``
     - A frame, then eleven inconsistent commits between frames: overlapping regions, record,
       token and pool bases off their alignment, more than 4,096 bins, a pool of fewer than 2N
       chunks, W or H zero, a bin size code of 5 to 7, W or H above 16,384, a record capacity of
       zero or a token capacity below two, and a pool that ends above 2^40. The next frame's
       beats wait 50 to 400 cycles, the flag is cleared, and a consistent set is committed. Last,
       an inconsistent commit in the middle of a frame.
     - configuration flag, ``STATUS`` = 0x2 while held, no beat taken while held, the first beat
       taken within 8 cycles after the consistent commit, the frame in flight ends under its copy
   * - ``commit_checking``
     - Six rounds. An inconsistent set is committed two to four times in a row with 0, 1 or 2
       idle cycles between the accesses, the next frame waits 20 to 200 cycles, the flag is
       cleared, and a consistent set is committed in the same way while the frame's first beat
       waits. In the last round a single commit is followed at once by a write of an empty grid
       to the staging set. The test drives these accesses itself, because the APB host leaves a
       cycle between accesses.
     - configuration flag and ``STATUS`` = 0x2 after the inconsistent run, no beat taken while
       held, the first beat taken after the run's first commit and at most 8 cycles after its
       last, the frame under the committed set
   * - ``reset_states``
     - Eight resets of 1 to 20 cycles, each in its own traffic: with a bank free and the other
       busy, binning (slow input), flushing (a triangle over 4,096 bins), draining (800-cycle
       write responses), ready and replaying (stalled sink), in the middle of a write burst and in
       the middle of a read burst (random memory timing). Bank states are found by reading
       ``STATUS``, bursts by a beat without ``wlast`` or ``rlast``; the memory model is reset
       with the block.
     - an ``ID`` read whose access phase is in cycle 1 (one wait state) or in cycle 2 completes
       in cycle 2 exactly, ``STATUS`` = 0x2, no beat taken before a commit, the first beat within
       8 cycles after it, then a correct frame
   * - ``ring_full``
     - Twelve frames. In each, the memory holds ``awready`` and ``wready`` low (in two of them
       only one of the two) while 30 to 60 items wait at the input: triangles of one bin each,
       kept triangles listed in no bin, ten such triangles then tokens, two tokens then such
       triangles, a random mix, or tokens alone. The last four frames have passes of four
       records and two tokens, so that overflows open passes while the port is held. The hold
       ends when the input has stalled for 500 cycles.
     - the input stalled while the port was held, then every beat taken; image, output and
       registers as in every test
   * - ``cfg_change``
     - A frame with a record capacity of 6 under random input gaps; a new grid and new regions
       are committed once two passes have overflowed, while its input continues, then a frame
       under the new set. A frame replaying into a stalled sink, a third set committed while
       ``STATUS`` shows a bank replaying, and a frame under it.
     - a pass of the overflowing frame opened after the commit still has the old set, the last
       frame has the new one; output and memory checks follow each frame's copy

The performance tests print one line ``PERF <figure> <value>`` each and fail when the value is
beyond the specification's limit. Memory never stalls in them (fixed timing, 2-cycle write
responses), the sink is always ready and the input is sent back to back. Cycles are rising edges
of ``clk_i`` counted in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 16 18 54 12

   * - test
     - figure
     - stimulus and measure
     - limit
   * - ``perf_bin_mesh``
     - ``bin_mesh_cycles_per_triangle``
     - A 20 by 16 grid of 16-pixel bins, a mesh of 2 by 2 cells inside each bin (2,560
       triangles, each listed in one bin), after a token that is taken first. Edges from the first
       accepted vertex beat to the last, both included, divided by the triangles.
     - at most 3.4
   * - ``perf_bin_wide``
     - ``bin_wide_listed_bins_per_cycle``
     - A 32 by 32 grid of 16-pixel bins and 24 triangles over the whole grid, each listed in all
       1,024 bins (the model's count). The listed bins of every triangle but the last, divided by
       the edges between the acceptance of the first triangle's last beat and that of the last
       triangle's. The input is held back by the binning, so the buffering in front of it
       cancels at both ends.
     - at least 0.9
   * - ``perf_replay``
     - ``replay_beats_per_cycle``
     - A 16 by 8 grid of 32-pixel bins, a jittered mesh of 2,000 triangles over it, one pass,
       read latency 100 cycles. Output beats of the pass divided by the edges from its first
       output beat to its last, both included.
     - at least 0.9
   * - ``perf_flush``
     - ``flush_cycles_per_bin``
     - A 1024 by 1024 grid of 16-pixel bins and a triangle listed in all 4,096 bins; the frame
       end is sent 16,384 cycles after the triangle was taken, so that the binning is over. The
       edges from the pass's first W beat after the frame end to its last W beat, both included,
       divided by 4,096. This leaves out the cycles from the frame end to the first write and the
       write response latency.
     - at most 1.0
   * - ``perf_overlap``
     - ``overlap_input_share``
     - A mesh frame of 600 triangles in one pass, then, once its first output beat has left, a
       frame of 60 triangles that fits one pass in the free bank. The share of the second frame's
       input beats taken before the first frame's frame-end token.
     - all of them (1.0)

``make bin TEST=<test>`` runs one of them; the regression lines are ``binner_<test>``, with
``err_write`` and ``err_read`` also under bursty memory.

Limits of these tests
~~~~~~~~~~~~~~~~~~~~~

- The bank states of ``reset_states`` are read through ``STATUS``, so the reset comes three to
  five cycles after the read that saw the state. Short states can be missed; the test fails
  when a state is not seen within 40,000 cycles rather than reset elsewhere.
- ``perf_flush`` starts its count at the first write after the frame end, so a long fixed delay
  before the flush writes is not measured. The fixed 16,384-cycle wait assumes that binning the
  4,096 bins of the triangle takes less, which ``perf_bin_wide`` bounds at its limit.
- ``perf_bin_wide`` is a steady-state figure; it assumes the same buffering in front of the
  binning at its first and last triangle.
- The figures of ``perf_overlap`` and ``perf_flush`` rely on the reading given in their rows; the
  specification names the cases but not the ports at which they are measured.
- Before the RTL landed, the tests were debugged against a behavioural stand-in of the block
  built from the reference model. That stand-in is not kept and proves nothing about the RTL.

Known issues of these tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Against the binner's RTL, run by the regression runner of ``make test`` under the simulator,
every test but ``perf_flush`` passed, ``perf_bin_mesh`` at 3.364 cycles a triangle,
``perf_bin_wide`` at 1.908 listed bins a cycle, ``perf_replay`` at 0.977 beats a cycle and
``perf_overlap`` with every beat of the next frame. ``err_input``, ``err_write``, ``err_read``,
``err_corrupt``, ``err_config``, ``reset_states`` and ``cfg_change`` also passed with two or three
further seeds, the performance tests with one, at the same figures. ``perf_flush`` failed at
1.004 cycles a bin against a limit of 1.0. The list unit now writes each bin's open line together
with its end entry as the flush walk reaches the bin, and the test passes at 1.000 at its
regression seed. The 4,097 cycles (1.0002) later seen in the coverage run under Verilator came
from the testbench. The frame end and the flush's first W beat were taken in an always block of
their own, which read the edge counter of the port record before or after that edge's count,
as the simulator ordered the two blocks, while the last W beat was taken in the port record's
block. With the testbench of that time at seed 413, the coverage build took the frame end at
edge 16,477 and the first W beat at 16,506, one edge before the simulator did (16,478 and
16,507), and both took the last W beat at 20,602. Both edges are now taken in the port record's
block, and the flush takes 4,096 cycles under both: at seeds 413 and 1001 under Verilator (the
coverage build) with edges 16,507 to 20,602, 4,096 W beats and, by ``+FLUSH_TRACE``, no cycle
with AW or W waiting for the memory and no write response held back. Under the simulator, which
orders the blocks the other way, seed 413 gave the same edges, as did seeds 1 to 16 with the
earlier block. The line is no longer marked known.

Under Verilator (``make vbin``), with the first RTL of the binner and the testbench of that
time, ``err_config``, ``err_corrupt`` and ``perf_replay`` (0.977 beats a cycle) passed with their
regression seeds. With two of six start seeds tried in ``smoke``, and in ``perf_bin_mesh``, a
``unique case`` assertion of the setup edge unit inside the binner's front end stops the run at
time 0, before any stimulus.

The memory model lets a pass open before its bank is free, as long as the pass writes nothing
there until the bank's previous pass has been read, so by default no test checks that the beat
that opens a pass waits with ``s_axis_tready_o`` low while its bank is not free. ``+OPEN_WAIT``
turns on a check of it in every test of this testbench: when the model opens pass k, pass k - 2
must have all its bytes written and answered, no read open, and at least one read if it has a
list. The RTL fails it in ``err_input``, ``reset_states`` and ``cfg_change`` with their
regression seeds. In ``cfg_change`` the triangle that overflows pass 1 is taken, and pass 2 opens
in bank A, while pass 0 is still being written there.
