Binner protocol models
======================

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

A drain that ignores ``wr_idle`` fails the invariant that a ready bank has no write in flight,
which shows that the write-response checks can fail.

The replay frees its bank only when every read that it issued has its data, including reads
that a list error made useless. Otherwise the next pass of that bank could be written while a
read of the old one is still in flight.

The model assumes, as the interface specification requires, that the memory is reset with the
block, so a reset drops every transaction in flight.

Size and what it leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At two banks, two bins and passes of up to two triangles, with one item between the front and
the list, one write waiting at each port, two unanswered bursts and one read in flight on each
ID, the checker explores 10,188,828 states in 203 s with two threads and finds no error, no
deadlock and no liveness failure. Two writes waiting at the front's port and two items in the
walk took more than five minutes, so those depths were cut to one.

The model leaves out the contents of lists and the list checks, line writes before the pass end,
more than one read in flight on each ID, bursts of several beats, the output stream and the
replay of one bank overlapping the next. A bin's token and record reads are one read.
