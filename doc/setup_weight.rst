Setup weighting stage
=====================

``car_setup_weight`` takes the oriented triangles and tokens of the setup front end
(``car_edge_rec_t``), forms the weighted terms and the walk start values, writes both slot
records and sends ``car_tri_t`` to coarse. It is one in-order pipeline of fixed depth. Every item,
triangle or token, enters stage 0 and moves one stage per enabled cycle, so order is kept by
construction.

A stage holds only a valid bit, the item kind and, for a triangle, a context index. The
triangle's data lives in a context store with one entry per triangle in flight. The edge record
is written into the context on entry, and every shared unit writes its result into the context
of its triangle when the result arrives. A stage that feeds a unit reads the context named by its
index.

Files
-----

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``car_setup_weight_pkg.sv``
     - context ``csw_ctx_t``, kept edge fields ``csw_item_t``, entry record ``csw_entry_t``,
       working values ``csw_work_t``, vertex values, local widths, the edge phases, the depths of
       the integer units and the vertex and exponent helpers
   * - ``car_setup_weight.sv``
     - schedule, stage advance, issue of the shared units, W products and 2A reciprocal, store
       reads and checks
   * - ``car_setup_weight_entry.sv``
     - skid buffer, triangle interval and admission to stage 0
   * - ``car_setup_weight_out.sv``
     - last stage: ``tri_o``, both slot records and the slot write
   * - ``car_setup_weight_terms.sv``
     - the per-chunk copies of W and the W alpha, W beta and W E multipliers
   * - ``car_setup_weight_conv.sv``
     - FP32 of W alpha and W beta, and the deriv_exp of each set
   * - ``car_setup_weight_sums.sv``
     - the sums of W alpha and W beta, added and converted to qx and qy
   * - ``car_setup_weight_diff.sv``
     - the uv values of stages 1 and 2 and the uv differences
   * - ``car_setup_weight_lanes.sv``
     - the scaled W terms and the three derivative lanes
   * - ``car_setup_weight_store.sv``
     - the context store and the working store, with every write
   * - ``car_setup_weight_wprod.sv``
     - the three w products and their block normalization
   * - ``car_setup_weight_mul.sv``
     - pipelined unsigned-by-signed integer multiplier
   * - ``car_setup_weight_csa.sv``
     - carry-save reduction tree, also used by ``car_setup_edge``
   * - ``car_setup_weight_cpa.sv``
     - registered carry-select adder in 16-bit segments

They go into ``rtl/car.f`` after ``car_recip.sv`` and before ``car_setup.sv``, in the order pkg,
csa, cpa, mul, wprod, terms, conv, sums, diff, lanes, store, entry, out, then
``car_setup_weight.sv``. The
tag delay lines are ``car_delay``. The stores reach the top as packed arrays, and the top keeps the
read multiplexers (``ctx_at``, ``work_at``), so each shared unit gets only the fields it uses.
The vertex and exponent helpers shared by the files are in the package.

Pipeline
--------

Stage numbers count enabled cycles after the item entered stage 0. A shared unit takes phase p
of a triangle from stage s + p into its operand register, and its result for that phase is in the
context by the time the triangle reaches stage s + 1 + latency + p + 1. The FP32 latencies come
from ``car_pkg``, so the stage numbers below follow them. The values shown are for multiply 5,
add 5, int2fp 4 and reciprocal 11.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - anchor index (smallest w), three 24x24 mantissa products start, 2A to FP32 starts
   * - 1 and 2
     - operands of the four FP32 subtracts for the uv differences, one set a stage
   * - 2
     - common shift of the block normalization, from the exponent sums
   * - 3
     - block normalization of the w products to W0, W1, W2
   * - 4 to 6
     - operands of W alpha, W beta and W E, one edge a stage, into three shared multipliers
   * - 8 to 10
     - W alpha and W beta to FP32, one edge a stage
   * - 11
     - sums of W alpha and W beta compressed, then added and converted to FP32 (qx, qy)
   * - 13 to 15
     - largest exponent of the W terms built up, deriv_exp of each set written with the last edge
   * - 15 to 17
     - operands of the derivative lanes, W terms scaled by 2^-deriv_exp of the lane's set, three
       lanes of two FP32 multiplies and an add
   * - 29
     - last stage, which loads ``tri_o`` and the slot write registers

