Formal proofs
=============

We prove the parts of the block where a lost, duplicated or reordered beat is easiest to miss in
simulation: the issue point (``car_issue``), the output queues and serializer (``car_order``) and
the FIFO they are built on (``car_fifo`` over ``car_ram_1r1w``). The proofs run under SymbiYosys,
which reads the RTL through ``read_slang`` with ``SYNTHESIS`` and ``FORMAL`` defined, so the RTL's
own concurrent assertions compile away and only the harness assertions are proved. Every harness
starts in reset through an assumption tied to a register with an initial value, and may see
further resets at any time. The asynchronous resets are modelled with ``async2sync``.

Every job runs with ``multiclock off``, one solver step per clock cycle. With ``multiclock on``
the clock may stay still for any number of steps, so a reset released between two edges exposes
register values that were never checked, and k-induction can never close.

Harnesses
---------

.. list-table::
   :header-rows: 1

   * - job file
     - harness
     - design under proof
     - sizes
   * - ``formal/car_fifo.sby``
     - ``car_fifo_formal``
     - ``car_fifo``
     - depth 4, 8 and 64, width 8
   * - ``formal/car_order.sby``
     - ``car_order_formal``
     - ``car_issue`` and ``car_order``
     - both queues 2 entries, both 4 entries, and for the credit group both 64 entries
   * - ``formal/car_bin_axi_rd.sby``
     - ``car_bin_axi_rd_formal``
     - ``car_bin_axi_rd``
     - chunk and data buffers of 2 and 3 beats, and of 4 and 4 beats
   * - ``formal/car_bin_axi_wr.sby``
     - ``car_bin_axi_wr_formal``
     - ``car_bin_axi_wr``
     - 2 and 4 outstanding bursts a bank
   * - ``formal/car_bin_ring.sby``
     - ``car_bin_ring_formal``
     - ``car_bin_front`` with ``car_bin_front_pass``
     - the block's sizes: a 32-word ring, a job queue of 4, 11 stages
   * - ``formal/car_tex_tag.sby``
     - ``car_tex_tag_formal``
     - ``car_tex_tag``
     - 2 sets of 2 ways a bank with a miss queue of 2 and a FIFO model of 2 passes, and 2 sets of
       4 ways with a miss queue of 4 and a FIFO model of 3
   * - ``formal/car_tex_data.sby``
     - ``car_tex_data_formal``
     - ``car_tex_data``
     - latency FIFO of 2 and of 4 passes, the output queue of 5

``car_order`` takes its queue depths as parameters (``QqDepth``, ``UvqDepth``), which default to
the package depths ``CarQuadQDepth`` and ``CarUvQDepth`` (64). The count widths follow from the
depths. The top level uses the defaults.

car_fifo
~~~~~~~~

The FIFO harness pushes and pops at random, never pushing when full or popping when empty. It
follows one entry, picked at random when it is pushed, with the number of entries ahead of it.
When that count reaches zero the head must be the picked entry. Because any entry can be picked,
this shows that nothing is lost, duplicated or reordered. The harness also checks that ``full_o``
matches its own count exactly, that the head is never valid with nothing stored, and that the
output stays empty for at most two cycles while entries are stored.

The depth is a parameter of the harness. Internal invariants tie the reference to the FIFO's own
registers: the count, the pointer distance, and the location and value of the tracked entry in
the output buffer, the pending read or the RAM. They are asserted, never assumed, and make the
check provable by k-induction. Depth 4 is proved by ``abc pdr``, which did not finish depth 8
within five minutes, with or without the invariants.

car_issue and car_order
~~~~~~~~~~~~~~~~~~~~~~~

The proof harness and the two unit testbenches of the block use the same environment,
``dv/unit/order/car_order_env.sv``. It holds ``car_issue`` and ``car_order`` between
fixed-latency stand-ins for bary and lod, and keeps the reference counts. The bary stand-in
writes the quad or token entry ``BaryLat`` cycles after the issue register, with a tag in the low
bits of ``tdata``. The lod stand-in writes uv set 0 ``LodLat`` cycles later and set 1 in the cycle
after. The proofs use ``BaryLat`` = 3, ``LodLat`` = 2 and a two-bit tag, and the testbenches use 24,
18 and the 14-bit quad x field. The packet tracker, ``dv/unit/order/car_order_tracker.sv``, is
shared in the same way.

The harness drives ``car_issue`` from free inputs: valid, item kind, number of uv sets and tag.
``m_axis_tready`` is free as well. The only input assumptions are the legal ones:

