Setup front end
===============

The front end (``car_setup_front``) turns the input beat stream into one ``car_edge_rec_t`` per
kept triangle and one per token, in input order. It is a single pipeline in which every register
moves on the same enable, so the spacing between items never changes once they are inside. Two
submodules hold the arithmetic: ``car_setup_vertex`` unpacks and snaps a beat, and
``car_setup_edge`` forms the edge functions, the box and the first-tile edge values. The edge
module uses the compressor tree of the weighting stage (``car_setup_weight_csa``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``, ``s_axis_tdata_i``, ``s_axis_tuser_i``,
       ``s_axis_tlast_i``
     - in, out
     - input stream, ready from the skid register
   * - ``regs_i``
     - in
     - committed register set, sampled with every accepted beat
   * - ``edge_valid_o``, ``edge_ready_i``, ``edge_o``
     - out, in
     - edge records to the weighting stage
   * - ``tok_push_o``, ``tok_data_o``, ``tok_full_i``
     - out, in
     - token payloads to the token FIFO
   * - ``slot_free_i``
     - in
     - one slot freed in order
   * - ``events_o``
     - out
     - registered event pulses for the counters and error flags
   * - ``busy_o``
     - out
     - an item or an open packet is inside

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - skid, B0
     - handshake, register snapshot taken with every beat
   * - B1
     - exponent shift of x and y with round and sticky bits, then one adder that applies
       rounding and sign together, NaN, infinity, w and denormal checks, and the clip rectangle,
       sample box and bin clip of a token
   * - B2
     - packet parser and primitive ID counter (``car_packet_parse``, shared with the binner),
       draw state and bin clip, rejection, token FIFO push, operands of the first gamma product
   * - T0 to T2
     - alpha, beta, pixel box, box against clip; gamma_i partial products in Ti
   * - T1 to T4
     - gamma_i compressed in Ti+1 and added in Ti+2
   * - T2 to T6
     - E_i rows compressed in T(2+i), gamma_i added in carry-save form in T(3+i), E_i resolved
       in T(4+i); 2A in T4 and T5
   * - T6
     - zero area, facing and empty box culling
   * - T7
     - orientation, top-left bits, slot allocation into the output register

A beat is accepted every cycle while nothing downstream stalls, so the stream sustains a
triangle every three cycles and a token every cycle.

The snap is exact. For an exponent e below 142 the 24-bit mantissa is shifted right by 142 - e,
and the rounding increment is round and (sticky or lsb). The guard-band test looks at the top
two bits of the 25-bit signed result, so a value that rounds to 2^23 is rejected and -2^23 is
kept.

Sharing over three cycles
-------------------------

The parser releases a triangle only on its third vertex beat, so two triangles are always at
least three stages apart in T0 to T7 (asserted in ``car_setup_edge``). We use that spacing to
share both hardware and registers. The operand selects of a shared pair read the later stage
masked by the earlier one. After reset this changes nothing, but it keeps their ``unique case``
one-hot on the random state that a Verilator run starts from (``+verilator+rand+reset+2``),
which had stopped such runs at time 0.

- Two 24x24 multipliers form the products of gamma_i in stage Ti. Each operand is split into
  three 8-bit digits, the top one signed, and each product is built from nine 8x8 partial
  products. A piece of two low digits is never negative, so it shares a row with a higher piece
  and each product gives five rows. In the next stage the ten rows of both products, with the
  second negated, are compressed to two, and the stage after adds them.
- E_i = 2048 (alpha_i x0 + beta_i y0) + gamma_i is formed from one row per bit of the tile
  coordinates x0 and y0, so no multiplier is needed. Stage T(2+i) compresses the 24 rows,
  T(3+i) adds gamma_i as a third row, and T(4+i) resolves the sum.
- The operands of each shared multiplier and row set are registered one stage ahead, so the
  stage that multiplies starts from flops and the stage select only drives the operand mux.
- Registers written in one stage and read at most three stages later are single registers,
  not one per stage. The triangle data (vertices, attributes, draw state, ID) is held in three
  group registers, loaded on entry to T0, T3 and T6.
- Each register holds only the bits that are read and can change. The held vertices keep x and y
  at 24 bits, the lower clip bounds are unsigned pixel coordinates, and the group registers past
  T2 keep the upper bounds at 15 bits. Gamma is summed at its own 48 bits, the partial products
  of two low digits and the top one have no sign bit, and the carry-save registers leave out the
  low bits that the compressor trees always give as zero (two of gamma's carry, 11 of the E sum
  and 15 of its carry), each checked by an assertion. The edge record does not store the top bit
  of its kind. The record still carries gamma, the cull mode and the winding, which the weighting
  stage does not read, so synthesis removes these 291 bits of the T6 group and the output
  register (``removed.txt`` of ``make synth SYNTH_TOP=car_setup``). Dropping them changes the
  record format.

Tokens travel through the same stages as a kind bit only. Their payload is pushed into the token
FIFO from B2, and the draw state and register snapshot are applied there, so every beat is
parsed under the draw state that is in force in stream order. The edge record of a token has
kind ``CarItemToken`` and all other fields zero.

A bin token (``doc/interface.rst``, Bin token) is decoded in B1 from bit 7 and the ``bin_en`` of
its snapshot, and its rectangle is turned into inclusive bounds there. The bin clip itself is held
in B2 beside the draw state, as the full 32768-pixel square while it is off, so that immediate mode
intersects with a rectangle that changes nothing. The draw state's clip rectangle is intersected
with it in B2 rather than in B1, because a bin token right ahead of a token can change it. The
sample box is formed in B1 for the 4x pattern whatever the mode, since a bin token keeps the 4x
mode of the token before it, and the output register puts in the pixel center for a 1x draw. The
clip rectangle that reaches coarse and fine therefore already holds the bin clip, so neither
unit knows about bins.

Timing
------

Under the balanced goal, synthesis maps an adder or the final add of a multiplier as a ripple
chain wherever its estimate shows slack, so a stage holds at most an 8x8 multiply, a compressor
tree, or one add of about 25 bits. The sums of 48 and 50 bits (gamma, E, 2A) are added in 8-bit
segments with a carry lookahead across the segments (``car_segment_add`` in ``car_pkg``, at the
binner's 52-bit width, which synthesis trims to the bits that are read).
Synthesis rebuilt both a parallel-prefix form and a carry select of these sums into a chain
through every segment, which missed the clock by up to 112 ps. The orientation in T7 negates E,
gamma and 2A the same way, as an XOR with the flip and a segmented add of the flip. The pixel
box compares the three vertices pairwise at once, on pixel coordinates (x >> 8), which gives the
same box as the subpixel minimum and maximum.

The unit is synthesized alone at the slow corner against ``syn/car_unit.sdc`` (2,500 ps clock,
ports at 500 ps) under the balanced goal, which is the default. The figures cover all of
``car_setup``, the weighting stage and the FP32 blocks inside it included.

.. list-table::
   :header-rows: 1

   * - figure
     - ``make synth SYNTH_TOP=car_setup``
   * - WNS (ps)
     - 0
   * - TNS (ps)
     - 0
   * - worst endpoint slack (ps)
     - 227.0
   * - worst endpoint slack in ``car_setup_edge`` (ps)
     - above 365.2
   * - area (um^2)
     - 28,909.3
   * - cells
     - 197,352
   * - registers
     - 45,081

The worst endpoint is in the W alpha multiplier of the weighting stage
(``u_weight.u_terms.u_walpha_mul``). No endpoint of ``car_setup_edge`` or ``car_setup_front`` is
among the 100 worst, which end at 365.2 ps. With 12x12
pieces the gamma multipliers had 79.4 ps of slack in the same run (28,346.1 um^2), and in the
whole design ``pp_q[1][47]`` missed the clock by 0.1 ps, which is why they were split into 8x8
pieces. After that split the plain negate of the orientation kept 36.7 ps in the whole design
(``edge_q`` of ``car_setup_front``), so it was given the segmented add. In the whole design
(``make synth``) no endpoint of ``car_setup_edge`` or ``car_setup_front`` is then among the 100
worst, which end at 133.8 ps.

The bin clip adds 129 registers in B2 and a compare and select of 17 bits ahead of the draw
state. ``make synth SYNTH_TOP=car_setup`` run on the RTL just before and just after that change
gave the following, both with WNS 0 and TNS 0.

.. list-table::
   :header-rows: 1

   * - figure
     - before the bin clip
     - with the bin clip
   * - worst endpoint slack (ps)
     - 159.7
     - 197.6
   * - worst endpoint slack in ``car_setup_front`` (ps)
     - 204.4
     - 311.8
   * - area (um^2)
     - 28,840.5
     - 28,927.8
   * - cells
     - 195,664
     - 197,027
   * - registers
     - 45,150
     - 45,279

Both worst endpoints are in the weighting stage. The worst endpoints of ``car_setup_front`` are in
``car_setup_edge`` and start at ``tok_full_i``, and none of the new B2 logic is among the 100
worst. The synthesis tool's own layout estimate gave 140 ps and 7 ps to spare, both times on the
orientation negate of E in T7, which the change does not touch.

The figures below were taken before the weighting stage and the FP32 blocks were reworked, when
the default goal mapped for speed. That goal builds the netlist for a period shorter than the
clock and keeps its slack rather than trading it into area. Flop counts are read from the cell
names of the netlist that each target writes. "Before" is the design in which the weighting stage
carried its whole record through every stage and the FP32 blocks had reset data registers.

.. list-table::
   :header-rows: 1

   * - figure
     - ``SYNTH_GOAL=speed make synth SYNTH_TOP=car_setup``, before
     - after
     - ``SYNTH_GOAL=balanced make synth SYNTH_TOP=car_setup``, before
     - after
   * - WNS (ps)
     - 0
     - 0
     - -178.7
     - -68.9
   * - TNS (ps)
     - 0
     - 0
     - -7,108.3
     - -456.7
   * - worst endpoint slack (ps)
     - 1,142.2
     - 1,165.0
     - -178.7
     - -68.9
   * - area (um^2)
     - 33,387.2
     - 30,792.0
     - 30,535.7
     - 28,318.1
   * - cells
     - 208,675
     - 218,329
     - 179,672
     - 192,525
   * - flops with reset
     - 6,408
     - 438
     - 6,408
     - 438
   * - flops without reset
     - 47,516
     - 43,904
     - 47,516
     - 43,904

The speed goal met the clock. The balanced goal missed it by 68.9 ps at 12 endpoints, all in
the rounding stage of ``car_fp_mul`` in the derivative lanes (``upper_q[31]`` to ``p_q``), where
the rounding increment was mapped as a chain. Before the rework the same stage failed by
178.7 ps, and after the context store the weighted-term multipliers
(125.2 ps) and the gamma sum of ``car_setup_edge`` (112.0 ps) failed as well. Both were fixed in
the RTL, by 8x8 partial products and by the segment add. The balanced result of the FP32 stage
varies between runs of nearby netlists (from -80.3 ps to +105.7 ps while only the setup files
changed).

Stall behaviour
---------------

The pipeline is held as a whole when any of the following is true:

- the output register is full and ``edge_ready_i`` is low,
- a token sits in B2 while ``tok_full_i`` is high,
- a kept triangle sits in T7 while all ``Slots`` slots are in use.

``s_axis_tready_o`` is driven by its own flop, which is low in reset and holds the inverse of
the skid register's next state, so no path runs from ``rst_ni`` to the port. Ready is therefore
still low in the first cycle after reset and rises in the second. A beat that arrives during a
stall is caught by the skid register, and ready then falls. After the stall ends, ready returns
one cycle later. The record in the output register can still be taken while a
token or the slot ring holds the stages behind it.

The slot count goes up when a kept triangle enters the output register and down on
``slot_free_i``. Culled and rejected triangles leave the pipeline as bubbles and take no slot.
Culled triangles drop out at T6, rejected ones at B2.

Events
------

Events are registered pulses. ``tri_in``, ``rejected``, ``err_invalid``, ``err_guard`` and
``malformed`` come from B2, and ``culled`` comes from T6. When a triangle has both an invalid
field and a position outside the guard band, only ``err_invalid`` is raised.

Verification
------------

``make unit UNIT=setup_front`` and ``make vunit UNIT=setup_front`` run the unit testbench, which
checks every edge record, token payload and event count against a behavioural model. The model
is written from the interface specification. The directed phases cover:

- the guard-band limits,
- NaN in enabled and disabled uv sets, and bad z and w,
- every cull mode and winding, zero area, and empty viewport and scissor,
- the damaged-packet examples,
- register commits in the same cycle as a token,
- bin tokens with the enable on and off, ordinary tokens that keep the bin clip, empty and
  full-screen bins, the bin's last pixel row and column, tokens back to back, a bin token inside
  a packet, and the enable committed in the same cycle as a bin token.

The rate phase checks that 300 triangles, 200 tokens and 100 triangle-token pairs are accepted
without a gap, and a second one does the same for 100 groups of a bin token, a triangle, an
ordinary token and a triangle, then 100 bin tokens back to back. The random phases add
backpressure, token FIFO full, and slow slot frees that fill the ring. Their register sets turn
the bin enable on at random, and a third of their tokens are built as bin tokens, some with
random bits in the fields that the block ignores.

Two phases test reset. The first asserts reset at an idle point. The second asserts it while the
sink stalls and the pipeline is backed up to the input, with at least three records in flight,
then offers the first beat of a triangle in the first cycle after reset. The testbench checks
that ready is low in that cycle and the beat is accepted in the second, that nothing from before
the reset comes out, and that the following stream matches a model started from its reset
state.

Known issues
------------

- The mid-traffic reset is not forced to land inside an open packet. A parser that kept its
  packet state over reset would be caught only with seeds for which it does.