The reciprocal of 2A leaves ``car_recip`` at stage 15. The last stage is the latest of all
result stages, computed in the RTL from the latencies. With the sink ready a triangle accepted in
cycle c is on ``tri_o`` from cycle c + last stage + 2, which is c + 31 for these latencies.

The derivative lanes start once all three FP32 terms are in the context, so they can pick j and k
by the anchor. Phase p, lane l forms value 3p + l of the eight constants, in the order gx_u,
gy_u, gx_v, gy_v of set 0, then of set 1. The last slot of phase 2 is idle.

The subtracts work set 0 (du_j, du_k, dv_j, dv_k) in phase 0 and set 1 in phase 1. Units 0 and 1
subtract u at the anchor and units 2 and 3 v at the anchor, so each pair reads one base register.
Differences of a disabled set are computed from whatever the edge record holds, give that set a
deriv_exp of zero and are replaced by zero when the slot record is assembled. Phase 0 also writes
u and v at the anchor of both sets into the context.

Depth needs no difference here. z_1 - z_0 and z_2 - z_0 can leave the FP32 range when the z values
lie near its top, so the three z values go into the bary slot record unchanged and ``car_bary``
forms the depth from the shares e_i z_i (Arithmetic, section Barycentrics and depth).

Context store
-------------

We keep three stores, sized by how long their values are needed:

.. list-table::
   :header-rows: 1

   * - store
     - entries
     - contents
     - index
   * - ``ctx_q``
     - 10
     - edge fields read after entry (``csw_item_t``), anchor and anchor uv, W alpha, W beta,
       A-hat, deriv_exp per set, qx, qy, 1/(2A), du and dv
     - context index
   * - ``work_q``
     - 5
     - W products, FP32 W terms, exponent maxima, derivative constants
     - context index modulo 5
   * - ``vertex_q``
     - 2
     - u and v of the three vertices
     - low bit of the context index

The entry takes the next context index for every triangle. Triangles are at least three stages
apart, so at most ten are in the 30 stages, and when a new triangle takes an index the triangle
ten ahead is at the last stage or beyond. Working values are written no earlier than the issue of
their first unit and read at most fifteen stages later, so five entries are enough. The vertex
values are read only in stages 1 and 2. Each bound is checked at elaboration from the stage
numbers.

Only fields that a later stage reads are stored. The entry turns the edge record into
``csw_entry_t``, which keeps the item kind as one bit and drops gamma, the cull mode, the winding
bit and the draw's copy of msaa4x. The front end has already applied the last three, and W gamma
is formed only by the A-hat check, so gamma is kept in simulation only, beside the skid buffer and
per context. The context then holds ``csw_item_t``, the fields read after stage 0, and w, 2A and
the uv values stay in the registers of the stages that read them.

``make synth SYNTH_TOP=car_setup`` writes ``removed.txt`` with the fate of every register bit of
the RTL. Before this change it listed 8,302 bits that nothing reads or that are constant by the
text, 7,440 of them in ``ctx_q`` and 149 in the skid buffer, and 99 more that are constant from
any state, mostly the top bits of partial products. Copies that synthesis merged included the
stage 0 w beside the w product operands (93 and 69 bits) and the second base operand of each
pair of subtracts (64 bits). After it, no register of the files of this stage is unread or
constant, and the one copy left is deliberate: the second fraction register of each w (69 bits,
below). The other bits left in the list lie in the shared blocks (``car_fp_add``,
``car_fp_mul``, ``car_int2fp``, ``car_recip`` and the last valid bit of each tag delay line), 91
unread, constant or of no effect, and in ``car_setup_front`` and ``car_setup_edge`` (506 unread, 8 constant).
``ctx_q`` keeps all of its 18,190 bits.

Neither ``ctx_q`` nor ``work_q`` has a power-of-two size, so every read compares its index with
each entry and ORs the entries it selects. An index without an entry reads zero, where an indexed
read would give X in simulation and an arbitrary value after synthesis. A ``work_q`` read compares
the context index with c and c + 5 for entry c, so the modulo subtract sits only on the write
side. The per-edge fields read by phase (W products, alpha, beta and E) are selected the same way,
and phase 3 reads zero. Under the balanced goal, ``make synth SYNTH_TOP=car_setup`` went from
108.7 ps to 122.9 ps of slack at the slow corner and from 191,547 to 191,672 cells with this
decode.

