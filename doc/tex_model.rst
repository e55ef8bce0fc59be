Texture cache model checks
==========================

The texture cache's miss protocol and its two-stage lookup are checked with explicit-state
Murphi models before the RTL of ``car_tex_tag``, ``car_tex_fill`` and ``car_tex_data`` is
written. ``make model`` runs them with the binner's models, each in its own folder under
``build/model``, and fails when a model reports an error or runs past five minutes. It is not part
of CI.

Both models check the same properties:

- no line with a waiting probe is replaced, and a line's reference count always equals the
  number of probes in the latency FIFO that use it,
- every probe reads the data of the block it asked for, or zeros with the error bit when the
  line's read failed, and in the miss model never a version older than the last commit,
- responses leave in the order in which the probes entered,
- a block is held by one line of its set at most, and a line being filled always has a waiting
  probe,
- an error line without a waiting probe is no longer in the tags,
- no deadlock, and from every state the unit can drain (a liveness property).

Miss protocol
-------------

``model/car_tex_miss.m`` describes one tag bank as messages between the tag, the fill unit, the
latency FIFO and the data unit. Each message into the tag bank (hit, allocation, read issued,
data written, filled, release, invalidation) is a procedure, and one that the line's state does
not expect fails an assertion. A line goes from invalid through queued, reading and written to
filled. A lookup and its allocation are one step here. The cycle-level order is the second
model's subject.

What the model holds:

- one set of two ways, three blocks, a latency FIFO of two probes and room for two lines being
  filled (queued, read or written),
- reads on one ID, so answered in order, after any latency, with OKAY or an error,
- the filled message from the fill unit to the tag after the data write, as a separate step,
- software that rewrites memory blocks (two rewrites in all) and commits at any time. A commit
  stops the input, waits until the unit is empty, invalidates every line and makes the memory's
  versions the committed ones.

Lookup pipeline
---------------

``model/car_tex_lookup.m`` follows ``car_tex_tag`` cycle by cycle. One firing of the rule
``cycle`` is one clock edge, and its parameters are the environment's choices in that cycle: the
probe offered at the input, whether the oldest read answers (OKAY or error), whether the data
unit's output takes the FIFO head, and which way is the victim when two have a zero count.
Every signal is formed from the flops before the edge, and the edge is applied last.

The model holds every table of the lookup: the tags with their valid, filled and error bits and
reference counts in flops, the data banks, stage 1 (the probe being compared), stage 2 (the
compare result, the victims and the atomic go), the latency FIFO, and the miss queue, which holds
a line from its allocation until its data is written. The stalls are the ones of the RTL: stage 2
waits while a missing bank has no way with a zero count, the FIFO is full (its full flag does not
look at a pop in the same cycle) or the miss queue has no room for all of the probe's misses,
and stage 1 and the input wait behind it. The bypasses are the forwarding of stage 2's
allocations into stage 1's compare result and the clearing of a hit on a line that is dropped at
the same edge, in stage 1's result and in a waiting stage 2. Each bank takes one count raise
(stage 2) and one release (FIFO head) a cycle, so a release, a fill and an allocation of one line
can fall into one cycle.

.. list-table:: Sizes
   :header-rows: 1

   * - quantity
     - miss model
     - lookup model
     - RTL
   * - tag banks
     - 1
     - 2
     - 4
   * - sets of a bank, ways of a set
     - 1, 2
     - 1, 2 (bank 0) and 1, 1 (bank 1)
     - 16, 4
   * - blocks that map to a set
     - 3
     - 3 (bank 0) and 2 (bank 1)
     - any
   * - latency FIFO, probes
     - 2
     - 2
     - 128
   * - lines being filled
     - 2
     - 2
     - 32
   * - probe numbers (modulo)
     - 4
     - 4, counted from the head
     - none

Results
-------

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
   * - ``car_tex_miss`` (``make model-car_tex_miss``, 2 threads)
     - 567,488
     - 1,782,032
     - 8 s
   * - ``car_tex_lookup`` (``make model-car_tex_lookup``, 2 threads)
     - 337,500
     - 3,420,894
     - 79 s

The times were taken on the shared machine under load and vary with it. By hand, the miss model
also passed with one line being filled (107,552 states) and with three ways, four blocks, a FIFO
of three and three lines being filled (19,354,650 states, 473 s, past the five-minute limit of
``make model``).

