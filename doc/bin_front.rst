Binner front end
================

``car_bin_front`` takes the binner's input stream and decides, item by item and in input order,
what each pass of the binner holds. It parses packets, tokens and frame-end beats with the
rasterizer's rules, snaps and sets up each triangle with the rasterizer's own modules, culls it
against the frame's grid, and computes its bin box and the edge values at the first bin. Pass
control then opens and ends passes, reserves records, tokens and chunks, hands each kept
triangle to the bin walk and writes each kept triangle's record and each token through the
write port.

The unit is four modules and a package. ``car_bin_front.sv`` holds the input, the parser and the
triangle stages, with the edge setup and culling. ``car_bin_front_box.sv`` holds the pixel box,
its clip to the grid, the bin box and bin count of stages 0 to 2 and the group registers behind
them, and ``car_bin_front_corner.sv`` the edge values at the first bin's corner of stages 7 to
9. ``car_bin_front_pkg.sv`` holds the records they pass. ``car_bin_front_pass.sv`` holds pass
control, the chunk reservations, the beat ring and the record and token writer. Every stage up to pass control moves on one enable (``adv``), as in
the rasterizer's setup front end, which is low only while pass control cannot take the item at
the end of the stages.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - input
     - skid buffer, ready from a flop, held low at a frame's first beat until the configuration
       is consistent and after a frame end until that beat reaches pass control
   * - B1
     - ``car_setup_vertex``: denormal flush, field checks, snap to signed 16.8
   * - B2
     - packets, primitive IDs, current token fields, rejection, beat ring write
   * - stages 0 to 7
     - ``car_setup_edge`` with the grid as its clip rectangle (alpha, beta, E at the first tile,
       2A and orientation), and beside it the pixel box, its clip to the grid, the bin box, the
       bin count and the offset of the first bin's corner from the first tile
   * - stage 6
     - culling for zero area, facing and the grid
   * - stage 8
     - E at the first tile and one row per offset bit reduced to two rows
   * - stage 9
     - E at the first bin's top-left subpixel, added in 8-bit segments (``car_segment_add``)
   * - stage 10
     - item for pass control
   * - pass control
     - pass open and end, reservations, walk item, jobs for the writer
   * - writer
     - record and token beats from the beat ring, ``wr_o``

Parsing
-------

The parser is the rasterizer's ``car_packet_parse``. A frame-end beat (``tuser[1]``) acts on the packet state like a
token: it ends an open packet as damaged. It changes neither the primitive ID counter nor the
current token. The current token's culling and uv fields are kept at B2, where rejection and the
facing test read them, and persist across frames. We follow the rasterizer's implementation in
one case that its specification words differently: a token or frame end inside the second
damaged packet of an earlier break ends that packet too, and so counts one more malformed packet
and consumes the IDs of the beats so far (the rasterizer's setup front end and its reference
model do the same).

Culling and the bin box
-----------------------

Rejection, zero area and facing come from ``car_setup_vertex`` and ``car_setup_edge`` unchanged,
so they are exactly the rasterizer's. The edge setup gets the grid (X0 to X0 + W - 1 by Y0 to
Y0 + H - 1) as its clip rectangle, and its empty flag culls a triangle whose pixel box misses the
grid. The edge setup keeps only the clipped box's 8-pixel tiles, so the front end forms the same
pixel box and clip beside it at full resolution: the bin box is the clipped box's offsets into the
grid shifted by log2 BW and log2 BH. An assertion checks that the two boxes agree.

The edge setup gives E at the first tile's origin (2048 tx0, 2048 ty0). E at the top-left
subpixel of bin (bx0, by0) is that value plus 256 alpha dx + 256 beta dy, where dx is the bin
corner less the tile origin in pixels, (x0 mod 8) - ((x0 - X0) mod BW) for the clipped left pixel
x0, between -255 and 7. Stage 8 forms one row per bit of dx and dy (a negative top bit adds the
inverted coefficient and a one), and reduces them with E to two rows in ``car_setup_weight_csa``.

Beat ring and writer
--------------------

Records must hold the vertex beats as received, so B2 writes every vertex beat of an undamaged
packet and every token into a ring of 32 beats (``car_ram_1r1w``, 32 x 256 bits). Vertex beats go
in at the free end as they arrive and join the ring when their triangle passes rejection. A token
joins at once. A culled triangle's beats are dropped in ring order by a skip job, so the ring
stays a FIFO. The ring holds the words of every item between B2 and the writer: at most three
for each of the four jobs and 13 in the 11 stages, since a triangle's last beat follows two
empty stages, so 25 in all (``RingWords``). With 32 words a whole packet always has room, and
the ring never stalls the parser. ``formal/car_bin_ring.sby`` proves the bound, and the depth
must be at least ``RingWords`` plus a packet. 32 is also the word count of the register-file
macro that holds the ring, so a ring cut to 28 words would save nothing.

