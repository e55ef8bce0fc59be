Bin walk
========

``car_bin_walk`` turns each kept triangle from the front end into the bins that list it. It walks
the triangle's bin box one candidate bin a cycle on exact integers and sends a ``car_bin_ref_t``
for every listed bin, once. When the walk of a triangle ends it returns the triangle's unused
chunk reservations on ``unlisted_o`` (the bins of the box less the bins it listed). Pass end
items go through in order, behind every ref of the triangles before them.

The unit is a short pipeline in front of one loop. The input and the prep stages are
``car_bin_walk_prep.sv``, the loop and the output queue ``car_bin_walk.sv``, and the split form of
the edge values with its helpers ``car_bin_walk_pkg.sv``. The prep stages move together on one enable,
which is high whenever the last prep stage is empty or hands its item to the walk, so they keep
filling while the walk spends many cycles on a large triangle.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - input
     - skid buffer, ``tri_ready_o`` from a flop
   * - prep 1
     - steps 256 BW alpha, 256 BH beta and eight times the x step (shifts), the edges that worsen
       leftwards and rightwards, box width and height
   * - prep 2
     - best-corner offsets, bin count of the box, bin index of the first row
   * - prep 3, prep 4
     - value at the first bin, one offset added a stage
   * - walk
     - one candidate bin a cycle
   * - output
     - ``car_fifo`` of four refs

Listing test
------------

A bin is listed unless some edge is negative at all four corners of its uncut square. For each
edge the largest of the four corner values is at a corner chosen by the signs of alpha and beta
alone, so the walk carries, per edge, the value at that corner:

F_i = E_i(bin origin) + (alpha_i > 0 ? alpha_i (256 BW - 1) : 0) + (beta_i > 0 ? beta_i (256 BH - 1) : 0)

A bin is listed exactly when all three F_i are zero or above. A step to the next bin adds
256 BW alpha_i in x or 256 BH beta_i in y to F_i, because the corner choice does not depend on the
bin. The front end gives E at the top-left subpixel of bin (bx0, by0), and prep 2 to 4 add the
two offsets.

Walk order
----------

Rows are walked from by0 down to by1. A row starts at its start column, searches left with the
start bin included, then goes on right of the start. The left search ends at bx0 or before a bin
that fails an edge with alpha >= 0, and the right search at bx1 or before a bin that fails an edge
with alpha <= 0. Such an edge only gets worse further that way, so every bin beyond the stop
fails it too.

This never misses a listed bin. The listed bins of a row are the bins where the three linear
functions F_i(x) are not negative, an intersection of three half-lines, so they form one
interval. A search that passes over a bin failing only edges that improve in its direction can
still reach the interval, and a search never stops before the interval, because a bin that fails
an edge worsening in the search direction lies beyond every bin that passes that edge. So from
any start column in the box the two searches visit the whole interval, and each bin is visited
once.

The start column of a row only sets the cost. The first row starts at bx0. Each later row starts
below the first bin of the previous row whose lower neighbour is listed, which lands inside the
new row's interval whenever the two rows overlap. Without such a bin it starts below the first
listed bin of the previous row, and when that row had none, below the end of its longer search
(the left search counting its start bin, a tie going to the left end).

The right search can leap eight bins at once. When the bin eight to the right is in the box and
fails an edge with alpha >= 0, every bin up to it fails that edge too, since F of such an edge
does not fall to the right, so none of them is listed and the walk lands on the far bin. This
takes the first row, which starts at bx0, across the bins left of its interval at eight a cycle.

Each cycle the walk holds F at the current bin, at its left, right and lower neighbours and at
the bin eight to the right, so the end of a search, a leap and the next row's start are known
ahead and the bin that ends a search is never visited. Two further sets are saved: the bin right
of the start (taken at the start bin, for the jump back after the left search) and the next
row's start.