Stores, operand registers and delay lines have no reset and load only for a valid triangle.
Valid bits, the kind bits, the context counter, the skid buffer flag and the output valid are
reset.

Sharing
-------

The entry admits a triangle only when neither stage 0 nor stage 1 holds one. Any three
consecutive stages therefore hold at most one triangle, which is what lets a unit fed from
stages s to s + 2 serve one edge a cycle. The input rule (``edge_ready_o`` low for two cycles
after a triangle) already gives this spacing while nothing stalls. The entry check restores it
after a stall, when a triangle held in the skid buffer could otherwise follow the previous one
too closely, and it then inserts bubbles. Tokens are never held back by it.

Every shared unit has an operand register in front of it. The phase select picks the context
index first and then reads one context, so the unit itself starts from flops.

Shared units, each used once per phase of a triangle:

- three 40-bit by signed multipliers (W alpha 25 bits, W beta 25 bits, W E 50 bits), built from
  8x8 partial products
- two int2fp of 65 bits, four FP32 adders for differences
- three lanes of two FP32 multipliers and one FP32 adder

Used once per triangle: three 24x24 mantissa multipliers, two 67-bit sums with their int2fp, and
the int2fp and reciprocal of 2A. We keep the three mantissa products in parallel rather than
sharing them, because sharing would delay W, and with it every later result, by two stages.

Integer arithmetic and timing
-----------------------------

Under the balanced goal, synthesis maps an adder or the final add of a multiplier as a ripple
chain wherever its estimate shows slack, so the integer stages hold no product wider than 8x8
and no add wider than a 16-bit segment with its select chain.

A multiplier has three stages. The first forms partial products of the unsigned operand and the
bit pattern of the signed one, 8x8 for both the weighted terms and the mantissa products. Each
partial product register is as wide as its product, so the narrow top chunk of a 25-bit alpha
(one bit) or a 50-bit E (two bits) leaves no constant bits. With
12x12 products the first stage of the W E multiplier missed the clock by 125 ps under the
balanced goal. A negative signed operand b adds (~a + 1) shifted by its width, carried as two extra rows. The
second stage reduces all rows with 3:2 compressors to a sum and a carry vector. The carry
register holds only the bits that the tree can set, found at elaboration by following the
lowest and highest bit of every row through the compressor levels, and ``carry_bits_a`` checks
that the others are zero. The third adds
them in 16-bit segments that each compute both carry-ins, and the segment carries only select.

The mantissa multipliers take their operands from their own pair of fraction registers, loaded as
the item enters, so each w fraction is held twice, and the anchor compare reads the sign, the
exponent and the first copy. w is not kept in the context store. Synthesis merges the two copies,
but the structure still matters to it. With a single register for multipliers and compare,
``make synth SYNTH_TOP=car_setup`` built a shared decode of high fan-out in front of the partial
products, which its estimate took as buffered, and the report missed the clock by 29.8 ps. With
the pairs the same run meets it, with 126.8 ps at the worst endpoint.

The three weighted-term multipliers take W from their own copies, one for every 8-bit chunk of
alpha, beta or E (4, 4 and 7 copies of 40 bits). A copy is loaded as zero when its chunk is zero,
which leaves the partial products unchanged. Identical copies would be merged by synthesis into
one register that drives every partial product of all three multipliers. That register and the
operand recoding behind it missed the clock by up to 69 ps in ``make synth``. A single extra
term register still holds W for the correction rows of a negative operand, and an assertion in
the multiplier checks that every copy is either W or zero beside a zero chunk. With one copy per
multiplier, cleared when its whole operand is zero, the W E partial products kept only 72 ps of
slack in ``make synth SYNTH_TOP=car_setup``, so we split per chunk.

The normalization is split over two stages. Stage 2 takes the largest exponent sum E and forms
each base shift E + 7 - e_j - e_k, with flags for a base of 47 and of 48 or more. Stage 3 then
knows the largest lead, which is E plus one when a product with exponent sum E has its top bit
set. It shifts each 48-bit product right by its base and by that one more bit, giving zero from
a total shift of 48 or more.