The lookup model's first version, with three blocks in both banks, both banks of two ways, every
probe shape and probe numbers kept modulo 2, had not finished after 400 s on the loaded machine
and about 1.8 million states. The committed size gives bank 1 one way and two blocks, and every
probe looks up bank 0, which still lets a probe wait in one bank while the other has its victim.
Probe numbers counted from the FIFO head replace absolute ones, so they add no state.

To see that the checks can fail, faults were put into copies of the models, one at a time. Each
copy was stopped by a check:

.. list-table::
   :header-rows: 1

   * - model
     - fault
     - stopped by
   * - miss
     - a victim with waiting probes
     - victim with a fill in flight
   * - miss
     - a commit without invalidation
     - probe reads a block older than the commit
   * - miss
     - the head reads a line whose read is in flight
     - read of a line whose data is not written
   * - miss
     - a hit only on filled lines
     - a block is held by one line at most
   * - miss
     - miss queue room counted over queued lines only (one line)
     - lines being filled fit in the miss queue
   * - miss
     - an error line kept after its last read
     - an error line without waiting probes is dropped
   * - lookup
     - no forwarding of stage 2's allocation
     - stage 2 misses a block that a line holds
   * - lookup
     - no clearing of stage 1's hit on a line dropped at the edge
     - stage 2 hits a line that does not hold its block
   * - lookup
     - no clearing of a waiting stage 2's hit on a dropped line
     - stage 2 hits a line that does not hold its block
   * - lookup
     - the head does not wait for filled bits
     - head reads a line before its data
   * - lookup
     - miss queue room checked for one miss only
     - miss queue overflow
   * - lookup
     - a hit only on filled lines
     - stage 2 misses a block that a line holds

A commit whose idle condition leaves out the fill unit (no read in flight, no filled message
pending) was not stopped. Every line being filled has a waiting probe, so an empty latency FIFO
already means that no read is in flight. The RTL still includes the fill unit in its idle flag.

What the models decided
-----------------------

- A hit on a line still being filled raises its count, and the probe waits at the FIFO head for
  the filled bit. A block is fetched once however many probes wait for it.
- A victim is a way whose count is zero in the flops before the edge. A line released at the
  same edge is not a victim until the next cycle, so an error line's drop and a new allocation
  never meet on one line.
- Stage 2 decides its victims, the FIFO's room and the miss queue's room from the flops before
  the edge, and takes every lookup of the probe at once or none.
- The miss queue counts a line from its allocation until its data is written, and a probe goes
  only when the queue has room for all its misses. This also bounds the reads in flight.
- The data write and the filled bit take the same edge, so the head reads the line's data bank
  words in the next cycle at the earliest.
- The head releases its lines in the cycle it reads them. A release lowers a count at the same
  edge as stage 2 may raise it, and an error line is dropped only when its count falls to zero at
  that edge, so a probe that joins it in that cycle gets the error.
- Stage 1 compares against the tag flops in every cycle that it waits. When it moves to stage 2,
  the way that stage 2 allocates at that edge is a hit exactly when the blocks match, and a way
  that a release drops at that edge is no hit.
- A probe that waits in stage 2 loses its hit on a line dropped at the edge and misses instead.

What the models found
---------------------

Both models passed at their first complete run with these rules. The bypasses above were written
into the lookup model from the start, and the faults in the table show which trace needs each.
Three of them are directed cases for the tag unit's testbench:

- Two probes back to back miss on the same block. Only one read of that block may be issued, and
  both probes return its data.
- Probe A misses blocks X (bank 0) and Y (bank 1), and probe B needs X and a block of bank 1
  whose set has no way with a zero count, so B waits in stage 2 with a hit on X. The read of X
  answers with an error and the read of Y with OKAY. A's response carries the error bit, X is
  read again for B, and B's response has no error when that read is OKAY.
- Probe A misses X and Y, and Y's read answers with an error. Probe C asks for X and Y and is
  compared in the cycle in which A releases its lines. C must read Y again and carry no error
  when that read is OKAY.

All three run in the cache testbench as its directed cases (see the texel cache note). The RTL
adds a one-entry skid register ahead of the split register, which changes when a probe is offered
to stage 1 but not the lookup's cycle behaviour, so the model was not changed.

What the models leave out
-------------------------

- More than one set a bank, set indexing, the split of a probe into passes, and the texels of a
  footprint. A pass is one probe here.
- The fill's address arithmetic, beats and decoding, the AR and R handshakes (a read is answered
  whole) and the data's border replacement and texel selection.
- The miss model's lookup and allocation are one step, and its release is part of the head's read.
- The lookup model has no commit, and its memory has no versions. A block's data is known by the
  block number.
- Reset in mid-traffic.
