Coarse rasterizer
=================

``car_coarse`` turns each triangle record into the 8x8-pixel tiles that can hold a covered
sample. It walks the tile box one tile a cycle on exact integers, tests every visited tile at the
corners of its sample box, and sends each surviving tile with its quad mask, its trivial-accept
flag and exact E and A-hat at its origin. Tokens pass through in order.

The unit is a straight pipeline with one loop, the walk. Every stage moves on one enable
(``advance``), which is low only while the hold register must emit and the output register is
full. The stages before the walk are elastic, so they keep filling while the walk is busy with a
large triangle.

.. list-table::
   :header-rows: 1

   * - stage
     - file
     - work
   * - input
     - ``car_coarse.sv``
     - registered skid buffer, ``tri_ready_o`` from a flop
   * - products
     - ``car_coarse_prep.sv``
     - alpha and beta times the sample box edges and the sample offsets, in two parts each; signs
       of alpha and beta, which pick the far and near edges
   * - corners
     - ``car_coarse_prep.sv``
     - edge terms at the reject and accept corners, at each sample and at the pixel box corner
   * - sums
     - ``car_coarse_prep.sv``
     - walked value at the first tile, offsets of E and the accept corner, best sample
   * - start
     - ``car_coarse_prep.sv``
     - offsets of the four quad rows
   * - walk
     - ``car_coarse_walk.sv``
     - one visited tile a cycle
   * - edge values
     - ``car_coarse_test.sv``
     - low half of E, held A-hat carries added into their parts, accept sums and quad row sums
   * - quad tests
     - ``car_coarse_test.sv``
     - high half of E, A-hat carries between parts, sixteen quad tests per edge, mask and accept
   * - hold
     - ``car_coarse.sv``
     - keeps one item back until its ``last`` flag is known
   * - output
     - ``car_coarse.sv``
     - output register

``car_coarse_pkg.sv`` holds the stage records, the walked-value and split-accumulator functions,
and the wide sums that the fine rasterizer uses too. The files
must be compiled in the order package, prep, walk, test, top.

Walked value
------------

The walk does not carry E. For each edge it carries the value at the tile's reject corner, with
the fill-rule bias already taken off:

F_i = E_i + alpha_i ox_i + beta_i oy_i - bias_i

Here (ox_i, oy_i) is the corner of the tile's sample box where E_i is largest (x1 + 1792 for
alpha > 0, else x0, and likewise in y), and bias_i is 0 for a top-left edge and 1 otherwise. A
tile is rejected exactly when some F_i is negative, so the reject test inside the loop is the OR
of three sign bits. A step changes F by the same amount as E, because the corner choice does not
depend on the tile.

Everything else is a constant offset from F, formed once per triangle in the prep stages:

.. list-table::
   :header-rows: 1

   * - result
     - offset added to F
     - test
   * - E at the tile origin
     - bias - reject corner
     - exact value
   * - accept, per edge
     - accept corner - reject corner
     - sum >= 0
   * - quad (0, qy), per edge
     - quad reject corner - tile reject corner + 512 beta qy
     - sum >= 0
   * - quad (qx, qy)
     - the quad (0, qy) sum plus 512 alpha qx
     - sum >= 0

The quad test does not use the corner of the quad's sample box. It uses, for each edge, the best
sample of the quad, the one where E is largest. We reach it in two steps. The box's reject corner
lies 1536 subpixels (six pixels) before the tile reject corner on an edge whose coefficient is
positive, and on it otherwise. From there, ``to_sample`` moves the test to the best sample of a
pixel. In 4x that is the pattern position maximizing alpha sx + beta sy, and the offset is that
value less the box corner's, which is zero or negative. In 1x the only sample is the pixel center,
so ``to_sample`` is zero. The best sample depends only on alpha and beta, never on the pixel, so
``to_sample`` is one constant per edge and triangle.

Quad mask bit 4 qy + qx is the AND over the three edges of the test "some sample of this quad
passes the edge, fill-rule bias included". Every quad with a covered sample has its bit set, but
a set bit does not guarantee a covered sample, because different edges may pass at different
samples. For an accepted tile the mask is forced to all ones, which the quad tests give anyway. A
tile is sent when it is not rejected and its mask is not zero. Coarse clips nothing. The tile box
already comes from the clip rectangle, and fine clips pixels.

Walk order
----------

Rows are walked from tiles.y0 down to tiles.y1. A row starts at its start column and searches
left, start tile included, then continues right of the start. The left search stops at tiles.x0
or at the first tile rejected by an edge with alpha >= 0. The right search stops at tiles.x1 or at
the first tile rejected by an edge with alpha <= 0. Such an edge only gets worse further that
way, so every tile beyond the stop is rejected too, and the surviving tiles of a row (one
interval) are all visited from any start column.