The sums of W alpha and W beta for qx and qy are compressed in their own stage and added in the
next, so CswSumLat is 2. The rows are sign-extended 65-bit terms, so the compressor register
keeps 65 bits of the sum and bits 65 to 1 of the carry, and the adder extends them again.

W gamma has no reader after the tile-origin A-hat is formed, so it is not built in hardware. The
A-hat cross-check forms it in simulation only, in the cycle the three products of an edge arrive.

The stage is synthesized alone at the slow corner against ``syn/car_unit.sdc`` (2,500 ps clock,
ports at 500 ps) with ``make synth SYNTH_TOP=car_setup_weight``. The figures below were taken
while the synthesis script mapped for speed, so each netlist was built for a period shorter than
the clock and kept its slack rather than trading it into area. The script now maps under the
balanced goal, and the synthesis section at the end of this note gives those figures. The whole setup unit, with this stage inside, is reported in ``setup.rst``.
The flop counts are read from the cell names of the netlist that the target writes. The first
column is the design before the context store, in which every stage carried the whole record.

.. list-table::
   :header-rows: 1

   * - figure
     - record in every stage
     - context store
   * - WNS, TNS (ps)
     - 0, 0
     - 0, 0
   * - worst endpoint slack (ps)
     - 1,106.6
     - 1,082.1
   * - area (um^2)
     - 28,056.1
     - 25,503.6
   * - cells
     - 175,607
     - 181,205
   * - flops with reset
     - 6,115
     - 144
   * - flops without reset
     - 39,844
     - 36,202
   * - record or store bits in the RTL
     - 93,450
     - 29,550
   * - record or store flops after synthesis
     - 32,474
     - 22,106

Synthesis removes every stored bit that nothing reads, which is why the record kept only about a
third of its RTL bits. The store keeps 18,110 flops in ``ctx_q``, 2,920 in ``work_q``, 960 in
``vertex_q`` and 116 context indexes. The read multiplexers of the store add cells. The worst
endpoint is a slot-record bit, reached from the ``tri_ready_i`` port through the global enable.

These figures predate the offset per uv set. With it, ``make synth SYNTH_TOP=car_setup`` under
the balanced goal meets the clock (WNS 0, TNS 0) with 191,966 cells and 28,251.9 um^2, against
191,672 cells and 28,147.1 um^2 for the tree just before, synthesized the same way. The stage
alone has not been synthesized again.

With a copy of W per operand chunk, ``make synth SYNTH_TOP=car_setup`` meets the clock (WNS 0,
TNS 0) with 195,664 cells, 45,150 of them flops, and 28,840.5 um^2. No partial-product register of
the weighted-term multipliers is among the 100 worst endpoints of that report, so each has more
than 270.4 ps of slack. Its worst endpoint (159.7 ps) is a partial product of a mantissa
multiplier.

In ``make synth`` for the whole design the clock is met (WNS 0, TNS 0), and again none of
these registers is among the 100 worst endpoints, the last of which has 169.8 ps of slack. The
whole setup unit there has 192,850 cells and 28,863.4 um^2.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - value
     - format
   * - mantissa product
     - 48 bits unsigned, with the exponent sum e_j + e_k (9 bits, biases kept)
   * - W0, W1, W2
     - 40 bits unsigned, the largest with bit 39 set, common exponent dropped
   * - W alpha, W beta
     - 65 bits signed, exact
   * - A-hat at the tile origin
     - 90 bits signed, W times E, exact
   * - sums for qx and qy
     - 67 bits signed, exact, then FP32, sent without scaling
   * - 1/(2A), du, dv, gx, gy
     - FP32 from the shared FP32 units (round to nearest even, denormals flushed)

Derivative exponent offset
--------------------------

The derivative constants gx and gy are products of W alpha or W beta (up to 2^64) and uv
differences (up to the FP32 range), so for |u| or |v| above about 2^63 they overflow in FP32.
We therefore scale gx_u, gy_u, gx_v and gy_v of each uv set by 2^-deriv_exp of that set
(``car_lod_set_t.deriv_exp``). qx and qy are shared by the sets and are sent unscaled.
``car_lod`` scales them by the offset of the set it is working on when it forms that set's
operands, and adds the offset back in its level block in analytic mode.