- an item is never of the reserved kind, and a quad has at most two uv sets,
- an item is held, unchanged, from valid until ready.

``car_issue`` takes its input through a skid register, so an item can be admitted and wait
before it issues. The environment keeps its own record of the waiting item and applies the issue
rule to the item at the head: it issues once the queues have space for all its beats, except in
the cycle after a two-set quad. The environment counts the beats owed, the entries reserved and
not yet written, and the entries stored, from that issue, the stand-in writes and the beats seen
on the port. A beat is taken from its queue (and its credit returned) one cycle before it shows
on the port, which the counts account for. The tracker follows one packet, picked at random when
it issues, with the number of owed beats ahead of it.

.. list-table::
   :header-rows: 1

   * - group
     - property
   * - issue
     - ``quad_ready_o`` is low in reset and in the first cycle after it, and from then on it is
       high exactly when no admitted item waits
   * - issue
     - the issue register holds, in the cycle after each issue of the rule, exactly the issued
       item, and is empty otherwise
   * - issue
     - ``busy_o`` is set while an admitted item waits
   * - credits
     - the issue point reserves one quad entry for a quad or a token and one uv entry per set,
       exactly when the item issues
   * - credits
     - free + reserved in flight + stored equals the depth, for each queue, in every cycle
   * - credits
     - no write to a full queue, no write without a reservation, and no beat from an empty queue
   * - credits
     - the cycle after a two-set quad carries no item, so the two uv writes never collide
   * - credits
     - the beat counters only pulse on a handshake
   * - order
     - a beat only leaves while some admitted beat is owed, and ``busy_o`` is set while one is
   * - order
     - the tracked packet leaves after exactly the beats owed ahead of it, with its own tag: the
       quad or token beat first, then set 0 and set 1 of a quad
   * - order
     - ``tlast`` is set on exactly the last beat of the packet, so a quad with n sets leaves as
       1 + n beats and a token as one beat
   * - order
     - ``events_o.quad_out`` and ``events_o.token_out`` pulse on the last beat of a quad packet
       and on a token beat
   * - progress
     - with ``m_axis_tready`` high, the port is never empty for more than BaryLat + 2 = 5
       consecutive cycles while a beat is owed
   * - progress
     - once the tracked packet's quad entry is written, with ``m_axis_tready`` held high, its
       last beat leaves within A + 1 + n + LodLat + 3 cycles (A the beats ahead of it, n its uv
       sets)

Because the tracked packet can be any issued packet, the order group shows that every packet
leaves exactly once, in issue order, and that no beat appears that was not admitted.

In the credit group, stored means written and not yet taken by the serializer, counted from the
queues' own pop strobes. The order group checks the same balance from the port, where a beat
counts as taken once it shows on ``m_axis``.

Binner read and write ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The binner's read port keeps ``m_axi_rready_o`` high, which is only safe if every read has its
beats reserved in its own stream's buffer before it goes out. ``car_bin_axi_rd_formal`` drives
``car_bin_axi_rd`` with any requests and pops and a memory that answers each ID in order, in any
interleaving, only with beats that it owes. It proves that each stream's reservation equals the
beats waiting in the address register, owed by the memory and held in the buffer, that it never
exceeds the buffer, and that no beat arrives at a full buffer. The buffer sizes are parameters
and the job runs them at 2 and 3 beats and at 4 and 4 beats.

``car_bin_axi_wr_formal`` drives ``car_bin_axi_wr`` with whole bursts of either bank at both
inputs and a memory that answers in AW order, each burst after its AW. It proves that each
bank's count of unanswered bursts equals the bursts accepted at the inputs minus the responses
charged to that bank, never exceeds its limit, and is zero exactly when ``wr_idle_o`` is high,
that every response finds a bank tag, and that the tags of each bank in the ring equal its count.
The per-bank limit is a parameter (``Outstanding``), proved at 2 and 4. The induction needs the
queues' own invariants, which the harness asserts as the FIFO's proof states them.

