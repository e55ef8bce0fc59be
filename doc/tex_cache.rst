Texel cache
===========

The texel cache sits between ``car_tex_addr`` and ``car_tex_filter``. ``car_tex_tag`` looks up
every probe pass, allocates lines for misses and pushes the pass into the latency FIFO.
``car_tex_fill`` fetches the missing blocks over the AXI4 read port, decodes them to RGBA8 and
writes them into the data banks. ``car_tex_data`` holds the latency FIFO, waits at its head until
the pass's lines are filled, reads the four data banks and hands the pass's texels to the filter.
A pass moves through the tag stages at one a cycle whether it hits or misses, so the latency
FIFO, not a stall, covers the memory latency. The protocol and the lookup were model-checked
before this RTL was written (see the texture cache model checks).

Lines and tags
--------------

The cache has 256 lines of one 4x4 block, in four tag banks by block parity. Bank b holds the
blocks with b = 2 (by mod 2) + (bx mod 2), and each bank has 16 sets of 4 ways. A line index is
{bank, set, way}, and the data banks are addressed by it. The set of a block is

  set = {by[2:1], bx[2:1]} xor {slot[1:0], level[1:0]},

so a 2x2 group of blocks falls into four banks, a 8x8 group of blocks covers every set of each
bank, and the levels and slots of one place spread over different sets. A tag holds the slot,
the level and the whole of bx and by.

Each line has, in flops, its tag, a valid bit, a filled bit, an error bit and an 8-bit reference
count. The count is the number of passes in the latency FIFO that read the line.

car_tex_tag
-----------

The tag unit has three registers in a row behind a one-entry skid register. ``in_ready_o`` is
a flop, high while the skid register is empty, so stage 2's decision never reaches
``car_tex_addr``. A probe that arrives while the split register is busy waits in the skid
register and enters the split register first once it frees, so the split register loses no cycle.

- The split register holds the probe from ``car_tex_addr`` and sends one pass a cycle. A probe
  marked as conflicting in x goes as two passes, texels 0 and 2 first and then 1 and 3. One
  marked in y goes as texels 0 and 1, then 2 and 3. One marked in both goes as four passes of
  one texel each, in texel order. Only the last pass keeps ``pixel_last`` and ``req_last``, and
  only the first keeps ``pixel_first``.
- Stage 1 compares. Each non-border texel of the pass names a block in its tag bank, and the
  split leaves at most one block a bank. The compare reads the tag flops in every cycle that the
  pass waits here.
- Stage 2 allocates. A bank that missed takes a victim among the ways of its set whose count is
  zero: the lowest invalid way, else the first one at or after the set's rotating pointer. The
  pass goes when every missing bank has a victim, the latency FIFO is not full and the miss
  queue has room for all its misses. Then, at one edge, the victims get their tags with valid set
  and filled clear, every line that the pass reads has its count raised, the misses enter the miss
  queue and the pass enters the latency FIFO with a line index for each texel. Otherwise nothing
  of the pass takes effect, and stage 1 and the split register wait behind it.

A hit on a line whose fill is still in flight is a hit. The line is then read at the FIFO head
after its fill, and a block is fetched once however many passes wait for it.

Forwarding and drops
~~~~~~~~~~~~~~~~~~~~

Stage 1's compare does not see the allocations that stage 2 makes at the same edge. When a pass
moves from stage 1 to stage 2, the way that stage 2 allocates in the same set hits exactly when
the two blocks are equal, so two passes in a row that miss on one block fetch it once, and a hit
on the old content of a replaced way becomes a miss.

A line filled with an error response stays in the tags while passes wait for it, and any pass that
finds it there reads it too. It leaves the tags (valid cleared) at the edge at which its count
falls to zero. A hit on such a line is cleared at that edge, both in the compare result that
moves to stage 2 and in a pass that waits in stage 2, which then allocates the block again.

Reference counts
~~~~~~~~~~~~~~~~

A line's count rises by one at the edge at which a pass that reads it goes, and falls by one at
the edge at which the FIFO head reads it. Each tag bank takes at most one raise and one release
a cycle. A victim must have a zero count before the edge, so a line released in one cycle can be
a victim from the next cycle on. A hit in the cycle of a release sees the count after it, and the
count is then unchanged. A line with a fill in flight always has a count above zero, so it is
never a victim and never released before it is filled.

