Setup front end
===============

The front end (``car_setup_front``) turns the input beat stream into one ``car_edge_rec_t`` per
kept triangle and one per token, in input order. It is a single pipeline in which every register
moves on the same enable, so the spacing between items never changes once they are inside. Two
submodules hold the arithmetic: ``car_setup_vertex`` unpacks and snaps a beat, and
``car_setup_edge`` forms the edge functions, the box and the first-tile edge values.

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
       rounding and sign together; NaN, infinity, w and denormal checks; clip rectangle and
       sample box of a token
   * - B2
     - packet parser, primitive ID counter, draw state, rejection, token FIFO push
   * - T0 to T2
     - alpha, beta, pixel box, box against clip, gamma partial products
   * - T3 to T5
     - gamma, first-tile edge values, 2A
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
share both hardware and registers:

- Two 24x24 multipliers, each built as two 24x12 partial products, form the products of gamma_i
  in stage Ti. The partial products are added in the following stage and the difference is
  taken one stage later.
- Two 25x12 multipliers form alpha_i tx0 and beta_i ty0 for edge i in stage T2+i. E_i is
  ((alpha_i tx0 + beta_i ty0) << 11) + gamma_i, with the sum and the final add on the next two
  stages.
- Registers written in one stage and read at most three stages later are single registers,
  not one per stage. The triangle data (vertices, attributes, draw state, ID) is held in three
  group registers, loaded on entry to T0, T3 and T6.

Tokens travel through the same stages as a kind bit only. Their payload is pushed into the token
FIFO from B2, and the draw state and register snapshot are applied there, so every beat is
parsed under the draw state that is in force in stream order. The edge record of a token has
kind ``CarItemToken`` and all other fields zero.

By construction, every stage does at most one wide add (up to 50 bits) or one 24x12 multiply,
plus muxing. The unit has not yet been synthesized, so this budget has not been timed.

Stall behaviour
---------------

The pipeline is held as a whole when any of the following is true:

- the output register is full and ``edge_ready_i`` is low,
- a token sits in B2 while ``tok_full_i`` is high,
- a kept triangle sits in T7 while all ``Slots`` slots are in use.

``s_axis_tready_o`` comes from the skid register, gated by ``rst_ni``. A beat that arrives
during a stall is caught by the skid register, and ready then falls. After the stall ends,
ready returns one cycle later. The record in the output register can still be taken while a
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
is written from ``interface.rst``. The directed phases cover:

- the guard-band limits,
- NaN in enabled and disabled uv sets, and bad z and w,
- every cull mode and winding, zero area, and empty viewport and scissor,
- the damaged-packet examples,
- register commits in the same cycle as a token.

The rate phase checks that 300 triangles, 200 tokens and 100 triangle-token pairs are accepted
without a gap. The random phases add backpressure, token FIFO full, slow slot frees that fill the
ring, and a reset in the middle of the run.

The guard-band example -32768.001953125 in ``interface.rst`` has no FP32 encoding and converts
to -32768.0, which is kept. The testbench uses the next value below, 0xC7000001
(-32768.00390625), which rounds to -2^23 - 1 and is rejected.