``car_bin_ring_formal`` drives ``car_bin_front`` with free inputs on every port and proves that
its beat ring never holds more than 25 words, so a whole packet always finds room and the ring
needs no stall. The job file cuts the arithmetic that decides rejection, culling and whether a
triangle or token fits its pass (``cutpoint`` on ``tri_invalid``, ``tri_guard``, ``cull``,
``out_bins`` and the room flags of pass control), so those decisions are free in every cycle and
the proof covers every outcome of them. The induction closes in four steps with an exact count:
the ring's used words plus the beats the head record has sent equal three words for every kept
or culled triangle and one for every token in the stages and in the job queue. With that, the two
empty stages behind each triangle, the job queue's own invariants and the ring pointers'
distance, the bound follows: four records in the queue and 13 words in the 11 stages. A copy of
the RTL whose skip job frees two words instead of three fails the induction.

Texel cache
~~~~~~~~~~~

``car_tex_tag`` takes its set count, way count and miss queue depth as parameters (``Sets``,
``Ways``, ``MissDepth``), and ``car_tex_data`` its latency FIFO depth (``FifoDepth``). A smaller
cache keeps the bank, set and way fields of a line index at their places, so the ports do not
change. The top level uses the package sizes.

``car_tex_tag_formal`` drives the tag unit with probes built from free inputs: block coordinates
of 0 to 7, a second column and row that are the next block, the same block or, at a conflicting
repeat edge, a block of the same parity, border flags and markers. The probe is offered from a
register, so it stays unchanged until it is taken. Around the unit the harness models the rest of
the cache:

- a latency FIFO of two or three passes, which keeps the line that each pass reads in each tag
  bank, pops its head at random once those lines are filled and releases them in that cycle,
- the fill side, which takes misses at random and answers them in order after any delay, with
  OKAY or an error,
- an invalidation at random while the unit, the FIFO model and the fills are empty, and a free
  ``hold_i``.

It proves:

- every line's reference count equals the number of passes in the FIFO model that read it, in
  every cycle,
- no line is allocated while its count is above zero, or while a pass in the FIFO model reads it,
- every count is zero when the FIFO model is empty,
- a filled message always names a valid line that is being filled, and a pass never reads two
  lines of one tag bank.

The induction needs the harness to state how the state fits together: the count of lines being
filled equals the miss queue plus the reads in flight, and each of those lines is valid, unfilled
and queued once; an invalid line has no count, and a line being filled or holding an error has a
count; a pass in the FIFO model holds lines of the right banks; the lookups of stages 1 and 2 are
those of their texels, and a stage 2 hit is on a valid line. These are asserted, never assumed.
The ``reach`` task shows an allocation with passes in the FIFO model, stage 2 waiting on a full
set, an error line dropped at its last release, and a full FIFO model with a read in flight.

``car_tex_data_formal`` pushes passes at random into ``car_tex_data``, each carrying the next
number of a four-bit sequence in its request tag, with random texel flags. Texel t reads line t,
whose filled bit is free in every cycle, and the output is stalled at random. The harness proves
that every pass leaves with the next number of the sequence, that the output is never valid with
no pass held, and that ``busy_o`` is set exactly while a pass is held. Four bits are enough,
because the unit holds at most the FIFO depth plus five passes, so a lost, duplicated or reordered
pass shows as a wrong number. The texel data and the data banks are not followed.

In simulation the same properties are concurrent assertions of the RTL. ``car_tex_tag`` counts
the passes pushed with lines and not yet released, and checks that every count is at most that
number and zero when it is (``tag_counts_drained_a``, ``tag_count_bounded_a``) beside its victim
checks (``tag_victim_free_a``, ``tag_victim_no_fill_a``). ``car_tex_data`` keeps the request
fields and flags of every pass from the push and compares them at the output
(``data_in_order_a``, ``data_none_lost_a``).

Internal invariants
~~~~~~~~~~~~~~~~~~~

The invariants are asserted, never assumed, and are proved with the properties. The harness
reads the state of the environment, the queues and the serializer by hierarchical reference.

- Issue: the environment's waiting item and gap flag equal the skid register and gap flag of
  ``car_issue``, and the skid's ready flop is low while it holds an item.
- Credits: the items and uv sets in flight in the stand-ins, the empty slot behind every
  two-set quad, the credit registers of ``car_order``, and the count and pointers of both queues.
- Contents: every live quad entry holds a quad or token beat with at most two sets (none for a
  token), every live uv entry holds a uv beat, and the serializer's remaining and sent uv counts
  match the beat in the output register and its ``tlast``.
- Position: the beats owed equal the output register, the uv beats still due for the packet in
  the serializer, and 1 + n for every packet in the quad queue, the bary stand-in and the issue
  register. The uv beats stored or in the lod stand-in, taken in order, carry the tag and set of
  the packet they belong to.