Pass control gives the writer one job per record, token, token 0 and skip, through a
``car_fifo`` of four jobs. The writer reads one ring word a cycle into the RAM's output register,
which holds the beat while ``wr_ready_i`` is low, so a record's three beats and a token's beat
leave at one a cycle. Token 0 of a pass is the current token. The writer keeps the last token it
wrote (zero after reset), and since jobs run in input order, that is the current token when the
token 0 job runs. Bit 7 of every token beat is cleared on the way out.

.. list-table::
   :header-rows: 1

   * - store
     - size
     - contents
   * - beat ring
     - 32 x 256 bits
     - vertex beats of kept and pending triangles, tokens
   * - job queue
     - 4 x 43 bits
     - kind, bank and burst address of each write
   * - last token
     - 256 bits, reset
     - payload of the last token written

Passes and reservations
-----------------------

A triangle, token or frame end with no pass open opens one in the next bank, once
``bank_free_i`` shows it free. The open cycle pulses ``pass_open_o`` and queues token 0, and the
item is decided in a later cycle. The first pass after a reset is in bank A, and banks alternate.

For a triangle pass control tests R < record capacity and B <= slack, where slack is
pool capacity - N - C - P, C the chunks allocated so far and P the chunks still reserved by
triangles of the pass. It admits the triangle when both hold. When only the chunk test fails and
P is not zero it waits, because the credits still to come can only raise the slack. Once P is zero
the slack is exact and a failing test ends the pass. A record test that fails ends the pass at
once. A token needs T < token capacity. An admitted triangle adds B to P, and the walk's unlisted
count and the list's resolved pulses take it back, each resolved pulse with an allocated chunk
moving one from P to C. B reaches the register of P in the cycle after the admit, through a
register of its own, and P counts as zero only when both are zero. The passes of a frame thus depend only on the input and the
configuration, as the specification requires.

Credits arrive in pass order. At a pass end its remaining reservations move to a second set of
counts, and a credit belongs to an ended pass while that pass still has some: an unlisted count
while an ended pass still waits for one, a resolved pulse while an ended pass still has
reserved chunks. This holds because the walk sends a triangle's unlisted count before it sends
any later item, and the list resolves refs in order and takes a pass's refs only after the
previous pass's flush.

The remaining reservations move in the cycle after the pass end item is sent, not with it,
because the send depends on the walk's ready and the move sits behind an adder of the old
counts. A credit in that cycle still finds the ended pass in the first set, and no triangle is
admitted before the next pass opens, so the sum of the two sets is the same either way.

A pass ends at an overflow or a frame end. Pass control sends the pass end item to the walk,
waits until the writer holds no job and no beat, and pulses ``pass_close_o`` with the record and
token counts, in the cycle after the last write beat was taken. A frame end is taken when the
pass end starts, which lets the next frame's first beat in. An overflowing item stays at the end
of the stages and opens the next pass.

.. list-table::
   :header-rows: 1

   * - event
     - pulsed
   * - ``tri_in``, ``rejected``, ``err_invalid``, ``err_guard``, ``malformed``, ``token_in``,
       ``frame_end``
     - a cycle after B2 takes the beat
   * - ``culled``
     - a cycle after stage 6, for zero area, facing and the grid
   * - ``pass_end``, ``overflow``
     - a cycle after ``pass_close_o``

Cycle accounting
----------------

Three vertex beats take three cycles at the input, and a kept single-bin triangle takes three
write beats, so input and writer run at the same rate. Tokens take one cycle each. The unit
testbench feeds 2,000 single-bin triangles back to back, with every ready high and the banks
free, and measures 3.01 cycles a triangle at the input (``make vunit UNIT=bin_front``). Pass
boundaries add the token 0 beat and the wait for the pass's last write. A beat taken at the
input reaches pass control 14 cycles later.

Figures
-------

The unit is synthesized alone at the slow corner against ``syn/car_unit.sdc`` (2,500 ps clock,
ports at 500 ps) under the balanced goal, with ``car_setup_vertex`` and ``car_setup_edge``
inside it. The beat ring is above the flow's 4,096-bit limit
and becomes a register-file macro in layout, so synthesis cuts it to one word and its area is not
in the table.