Miss queue
~~~~~~~~~~

The miss queue holds up to 32 lines, in flops, with their slot, level and block. Up to four enter
in the cycle a pass goes, in bank order, and ``car_tex_fill`` takes one a cycle. A credit counter
counts lines from their allocation until their filled bit is set, and a pass goes only when the
counter plus its misses stays within 32. This also bounds the reads in flight to 32 lines.

.. list-table:: Ports of car_tex_tag
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in, out, in
     - probes from ``car_tex_addr`` (``car_tex_fetch_t``)
   * - ``push_o``, ``pass_o``
     - out
     - a pass into the latency FIFO (``car_tex_pass_t``), one a cycle at most
   * - ``fifo_full_i``
     - in
     - the latency FIFO's full flag
   * - ``miss_valid_o``, ``miss_ready_i``, ``miss_o``
     - out, in, out
     - the miss queue's head to ``car_tex_fill`` (``car_tex_miss_t``)
   * - ``filled_valid_i``, ``filled_i``
     - in
     - a line whose data is written, with its error bit
   * - ``release_valid_i``, ``release_line_i``
     - in
     - one release a tag bank, from the FIFO head
   * - ``line_filled_o``, ``line_error_o``
     - out
     - the filled and error bits of all 256 lines
   * - ``hold_i``
     - in
     - a maintenance sequence is pending, read only by a cover point
   * - ``invalidate_i``
     - in
     - clears every line's valid, filled and error bits; the unit must be empty
   * - ``empty_o``
     - out
     - no probe in the skid register or the three registers and no line waiting for its fill
   * - ``probe_o``, ``lookup_o``, ``stall_set_o``
     - out
     - counter events: a probe's first pass goes, a pass goes, a pass waits on a set without a
       way of count zero

car_tex_fill
------------

The fill unit takes misses in order, one a cycle, into a four-stage address pipeline whose
registers load only with a miss:

1. the slot's base and format and the level's offset and blocks per row are read,
2. by times the blocks per row (12 by 13 bits) and base plus 64 times the level offset are formed,
3. bx is added and the block index is shifted by the block size (16, 32 or 64 bytes),
4. the block offset is added to the level's address, and the read request waits there for
   ``arready``.

An RGBA8 block is read with two beats at its 64-byte address, every other block with one beat at
its address rounded down to 32 bytes, and an R8 block is the half of that beat that bit 4 of its
address names. The reads in flight wait in a 32-entry FIFO. Read data beats are taken in every
cycle from cycle 2 after reset, because the data banks' write port belongs to the fills alone.
When the last beat of a line arrives, the line goes into a write register, is decoded to RGBA8
there, and is written into the four data banks in the next cycle. The filled bit and the error
bit are set at the edge of that write, so the FIFO head reads the line in the cycle after at the
earliest. A response other than OKAY on either beat fills the line with zero texels and sets its
error bit.

Texel (tx, ty) of a block goes to data bank 2 (ty mod 2) + (tx mod 2), into 32-bit slot
2 (ty / 2) + (tx / 2) of the line's 128-bit word.

.. list-table:: Ports of car_tex_fill
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``miss_valid_i``, ``miss_ready_o``, ``miss_i``
     - in, out, in
     - lines to fetch
   * - ``desc_i``, ``levels_i``
     - in
     - committed descriptors and level table from ``car_tex_regs``
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - the read port as in the interface specification
   * - ``write_o``, ``write_line_o``, ``write_data_o``
     - out
     - the write of one line into the four data banks
   * - ``filled_valid_o``, ``filled_o``
     - out
     - the same line to ``car_tex_tag``, with its error bit
   * - ``busy_o``
     - out
     - a miss in the pipeline, a read in flight or a line being written
   * - ``miss_o``, ``fill_beat_o``, ``mem_error_o``
     - out
     - counter events: a line taken, a beat taken, a line filled with an error

car_tex_data
------------