- Tracked packet: its quad beat sits in the output register or at the packet whose owed beats
  ahead equal the tracker's count, with its kind, tag and sets. Its mark in the bary stand-in
  is there exactly until its quad entry is written. Once its quad beat has left, it is the
  serializer's packet.

The credit group alone (``CheckOrder=0``) closes with four steps at the full depth of 64. The
order and progress groups, with every invariant, close at depths 2 and 4 with ten and twelve
steps. The progress bound on the tracked packet needs the long window. Without it, the other
properties close with eight steps at depth 4.

The ``reach`` task checks that the depth-4 harness can fill both queues at once, run the port
idle for the full five cycles while a beat is owed, send a two-set packet with the sink held
ready, and issue a waiting item while the next one is offered, so the proofs do not rest on
assumptions that rule these out.

Running
-------

SymbiYosys resolves the ``[files]`` entries against the working directory, so the jobs are run
from ``formal/`` and write their work folders under ``build/formal/``. ``make formal`` runs:

.. code-block:: sh

   cd formal
   sby -f --prefix ../build/formal/car_fifo car_fifo.sby
   sby -f --prefix ../build/formal/car_order car_order.sby
   sby -f --prefix ../build/formal/car_bin_axi_rd car_bin_axi_rd.sby
   sby -f --prefix ../build/formal/car_bin_axi_wr car_bin_axi_wr.sby
   sby -f --prefix ../build/formal/car_bin_ring car_bin_ring.sby
   sby -f --prefix ../build/formal/car_tex_tag car_tex_tag.sby
   sby -f --prefix ../build/formal/car_tex_data car_tex_data.sby

``make -j`` runs the job files side by side, one target each (``make formal-car_bin_ring``).

``sby`` returns non-zero when a task fails, times out, ends undecided or leaves a cover statement
unreached. Every task has a ``timeout`` in its job file, and a timeout counts as a failure.

Results
-------

The figures below come from ``make formal`` on a shared eight-core machine with other jobs
running. SymbiYosys runs the tasks of one job file side by side, and the whole target took 2 min
9 s.

.. list-table::
   :header-rows: 1

   * - job and task
     - size
     - engine
     - kind
     - wall time
     - result
   * - ``car_fifo.sby`` ``d4``
     - depth 4
     - ``abc pdr``
     - unbounded
     - 9 s
     - pass
   * - ``car_fifo.sby`` ``d8``
     - depth 8
     - ``smtbmc yices``
     - unbounded, k-induction (4 steps)
     - 2 s
     - pass
   * - ``car_fifo.sby`` ``d64``
     - depth 64
     - ``smtbmc yices``
     - unbounded, k-induction (4 steps)
     - 2 s
     - pass
   * - ``car_order.sby`` ``credit``
     - 64 and 64
     - ``smtbmc yices``
     - unbounded, k-induction (4 steps), credit group only
     - 30 s
     - pass
   * - ``car_order.sby`` ``d2``
     - 2 and 2
     - ``smtbmc bitwuzla``
     - unbounded, k-induction (10 steps)
     - 38 s
     - pass
   * - ``car_order.sby`` ``d4``
     - 4 and 4
     - ``smtbmc bitwuzla``
     - unbounded, k-induction (12 steps)
     - 1 min 58 s
     - pass
   * - ``car_order.sby`` ``reach``
     - 4 and 4
     - ``smtbmc bitwuzla``
     - cover, up to 20 steps
     - 22 s
     - all three reached

When ``car_issue`` took its quads through ``car_skid``, the four tasks of ``car_order.sby`` were
run again with ``sby`` from ``formal/``, side by side, on the machine loaded to between 35 and 48.
All passed: ``credit`` in 1 min 19 s, ``d2`` in 1 min 25 s, ``d4`` in 3 min 8 s, and ``reach`` in
1 min 2 s with its four covers reached, the waiting item at step 4. The step counts are unchanged.

The binner's jobs were run alone with ``sby`` from ``formal/``, each task once, on the same
loaded machine:

.. list-table::
   :header-rows: 1

   * - job and task
     - size
     - engine
     - kind
     - wall time
     - result
   * - ``car_bin_axi_rd.sby`` ``b2``
     - 2 and 3 beats
     - ``abc pdr``
     - unbounded
     - under 10 s
     - pass
   * - ``car_bin_axi_rd.sby`` ``b4``
     - 4 and 4 beats
     - ``abc pdr``
     - unbounded
     - under 10 s
     - pass
   * - ``car_bin_axi_wr.sby`` ``o2``
     - 2 a bank
     - ``smtbmc yices``
     - unbounded, k-induction (6 steps)
     - under 1 min
     - pass
   * - ``car_bin_axi_wr.sby`` ``o4``
     - 4 a bank
     - ``smtbmc yices``
     - unbounded, k-induction (6 steps)
     - under 1 min
     - pass
   * - ``car_bin_ring.sby``
     - the block's sizes
     - ``smtbmc yices``
     - unbounded, k-induction (4 steps)
     - under 1 min
     - pass

The texel cache's jobs were run alone with ``sby`` from ``formal/``, each task once, on the same
machine under a load average above 80. The rows of ``car_tex_data`` are from
``make formal-car_tex_data`` on the RTL of this commit, its three tasks side by side:

.. list-table::
   :header-rows: 1

   * - job and task
     - size
     - engine
     - kind
     - wall time
     - result
   * - ``car_tex_tag.sby`` ``w2``
     - 2 sets, 2 ways, miss queue 2, FIFO model 2
     - ``smtbmc bitwuzla``
     - unbounded, k-induction (6 steps)
     - 21 s
     - pass
   * - ``car_tex_tag.sby`` ``w4``
     - 2 sets, 4 ways, miss queue 4, FIFO model 3
     - ``smtbmc bitwuzla``
     - unbounded, k-induction (6 steps)
     - 38 s
     - pass
   * - ``car_tex_tag.sby`` ``reach``
     - as ``w2``
     - ``smtbmc bitwuzla``
     - cover, up to 24 steps
     - 30 s
     - all four reached, by step 8
   * - ``car_tex_data.sby`` ``d2``
     - FIFO 2
     - ``abc pdr``
     - unbounded
     - 1 min 6 s
     - pass
   * - ``car_tex_data.sby`` ``d4``
     - FIFO 4
     - ``abc pdr``
     - unbounded
     - 3 min 11 s
     - pass
   * - ``car_tex_data.sby`` ``reach``
     - FIFO 2
     - ``smtbmc bitwuzla``
     - cover, up to 24 steps
     - 22 s
     - both reached, by step 13

Run again as ``make formal-car_tex_tag`` and ``make formal-car_tex_data`` side by side, with their
tasks in parallel, on a machine loaded with other jobs, the two targets passed in 1 min 40 s and
4 min 47 s.

Before the harness stated its invariants, ``abc pdr`` on the tag harness had not finished after
six minutes, and a bounded check of 16 steps from reset took nine minutes with ``smtbmc yices``.

The read port's proof did not finish in ten minutes at 8 and 16 beats, and the write port's
did not finish under ``abc pdr`` in ten minutes, before the harness stated the queues'
invariants. A read port with a request allowed one beat more than its free space, and a write
port that charged each response to the wrong bank, each applied to a copy of the RTL, fail
their proofs within four steps.

With ``smtbmc yices`` the depth-4 induction did not finish within seven minutes. Bitwuzla took
under a minute for the same job.

Deliberate test bugs
--------------------

We checked that the proofs can fail by running them on copies of the RTL with deliberate test
bugs. These copies are not part of the project. Each bug was run twice: through the ``d2`` task
as it stands, and as a bounded check of 24 steps with the internal invariants switched off
(``Invariants=0``), which shows which of the properties above catches it.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - ``d2`` with invariants
     - properties alone, 24 steps
   * - the issue point ignores the uv-queue credit
     - counterexample, uv credit balance
     - counterexample, uv credit balance
   * - the quad-queue credit returns at the write, not at the pop
     - counterexample, quad credit balance
     - counterexample, quad credit balance
   * - no idle cycle after a two-set quad
     - counterexample, gap invariant
     - counterexample, uv write collision
   * - ``tlast`` on the wrong uv beat
     - counterexample, ``tlast`` invariant
     - counterexample, ``tlast`` of the tracked packet
   * - the serializer drops the second uv beat of a two-set quad
     - counterexample, owed count invariant
     - counterexample, ``tlast`` of the tracked packet
   * - the FIFO never bypasses its RAM
     - counterexample, ``busy_o`` while a beat is owed
     - counterexample, ``busy_o`` while a beat is owed
   * - the FIFO writes a bypassed entry over its head
     - counterexample, uv stream invariant
     - counterexample, uv set of the tracked packet
   * - the issue point's ready opened only when the item at the skid's output has space
     - counterexample, ready rule
     - counterexample, ready rule
   * - the issue point leaves a gap after a one-set quad as well
     - counterexample, gap invariant
     - counterexample, quad-queue reservation
   * - ``busy_o`` of the issue point leaves out the skid
     - counterexample, ``busy_o`` while an item waits
     - counterexample, ``busy_o`` while an item waits
   * - the issue register loads ``quad_i`` instead of the skid's output
     - counterexample, issue register contents
     - counterexample, issue register contents

