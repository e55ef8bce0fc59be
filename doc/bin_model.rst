Binner model checks
===================

The binner's protocols are checked with explicit-state Murphi models before their RTL is
written. ``make model`` runs every model in ``model/``, each in its own folder under
``build/model``, and fails when a model reports an error or runs past five minutes. It is not
part of CI. The tool and its options are described in ``tools/README.rst``.

Per-bin state pipeline and read streams
---------------------------------------

``model/car_bin_list.m`` follows ``car_bin_list`` cycle by cycle. One firing of the rule
``cycle`` is one clock edge, and its parameters are the environment's choices in that cycle:
a ref to either bin with or without a token change, a pass end or nothing, whether the write
port takes the output beat, which read beat arrives, which stream wins the AR port, and whether
the output takes a data beat. Every stage reads the values of the cycle before, as flops do.

The model holds every table of the pipeline: the state RAM with its read data register and
one cycle of latency (each word with its held triangle entry), the valid bits, the write-back register used for forwarding, the
allocator, the two pipeline stages, the open lines with their round-robin victim pointer, the
two write queues, the output beat, the flush walk and the tail tables. The stalls are the ones
of the RTL: the line stage waits while either write queue is full, the state stage waits for
the line stage, a ref waits for the state stage and, after a pass end, for the flush. The only
bypass is the forwarding of the state word to the next ref of the same bin.

The read side replays a flushed bank from the memory image that the pipeline wrote. It has the
chunk stream and the record and token stream on one R channel, a reservation counter for each
buffer, one AR request a cycle, and a decoder that frees a chunk beat when it has taken that
beat's last entry. A read is issued only when its beats are free in its own buffer.

.. list-table:: Sizes
   :header-rows: 1

   * - quantity
     - model
     - RTL
   * - bins of the grid
     - 2
     - up to 4,096
   * - entries of a chunk
     - 4
     - 64
   * - entries of an open line
     - 4
     - 8
   * - entries of a write beat
     - 2
     - 4
   * - open lines
     - 1
     - 16
   * - bursts of each write queue
     - 1
     - 4
   * - refs of a pass, passes
     - 4, 2
     - unbounded
   * - token indices of a pass
     - 0 and 1
     - 24 bits
   * - chunk buffer, data buffer (beats)
     - 4, 3
     - 32, 128
   * - beats of a record read
     - 2
     - 3

Checks
~~~~~~

When a flush is done, the model follows every bin's list from its head chunk and compares it
with a reference list kept from the refs by the rule of the interface specification (section
"Lists and entries"). It checks that:

- every entry is in order, none is lost, and the list ends with its end entry,
- every entry slot is written exactly once in the pass, and no slot outside the lists is written,
- slot 63 of every chunk but the tail holds a link, to a chunk above the current one, at or
  above N and below ``chunk_top``,
- every continuation chunk that the allocator gave out is linked exactly once, and
  ``chunk_top`` is N plus the chunks allocated,
- every tail word matches its list (nonempty, fill with the end entry, tail chunk), and an
  empty bin has no entry,
- the state RAM is never read and written at one address in one cycle,
- no write queue overflows, and no bin has two open lines.

During the replay it checks that each decoded entry is the next one of the reference list, that
every read beat lands in space that its request reserved, and that both reservations return to
zero. Deadlock detection is on: a state in which every choice leaves the state unchanged is an
error. When both passes have replayed, the model returns to reset.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - configuration
     - states
     - rules fired
     - time
   * - as committed (``make model``, 2 threads)
     - 207,247
     - 12,633,536
     - 45 s
   * - 8 entries a chunk, 3 token changes (by hand, 2 threads)
     - 418,684
     - 24,061,634
     - 197 s
   * - 2 open lines, 3 refs a pass (by hand, 2 threads)
     - 51,143
     - 3,121,346
     - 54 s

These runs are of the model with held entries. Before them, the same three configurations had
208,894, 432,940 and 51,123 states. The times depend on the load of the shared machine.