.. list-table::
   :header-rows: 1

   * - move
     - next bin
     - value of the new bin
   * - left
     - x - 1
     - left neighbour
   * - right
     - x + 1
     - right neighbour
   * - jump
     - start + 1
     - saved right of the start
   * - row, near
     - (x, y + 1)
     - lower neighbour
   * - row, saved
     - (saved column, y + 1)
     - saved start of the next row
   * - leap
     - x + 8
     - bin eight to the right
   * - done
     - next item
     - from prep 4

Every new value is a held value, or a held value plus or minus a step, formed before the move
is known. The walk forms the set of each move (the five values with their signs) ahead of the
decision and picks one set by the move, so the decision only selects. The two saved bins keep
their neighbours and their far value.

Cycle accounting
----------------

A visited bin costs one cycle, and moves between rows, the jump back and a leap cost nothing
extra. A row whose start lies inside its interval costs exactly its listed bins. Extra cycles
come from rows whose start falls outside the interval: the bins between the start and the
interval, an eighth of them where the walk can leap, mostly in the first row and near the
vertices. The next item enters the walk in the cycle after the last visit, so a triangle of one
bin and a pass end item each cost one cycle. An item taken at the input visits its first bin in
the fifth cycle after.

The unit testbench measures listed bins over cycles, from the input handshake to the last ref
taken with the output never stalled, for 20 triangles listed in 1,000 bins or more on each of
four grids. The specification asks for 0.9 at least.

.. list-table::
   :header-rows: 1

   * - grid (bins)
     - bin size (pixels)
     - minimum
     - mean
   * - 64 x 64
     - 16 x 16
     - 0.983
     - 0.991
   * - 1,024 x 4
     - 16 x 16
     - 0.936
     - 0.982
   * - 16 x 256
     - 16 x 16
     - 0.982
     - 0.993
   * - 128 x 32
     - 32 x 16
     - 0.979
     - 0.990

These are the figures of ``make vunit UNIT=bin_walk`` with seed 1. Under the simulator
(``make unit UNIT=bin_walk``) the minimums are 0.984, 0.955, 0.974 and 0.979. Before the leap the wide
grid went down to 0.744, on triangles whose first row starts hundreds of bins left of its
interval.

Timing
------

F is 52 bits, kept as two 26-bit halves with the carry out of the low half held for one step and
added into the high half on the next, so no add in the loop is wider than 26 bits. Its sign is
the sign bit of the high half, flipped when the held carry ripples through every lower bit of
that half.

The signs of the five held sets are registered beside them, each taken from the value that is
loaded. So are the position tests (column at bx0, at bx1, at or left of the last leap column and
past the right limit, row at by1), formed from the next column and row. The move decision
therefore starts from flops and ends in the select of the next set. The step adds must stay ahead
of that select, and synthesis has moved them behind it twice. On earlier RTL, whose adds fed only
the select, ``make synth SYNTH_TOP=car_bin_top`` put the decision in front of a 26-bit carry chain
and missed by 78.8 ps. Each add now feeds its own sign as well. With the sets chosen in a case
statement, ``make synth SYNTH_TOP=car_bin_walk`` still timed the loaded values and signs from
``leftward_q`` through the decision and met the clock with only 79.8 ps at the worst endpoint.
The sets are therefore held in an array indexed by the move. Prep 2 forms the corner offsets
(41-bit differences) in split form, and prep 3 and 4 add them to E.

The split-form helpers (``car_bin_split_load``, ``car_bin_split_add``, ``car_bin_split_negative``
in ``car_bin_walk_pkg``) repeat the rasterizer's walked-value functions in ``car_coarse_pkg`` at
52 bits, split 26 and 26, instead of 50 split 25 and 25. A package function takes no width
parameter, and one copy at 52 bits would widen every add of the coarse walk loop, whose timing
and layout are closed, so the two copies stay.

Figures
-------

The unit is synthesized alone at the slow corner against ``syn/car_unit.sdc`` (2,500 ps clock,
ports at 500 ps) under the balanced goal. The binner's top is timed in ``bin_synthesis.rst``.

