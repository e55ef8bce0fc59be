Bin lists and write port
========================

``car_bin_list`` appends the walk's refs to the per-bin lists of the pass being binned, one ref
a cycle, and flushes the lists at the pass end. ``car_bin_axi_wr`` puts the list's line bursts
and the front's record and token bursts on the AXI write channels and counts the bursts that
each bank still waits for. The list unit is split into ``car_bin_list.sv`` (state pipeline,
allocator, flush walk, tail tables), ``car_bin_list_lines.sv`` (open lines) and
``car_bin_list_out.sv`` (write queues and output beats).

List pipeline
-------------

A ref passes three stages.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - stage
     - work
   * - accept
     - reads the bin's state word from the state RAM and its valid bit from the bitmap, or marks
       the ref for forwarding
   * - state
     - takes the word from the RAM, from the write-back register or, for the bin's first ref of
       the pass, as slot 0 of chunk ``bin``; decides the entries, holds back a triangle entry that
       would open a write beat alone, allocates a chunk when an entry would fall into slot 63,
       writes the new word back and sets the valid bit
   * - line
     - merges the entries into the bin's open line, writes completed lines to queue A and
       evicted lines to queue B

The state RAM has one cycle of read latency. A ref is read at the edge that accepts it, which
is the edge at which the ref ahead of it writes back. When both are of one bin, the RAM is not
read, because it may not read and write one address in one cycle, and the state stage takes the
word from the write-back register instead. Refs further apart have written before the read.

The bitmap of 4,096 valid bits lives in flops. A bin's word is valid only after its first ref
of the pass, and the whole bitmap is cleared when the flush is done, so the RAM is never
cleared.

Entries of one ref
~~~~~~~~~~~~~~~~~~

With fill f the next free slot of the bin's tail chunk T and C the allocator's next chunk, a ref
adds one of these sets of entries to its list. A state entry is needed for the bin's first ref of
the pass and whenever the token index differs from the bin's last.

.. list-table::
   :header-rows: 1

   * - case
     - entries
     - new fill
   * - no state entry, f < 63
     - triangle at f
     - f + 1
   * - no state entry, f = 63
     - link to C at 63, triangle at C slot 0
     - 1
   * - state entry, f = 63
     - link to C at 63, state and triangle at C slots 0 and 1
     - 2
   * - state entry, f = 62
     - state at 62, link to C at 63, triangle at C slot 0
     - 1
   * - state entry, otherwise
     - state and triangle at f and f + 1
     - f + 2

The list is written in beats of four entries. With big triangles no line stays open between two
refs of one bin (see below), so the entries of each ref go out in beats of their own, and a
triangle entry that would open a beat behind another entry of the same ref would cost a second
beat. It is therefore held in the bin's state word instead (``held``, with its record and
primitive ID), and the bin's next ref sends it in front of its own entries, in the same beat.
At the pass end it goes out with the end entry. The memory image is the same either way.

.. list-table::
   :header-rows: 1

   * - case
     - sent to the tail line
     - sent to the next line
     - held
   * - held entry from the bin's last ref (f mod 4 = 1)
     - held entry at f - 1, then the ref's state and triangle entries
     - none
     - no
   * - no state entry, f < 63
     - triangle at f
     - none
     - no
   * - no state entry, f = 63
     - link at 63
     - none
     - triangle
   * - state entry, f = 63
     - link at 63
     - state and triangle at C slots 0 and 1
     - no
   * - state entry, f = 62
     - state at 62, link at 63
     - none
     - triangle
   * - state entry, f mod 4 = 3
     - state at f
     - none
     - triangle
   * - state entry, otherwise
     - state and triangle at f and f + 1
     - none
     - no

A held entry lies in slot 0 of its beat, so the next ref finds f mod 4 = 1 and needs neither a
link nor a second line, and its up to three entries fill slots f - 1 to f + 1 of one beat. A ref
sends to at most two lines, and the second one starts at its slot 0, which means it can never be
open. When the second line exists, the first one has just been completed.

Open lines
~~~~~~~~~~