The first row starts at tiles.x0. The next row starts below the first tile of the current row
that was not rejected. When a row has none, it starts below the end of the longer search, the
left search counting its start tile and a tie going to the left end.

The walk keeps three sets of F and A-hat: the current tile, the tile right of the start (saved
while the start tile is visited) and the start of the next row (saved at the first surviving
tile, or at the end of the left search while the row has none). Each cycle it forms the three
neighbours of the current tile (left, right, down) and picks the next value from those and the
two saved sets:

.. list-table::
   :header-rows: 1

   * - move
     - next tile
     - next values
   * - left
     - x - 1
     - F minus the x step
   * - right
     - x + 1
     - F plus the x step (also the jump when the start tile ends the left search)
   * - jump
     - start + 1
     - saved right values
   * - row, near
     - (x, y + 1)
     - F plus the y step
   * - row, saved
     - (saved column, y + 1)
     - saved row values
   * - done
     - next triangle
     - from the prep stages

Cycle accounting
----------------

A visited tile costs one cycle, including the jump back to the right of the start and the move
to a new row. The walk takes the next triangle in the cycle after the last visit of the current
one, so a triangle whose box is one tile costs one walk cycle and a token one cycle. An item
taken at the input reaches ``tile_o`` about ten cycles later.

On a far-corner triangle every empty row after the first starts where the previous row's
longer search ended, next to the covered corner. It costs one cycle when the start tile closes
both searches and two when the other side needs one more tile.
The figures below were measured by ``make unit UNIT=coarse`` with seed 1, and ``make vunit UNIT=coarse``
gives the same:

.. list-table::
   :header-rows: 1

   * - case
     - result
   * - (2100,-100), (-100,2100), (2100,2100), clip 0 to 1023
     - 286 cycles from input to the last tile, 128 rows, first row 128 cycles, worst empty row 1
   * - the same mirrored in x, (-1077,-100), (1123,2100), (-1077,2100)
     - 281 cycles, first row 2 cycles, worst empty row 2
   * - (32767,3), (3,32767), (32767,32767), clip 0 to 16383
     - 4105 cycles, 2048 rows, no tile sent (one end item), worst empty row 1
   * - 300 one-tile triangles offered back to back, sink always ready
     - 310 cycles, against the specification's limit of three cycles a triangle
   * - 300 tokens back to back
     - 310 cycles

Last flag and end items
-----------------------

The hold register keeps the newest sent tile of the open triangle. The next sent tile of the
same triangle pushes it out with ``last`` clear. When the walk's final visit of a triangle is not
sent, the held tile is marked last in place. When the final visit is sent, it enters the hold
register already marked. A triangle with no sent tile produces an end item instead (kind
``CarItemEnd``, its slot, every other field zero, ``last`` clear). Tokens leave with their slot
and every other field zero. None of this adds a bubble, because the hold register takes a new
item in the same cycle as it emits the old one.

Accumulators and timing
-----------------------

The loop path is a sign bit of F, a few gates of move decision and box-edge compares, a six-way
mux and one add. F is kept as two 25-bit halves with the carry out of the low half held for one
step, and A-hat as five 18-bit parts with a held carry into each of the upper four. A step adds
each part with the carry held from the part below on the previous step, and keeps its own carry
out for the next step. A subtract passes the inverted step with carry-in set on the lowest part,
so no step is negated. The sign of F is the sign bit of its high half, flipped when the held
carry ripples through every lower bit of that half, which is a wide AND rather than an add.

Outside the loop no carry chain is longer than 39 bits. Every offset added to F is below 2^36 in
magnitude: alpha and beta are below 2^24, and every corner and sample lies within 2047
subpixels of the tile's reject corner in x and in y. The edge-value stage adds each offset to the
low 39 bits of F, with the held carry as a third term, and checks the range of F (38 bits) beside
the add. When F is out of range the stage keeps the clamp value itself in place of the sum,
which has the same sign at every later test. E at the tile origin is added over two stages, the
low half in the edge-value stage and the high half with both carries in the quad-test stage.

A-hat is resolved over the same two stages. The edge-value stage adds each held carry into its
own part and keeps the carry out of the part and a flag that the part is all ones. The quad-test
stage forms the carries between parts by lookahead and adds them in. Neither stage ripples
through more than one part.