.. list-table::
   :header-rows: 1

   * - target
     - WNS (ps)
     - TNS (ps)
     - worst endpoint slack (ps)
     - area (um^2)
     - cells
     - flops
   * - ``make synth SYNTH_TOP=car_bin_walk``
     - 0
     - 0
     - 384.9
     - 4,563.0
     - 30,282
     - 7,196

The worst endpoints are the registered signs, from the value at the first bin through a 26-bit
add and the sign test (384.9 ps), and in the loop from the held values and steps (445.5 ps). The 100
worst endpoints end at 573.0 ps, most of them the output queue's head from ``ref_ready_i``. The
earlier case statement, which loaded the five values and their signs in every arm, gave 407.1 ps
at the worst endpoint and 4,563.7 um^2. Flops take about half the area: the walk holds thirteen
sets of three 53-bit values and five sets of signs, and the four prep stages each carry the
triangle's fields.

Earlier runs of the same synthesis missed the clock. With two prep stages the first bin's value
(a three-term 52-bit sum) and the offsets straight from the input missed by 117.0 ps. Four prep
stages with the split-form sums missed by 37.0 ps on the offsets' sign tests in prep 2. With
those signs registered a stage earlier, the loop missed by 67.9 ps, because it added the steps
after the move select. Forming every neighbour from held values ahead of the select cleared it,
with 40.8 ps at the worst endpoint (3,612.4 um^2) before the leap was added. With the leap the
unit alone had 9.2 ps (4,365.4 um^2), and the binner's top missed in the walk, as described
under Timing.

Verification
------------

The unit testbench (``dv/unit/bin_walk``) builds each triangle item from random snapped vertices
with its own model of the interface specification: edge functions, orientation, pixel box, the
grid clip, the bin box and E at the first bin's top-left subpixel, on 64-bit integers. Its
expected listing tests every bin of the box at its four corners. It checks:

- every ref names a bin the model lists for its triangle, each such bin exactly once,
- refs of a triangle come after every ref of the triangles before it, and a pass end after every
  earlier ref, with zero in its other fields,
- one unlisted count per triangle, in order, equal to the box's bins less the model's listed
  bins,
- output stability under backpressure (an assertion in the unit), a cycle watchdog and a
  no-progress watchdog,
- the rates above, failing on any measured triangle below 0.9 or on a grid with fewer than five
  triangles of 1,000 bins or more.

The stimulus covers every bin size pair (16 to 256 pixels in x and y, 64 by 64 bins or fewer),
40 random grids including one-row and one-column grids of 1,024 bins, small, large, guard-band
sized and sliver triangles, vertices on bin corners and one subpixel off them (edges on bin
boundaries), triangles with no listed bin, pass end items, input gaps and output backpressure
down to 30%. The test checks 3,780 triangles and 1.2 to 1.4 million refs, depending on the
simulator. It passes under the
simulator (``make unit UNIT=bin_walk``) and under Verilator (``make vunit UNIT=bin_walk``).
Line and branch coverage has not been collected.

The following deliberate test bugs were each applied to a copy of the RTL outside the repository
and run with ``make vunit``'s build and seed 1, on the RTL with the leap. They are not part of
the design.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - result
   * - left search stops on edges that worsen to the right
     - caught
   * - listing ignores the third edge
     - caught
   * - corner offset in y dropped
     - caught
   * - unlisted count misses the last visited bin
     - caught
   * - jump takes the value two bins right of the start
     - caught
   * - leap over bins that fail an edge worsening rightwards
     - caught
   * - far value not moved on a step right
     - caught

Known limits
------------

- The first row starts at bx0 and leaps only to the right, and the left search never leaps, so a
  row whose start lies far right of its interval visits every bin between them. The front end
  could pass the top vertex's column, at the cost of a field in ``car_bin_tri_t`` and a multiply
  for E there.
- The rates were measured on random triangles of four grids. No shape was searched for the
  worst rate.
- Verilator's ``-Wall`` lint reports unused parameters and one width warning in
  ``car_bin_pkg.sv``, which ``rtl/car_lint.vlt`` does not waive yet. The unit itself lints clean
  with and without ``SYNTHESIS``.