The latency FIFO is a ``car_fifo`` of 128 passes. Its head waits until every line that the pass
reads (present texels that are not border texels) is filled and the output has room. In that
cycle it reads each data bank at the line of the texel with that bank's parity, releases one line
a tag bank, and takes the error bit as the OR of its lines' error bits. Texels of one parity
share a line and a word in a pass, so a nearest probe, whose four texels are one texel, reads one
word. In the next cycle each texel is taken from its bank's word, a border texel is replaced by
the slot's border color and an absent texel is zero, and the pass goes into an output queue of
five places. Room in that queue is counted over the read stage too, so the head never reads a pass
without a place for it. A pass holds its room for two cycles, and for two more once a held cycle
of the filter has sent the queue's pushes through its RAM. Five entries read one pass a cycle on
that way, so a cycle in which ``car_tex_filter`` holds its ready costs no more than that cycle.
The queue's RAM has eight entries, of which the room count uses five, so that no read address
passes the end of the RAM (texture front end note, on the output FIFOs).

.. list-table:: Ports of car_tex_data
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``push_i``, ``pass_i``, ``full_o``
     - in, in, out
     - the latency FIFO's input
   * - ``line_filled_i``, ``line_error_i``
     - in
     - line flags from ``car_tex_tag``
   * - ``release_valid_o``, ``release_line_o``
     - out
     - one release a tag bank
   * - ``write_i``, ``write_line_i``, ``write_data_i``
     - in
     - line writes from ``car_tex_fill``
   * - ``desc_i``
     - in
     - committed descriptors, for the border color and the sRGB flag
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out, in, out
     - texels of one pass to ``car_tex_filter`` (``car_tex_texels_t``)
   * - ``busy_o``
     - out
     - a pass in the FIFO, the read stage or the output queue

Sizes
-----

``car_tex_tag`` takes ``Sets``, ``Ways`` and ``MissDepth`` as parameters, and ``car_tex_data``
takes ``FifoDepth``. They default to the package sizes, which ``car_tex_top`` uses. The proofs
use smaller ones. A smaller tag unit keeps the bank, set and way fields of a line index at their
places, so the ports are the same at every size.

Latencies
---------

A pass that the split register holds reaches the latency FIFO two cycles later when it does not
wait. A miss reaches the read port four cycles after the fill takes it, and a line is written one
cycle after its last beat. A pass at the FIFO head whose lines are filled reaches the output queue
one cycle after its read.

Checks
------

Concurrent assertions cover the handshakes (inputs and outputs held while waiting, the read
request stable), the FIFOs and queues (no push into a full latency FIFO, output queue or read
FIFO, the miss queue within its credit), the counts (no release of a zero count, no raise past
255, a count above zero on every line being filled and every error line, no count on an invalid
line), the victims (zero count, no fill in flight), every hit and miss of stage 2 against the tag
flops, the filled message (only for a valid line being filled), the filled-before-read rule at the
FIFO head and at the data banks, one block a tag bank and one line a data bank in every pass, and
an invalidation only with the unit empty.

Two checks follow passes across units, with bookkeeping that exists only in simulation.
``car_tex_tag`` counts the passes pushed with lines and not yet released (the FIFO head releases
every line of a pass in one cycle). Every count must stay at or below that number and be zero when
it is zero (``tag_counts_drained_a``, ``tag_count_bounded_a``). ``car_tex_data`` keeps the request
fields and flags of every pass from its push and compares them with each pass at the output, and
``busy_o`` must be set exactly while a pass is held (``data_in_order_a``, ``data_none_lost_a``).

Proofs
------

The same two properties are proved with SymbiYosys at small sizes, as described in the formal
proofs note under Texel cache. ``make formal-car_tex_tag`` proves by k-induction that every count
equals the passes of a latency FIFO model that read the line, that no line with a count or a
reading pass is allocated, and that every count is zero when the FIFO model is empty, at 2 sets
of 2 ways with a miss queue of 2 and at 2 sets of 4 ways with a miss queue of 4.
``make formal-car_tex_data`` proves with ``abc pdr`` that passes leave the latency FIFO, the read
stage and the output queue in order, none lost or duplicated, at FIFO depths 2 and 4. Both proofs
are unbounded at those sizes. A victim chosen without looking at the counts gives a counterexample
in eight steps with a FIFO model of three passes, and a head that reads without room in the output
queue gives one in eight steps.

Timing
------