Each set's offset comes from biased FP32 exponent fields, with zero read as field 0:

- a is the largest field of FP32(W alpha_i) and FP32(W beta_i) over the three vertices,
- d is the largest field of du_j, du_k, dv_j and dv_k of this set alone,
- deriv_exp = max(0, a + d - 376), and zero for a disabled set.

A set is therefore scaled only by its own size, and a small set beside a huge one keeps an
offset of zero.

The rule follows from these bounds, which hold per set. With A = a - 127 and D = d - 127, every W
term is below 2^(A+1), every difference of the set below 2^(D+1), and qx and qy are at most 3
times the largest term, so below 2^(A+3). A product of a term and a difference is below
2^(A+D+2) and gx or gy below 2^(A+D+3). In ``car_lod`` du is at most the largest difference
between two vertices, below 2^(D+2), so du * Q is below 2^(A+D+5) and G - du * Q below
2^(A+D+6). Keeping that last bound at 2^128 after scaling gives A + D - deriv_exp <= 122, which is
the rule. With d at most 254, deriv_exp <= a - 122. a is at most 191 because the W terms are
below 2^65, so the offset is at most 69 and fits the 8-bit field. It is zero whenever
A + D <= 122, and the constants of such a set are the same bit for bit as without the offset.

The W terms are scaled in front of the lane multipliers by subtracting the offset of the lane's
set from their exponent field, so each lane sees the terms at its own set's scale. Every W term
is an integer, so its scaled value is at least 2^-69, never reaches the denormal range, and the
scaling is exact. qx and qy are integers too, so a nonzero Q is at least 1 and ``car_lod``'s
Q * 2^-deriv_exp is at least 2^-69. ``car_lod`` flushes Q to zero if its exponent field is not
above the offset, as a guard, which the rule never triggers.

A lane product flushes to zero only if its scaled value is below 2^-126. That needs a nonzero
offset and a difference below 2^-57 in the same set. A nonzero offset needs a difference of at
least 2^(250 - a), which is 2^59 or more, so the lost product belongs to a coordinate or edge at
least 2^116 smaller than the largest of its own set. The LOD of the set is then set by the larger
coordinate. The smaller set of a triangle is never affected, because its offset does not depend
on the other set.

The largest term exponent is built up as the three edges' FP32 terms arrive. Each set's largest
difference exponent is written into the working store as that set's differences arrive. Both
sets arrive before the last edge, so both offsets are written with the last edge's terms, in
time for the first lane phase.

Stall behaviour
---------------

One enable, ``!tri_valid_o || tri_ready_i``, advances every stage and the output register
together, so a stalled output holds the pipeline and nothing is dropped or reordered. A unit
is issued only in a cycle in which its stage advances, and the shared units then run on without
the enable. Each carries a valid bit, and a delay line of the same latency carries the context
index and phase, so a result is written into its context when it arrives. During a stall results
therefore reach the context early, which is harmless because the context belongs to that triangle
until it leaves the last stage. The enable reaches the stage valid bits, the context indexes, the
operand registers and the entry, but no longer the datapath of the shared units.

``edge_ready_o`` comes from flops only. An item accepted while the pipeline cannot take it waits
in a one-entry skid buffer, and ready stays low until the buffer drains. The slot write
(``slot_we_o`` with index and both records) is registered with ``tri_o`` and pulses in the cycle
in which ``tri_valid_o`` first goes high for that triangle. It is never raised for a token. A
token leaves with kind ``CarItemToken`` and every other field zero. ``busy_o`` is high while the
skid buffer, any stage or the output register holds an item.