The prep stages multiply 13-bit and 12-bit parts of each coefficient by 8-bit box edges and
sample offsets, and pick the far and near products by the signs in the same stage. Each product
is written as one row per offset bit, reduced in carry-save form and added in three 7-bit
carry-select segments, because synthesis maps a plain multiply here to an array multiplier. The
corner stage reduces each corner sum (nine terms, 37 bits) and each sample value (four terms,
34 bits) in one carry-save tree. The sums stage compares the four sample values in six compares
side by side and subtracts the box corner from each, and forms F at the first tile and the
offsets of E and the accept corner. The start stage forms the quad row offsets from the best
sample and multiples of 512 alpha and beta. The sums of the corner stage and the quad row
offsets are added in 8-bit segments with a carry lookahead across them (``car_wide_add``), and
the other wide sums as carry-select adds in three segments (``car_wide_sum``).

The unit is synthesized alone at the slow corner against ``syn/car_unit.sdc`` (2,500 ps clock,
ports at 500 ps) under the balanced goal, which trades slack beyond the clock into area. The
whole design is synthesized against ``syn/car_top.sdc`` with the same clock.

.. list-table::
   :header-rows: 1

   * - target
     - WNS (ps)
     - TNS (ps)
     - worst endpoint slack in ``car_coarse`` (ps)
     - area of ``car_coarse`` (um^2)
   * - ``make synth SYNTH_TOP=car_coarse``
     - 0
     - 0
     - 206.8
     - 13,563.0
   * - ``make synth``
     - -58.1
     - -243.7
     - 89.9
     - 13,565.5

In the unit run the worst endpoint is the sums stage (``u_prep.sum_q``). The walk loop has
309.3 ps (on F), the edge-value stage 365.7 ps and the quad-test stage 368.5 ps. The A-hat
accumulator and the products, corner and start stages are not among the 100 worst endpoints,
which end at 391.8 ps.

In the whole design no endpoint of the unit fails. Its worst endpoints are the load enable of the
products stage (89.9 ps), which comes from the walk's start ready through the ready chain of the
prep stages. No other endpoint of the unit is among the 100 worst of the design, which end at
133.8 ps. The WNS and TNS of that row are those of the whole design, whose failing endpoints all
lie in the fine walk (``u_fine.u_walk.row_part_q``), a known issue outside this unit.

The balanced goal builds each path only as fast as its own layout estimate needs, and on long
carry chains that estimate was 4 to 8% more optimistic than the timing report. Its margin also
moves with unrelated edits, because synthesis spends any extra slack on area. We therefore
shorten the carry chains until their smallest forms meet the clock in the report with room to
spare, rather than until the report shows zero.

Before the first rework the unit missed the clock by 123.0 ps under the balanced goal
(11,568.0 um^2), in every prep stage, the walk loop (-28.6 ps) and the edge-value stage
(-23.6 ps). Unit runs of the same synthesis during the reworks recorded these steps:

- prep stages rebalanced with products in two parts and carry-select sums: the corner stage
  missed by 221 to 255 ps, most of it a sign select with a fan-out of over 100 in front of
  nine-term sums,
- signs picked in the products stage, the clamp narrowed from 43 to 38 bits and E added over two
  stages: -26.2 ps in the walk loop and -18.8 ps in the corner stage,
- F with a held carry cleared the walk loop, and sample values with the box corner subtracted a
  stage later brought the corner stage to -24.0 ps, on a sign flop with a fan-out of 73,
- the gated coefficients registered in the products stage cleared the unit alone, but the whole
  design missed by 142.7 ps in the start stage, on a sign flop with a fan-out of 42 in front of
  the quad row offsets, which the same gating in the sums stage removed,
- plain adds in place of the carry-select sums missed by 161.2 ps, and narrower compares and quad
  tests by 37.6 ps, so neither was kept,
- with A-hat in three 30-bit parts, resolved in the edge-value stage, the unit met the clock with
  57.5 ps in the walk loop (12,625.6 um^2), and the whole design missed by 58.5 ps at seven
  endpoints of the edge-value stage, on the resolve that rippled through all three parts,
- the resolve split over the two test stages moved the products stage from 108.8 ps to -45.0 ps,
  with a plain multiply of each coefficient part mapped as an array multiplier,
- products from offset-bit rows with a carry-select sum cleared the products stage
  (13,359.6 um^2), and 18-bit accumulator parts took the walk loop from 84.4 ps to 250.1 ps,
- the whole design then missed by 13.9 ps in the corner stage, where synthesis had rebuilt the
  carry-select sum into one chain of 31 full adders, with 265 ps or more in the unit run,