The line buffer holds ``OpenLines`` lines (16 by default) of 8 entries, each tagged with its bin,
and a bin has at most one open line, the one that holds its last entry. Every line keeps a mask
of the entries written since it was opened. The line stage handles a ref in one cycle:

- The tail line's entries are merged with the bin's open line, if it has one.
- When slot 7 of the tail line is written, the line goes to queue A and leaves the buffer.
- Otherwise the merged line stays open, in its old place or in a new one.
- A second line takes the completed line's place, or a new one.
- A new place is the first free line, or else the victim that a round-robin pointer names, and
  the victim goes to queue B.

So the three entries of a ref are taken in one cycle, and the buffer never lowers the rate. A
line leaves as one burst of the beats that hold masked entries, with the strobes of exactly
those entries, so a bin that gets one entry in a pass costs one beat and every entry byte is
written once. The line stage stalls while either queue is full, whatever the ref needs, which
keeps the line lookup off the stall path.

Queues A and B hold four lines each. The output stage takes whole bursts from them in turn and
sends one beat a cycle. The burst address is the pool base plus the chunk, line and first beat.
A beat passes one register stage before the output register, which adds the pool base to the
chunk, so the queue choice of that cycle stays off the adder. The pool base is chunk-aligned in
every accepted configuration, so the add starts at the chunk bit.

Flush
~~~~~

A pass-end ref blocks later refs. Once it leaves the state stage, the walk reads bins 0 to
N - 1 one a cycle, and looks each bin up in the line buffer in the same cycle. In the cycle after
a read, a bin with a list sends its end entry into queue A, with its held entry in the slot
before it when the word has one, and every bin's tail word is written into the pass bank's tail
table: {1, fill + 1, tail chunk} for a bin with a list and zero for an empty one. An open line
holds its bin's last written entry and is never complete, so the end entry always falls into it.
The open line then leaves with the held and end entries merged in, and the end entry of a bin
without an open line leaves as a line of its own. The flush thus writes no more beats
than there are end entries, except where an open line and its end entry span both beats. When
the walk is done, no line is open and the last beat has been taken by the write port,
``flush_done_o`` pulses with ``chunk_top_o`` and the bitmap is cleared.

Allocator and credits
~~~~~~~~~~~~~~~~~~~~~