Each unit was synthesized alone at the slow corner with the unit constraints (400 MHz, ports at a
fifth of the period). The figures below were taken before the reference counts were changed to
flip their trailing bits and the release lines were made to leave the head without its go, so the
``car_tex_data`` path named below no longer exists. The whole unit's figures after those changes
are in the texture synthesis note (``doc/tex_synthesis.rst``). Synthesis trades spare time for area, so the worst slack stays small even
where a build for speed would have several hundred picoseconds to spare.

.. list-table::
   :header-rows: 1

   * - unit
     - make target
     - worst slack
     - area
   * - ``car_tex_tag``
     - ``make synth SYNTH_TOP=car_tex_tag``
     - +83.5 ps (a count from stage 2's set index)
     - 7,886.5 um2
   * - ``car_tex_fill``
     - ``make synth SYNTH_TOP=car_tex_fill``
     - +267.1 ps (``miss_o`` from ``arready``)
     - 1,262.6 um2
   * - ``car_tex_data``, RAMs cut to one word
     - ``make synth SYNTH_TOP=car_tex_data``
     - +99.9 ps
     - 1,766.1 um2
   * - ``car_tex_data``, register-file macros
     - ``make synth-macros SYNTH_TOP=car_tex_data``
     - +141.1 ps (``release_line_o`` from ``line_filled_i``)
     - 6,235.5 um2

Three changes were needed:

- The tags were an unpacked array of 7,936 bits, which synthesis took as a memory over the flow's
  limit and cut to one word, so the first figures for ``car_tex_tag`` (3,560 um2) had no tags. They
  are a packed array of flops now.
- ``in_ready_o`` came from stage 2's go decision and arrived 1,425 ps after the clock, to run on
  into ``car_tex_addr``'s output FIFO at the top. It is a flop now, with the skid register above.
- The fill's read address failed by 34.3 ps, because the block size shift sat between stage C and
  the 40-bit add. The shift now takes place in stage C, so stage D is the add alone.

The lookup's own cycle behaviour did not change, so the lookup model stands as it was checked.

Cover points: a hit on a line being filled, each victim way in each bank, a full set in each bank,
a full latency FIFO, a full miss queue, probes split in u, in v and at a corner, an error line
read by two or more waiting passes, a maintenance sequence pending with misses outstanding, a
line filled with an error, an R8 block in the upper half of its beat, a two-beat line and a read
request held by ``arready``.

Testbench
---------

``dv/unit/tex_tag`` connects the three units as ``car_tex_top`` does and drives them with probes
on three slots: RGBA8 at 20 x 20 (odd block counts at levels 0 and 1, an odd size at level 2),
each other format in turn at 25 x 15, and RGBA8 at 128 x 128 with the probes crowded onto one set
of each bank. Probes are linear or nearest, under repeat, clamp to edge and clamp to border, with
repeat edges taken often. The memory answers after 2 to 62 cycles with random ``arready``, and its
bytes are a hash of the address and an epoch. From the third of five phases a block answers with
SLVERR when a hash of its address says so, on one block in 16 and then one in 4. Between phases
the testbench runs a commit as the register file does: ``hold_i`` rises right after the last
probe, with misses still outstanding, the input stops, the unit drains, every line is invalidated
and ``hold_i`` falls. The epoch changes with the invalidation and slot 1 changes format, so a stale
line would show as wrong data. The output is stalled at random.

The testbench forms its own expected passes from the split rule and its own texels from the
memory layout and formats of the interface specification, and compares every pass: flags, the
texels (border color, zero when absent) and the error bit. It also checks that every read lies
inside a texture with the right length, and that no block is read again while its read is in
flight. A cycle watchdog ends a run that stops.

Directed cases
~~~~~~~~~~~~~~

Four directed cases run before the random phases, on slot 2 (128 x 128 RGBA8, whose level-0 set
is {by[2:1], bx[2:1]} xor 8), each after a commit. For them the memory can withhold every answer,
fail the next read of a chosen block, and answer after a fixed latency with ``arready`` and the
output always ready.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - checked
   * - one read
     - Two nearest probes go back to back on block (10, 10), which is not in the cache.
     - The block is read once, and both passes have its texels.
   * - waiting hit
     - Answers are withheld. Probe A reads X = (0, 0) and Y = (1, 0). C1 to C4 fill set 8 of
       bank 2 with (8, 1), (16, 1), (24, 1) and (0, 9). Probe B reads X and Z = (0, 1) of that
       set, so it waits in stage 2 with a hit on X until C1 leaves, which is after A. The first
       read of X fails.
     - A carries the error, X is read twice, B has no error and X's texels, and a waiting stage 2
       lost a hit on a dropped line.
   * - compare at drop
     - Probe A reads X and Y, and the first read of Y fails. The same probe C follows after 0 to
       23 cycles, one run each.
     - In every run, C has the error exactly when Y was read once. In the run where C is compared
       in the cycle of Y's drop and moves to stage 2 at that edge, C has no error and Y is read
       again. That run must occur.
   * - full FIFO
     - Answers are withheld while 140 nearest probes go to one block.
     - The latency FIFO is full for 16 cycles before the answers come, and every pass is correct.

The two drop timings are seen from the tag unit's own signals (``stage2_drops``,
``stage1_drops`` in the testbench), which show that a case met its timing. What the timing
requires comes from the interface rules, by which a pass that looks a block up after its error
line is dropped reads it again.

