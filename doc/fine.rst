Fine rasterizer
===============

``car_fine`` takes tile items from coarse and sends quad items to the issue point. Each cycle it
runs sixteen coverage tests of three edges on one step of the current tile, and in parallel it
sends one quad from an earlier step. A step is a 4x4-pixel block (four quads) in 1x mode and a
single quad in 4x mode. The unit is split into ``car_fine_walk`` (tile register, offset tables,
step order), ``car_fine_test`` (the tests) and ``car_fine_pack`` (quad buffer, quad-origin
values, last-quad hold, output register). Their records are in ``car_fine_pkg``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - register
     - work
   * - input
     - ``in_q``, ``spare_q``
     - skid buffer, ``tile_ready_o`` from a flop, radix-4 digits of the sample offsets, copies
       of alpha and beta for the products
   * - products
     - ``u_walk.prep_q``
     - coefficient times the four sample offsets in two parts split at bit 17, step mask, first
       step, biased E, three times alpha and beta, and the row and column terms of the first step
   * - walk
     - ``u_walk`` tile register
     - per-tile offset tables and clip masks on load, then one step a cycle with the row and
       column bases of the step held in ``row_sel_q`` and ``col_sel_q``
   * - test
     - ``u_test.step_q``
     - upper parts of the sample sums, sixteen sign checks, clip, quad coverage masks
   * - group buffer
     - ``main_q``, ``next_q``
     - holds the quads of one step, sends one a cycle
   * - emit
     - ``emit_q``
     - E and A-hat at the quad origin in carry-save form, evaluation offsets
   * - hold
     - ``hold_q``
     - E and A-hat resolved, waits for the next item to set ``last``
   * - output
     - ``out_q``, ``skid_q``
     - registered ``quad_o``, with a skid so that the stall enable inside is a flop

Everything from the group buffer onward moves on one enable, which is low while the output skid
is full.

Test schedule
-------------

The walk turns ``quad_mask`` into a step mask when it loads a tile. In 4x mode the step mask is
``quad_mask`` itself. In 1x mode block (bx, by) is a step when any of its four quads is in the
mask, and the step is named by its top-left quad (2 bx, 2 by). Steps are taken lowest index
first. A primitive tile whose step mask is empty still takes one step with no test enabled,
because that step may carry the end of the primitive. A token or end item also takes one step.

A sample at (ox, oy) subpixels from the tile origin passes edge i when
E_i + alpha_i ox + beta_i oy >= 0 after we subtract one from E_i on every edge that is not
top-left. We split ox into the step origin (512 times the quad column) and an offset inside the
step, and the same for oy. On tile load the walk forms:

- eight column offsets alpha_i dx_k and eight row offsets beta_i dy_k per edge,
- four column bases 512 c alpha_i and four row bases E_i - bias_i + 512 r beta_i per edge.

The products stage forms alpha_i and beta_i times the four offsets m_b (dx_k without its
pixel-pair term, below). The input stage recodes each m_b into five radix-4 digits from -2 to 2
and registers their selects, one copy per edge. Each product is then five rows of a select and
an inversion, reduced to two rows by three levels of full adders. The two rows are added in two
parts on either side of bit 17, and the carry out of the low part is kept, so no carry chain in
a product is longer than 18 bits. On load the tile register adds the two parts and the
pixel-pair term. The products stage also forms the step mask and the first step,
E_i - bias_i, 3 alpha_i and 3 beta_i, and alpha_i and beta_i times the column and row of the
first step, so that each row base costs one add on load.

The tile register keeps the row base and the column base of the current step (``row_sel_q``,
``col_sel_q``). They are loaded with the tile for its first step and reloaded from the row bases
and from alpha_i when the next step is picked, so the step select sits before these registers.
On each step the walk adds the low 20 bits of the row base to those of the eight row offsets, and
the same for the columns, with no select in front of the adds. The upper parts of base and
offset travel apart, so no long carry crosses the step register. The test stage adds the upper
parts with the three carries and looks at the sign, 48 times.

Every sample of a tile lies less than 2^36 from the tile origin in E, because alpha and beta are
below 2^24 in magnitude and a sample is at most 2047 subpixels from the origin in x and in y. The
products stage therefore clamps E to 38 bits (an E beyond the range becomes the largest value of
its sign) before it takes off the bias. The clamp keeps the sign of every sample sum, and the
sums fit in 39 bits (``CarFineSumW``). The exact E travels on in the tile context for emission.

Slot k = 4a + b holds these offsets, in subpixels from the step origin:

.. list-table::
   :header-rows: 1

   * - mode
     - dx_k
     - dy_k
   * - 4x
     - 256 a + sx[b]
     - 256 a + sy[b]
   * - 1x
     - 256 (2a + b mod 2) + 128
     - 256 (2a + b div 2) + 128