Two bugs that only slow the output down were run through the ``d4`` task: a serializer that
takes a uv beat only into an empty output register, and a FIFO that reads its RAM only into an
empty output buffer. Neither is proved: the base case finds no counterexample within 12 steps, and
induction fails on the wait bound of the tracked packet. A bounded check of the properties alone
found no counterexample within 15 steps before we stopped it, so the proofs do not show these two
to be real violations of the bounds. ``make unit UNIT=order_sva`` fails on both copies, through
its packet wait assertion (``store_wait_a``) at the full queue depth.

A FIFO that reads ahead into a full output buffer gives a counterexample in ``car_fifo.sby``
``d4`` at step 6 (output buffer count), and fails induction in ``d8`` and ``d64``.

Two deliberate test bugs were applied to copies of the texel cache's RTL. A victim chosen
without looking at the counts fails the induction of ``w2`` and ``w4``, and a bounded check of
the properties alone (``Invariants=0``, 12 steps, a FIFO model of three passes) finds a victim
with a waiting pass at step 8. With a FIFO model of two passes and two ways that bug cannot show,
because two held lines of one set fill the model. A FIFO head that reads the data banks without
room in the output queue fails ``d2``, and a bounded check of the properties alone finds more
passes held than the unit can hold at step 8.

What the proofs leave out
-------------------------

- Order, framing and progress are proved at queue depths of 2 and 4, not at the 64 entries of
  the design. At 64 entries the credit group and ``car_fifo`` on its own are proved, and the two
  order unit testbenches run.
- Only the fields the serializer reads or that identify a beat are followed: the beat kind, the uv
  set bit, ``nuv`` of the quad entry, ``tlast`` and a tag in the low ``tdata`` bits. The other
  ``tdata`` and ``tuser`` bits take the same path and are not checked.
- The stand-ins have fixed latencies (three and two cycles in the proofs, 24 and 18 in simulation),
  not those of ``car_bary`` and ``car_lod``. The idle and packet bounds are stated in terms of
  them.
- The RTL's own concurrent assertions, and the same-address and range assertions of
  ``car_ram_1r1w``, are compiled out and not proved. The harnesses restate the credit, overflow
  and gap checks that matter here.
- The texel cache is proved at 2 sets of 2 or 4 ways a bank with a miss queue of 2 or 4 and at
  latency FIFO depths of 2 and 4, not at the design's 16 sets, 32 misses and 128 passes. The
  latency FIFO and the fill unit are models in the tag proof, and the tag unit is absent from the
  data proof, whose filled bits are free.
- Asynchronous reset is modelled by ``async2sync``, which is exact only for a reset that spans a
  clock edge.
- Under the simulator, a failing RTL assertion makes the run return non-zero, but the testbench's
  own error count does not see it, so ``TEST PASSED`` can still be printed. Under Verilator the
  first failing assertion stops the run. The exit status has to be checked as well.

Simulation counterpart
----------------------

``dv/unit/order_sva/car_order_sva_tb.sv`` carries the same properties as concurrent assertions
beside the shared environment at the full queue depth, with the unit testbench's stand-in
latencies (24 cycles for bary, 18 for lod), so the idle bound is 26 cycles and the packet slack
21 cycles. The idle bound is written there as a repetition (``not (idle [*IdleMax + 1])``), which
the proofs cannot take. Eight trackers follow packets at once, with a 14-bit tag. The stimulus
runs 6,000 cycles in phases: sink always ready, light traffic (so the port idles), sink stalled
with two-set quads (the uv queue fills), and sink stalled with tokens and quads without uv sets
(the quad queue fills). The test then drains and checks that every credit has returned. It prints
``TEST PASSED`` last only if no assertion of its own fired, both queues were seen full, at least
200 packets were followed to the end, the port idled, the lod gap was used and an item waited at
the issue point.

.. code-block:: sh

   make unit UNIT=order_sva

The testbench also runs under Verilator (``make vunit UNIT=order_sva``).