The allocator's next chunk is loaded with N when the pass's first ref or pass end is accepted
and counts up with each allocation. ``resolved_o`` pulses one cycle after a triangle ref leaves
the state stage, with ``resolved_alloc_o`` when it allocated, and ``chunk_top_o`` is the
allocator's next chunk at the end of the pass. The events count the entries that leave the state
stage and the end entries.

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - memory
     - words by bits
     - port use
   * - state RAM
     - 4,096 by 107 (``car_bin_state_t`` and the held entry's flag, record and primitive ID)
     - read at ref accept or by the walk, written by the state stage
   * - tail table, one per bank
     - 4,096 by 28 (``car_bin_tail_t``)
     - one port (``car_ram_1rw``): written by the walk, read by the replay
   * - valid bitmap
     - 4,096 flops
     -
   * - open lines
     - 16 lines of 543 flops
     -
   * - queues A and B
     - ``car_fifo`` of 4 lines of 543 bits each
     -

A tail table is written only by the walk of its bank's pass and read only while that bank
replays, which never happen at once (``doc/bin_architecture.rst``, section Tail tables), so each
table has one port. Its address is the walk's bin in a cycle in which the walk writes it and the
replay's bin otherwise, and the write takes the cycle. The RAM wrapper asserts that a read and a
write never meet, and the cover point ``list_flush_beside_replay_c`` is a cycle in which the walk
writes one bank's table while the replay reads the other's.

Write port
----------

``car_bin_axi_wr`` takes a whole burst from one input before it switches, and the two inputs
take turns at burst starts. The first beat of a burst pushes its address into a 4-deep AW queue
and its bank into a tag queue, and every beat goes into a 4-deep W queue, so AW can run ahead of
W and W ahead of AW. AW and W come from the heads of their queues at one beat a cycle. A burst
starts only while its bank has fewer than 64 bursts awaiting a response.

Each bank's count goes up at the edge that accepts a burst's first beat and down at its B
response, which the tag queue maps back to the bank because responses come in AW order.
``wr_idle_o`` is the count compared with zero, so it is low in the cycle after a burst was
accepted. ``wr_err_o`` pulses once, one cycle after each response other than OKAY.
``m_axi_bready_o`` comes from a flop that is set in cycle 1, so it is high from cycle 2 on.
Assertions check that a count never passes 64, that no response comes without a burst, that the
two counts add up to the bursts in flight, and that a burst's beats carry the bank and length of
its first beat.

Model
-----

The pipeline was model-checked cycle by cycle before its RTL was written, with two bins, chunks
of 4 entries and one open line (``model/car_bin_list.m``, ``make model``, ``doc/bin_model.rst``).
The model fixed the choices above: forwarding only from the ref directly ahead, with the RAM read
left out; a ref split into its tail line and a next line that starts at slot 0, so the buffer
takes three entries in one cycle; the line stage stalling on either queue; and the flush done
only after the last beat has left. The held triangle entry was added to the model, and run there
without an error, before it went into the RTL. The model first drained the open lines beside the walk. It
now merges each bin's open line with its end entry, as the RTL does, and checks that the line is
the bin's tail line and that no line is left when the walk ends. It found no error in the
pipeline. Its counterexample on the read side (chunk reads of a list overtaken by the next
bins' head reads) concerns the replay.

Figures
-------

Synthesis at the slow corner with the unit clock of 2.5 ns. The RAMs above 4,096 bits (the state
RAM and both tail tables) are cut to one word by the synthesis script, so their area is not in
these figures; they become register-file macros in layout.

.. list-table::
   :header-rows: 1

   * - unit
     - WNS
     - area (um2)
     - cells
     - flops
   * - ``car_bin_list``
     - -60.8
     - 12,041.1
     - 73,646
     - 19,382
   * - ``car_bin_axi_wr``
     - 0 (193 ps to spare)
     - 1,345.6
     - 8,942
     - 2,526

The figures of ``car_bin_list`` come from ``make synth SYNTH_TOP=car_bin_list`` with the
complete ``rtl/car_bin.f``, with the tail tables on one port. That run misses the clock by
60.8 ps on the path from the grid size of ``bank_pass_i`` through the walk's read select and the
valid bitmap into ``walk_stored_q`` and ``s1_stored_q``, which the change of the tail tables does
not touch, and its estimate of the layout leaves 42 ps to spare on the same path. The run on the
RTL before that change gave 12,056.9 um2, 73,824 cells and a worst endpoint of +148.6 ps, so the
balanced goal now sizes that path less, and the unit's layout (``doc/layout.rst``, section Binner)
is where it is timed. The same run on the RTL before the held entry gave 11,914.0 um2, 72,823 cells,
19,209 flops and a worst endpoint of +37.2 ps (61 ps to spare by the layout estimate). The held
entry costs 143 um2 (about 1 %), mostly the wider line stage input and write-back register. The
figures of ``car_bin_axi_wr`` were taken earlier with the same synthesis script, on a copy whose
``rtl/car_bin.f`` listed only the files that existed then.

The unit testbench measures, with the write port never stalling:

- 0.997 listed bins a cycle (``make unit UNIT=bin_list``) over twelve triangles of 1,200 bins
  each, all under one token, and 0.997 to 0.998 with ``+seed=1`` to ``+seed=5``,
- 0.996 listed bins a cycle (``make unit UNIT=bin_list PLUSARGS=+rate_tokens``) and 0.997 under
  Verilator (``make vunit UNIT=bin_list PLUSARGS=+rate_tokens``) for the same triangles with a
  token before every third one, and 0.997 to 0.998 with ``+seed=1`` to ``+seed=5``. Without the
  held entry the same run gives 0.748, because each token change then puts the bin's state and
  triangle entries into two beats,
- 4,119 cycles from the pass end to ``flush_done_o`` for a grid of 4,096 bins (``make unit
  UNIT=bin_list``), and 4,103 with some seeds.

Verification
------------

``dv/unit/bin_list`` drives ``car_bin_list`` and ``car_bin_axi_wr`` together, with the front's
record and token bursts on the second input, and a memory model with random ``awready`` and
``wready``, random response delays and some error responses. For each pass it keeps the lists
that the interface specification's rules give, and when the pass is flushed and its bank's
writes are answered it checks:

- every list from its head chunk, entry by entry, with links in slot 63 to chunks above the
  current one and below ``chunk_top_o``, and the end entry,
- every tail word, read through the replay's port,
- that every pool byte was written once and belongs to a list entry, and that records and tokens
  hold their data,
- every continuation chunk linked once, and the resolved, chunk and entry counts,
- burst attributes, strobes of whole entries, list bursts inside one line, and ``wlast``.

The directed passes come from the model's fault traces (``doc/bin_model.rst``): refs of one bin
back to back, refs through more bins than there are open lines with the write port ready in 10
to 40 percent of cycles, lists that end in slot 63 and every link case, a line crossed by a
state entry in slot 7, passes without refs, and pass ends with a stalled write port. A pass with
responses delayed up to 400 cycles brings a bank to its 64 outstanding bursts. Forty random
passes and a 4,096-bin pass follow. It runs in a few seconds under both simulators. With the
held entry it passed with ``+seed=1`` to ``+seed=5`` under the simulator, with and without
``+rate_tokens``, and the two runs together reach all 45 cover points of both units, those of the
held entry included (counted with Verilator's ``--coverage-user``). With the tail tables on one
port, the unit's two lines of ``dv/regress.list`` under Verilator with coverage reach all 46,
``list_flush_beside_replay_c`` included. The random passes and the
rate run reach every case of a held entry: a state entry that ends a beat, a line or a chunk, a
link followed by a lone triangle entry, a held entry taken with and without a state entry or
through forwarding, and a held entry flushed with and without an open line.

These deliberate test bugs were applied to copies of the RTL, one at a time, and each run failed:

.. list-table::
   :header-rows: 1

   * - deliberate bug
     - stopped by
   * - no forwarding
     - the RAM's same-address assertion
   * - victim not written
     - list check (entry missing)
   * - tail fill without the end entry
     - tail word check
   * - flush done before the output is idle
     - write port's burst assertion
   * - line stage ignores queue B full
     - queue overflow assertion
   * - link to the chunk after the allocated one
     - list check
   * - no state entry on a token change
     - list check
   * - error responses not counted down
     - count sum assertion
   * - every beat marked last
     - write port's burst assertion
   * - held entry left out of the flush
     - list check (entry missing)
   * - next ref's triangle entry written in place of the held one
     - list check

Known issues
------------

- The held entry more than doubles the state word, from 50 to 107 bits. The RAM's area is not in
  the figures above. With the RAM macros (``make synth-macros SYNTH_TOP=car_bin_list``) the state
  RAM takes 64 tiles of 128x64 instead of 32, and each tail table two one-port SRAMs of
  2,048 x 39. The unit then has 68 macros, 43,299.3 um2 and a worst endpoint of +134.5 ps. With
  the tail tables on 128x64 (32 a table) it had 128 macros and 47,575.5 um2.
- ``make synth SYNTH_TOP=car_bin_list`` misses the clock by 60.8 ps at this RTL (section
  Figures).
- Holding covers the refs whose own entries would need two beats. A big triangle's ref of one
  entry still costs a beat of its own, so lists of one entry a ref are written one beat a ref.
- The flush takes the walk's N cycles plus about 20 of latency, so a small grid takes more than
  one cycle a bin from the pass end to ``flush_done_o``. The write beats of the flush come at
  one a cycle.
- The testbench drives refs directly, not through ``car_bin_walk``, and checks the credit
  pulses by their counts per pass, not by their timing against the front.
- Under ``verilator -Wall`` the unit is clean apart from warnings in ``car_bin_pkg.sv`` (unused
  parameters and the width of ``CarBinBankStride``), which the package's owner would waive or fix.
