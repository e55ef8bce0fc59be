Caorle-RAST microarchitecture
=============================

Caorle-RAST is one in-order pipeline on one clock. Coverage is computed on exact integers from
the snapped positions. Interpolation starts from exact integer weighted areas and finishes in
FP32. The formulation follows "Barycentric Coordinates as Interpolants" (Russ Brown), equations
1 to 7, at our own widths. The observable behaviour is fixed in ``interface.rst``; this note
fixes what passes between the units. Every item format is a packed struct in ``car_pkg``.

.. code-block:: text

   s_axis -> car_setup ----> car_coarse -> car_fine -> car_issue -> car_bary -> car_lod
              |   |                                     ^  |          |  |        |  |
              |   +--> token FIFO ------------------------------------>+  |        |  |
              +------> triangle slot RAMs (bary, lod) --------------->+  |  +-----+  |
                                                        |             v        v     |
                                                        +-- credits - car_order ---> m_axis
   car_regs (APB4) -> committed set -> snapshot at each token in car_setup  <-- slot free

Flow control
------------

Every boundary from ``s_axis`` to ``car_issue`` is valid/ready. A unit registers its outputs and
takes its input through a registered skid buffer or a small FIFO, so no ready path crosses two
units. From ``car_issue`` to ``car_order`` the pipeline never stalls: ``car_bary`` and
``car_lod`` have fixed latency, and ``car_issue`` only lets a quad in once ``car_order`` has
reserved space for every beat it will write.

Items
-----

.. list-table::
   :header-rows: 1

   * - boundary
     - type
     - kinds
   * - setup front end to setup weighting
     - ``car_edge_rec_t``
     - prim, token
   * - setup to coarse
     - ``car_tri_t``
     - prim, token
   * - coarse to fine
     - ``car_tile_t``
     - prim (one tile), token, end
   * - fine to issue to bary
     - ``car_quad_t``
     - prim (one quad), token, end
   * - bary to lod
     - ``car_bary_out_t``
     - prim, token, end
   * - bary to the quad queue
     - ``car_qq_entry_t``
     - quad beat or token beat
   * - lod to the uv queue
     - ``car_uvq_entry_t``
     - uv beat

Each item is self-contained: a triangle record and every tile item carry the edge
coefficients, weighted terms, clip rectangle and sample pattern that the next unit needs, so
coarse and fine never track draw state. A token item carries no payload. The payload waits in the
token FIFO, pushed by setup when the token is accepted and popped by bary when it writes the
token beat, which keeps it out of the wide walk registers. Setup stalls a token while the FIFO is
full. The FIFO holds 128 payloads because a token spends about 95 cycles between the push and the
pop, and one token a cycle must keep flowing.

A kept triangle produces, at coarse, at least one tile item with exactly one marked ``last``, or
a single end item. At fine it produces at least one quad item with exactly one marked ``last``,
or a single end item. End items carry the slot so that it can be freed in order.

Coordinates inside the block
----------------------------

Positions are in subpixels (1/256 pixel). The origin of tile (tx, ty) is subpixel
(2048 tx, 2048 ty), and of quad (qx, qy) it is (512 qx, 512 qy). Walked values are taken at
these origins: E_i and A-hat_i = W_i E_i at the origin of a tile, and at the origin of a quad.
A sample at offset (ox, oy) from the origin has E_i + alpha_i ox + beta_i oy, and
A-hat_i + W alpha_i ox + W beta_i oy. E never exceeds 50 bits signed inside the clip region,
so A-hat fits 90 bits and the sum of three fits 92.

car_setup
---------

Setup is split into a front end (``car_setup_front``) and a weighting stage
(``car_setup_weight``), joined by ``car_edge_rec_t``.

The front end unpacks and checks each beat as it arrives: denormal flush, snapping with round to
nearest even, the guard-band check on the rounded value held one bit wider, and the NaN,
infinity and w checks on the fields the draw enables. It parses packets, counts primitive IDs,
applies tokens (draw state, register snapshot, ID base, token FIFO push), and for each
well-formed triangle forms alpha, beta, gamma, 2A, orientation, culling, the top-left bits, the
pixel box clipped to the viewport and scissor, the tile box and E at the origin of its first tile
(x0, y0). The multiplies are shared over the three-cycle interval. It allocates a triangle slot
for every kept triangle and stalls when none is free.