Test t always adds row slot 4 (t div 8) + t mod 4 to column slot 4 ((t div 4) mod 2) + t mod 4.
With the table above, test t is sample t mod 4 of pixel t div 4 in 4x mode, which is coverage
bit t. In 1x mode it is pixel t mod 4 of quad t div 4 of the block, which becomes bit 4 (t mod 4)
of that quad. The wiring of the tests is therefore the same in both modes.

Each test is enabled when its pixel lies inside the clip rectangle and its quad is in
``quad_mask``. On an accepted tile the sign checks are ignored and the enables alone give the
coverage. A quad whose coverage is zero is dropped.

Emission
--------

The group buffer has two entries. ``main_q`` is the step whose quads are being sent, lowest quad
first. ``next_q`` takes the following step while ``main_q`` is busy, so the tests run up to one
step ahead of emission. A step without coverage is written with its valid bit low, so it costs
the test stage one cycle and never reaches the buffer, unless it ends a primitive. The test
results only drive data bits and that valid bit, and no ready signal, which keeps the test adders
off the stall path.

The emit stage reduces E plus gated copies of 512 alpha, 1024 alpha, 512 beta and 1024 beta to
carry-save form by three rows of full adders, and A-hat with its five operands the same way. Both
are resolved on the way into the hold register. The upper 45 bits of A-hat are formed for both
carries out of the lower 45 and picked by the carry, so no add is longer than 45 bits. The
evaluation offset of a pixel is the center, except in 4x mode where a pixel with one to three
covered samples takes the pattern position of its lowest covered sample.

Last-quad hold
--------------

A primitive ends on the last step of the tile marked ``last``. The group buffer marks the final
quad of that step, when it has one, as the last quad of the primitive. When the step has no quad
it becomes a close marker instead.

The hold register keeps one item. A quad that is not known to be the last waits there until the
next item arrives:

- another quad of the same primitive sends the held quad with ``last`` low,
- a close marker sends the held quad with ``last`` high, and the marker itself is dropped,
- a close marker with no held quad of its primitive becomes an end item with the slot.

A known last quad, a token and an end item leave the hold register on the next free cycle
without waiting. Every item therefore takes one cycle in the hold register, and a primitive
ending without a quad in its last step adds no cycle at the output. Token and end items carry
zeros in every field but ``kind`` and, for end items, ``slot``. An end item has ``last`` low.

Cycle accounting
----------------

With ``quad_ready_i`` high:

.. list-table::
   :header-rows: 1

   * - case
     - cycles
   * - fully covered tile, 1x or 4x
     - 16, one quad each
   * - 4x quad in the mask without coverage
     - 1 with no output
   * - 1x block in the mask without coverage
     - none while the group buffer is busy, else 1
   * - primitive tile with an empty mask
     - 1 in the walk
   * - token or end item
     - 1 output cycle each
   * - change of tile or primitive
     - none

On partly covered triangles in 4x mode the only loss is the empty quads in coarse's mask, one
cycle each. The "Rate of partly covered tiles" section of the coarse note gives the figures
measured by ``make top TEST=perf_large``. In those runs fine waited for a tile only at the start
of each run.

A quad passes eight registers, from ``in_q`` to ``out_q``, and may wait in the hold register
for the next item. The product register is an elastic stage, so the walk loads the next tile in
the cycle after the last step of the current one, as before.

Verification
------------