Cover points
~~~~~~~~~~~~

The cover points of the tag unit that sit in generate loops are merged by bank and way in the
coverage report, so the testbench counts victims by bank and way and full sets by bank itself, and
fails when one of them stays at zero after the random phases. The counts below come from one run
of each part under Verilator with ``--coverage-user`` at seed 1: the directed cases alone
(``+ITEMS=0``) and the random phases alone (``+NO_CASES``).

.. list-table::
   :header-rows: 1

   * - cover point
     - reached by
   * - ``tag_hit_filling_c``, a hit on a line being filled
     - random phases (372), directed cases (132)
   * - ``tag_victim_way_c``, every victim way in each bank
     - random phases, checked for each bank and way by the testbench
   * - ``tag_full_set_c``, a full set in each bank
     - random phases, checked for each bank by the testbench; waiting hit case
   * - ``tag_fifo_full_c``, ``data_fifo_full_c``, a full latency FIFO
     - full FIFO case (19 cycles each)
   * - ``tag_miss_full_c``, a full miss queue
     - random phases (157)
   * - ``tag_split_u_c``, ``tag_split_v_c``, ``tag_split_corner_c``
     - random phases (288, 319, 65)
   * - ``tag_error_shared_c``, an error line read by two or more waiting passes
     - random phases (2,770), directed cases (3)
   * - ``tag_hold_misses_c``, a commit with misses outstanding
     - the commits between random phases (253)
   * - ``fill_error_c``, ``fill_two_beats_c``, ``fill_ar_stall_c``
     - random phases and directed cases
   * - ``fill_r8_upper_c``
     - random phases (29)

Results
~~~~~~~

``make unit UNIT=tex_tag`` (the directed cases and 4,000 random probes) passed under the simulator
with 5,103 passes, 1,188 reads and 593 passes with memory errors. ``make vunit UNIT=tex_tag``
passed under Verilator at seed 1, and its build again at seeds 2 and 3.

Deliberate test bugs were applied to copies of the RTL, one at a time. The first five rows were
run under Verilator at four seeds before the directed cases existed. The two drop bugs were run
again under the simulator at seed 1 with the directed cases alone (``+ITEMS=0``).

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - result
   * - no forwarding of stage 2's allocation to stage 1
     - stopped by ``tag_miss_no_block_a`` at every seed
   * - no clearing of stage 1's hit on a line dropped at the edge
     - stopped by ``tag_hit_holds_block_a`` at every seed; with the directed cases alone,
       stopped by the same assertion in bank 1 (the compare at drop case) and then by the
       watchdog
   * - no clearing of a waiting stage 2's hit on a dropped line
     - not stopped by the random phases at any seed; with the directed cases alone, stopped by
       ``tag_hit_holds_block_a`` in bank 0 (the waiting hit case) and then by the watchdog
   * - the FIFO head does not wait for filled bits
     - stopped by ``data_filled_before_read_a`` at every seed
   * - a victim chosen without looking at the counts
     - stopped by ``tag_victim_free_a`` at every seed