.. list-table::
   :header-rows: 1

   * - target
     - WNS (ps)
     - TNS (ps)
     - worst endpoint slack (ps)
     - area (um^2)
     - cells
     - flops
   * - ``make synth SYNTH_TOP=car_bin_front``
     - 0
     - 0
     - 106.8
     - 5,149.4
     - 34,765
     - 7,404

The worst endpoints are the old reservation counts (``pend_old_q``), reached from
``unlisted_valid_i`` (106.8 ps). The 100 worst endpoints end at 397.3 ps.

Earlier runs of the same synthesis missed the clock. A 25 by 9 multiply for each corner offset
and a three-term 52-bit sum missed by 92.9 ps, which the offset-bit rows and the segmented add
cleared. The reservation counts then missed by 27.2 ps from ``bank_free_i`` and by 38.9 ps and
17.1 ps from the open bank's region through the record test and the admit select. The pool limit
and the room and addresses of the open pass are now registers, and the credits are summed before
the admit and open decisions select. The move of an ended pass's reservations to the old counts
was then made with the pass end and missed by up to 162.9 ps from ``tri_ready_i`` in some runs.
It now waits a cycle.

Verification
------------

The unit testbench (``dv/unit/bin_front``) drives random frames through the front end with a
model written from the interface specification and the binner's unit contracts: the packet,
malformed-packet and primitive ID rules, rejection, culling under the current token and the
grid, the bin box, E at the first bin, and the pass rules of "Reservation and overflow". A
stand-in for the walk and the list returns, for each triangle item, a random number of listed
bins as its unlisted count and one resolved pulse per listed bin, some with an allocated chunk,
in pass order. The model's pass decisions use the exact chunk count of each triangle's
predecessors. A bank stand-in frees a bank a random time after its pass closes. The test checks:

- every write beat (bank, address, length, data, strobes, last) in order, records as received
  and tokens with bit 7 cleared, token 0 the current token,
- every walk item, triangles with record, primitive ID, token index, box, alpha, beta and E, and
  pass end items with bank and last flag,
- every pass open and close, bank, frame, pass number, first and last flags, grid, region and
  counts, and that a pass opens only in a free bank,
- the totals of every event,
- that no beat is taken before the configuration is consistent,
- the mesh rate above, failing above 3.05 cycles a triangle.

Configurations are random per frame, with small capacities so that passes end by records, by
tokens and by chunks, and with a pool near 2N where chunks are the limit. 150 frames give about
4,500 triangles, 600 passes and 130 overflows, among them overflows of each kind and cycles in
which pass control waits for credits. The test passes under the simulator
(``make unit UNIT=bin_front``) and under Verilator (``make vunit UNIT=bin_front``), and the
Verilator build also with seeds 2 to 6 and 8 to 10. Line and branch coverage has not been
collected.

The following deliberate test bugs were each applied to a copy of the final RTL outside the
repository and run with ``make vunit``'s build and seed 1. They are not part of the design.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - result
   * - pass closes without waiting for its last write
     - caught by the unit's assertion ``close_after_writes_a``
   * - token bit 7 kept
     - caught
   * - chunk test fails the pass without waiting for credits
     - caught
   * - the one of a negative y offset dropped from the corner rows
     - caught
   * - frame end does not end an open packet
     - caught
   * - resolved pulses never belong to an ended pass
     - caught
   * - records left never counted down
     - caught by the unit's assertion ``rec_room_a``

Known limits
------------

- The input waits after a frame end until that beat reaches pass control, about 14 cycles a
  frame, so that every item in the stages uses one copy of the configuration.
- ``adv`` is combinational from the walk's ``tri_ready_i``, the bank's ``bank_free_i`` and the
  write port's ``wr_ready_i`` through pass control, and enables every stage.
- While pass control waits for credits the whole front end stalls, since the decision must be
  exact. Overflow passes are rare, so this costs little.
- Under Verilator with some seeds (``+verilator+seed+7``) the random power-up state of the stage
  flags trips the ``unique case`` check of ``car_setup_edge`` at time zero, before the reset
  acts. The regression runs seed 1, which does not.
- Verilator's ``-Wall`` lint reports unused parameters and one width warning in
  ``car_bin_pkg.sv``, which ``rtl/car_lint.vlt`` does not waive yet. The unit lints clean with and
  without ``SYNTHESIS``, with its waivers in place for fields of the shared structures it does
  not read.
