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

The tag unit has three registers in a row:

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
     - no probe in the three registers and no line waiting for its fill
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
3. bx is added,
4. the block index is shifted by the block size (16, 32 or 64 bytes) and added to the level's
   address, and the read request waits there for ``arready``.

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
the slot's border color and an absent texel is zero, and the pass goes into a four-entry output
queue. Room in that queue is counted over the read stage too, so the head never reads a pass
without a place for it.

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
the unit drains, the lines are invalidated, the epoch changes and slot 1 changes format, so a
stale line would show as wrong data. The output is stalled at random.

The testbench forms its own expected passes from the split rule and its own texels from the
memory layout and formats of the interface specification, and compares every pass: flags, the
texels (border color, zero when absent) and the error bit. It also checks that every read lies
inside a texture with the right length, and that no block is read again while its read is in
flight. A cycle watchdog ends a run that stops.

``make unit UNIT=tex_tag`` (4,000 probes) passed under the simulator with 4,899 passes, 1,069
reads and 538 passes with memory errors. ``make vunit UNIT=tex_tag`` passed under Verilator at
seeds 1 to 3 with 4,000 probes.

Five deliberate test bugs were applied to copies of the RTL, one at a time, and run under
Verilator at four seeds:

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - result
   * - no forwarding of stage 2's allocation to stage 1
     - stopped by ``tag_miss_no_block_a`` at every seed
   * - no clearing of stage 1's hit on a line dropped at the edge
     - stopped by ``tag_hit_holds_block_a`` at every seed
   * - no clearing of a waiting stage 2's hit on a dropped line
     - not stopped at any seed
   * - the FIFO head does not wait for filled bits
     - stopped by ``data_filled_before_read_a`` at every seed
   * - a victim chosen without looking at the counts
     - stopped by ``tag_victim_free_a`` at every seed

The third needs a pass that waits in stage 2 on a full set or miss queue while holding a hit on an
error line whose last reader releases it. The random phases do not reach it. It is the second
directed case of the model note and is not yet in the testbench.
