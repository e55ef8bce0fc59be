Formal proofs
=============

We prove the parts of the block where a lost, duplicated or reordered beat is easiest to miss in
simulation: the issue point (``car_issue``), the output queues and serializer (``car_order``) and
the FIFO they are built on (``car_fifo`` over ``car_ram_1r1w``). The proofs run under SymbiYosys,
which reads the RTL through ``read_slang`` with ``SYNTHESIS`` and ``FORMAL`` defined, so the RTL's
own concurrent assertions compile away and only the harness assertions are proved. Every harness
starts in reset through an assumption tied to a register with an initial value, and may see
further resets at any time. The asynchronous resets are modelled with ``async2sync``.

The depth-4 FIFO job runs with ``multiclock on``, where one clock cycle takes two solver steps.
The newer jobs run with ``multiclock off``, one step per cycle. With ``multiclock on`` the clock
may stay still for any number of steps, so a reset released between two edges exposes register
values that were never checked, and k-induction can never close. With one edge a step the same
invariants are inductive within four steps.

Harnesses
---------

.. list-table::
   :header-rows: 1

   * - job file
     - harness
     - design under proof
     - size
   * - ``formal/car_fifo.sby``
     - ``car_fifo_formal``
     - ``car_fifo``
     - depth 4, width 8
   * - ``formal/car_fifo_deep.sby``
     - ``car_fifo_deep_formal``
     - ``car_fifo``
     - depth 8 and 64, width 8
   * - ``formal/car_order.sby``
     - ``car_order_formal``
     - ``car_issue`` and ``car_order``
     - both queues 64 entries (``CarQuadQDepth``, ``CarUvQDepth``)

car_fifo
~~~~~~~~

The FIFO harness pushes and pops at random, never pushing when full or popping when empty. It
follows one entry, picked at random when it is pushed, with the number of entries ahead of it.
When that count reaches zero the head must be the picked entry. Because any entry can be picked,
this shows that nothing is lost, duplicated or reordered. The harness also checks that ``full_o``
matches its own count exactly, that the head is never valid with nothing stored, and that the
output stays empty for at most two cycles while entries are stored.

``car_fifo_deep_formal`` is the same check with the depth as a parameter, run at 8 and at 64
entries. It adds internal invariants on the FIFO's own registers: the count, the pointer
distance, and the location and value of the tracked entry in the output buffer, the pending read
or the RAM. They are asserted, never assumed, and make the check provable by k-induction. ``abc pdr``
did not finish at depth 8 within the five-minute limit, with or without them.

car_issue and car_order
~~~~~~~~~~~~~~~~~~~~~~~

The order harness drives ``car_issue`` from free inputs: valid, item kind, number of uv sets and a
two-bit tag carried in ``quad_x``. ``m_axis_tready`` is free as well. Bary and lod are replaced by
fixed-latency delay lines, as in the unit testbench. The bary stand-in writes the quad or token
entry three cycles after the issue register, with the tag in the low bits of ``tdata``. The lod
stand-in writes uv set 0 two cycles later and set 1 in the cycle after.

The only input assumptions are the legal ones:

- an item is never of the reserved kind, and a quad has at most two uv sets;
- an item is held, unchanged, from valid until ready.

The harness keeps its own counts from the issue handshake, the stand-in writes and the beats seen
on the port. A beat is taken from its queue (and its credit returned) one cycle before it shows on
the port, which the counts account for.

.. list-table::
   :header-rows: 1

   * - group
     - property
   * - credits
     - the issue point reserves one quad entry for a quad or a token and one uv entry per set,
       exactly when it admits the item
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
     - a tracked packet leaves in issue order with its own tag: the quad or token beat first,
       then set 0 and set 1 of a quad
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
     - once a tracked packet's quad entry is written, with ``m_axis_tready`` held high, its last
       beat leaves within A + 1 + n + LodLat + 3 cycles (A the beats ahead of it, n its uv sets)

The tracked packet is picked at random when it is admitted, as in the FIFO harness, and followed
by the number of owed beats ahead of it.

In the credit group, stored means written and not yet taken by the serializer, counted from the
queues' own pop strobes. The order group checks the same balance from the port, where a beat
counts as taken once it shows on ``m_axis``.

The credit group carries internal invariants that tie the harness counts to the pipeline (items
and uv sets in flight, and the empty slot behind every two-set quad), to the credit registers of
``car_order`` and to the count and pointers of both queues. The order group adds the beat kind
held in every live entry of each queue. These are asserted, never assumed. The job file runs the
credit group alone (``CheckOrder=0``) so that its unbounded proof closes at the full depth of 64. The
``order`` and ``prove`` tasks check both groups.

Running
-------

SymbiYosys resolves the ``[files]`` entries against the working directory, so the jobs are run
from ``formal/`` and write their work folders under ``build/formal/``:

.. code-block:: sh

   cd formal
   sby -f --prefix ../build/formal/car_fifo car_fifo.sby
   sby -f --prefix ../build/formal/car_fifo_deep car_fifo_deep.sby
   sby -f --prefix ../build/formal/car_order car_order.sby credit order

The ``prove`` task of ``car_order.sby`` (every property, unbounded) is a known failure and is not
part of this list:

.. code-block:: sh

   cd formal
   sby -f --prefix ../build/formal/car_order car_order.sby prove

``sby`` returns non-zero when a task fails, times out or ends undecided. Every task has a
``timeout`` in its job file, and a timeout counts as a failure.

Results
-------

The figures below come from the commands under Running, which the ``formal`` make target runs,
on a shared eight-core machine with other jobs running.