Checks in the RTL
-----------------

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``tri_hold_a``
     - ``tri_o`` and ``tri_valid_o`` stable while the output is stalled
   * - ``edge_hold_a``, ``edge_kind_a``
     - the front end holds a refused item, and sends only prims and tokens
   * - ``prim_interval_a``
     - ready low for the two cycles after a triangle is accepted
   * - ``prim_spacing_a``
     - no two triangles within three consecutive stages
   * - ``ahat_cross_a``
     - A-hat equals W alpha X0 + W beta Y0 + W gamma as the products arrive, X0 = 2048 x0
   * - ``top_bit_a``
     - bit 39 set in the largest W
   * - ``context_unique_a``
     - no two triangles in the stages share a context index
   * - ``*_tag_a``
     - each delay line's valid bit equals the valid bit of the unit it follows
   * - ``contexts_a``, ``work_entries_a``
     - store sizes cover the stage numbers (elaboration)
   * - ``slot_write_a``
     - a slot write goes with a triangle on ``tri_o`` and its slot
   * - ``carry_bits_a``, ``dropped_bits_a``
     - the carry and sum bits that the multipliers and the qx, qy compressors do not register
       are zero or repeat a kept bit
   * - ``sub_phase_a``
     - the subtracts are issued for the two uv phases only
   * - known checks
     - handshake outputs always, ``tri_o`` while valid, slot data while written

Unit test
---------

``make unit UNIT=setup_weight`` and ``make vunit UNIT=setup_weight`` run
``dv/unit/setup_weight``. The testbench builds random oriented triangles from snapped positions
with consistent alpha, beta, gamma and E, and checks against its own model: W products and the
nine terms exactly, A-hat exactly, the anchor, the three z values bit for bit, inv_area2, du, dv,
gx, gy, qx and qy within the tolerances in the table, deriv_exp of each set exactly, the zeroed disabled sets, every
pass-through field, order, and a slot write no later than the first valid cycle of its triangle.
The model forms each set's deriv_exp from the exact FP32 rounding of each W term and of that
set's uv differences. qx and qy are compared unscaled, and gx and gy after multiplying by
2^deriv_exp of their set. For every gx and gy the testbench checks that du * Q * 2^-deriv_exp and
|G| + du * Q * 2^-deriv_exp stay below the largest FP32 value, with du the largest difference
between two vertices. The w spreads cover ties, ratios up to
2^16, ratios of 2^38 to 2^100 (flushed products), the normal range's extremes and eight directed
cases. Phases run back-to-back triangles and back-to-back tokens with the sink always ready,
where the exact intervals and a latency of 31 cycles from acceptance to output are checked (one
triangle every three cycles, one token every cycle),
then random mixes with random backpressure. A last phase draws half of the enabled uv
coordinates with magnitudes up to 2^120 under backpressure, and the run fails unless some
triangle needed a nonzero deriv_exp and some triangle gave its two sets different offsets.
A directed phase sends eight 30 to 60 pixel triangles with w = (1, 2^16, 2^16), one set with
differences near 2^-106 and the other with u = (0, 2^127, -2^126), in either order and in both
derivative modes. A single offset for the triangle would be about 58 there and would flush the
small set's constants, which the gx and gy bounds catch. The plusarg ``+seed=N`` picks another
stimulus. At the default seed the run makes 188,759 checks, the same count before and after the
entry and the last stage moved into files of their own.

.. list-table::
   :header-rows: 1

   * - value
     - bound in the testbench
   * - inv_area2
     - 1 ulp of 1/FP32(2A), and 1.5 ulp of the exact 1/(2A)
   * - z0, z1, z2
     - bit for bit
   * - du, dv, qx, qy
     - 2^-23 relative
   * - gx, gy
     - 2^-20 of the sum of the magnitudes of its two terms, plus 2^-120

Known issues
------------

- inv_area2 is not always within 1 ulp of the exact 1/(2A). The reciprocal sees 2A after its own
  rounding to FP32, and 2A has up to 50 significant bits, so the bound is the reciprocal's 1 ulp
  plus that rounding. The testbench counts the triangles over 1 ulp and prints them as a known
  issue without failing. Meeting 1 ulp of the exact value would need a reciprocal with a wider
  input. The interface's accuracy budget does not need it.
- The global enable still reaches the stage registers, the entry and the operand registers. Its
  fan-out has not been through placement.
- The bounds behind deriv_exp assume that du in ``car_lod`` never exceeds the largest difference
  between two vertices. That holds inside the triangle, but a helper pixel of a quad outside it
  extrapolates u and can exceed it. The unit testbench checks the bound under that assumption and
  does not model ``car_lod``.
- When a set's deriv_exp is nonzero, a constant of that set whose two products both flush comes
  out as zero rather than its tiny value (below 2^-126 scaled). The testbench tolerance has an
  absolute floor of 2^-120 in the scaled constants, which accepts this.