The weighting stage forms the w products from the FP32 mantissas with integer exponents, so
nothing underflows. The three products w1w2, w2w0 and w0w1 are aligned to the largest and
truncated to 40-bit unsigned mantissas W0, W1 and W2, the largest with its top bit at bit 39; a
product more than 40 bits below the largest becomes zero. It then forms the nine terms W alpha,
W beta and W gamma exactly, A-hat at the first tile as W times E, 1/(2A) through a ``car_recip``,
the depth deltas, and for each enabled uv set the constants of ``car_lod_slot_t``. The anchor n
is the vertex with the smallest w, the lowest index on a tie, because anchoring at a far vertex
cancels by up to the w ratio in both derivative modes. It accepts a triangle at most every third
cycle and a token every cycle, keeps them in order, writes both slot RAMs and sends the triangle
record to coarse.

The slot ring holds the count of slots in use. A slot is taken in order at allocation and freed
in order by ``car_lod``'s free pulse.

car_coarse
----------

Coarse walks the 8x8-pixel tiles of the tile box, one tile a cycle, stepping E by 2048 alpha or
2048 beta and A-hat by 2048 W alpha or 2048 W beta, all exact. The A-hat accumulators may be kept
in carry-save form inside the loop and resolved on the way out.

For each tile it tests each edge at the corner of the tile's sample box where E is largest (for
reject) and smallest (for accept). The sample box is the box around the sample positions used:
the pixel centers in 1x and the pattern's extents (``sbox``) in 4x. A tile is rejected when any
edge fails at its best corner, and accepted when every edge passes at its worst corner, with the
top-left rule applied in both. For a tile that is not rejected the same test on the sample box of
each of its sixteen quads gives the quad mask.

Rows of tiles are walked top to bottom. Each row starts at a start column and searches left,
then resumes to the right of the start from saved values without a bubble. A direction ends at
the box edge or at the first tile rejected by an edge that only gets worse further that way
(alpha > 0 going left, alpha < 0 going right, alpha = 0 either way). The next row starts below
the first tile of this row that was not rejected. After a row with no such tile, the next row
starts below the tile where the longer of its two searches ended, so a triangle that reaches only
the far corner of a large box costs about two cycles a row after the first row.

car_fine
--------

Fine performs sixteen coverage tests a cycle, three edges each. In 1x mode the sixteen are the
pixel centers of a 4x4-pixel block (four quads). In 4x mode they are the sixteen samples of one
quad. It skips blocks and quads outside the quad mask, expands accepted tiles without tests,
clips each pixel to the clip rectangle and drops quads with an empty mask. It emits at most one
quad a cycle with no bubble between tiles or triangles. Each quad item carries the evaluation
offset of each pixel (``interface.rst``, evaluation position) and E and A-hat at the quad origin.
Fine holds a quad back until it knows whether another follows, so that exactly the last quad of a
primitive is marked; a primitive without quads becomes an end item.

car_issue
---------

The issue point moves a quad item into ``car_bary`` only when ``car_order`` has one free
quad-queue entry and one free uv-queue entry for each enabled set. It reserves them in the same
cycle. A token needs one quad-queue entry; an end item needs none. After a quad with two uv sets
the next cycle is left idle, because ``car_lod`` handles one set a cycle.

Quads arrive through a ``car_skid`` register, so ``quad_ready_o`` is a flop and the queue free
counts are compared on this side of the handshake. A quad that cannot issue in the cycle it
arrives waits in the skid, and ready is low until it has issued. Its space is reserved when it
issues, not when it arrives. While quads issue, the skid stays empty and the issue rate is that of
the rules above. The unit is busy while the skid or the issue register holds an item.

car_bary
--------