.. list-table::
   :header-rows: 1

   * - job and task
     - size
     - engine
     - kind
     - wall time
     - result
   * - ``car_fifo.sby`` ``prove``
     - depth 4
     - ``abc pdr``
     - unbounded
     - 40 s
     - pass
   * - ``car_fifo_deep.sby`` ``d8``
     - depth 8
     - ``smtbmc yices``
     - unbounded, k-induction (depth 4)
     - 2 s
     - pass
   * - ``car_fifo_deep.sby`` ``d64``
     - depth 64
     - ``smtbmc yices``
     - unbounded, k-induction (depth 4)
     - 3 s
     - pass
   * - ``car_order.sby`` ``credit``
     - 64 and 64
     - ``smtbmc yices``
     - unbounded, k-induction (depth 4)
     - 7 s
     - pass
   * - ``car_order.sby`` ``order``
     - 64 and 64
     - ``abc bmc3``
     - bounded, 14 cycles
     - 2 min
     - pass
   * - ``car_order.sby`` ``prove``
     - 64 and 64
     - ``abc pdr``
     - unbounded
     - 900 s limit
     - timeout, undecided (known failure)

The ``prove`` task had proved 96 of its 194 assertions when it hit the 900 s limit. We did not
list the undecided ones. The tracked-packet checks have no invariant that locates the packet in the
pipeline and the queues, which is the likely next step besides a smaller depth (see below).

The ``order`` task runs with ``aigsmt none``, because the witness of a failure cannot be mapped
back onto the design once the job script has mapped the queue memories. A failure still ends the task
with a non-zero status. For a trace, the engine can be switched to ``smtbmc yices``, which takes
about 3 min 40 s for the same depth.

We checked that the proofs can fail by running them on copies of the RTL with deliberate test
bugs (these copies are not part of the project):

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - task
     - outcome
   * - the issue point ignores the uv-queue credit
     - ``credit``
     - induction fails (not proved)
   * - the quad-queue credit returns at the write, not at the pop
     - ``credit``
     - induction fails (not proved)
   * - no idle cycle after a two-set quad
     - ``credit``
     - counterexample in the base case
   * - ``tlast`` on the wrong uv beat
     - ``credit``, ``order``
     - ``credit`` passes, as it should; ``order`` fails at cycle 9
   * - the FIFO reads ahead into a full output buffer
     - ``d8``, ``d64``
     - induction fails (not proved)

The simulation testbench below caught the four ``car_issue`` and ``car_order`` test bugs through
its own assertions, and a fifth that drops the second uv beat of a two-set quad.

What the proofs leave out
-------------------------

- Unbounded order, framing and progress at a small depth need a depth parameter on
  ``car_order``. The queue depths come straight from ``car_pkg`` (``CarQuadQDepth``,
  ``CarUvQDepth``), so the harness can only instantiate 64-entry queues, and at that size the
  ``prove`` task does not close. ``car_order`` needs ``parameter int unsigned QqDepth =
  CarQuadQDepth`` and ``parameter int unsigned UvqDepth = CarUvQDepth``, used for the ``Depth`` of
  ``u_quad_queue`` and ``u_uv_queue``, the reset values of ``qq_free_q`` and ``uvq_free_q`` and the
  two credit-conservation assertions, with ``QqCountW`` and ``UvqCountW`` at least
  ``$clog2(depth + 1)``. The harness then sets its ``QqDepth`` and ``UvqDepth`` from new parameters.
- ``abc pdr`` did not close the credit group at the full depth in the five minutes we gave it,
  so that group is proved by k-induction.
- The ``order`` task is a bounded check at the full depth. Its depth covers the pipeline and a
  handful of packets but not a full queue, which needs at least 64 admissions.
- Only the fields the serializer reads or that identify a beat are followed: the beat kind, the uv
  set bit, ``nuv`` of the quad entry, ``tlast`` and a tag in the low ``tdata`` bits. The other
  ``tdata`` and ``tuser`` bits take the same path and are not checked.
- The stand-ins have fixed latencies (three and two cycles in the proofs, 24 and 18 in simulation),
  not those of ``car_bary`` and ``car_lod``. The idle and packet bounds are stated in terms of
  them.
- The RTL's own concurrent assertions, and the same-address and range assertions of
  ``car_ram_1r1w``, are compiled out and not proved. The harnesses restate the credit, overflow
  and gap checks that matter here.
- Asynchronous reset is modelled by ``async2sync``, which is exact only for a reset that spans a
  clock edge.
- Under the simulator, a failing RTL assertion makes the run return non-zero, but the testbench's
  own error count does not see it, so ``TEST PASSED`` can still be printed. Under Verilator the
  first failing assertion stops the run. The exit status has to be checked as well.

Simulation counterpart
----------------------

``dv/unit/order_sva/car_order_sva_tb.sv`` carries the same properties as concurrent assertions
beside ``car_issue`` and ``car_order`` at the full queue depth, with the unit testbench's stand-in
latencies (24 cycles for bary, 18 for lod), so the idle bound is 26 cycles and the packet slack
21 cycles. The idle bound is written there as a repetition (``not (idle [*IdleMax + 1])``), which
the proofs cannot take. Eight trackers follow packets at once, with a 14-bit tag. The stimulus
runs 6,000 cycles in phases: sink always ready, light traffic (so the port idles), sink stalled
with two-set quads (the uv queue fills), and sink stalled with tokens and quads without uv sets
(the quad queue fills). The test then drains and checks that every credit has returned. It prints
``TEST PASSED`` last only if no assertion of its own fired, both queues were seen full, at least
200 packets were followed to the end, the port idled and the lod gap was used.

.. code-block:: sh

   make unit UNIT=order_sva

The testbench also runs under Verilator (``make vunit UNIT=order_sva``).