- segmented lookahead sums in every prep stage missed by 197.3 ps in the sums stage, where the
  compares of the best sample select the offsets, so only the corner and start stages kept them.

Rate of partly covered tiles
----------------------------

In 4x mode fine spends one cycle on every quad in the mask, covered or not, so the mask sets the
output rate of small triangles. We counted fine's cycles on the 4x, no-uv, 64 to 80 pixel phase of
``make top TEST=perf_large``, seeds 1 to 7, with temporary counters in a copy of the RTL. With a
mask from the quad's sample box, 274 to 324 quads per run had no coverage. With the best-sample
mask that fell to 97 to 122, plus 30 to 49 empty quads that end a triangle. Apart from three or
four cycles at the start of each run, these are the only lost cycles. Tile and triangle changes,
the last-quad hold and coarse keeping up cost nothing. The measured rate went from 0.891 to 0.909
to 0.950 to 0.959 quads a cycle, against the specification's 0.9. A test per pixel and edge would
remove about half of the remaining empty quads, at four times the quad comparators.

Verification
------------

The unit testbench (``dv/unit/coarse``) builds triangle records from random snapped vertices with
its own setup model and checks every output item. Its model tests each tile at all four corners
of the tile and quad sample boxes, finds the surviving tiles of a row from the three half-lines,
and compares the two methods on every box of up to 4,096 tiles. It checks:

- the sent tiles are exactly the model's (not rejected, mask not zero), each once,
- quad mask, accept, E and A-hat exact at each tile origin, and the copied triangle fields,
- exactly one ``last`` per triangle, or one end item when the model has no tile, and tokens in
  order,
- for up to 64 tiles per triangle, every sample: a covered sample implies the tile is sent and
  its quad bit set, and an accepted tile has every sample covered,
- output stability under backpressure, a cycle watchdog and a no-progress watchdog,
- the one-tile and token rates above, and for the review cases a cost of at most 3 cycles for
  every empty row after the first, read from the walk's row register.

Triangles are small, slivers, larger than the clip, spanning the guard band, one tile, on the
sample grid (so that E = 0 falls on samples and box corners), in 1x and 4x with random patterns,
with random input gaps and output backpressure down to 25%.

The testbench takes its seed from ``+seed=n`` and reseeds from it, so ``SIM_SEED`` alone does
not change the stimulus. On the current RTL, ``make unit UNIT=coarse`` passes with the default
seed and with ``PLUSARGS=+seed=2`` and ``+seed=3``, with the cycle figures above, and
``make unit UNIT=coarse_extra`` passes with seed 1. ``make vunit UNIT=coarse`` passes with the
default seed. Line and branch coverage has not been collected.

The following deliberate test bugs were each applied by hand to a copy of the RTL outside the
repository and run with seed 1. They are not part of the design. They were run on the RTL before
the earlier timing changes, so the held-carry bug refers to the former two-part accumulator, and
they have not been run again on the split walked value, the rebalanced prep stages or the
five-part accumulator.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - result
   * - left search stops on edges that worsen to the right
     - caught
   * - quad column 3 offset dropped
     - caught
   * - held A-hat carry dropped
     - caught
   * - last never marked in place
     - caught
   * - fill-rule bias dropped
     - caught (only after the sample-grid triangles were added)
   * - next row always below the current tile
     - caught by the mirrored corner case
   * - any-sent flag never set
     - caught
   * - skid buffer never fills
     - caught
   * - jump takes the wrong saved value
     - caught
   * - quad row 3 offset wrong
     - caught
   * - accept on any edge instead of all
     - caught
   * - clamp of F removed
     - caught (only after the guard-band triangles were added)
   * - carry of the 40-bit E add dropped
     - caught

Known limits
------------

- The sample-level check covers at most 64 tiles of a large triangle (the whole box when
  smaller), chosen at random plus sent tiles.
- The row-cost check reads ``u_walk.y_q``, ``u_walk.valid_q`` and ``advance`` by hierarchical
  name, so it must follow a rename.
- Every stage from the walk to the output carries a full copy of the per-triangle fields (about
  1,000 bits), which costs flops.
- ``advance`` is combinational from ``tile_ready_i`` and enables every stage after the input
  buffer.
- The ready of the prep stages is combinational from the walk's start ready back to the load
  enable of the products stage, which is the path of least slack of the unit in the whole design.
- Verilator's ``-Wall`` lint reports SYNCASYNCNET on ``rst_ni`` in ``car_coarse`` because of the
  assertions' ``disable iff``. It is clean with ``SYNTHESIS`` defined.