``make unit UNIT=fine`` and ``make vunit UNIT=fine`` run ``car_fine_tb``. Its model is written
from the interface specification ("Sample positions", "Fill rule and coverage", "Evaluation
position") and evaluates every sample as alpha X + beta Y + gamma at absolute subpixel
positions, with A-hat formed as W times E at the quad origin in 128-bit arithmetic. The
testbench sends every tile of the clipped box, with ``quad_mask`` all ones or the exact set plus
random extra quads, and ``accept`` on part of the tiles whose samples all pass. It checks the set
of quads of each primitive with every field of each quad, one ``last`` or one end item per
primitive, and the order of primitives and tokens. In simulation the walk also checks every
offset product of a primitive tile against a multiply (``walk_products_a``).

The runs contain:

- a rate phase of eight triangles, each clipped to four fully covered tiles, alternating 1x and
  4x, with no input gap and an always-ready sink (512 quads must leave in 512 consecutive cycles),
- closed fans around a sample position, with spokes that pass through further sample positions,
- pairs of one-subpixel-wide slivers on either side of an edge through sample positions,
- random triangles with random clip rectangles, tiles at the far corner of the screen, vertices
  on sample positions, random patterns, tokens and end items, with random input gaps and output
  backpressure.

Results on seed 1:

.. list-table::
   :header-rows: 1

   * - check
     - result
     - target
   * - rate phase, ``make unit UNIT=fine``
     - 512 quads in 512 cycles
     - one quad a cycle, 16 cycles a full tile
   * - the same, ``make vunit UNIT=fine``
     - 512 quads in 512 cycles
     - one quad a cycle, 16 cycles a full tile

Seeds 2 to 5 (``make unit UNIT=fine SIM_SEED=n PLUSARGS=+seed=n``) pass on the current RTL with the same rate
phase result, and ``make vunit UNIT=fine`` gives the rate row above on it too.

For fans and sliver pairs the testbench counts the coverage of every sample over the group. No
sample may be covered twice, and the shared vertex and every sample on a shared edge must be
covered once.

Timing
------

The unit is synthesized alone at the slow corner against ``syn/car_unit.sdc`` (2,500 ps clock,
ports at 500 ps) under the balanced goal, which trades slack beyond the clock into area.

.. list-table::
   :header-rows: 1

   * - target
     - WNS (ps)
     - TNS (ps)
     - worst endpoint slack (ps)
     - area (um^2)
   * - ``make synth SYNTH_TOP=car_fine``
     - 0
     - 0
     - 112.2
     - 10,451.9

The balanced goal builds each path only as fast as its own layout estimate needs, and on long
carry chains that estimate was 4 to 8% more optimistic than the timing report. We therefore keep
every carry chain short enough that its smallest form meets the clock in the report: E is clamped
to 38 bits for the tests, the walk adds only the low 20 bits of each sample sum and the test stage
the rest, and E and A-hat at the quad origin are resolved a stage after their carry-save
reduction. The margin is small and moves with unrelated edits, because synthesis spends any
extra slack on area. The worst endpoint is ``u_pack.next_valid_q``, from the step register of the
test stage.

In the whole design the products stage of the walk missed the clock by 15.1 ps (first-step terms)
and, after that was fixed, by 24.7 ps (E less its bias). Both start at the tile register. We
changed the stage so that no carry chain waits for a decision made in it:

- The first-step terms select among 0, 1, 2 and 3 times alpha and beta by the first-step column
  and row, in place of a multiply. The triple is added in parallel with the first-step search.
- E less its bias is formed for the clamped and for the saturated E side by side, and the range
  check of the clamp only selects between them.

Alone, the first-step terms went from 161.5 to 257.4 ps of slack and the biased E from 116.2 ps
to above 334.4 ps (not among the 100 worst endpoints). In ``make synth`` of the whole design the
unit's worst endpoint is then at +68.2 ps, in the sample-offset products (``u_walk.col_part_q``).

With the unit unchanged, that slack later wandered between +68 and -58 ps from run to run, with
``u_walk.row_part_q`` as the worst endpoint. The path started at the ``msaa4x`` and pattern bits
of ``in_q``, which drove 57 gates and then several more nets of 15 to 41 loads before the carry
chain of an array multiplier. Synthesis leaves the buffering of such nets to layout, so its own
estimate missed their delay. We rebuilt the products:

- The input stage recodes the offsets into radix-4 digit selects, registered once per edge.
- Each product is five select rows, three levels of full adders and two adds of at most 18 bits.
- The products take alpha and beta from a copy in the input stage that loads on primitive tiles
  only. Without a copy each alpha bit of ``in_q`` drove 40 more gates, and ``u_walk.alpha3_q``
  fell to +50.8 ps in the whole design. Synthesis merges a copy that loads with ``in_q``.

Alone, ``u_walk.row_part_q`` went from 222.3 to 367.1 ps of slack and ``u_walk.col_part_q`` from
211.5 to 359.2 ps, and the area grew by 4.3%. Synthesis still merges the three copies of the row
selects into one, which then drives 81 gates. In ``make synth`` of the whole design no endpoint
of the unit is then among the 100 worst, which reach +94.2 ps. That run misses the clock by 37.9 ps, on endpoints in ``car_setup`` only
(``u_setup.u_weight``, from ``term_w_q``).

Before the rework the unit missed the clock by 12.3 ps under the balanced goal (10,283.5 um^2),
on the high half of the A-hat add into ``hold_q``. Unit runs of the same synthesis during the
rework recorded these steps:

- carry-save emit with E and A-hat resolved into the hold register moved the miss to the 52-bit
  sums from the walk to the test stage (-63.1 ps),
- carry-select sums in the walk and the test stage made that worse (-122.8 ps),
- the 38-bit clamp of E reduced it to -34.0 ps, and splitting the sums at the step register
  cleared it,
- plain adds in place of the carry-select sums of the hold stage missed by 73.7 ps there.

Known gaps:

- Because ``accept`` is only set where it is true, the testbench cannot tell an accepted tile
  that is expanded without tests from one that is tested.
- A quad outside ``quad_mask`` never holds a covered sample in this stimulus, so dropping the
  mask from the test enables goes unnoticed.
- Reset in mid-traffic and a random initial state are not run by this testbench.
- The rate phase measures fully covered tiles only. The rate on partly covered triangles is
  measured by ``make top TEST=perf_large``.