Per pixel, bary forms the exact A-hat_i and E_i at the evaluation position from the quad-origin
values and the slot's W alpha, W beta, alpha and beta. Each A-hat_i is converted to FP32 on its
own, and so is the exact sum S, so the small barycentric near an edge keeps its full relative
precision and 1/S is at the true scale of the weighted terms. Four ``car_recip`` instances give
1/S, and b_i = FP32(A-hat_i) times 1/S. Where S <= 0, b_i = FP32(E_i) times 1/(2A) and 1/S is
sent to lod as zero. Depth is (e0 z0 + e1 z1) + e2 z2 with e_i = FP32(E_i) times 1/(2A), which
cannot overflow at a covered position, and an infinity at a helper pixel is saturated. Bary
writes the quad beat, or the token beat from the token FIFO head, into the quad queue, and
passes b, 1/S and the slot to lod. The weighted terms step per subpixel, so a derivative per pixel
carries a further factor of 256, which lod applies as an exponent add.

car_lod
-------

Lod handles one uv set a cycle for the four pixels. With n the anchor and j, k the other two,
du = b_j du_j + b_k du_k and u = u_n + du, likewise v. Analytic derivatives are
(G - du Q) / S times 256, with G and Q from the slot and the true-scale 1/S from bary.
Quad-difference derivatives take differences of du between neighbours. Both stay in FP32. The
texture size is applied as an exponent add. LOD takes log2 from a constant table. Lod writes one
uv beat per set into the uv queue and pulses the slot free on the last quad or end item of a
primitive, after its last read of that slot.

car_order
---------

The quad queue and the uv queue are in-order RAM queues behind ``car_ram_1r1w``, 64 entries each.
Their free counts are registered and include reservations made at the issue point. A serializer
sends a quad-queue entry, then that quad's uv entries, with ``tlast`` on the last beat of each
packet, through an output register. Every queue carries credit-conservation and no-overflow
assertions.

car_regs
--------

APB4 slave with staging and committed sets, sticky error flags, interrupt enable, status and
counters, as ``interface.rst`` gives them. The committed set feeds setup, which snapshots it at
each token. The access decode and the response come from ``car_apb_access``, and a write merges
its byte lanes with ``car_apb_merge`` of ``car_pkg``. The sticky error flags, their interrupt
enables and the event counters are ``car_event_regs``, so a register file keeps only its decode,
its own registers and the read mux. The binner's ``car_bin_regs`` uses all three.

Shared blocks
-------------

- ``car_event_regs``: sticky error flags, one interrupt enable a flag and free-running event
  counters, with the number of flags and counters, the counter width and the width of a
  counter's step as parameters. A write to the error register clears the flags whose bits are
  ones in the written lanes, and an event in the same cycle wins over the clear. The interrupt
  output is registered, one cycle after the flags.

- ``car_ram_1r1w``: one write port, one synchronous read port with one cycle of latency. A read
  and a write of the same address in one cycle is not allowed and is asserted against. Contents
  are not reset. With ``CAR_RAM_MACROS`` defined, arrays above 4,096 bits map to the PDK's
  register-file macros (``memories.rst``).
- ``car_fifo``: first-word-fall-through FIFO over ``car_ram_1r1w``.
- ``car_apb_access``: APB4 access decode, ready flop, read data and ``pslverr_o`` of a register
  file, from the address decode and read value that the file gives it.
- ``car_fp_mul``, ``car_fp_add``, ``car_int2fp``: FP32 pipelines with round to nearest even,
  denormal inputs and results flushed to zero, and the latencies of ``car_pkg``.
- ``car_recip``: FP32 reciprocal from a generated seed table and Newton-Raphson iterations, one
  result a cycle, within 1 ulp.

Synthesis and layout
--------------------

Every datapath pipeline carries a valid bit with each item. Only the valid bits and control state
are reset, and a data register loads only when its stage holds a valid item, so an idle pipeline
does not toggle and its load enables can become clock gates. The whole design is synthesized under
the balanced goal at the slow corner (``make synth``), and the per-unit area, cells and flops with
and without reset are in ``synthesis.rst``. Each unit is laid out alone from one layout config and
one set of constraints (``make pnr``), and the results are in ``layout.rst``. RAMs above 4,096
bits become register-file macros in layout and in the netlist simulation (``memories.rst``).