The committed configuration has one line to a chunk, so every line change is also a chunk
change, and it reaches every case of the link slot: a link before a state and a triangle entry,
a state entry and a link before a triangle entry, and a link before a triangle entry. The second
run sets ``SLOTS`` to 8 and ``MAXTOK`` to 3. It has two lines to a chunk and reaches a ref whose
state entry ends a line and whose triangle entry opens the next line of the same chunk, but a
list of four refs never reaches slot 7 before a ref, so it misses the cases that start with a
link. Five refs a pass in that configuration ran past five minutes. The third run sets ``OPEN``
to 2 and ``MAXREFS`` to 3.

To see that the checks can fail, seven faults were put into copies of the committed model, one
at a time. Each copy was stopped by a check: without forwarding, the state RAM is read and written at one
address; a victim dropped instead of queued leaves an entry missing; a tail fill without the end
entry differs from the list; a flush done before the output beat is taken leaves an entry
missing; a tail read of floor(F / 2) beats is out of range; a data read issued without its
reservation overflows the counter; and a line stage that does not wait for queue B overflows
that queue, which takes four refs to alternating bins while the write port is stalled (the
committed configuration).

Two more faults were put into copies of the model with held entries, and each was stopped by
the list check with an entry missing: a flush that drops the held entry instead of merging it
with the end entry, and a state stage that takes the triangle entry off the ref without marking
it held.

What the model decided
~~~~~~~~~~~~~~~~~~~~~~

- A ref reads the state RAM when it is accepted. Only the item in the state stage writes at that
  edge, so forwarding from it alone is enough, and the read is then left out, because the RAM
  may not read and write one address in one cycle.
- A ref's entries, with a held entry in front (at most three in the RTL, four with the model's
  2-entry beats), touch at most two lines: the bin's tail line and, when that
  line ends, the next line from its first slot. The next line can never be open. The tail line
  is then written out whole through queue A, and the next line takes the tail line's place in
  the buffer, or a free place, or the victim's place, with the victim sent to queue B. So the
  buffer takes every ref in one cycle.
- A triangle entry that would open a write beat behind another entry of the same ref is held in
  the bin's state word instead of being sent to the line stage. With 4-entry beats this happens
  when a state entry ends a beat, a line or a chunk, and when a link is followed by a triangle
  entry alone. The held entry sits in the first slot of its beat, so the bin's next ref sends it
  first, in front of its own entries and in the same beat, and at the pass end the walk merges
  it with the end entry. Without it, a list with a token change before every third triangle of
  a large triangle stream costs four write beats for three refs. The memory image is unchanged,
  and the checks above hold as before.
- The line stage stalls on either queue being full, whatever the ref needs, so that the stall
  does not wait on the line lookup.
- At a pass end the walk sends each bin's end entry into queue A, merged into the bin's open
  line when it has one. An open line is the bin's tail line and is never complete, so the end
  entry always falls into it, and the flush writes no beat beyond its end entries where the line
  and its end entry share one beat.
- The flush walk sends an empty bin's tail word without waiting for queue A, since it writes no
  entry.
- The flush is done only once the output register has handed its last beat to the write port.
- The tail word of an empty bin is zero.
- On the read side, chunk reads go out in list order. The sequencer reads a bin's head chunk,
  takes each link from the read beat that holds slot 63 as that beat arrives, reads the next
  chunk, and moves to the next bin only after it has read the tail chunk.

What the model found
~~~~~~~~~~~~~~~~~~~~

The first version let the sequencer read the next bins' head chunks while a link was still on
its way, and issued the chunk read of a link when the decoder reached it. The check stopped it
with the replay reading an entry out of order. In the trace, bin 0's list has two chunks and
bin 1 has one. The sequencer reads chunk 0 and then chunk 1, the decoder reaches the link in
chunk 0, and its read of chunk 2 goes out behind chunk 1. The chunk buffer hands beats to the
decoder in arrival order, so chunk 1's entries were decoded as bin 0's. Chunk reads in list
order fix this. The case, a two-chunk list followed by a nonempty bin, belongs in the replay's
testbench.

In the list pipeline the model found no error in the design of ``car_bin_list``. The traces
of the five list-side faults above are directed cases of the list's unit testbench.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- More than two bins, more than one open line in the committed run, and more than four refs a
  pass. With two bins and one chunk size, lists of one bin cannot reach slot 63 in both cases of
  the 8-entry run.
- The data of records, primitive IDs and tokens (each triangle is known by its ref number), the
  front's record and token writes, and the write port's AW, W and B channels, which
  ``car_bin_axi_wr`` owns. A beat is written to memory when the write port takes it.
- The credit pulses to the front, apart from the allocator count at the end of a pass.
- Read errors, list checks, the replay's output format and the tail table's read timing.
- The next pass's refs are held back while a flushed bank replays, except the first one, which
  waits at the list's input during the flush. The two sides share no state in the model, so this
  only removes interleavings.

Bank and pass protocol
----------------------

``model/car_bin_bank.m`` describes the life of a pass as messages between the front, the walk,
the list, the write port, the bank unit and the replay. Each bank event (``pass_open``,
``pass_close``, ``flush_done``, ``replay_start``, ``replay_done``) is a procedure of the bank
unit, and an event that arrives in a state that does not expect it fails an assertion. The
memory answers writes late and in order, at any point relative to the pass events, and a reset
can strike once in any state. ``make model`` runs it.

What the model holds:

- two banks, two bins, passes of zero to two triangles, each listed in any subset of the bins,
- passes that end at a frame end or at an overflow, with the first and last flags,
- token 0 and the records written at the front's port, one line write for every listed bin at
  the list's port, and the tail table written by the flush walk,
- the write port's per-bank count of unanswered bursts, from which ``wr_idle`` is taken,
- the replay taking banks in turn, a chunk read for every listed bin that runs ahead of the
  entries, and one read of the bin's token and records on the other ID.

What it checks:

- no read of a bank is issued while a write of that bank is queued or unanswered, and every
  object read was written by the pass being replayed (data),
- no write reaches memory while its bank is ready or replaying, and every write lands in the
  pass that made it (ownership),
- passes replay in the order in which they were opened, each once, with first and last flags in
  step with the frames,
- no deadlock, and from every state the block can return to idle (a liveness property).

Findings
~~~~~~~~

With the bank as the contract first described it (``flush_done`` only in flushing), the checker
fails in six steps: a pass of token 0 alone ends, the list takes the pass end and walks its bins,
which writes nothing, and it sends ``flush_done`` while token 0 still waits at the front's port,
before ``pass_close``. A pass with triangles meets the same race whenever the write port takes
the list's line writes ahead of the front's last record. We decided that the bank takes
``flush_done`` while binning, stores ``chunk_top`` and remembers the flush, and then goes from
flushing to draining in the cycle after ``pass_close``, so the states are still visited in order.
The bank's unit testbench repeats this trace as a directed case.

Two more changes to a copy of the model show that the other checks can fail. A drain that ignores
``wr_idle`` breaks the invariant that a ready bank has no write in flight, and a replay that
starts with bank B fails the order check at its first ``replay_start``.

The replay frees its bank only when every read that it issued has its data, including reads
that a list error made useless. Otherwise the next pass of that bank could be written while a
read of the old one is still in flight.

The model assumes, as the interface specification requires, that the memory is reset with the
block, so a reset drops every transaction in flight.

Size and what it leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At two banks, two bins and passes of up to two triangles, with one item between the front and
the list, one write waiting at each port, two unanswered bursts and one read in flight on each
ID, ``make model-car_bin_bank`` explores 5,096,156 states in 141.9 s and finds no error, no
deadlock and no liveness failure. That run shared the machine with other jobs. Two writes
waiting at the front's port and two items in the walk took more than five minutes, so those
depths were cut to one. With pass numbers kept modulo 4 the model had 10,188,828 states, which
took 203 s in one run and more than five minutes in another on the loaded machine, so the pass
numbers are kept modulo 2. A pass number then says which bank holds the pass, and the order
check compares it with the bank that the replay expects.

The model leaves out the contents of lists and the list checks, line writes before the pass end,
more than one read in flight on each ID, bursts of several beats, the output stream and the
replay of one bank overlapping the next. A bin's token and record reads are one read.
