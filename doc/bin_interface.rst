Caorle-RAST tile binner interface specification
===============================================

The tile binner turns an immediate-mode stream of triangles and state tokens into a tiled one.
A binning pass stores every kept triangle once in memory and appends a reference to it to the
list of every screen bin that it can touch. When the pass has ended and its writes are complete,
the ordered replay sends the bins one after another, each as a bin token followed by its
triangles and state in submission order, on a stream that the rasterizer (``car_top``) takes as
its input. Binning of the next pass runs while the previous one replays.

This document fixes everything that can be observed at the ports of ``car_bin_top``, in memory
and in the registers. A testbench and a reference model are written from it alone. Where it
refers to the rasterizer's rules it names a section of the Caorle-RAST interface specification
(``doc/interface.rst``).

Clock and reset
---------------

The block has one clock, ``clk_i``, and one active-low reset, ``rst_ni``, asserted
asynchronously and deasserted synchronously to ``clk_i`` by the integrator. There is one clock
domain, so a reset always resets the whole block.

While ``rst_ni`` is low, ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``m_axi_awvalid_o``,
``m_axi_wvalid_o``, ``m_axi_bready_o``, ``m_axi_arvalid_o``, ``m_axi_rready_o``, ``pready_o`` and
``irq_o`` are low. A reset discards every item in flight: a partly received packet, the open
pass, both banks and their contents, queued output beats and the count of outstanding memory
transactions. Registers, counters, error flags, the current token, the primitive ID counter and
the frame number return to their reset values.

Because the block forgets its outstanding memory transactions, the memory system must be reset
with it, or must have answered every transaction, before ``rst_ni`` is released. A response to a
transaction issued before the reset is an error of the system, and the block's behaviour after
it is not specified.

Cycle 1 is the first cycle that ends with a rising edge at which ``rst_ni`` is high. In cycle 1
``pready_o`` is low, so an APB access whose access phase falls in cycle 1 gets one wait state and
completes in cycle 2. From cycle 2 on every APB access completes in its access phase, and
``m_axi_bready_o`` and ``m_axi_rready_o`` are high. The reset configuration is not consistent (its
grid is empty), so ``s_axis_tready_o`` stays low after a reset until software has committed a
consistent configuration. It rises at the latest 8 cycles after the edge that completes the
``COMMIT`` write, and from then on it is high whenever nothing in this document holds it low and
the binning of earlier input does not hold it back (see Performance).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 8 62

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - clock (400 MHz in the reference flow), asynchronous reset, active low
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - 1 each
     - input stream handshake
   * - ``s_axis_tdata_i``
     - in
     - 256
     - vertex beat or token payload
   * - ``s_axis_tuser_i``
     - in
     - 2
     - [0] token beat, [1] frame-end beat
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last beat of a triangle packet
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1 each
     - output stream handshake; valid is driven from a flop
   * - ``m_axis_tdata_o``
     - out
     - 256
     - vertex beat or token payload, in the rasterizer's input format
   * - ``m_axis_tuser_o``
     - out
     - 1
     - one for a token beat
   * - ``m_axis_tlast_o``
     - out
     - 1
     - third beat of a triangle, and every token beat
   * - ``m_axi_aw*``
     - out, in
     - 
     - write address: ``awid`` (1), ``awaddr`` (40), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2),
       ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out, in
     - 
     - write data: ``wdata`` (256), ``wstrb`` (32), ``wlast``, ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in, out
     - 
     - write response: ``bid`` (1), ``bresp`` (2), ``bvalid``, ``bready``
   * - ``m_axi_ar*``
     - out, in
     - 
     - read address: ``arid`` (1), ``araddr`` (40), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2),
       ``arvalid``, ``arready``
   * - ``m_axi_r*``
     - in, out
     - 
     - read data: ``rid`` (1), ``rdata`` (256), ``rresp`` (2), ``rlast``, ``rvalid``, ``rready``
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i`` (12), ``pwdata_i`` (32), ``pstrb_i`` (4),
       ``pprot_i`` (3)
     - in
     - 
     - APB4 requester side; ``pprot_i`` is ignored and bits 1 and 0 of ``paddr_i`` are ignored
   * - ``prdata_o`` (32), ``pready_o``, ``pslverr_o``
     - out
     - 
     - APB4 completer side
   * - ``irq_o``
     - out
     - 1
     - level interrupt, driven from a flop

Both streams follow the AXI4-Stream rules: once a valid is high it stays high with its payload
stable until the beat is taken. The memory port is an AXI4 manager. Every burst is INCR
(``awburst`` = ``arburst`` = 1) with 32-byte beats (``awsize`` = ``arsize`` = 5), no burst
crosses a 4 KB boundary, and the block holds every AW, W and AR payload stable while its valid
waits. The AXI4 signals that the block does not have (lock, cache, protection, QoS, region, user)
are tied by the integrator. The block never waits for ``m_axi_wready_i`` before it raises an
AW, nor for ``m_axi_awready_i`` before it raises W; the W beats follow the AW order.

Input stream
------------

Vertex beats and tokens
~~~~~~~~~~~~~~~~~~~~~~~

A beat with ``tuser`` = 0 is a vertex beat and a beat with ``tuser`` = 1 is a token beat, with
the payloads, packet rules, malformed-packet rules and primitive ID rules of the rasterizer
(interface specification, sections "Vertex beat", "Token beat" and "Primitive IDs and malformed
packets"). Token bit 7 is ignored by the binner: every input token is an ordinary token, and the
binner clears bit 7 of every token that it stores.

Frame end
~~~~~~~~~

A beat with ``tuser[1]`` = 1 is a frame-end beat, whatever ``tuser[0]``, ``tlast`` and ``tdata``
are. It is a packet of its own. Inside a triangle packet it behaves as a token does there: it
ends that packet as damaged, the frame then ends, and the vertex beats after it up to and
including the next vertex beat with ``tlast`` form a second damaged packet, which belongs to the
next frame. A frame-end beat does not change the primitive ID counter or the current token.

Current token and primitive IDs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The binner keeps a current token, the payload of the last token accepted (all zero after reset),
and a 32-bit primitive ID counter (zero after reset) that follows the rasterizer's rules exactly.
A token loads the counter with its ``prim_base``. Both persist across frames.

Triangle processing
-------------------

Each well-formed triangle is snapped, checked for invalid values and the guard band, and culled
for zero area and for facing under the current token, exactly as the rasterizer does (interface
specification, sections "Snapping and the guard band", "Rejection", "Edge functions" and
"Orientation, culling and facing"). A rejected triangle sets the invalid-vertex or guard-band flag
and counts as rejected. A culled triangle counts as culled. Neither is stored, and both consume
their primitive ID.

Grid and bin box
~~~~~~~~~~~~~~~~

The grid of a frame is a rectangle of ``W`` by ``H`` pixels at pixel (``X0``, ``Y0``), cut into
bins of ``BW`` by ``BH`` pixels, where ``BW`` and ``BH`` are each 16, 32, 64, 128 or 256. It has
``NX`` = ceil(W / BW) columns and ``NY`` = ceil(H / BH) rows of bins, at most 4,096 in all. Bin
(bx, by) has the index by * NX + bx, and its rectangle is the pixels [X0 + bx BW, min(X0 + (bx + 1)
BW, X0 + W) - 1] by the same for y. The rectangles of the last column and row are cut at the grid
edge.

A kept triangle's pixel box is [floor(min x / 256), floor(max x / 256)] by the same for y, over
its three snapped positions, as in the rasterizer. When the pixel box has no pixel in common with
the grid, the triangle is culled and counted as culled. Otherwise its bin box is the bins from
(bx0, by0) to (bx1, by1) inclusive, with bx0 = floor((max(px0, X0) - X0) / BW) and
bx1 = floor((min(px1, X0 + W - 1) - X0) / BW), and likewise for y.

Listed bins
~~~~~~~~~~~

A bin of the bin box is listed for the triangle unless one of the three oriented edge functions
E_i (interface specification, "Edge functions" and "Orientation, culling and facing") is
negative at all four corner points of the bin's uncut square. The corner points, in subpixels,
are (256 (X0 + bx BW), 256 (Y0 + by BH)), (256 (X0 + (bx + 1) BW) - 1, 256 (Y0 + by BH)) and
the two below them at y = 256 (Y0 + (by + 1) BH) - 1. Every sample of every pixel of the bin lies
inside that square, so a bin that is not listed holds no sample that the triangle covers under
any sample pattern and fill rule. The set of listed bins is exactly this set; a triangle can be
listed in a bin that it does not cover.

Passes and banks
----------------

Software gives two banks, A and B, each with three memory regions: a record buffer, a token
buffer and a chunk pool. Passes use the banks alternately, starting with A after a reset. Each
bank moves through the states of the table, in this order, and ``STATUS`` shows them.

.. list-table::
   :header-rows: 1

   * - code
     - state
     - meaning
   * - 0
     - free
     - may be taken by the next pass
   * - 1
     - binning
     - its pass is open and takes triangles and tokens
   * - 2
     - flushing
     - its pass has ended; its last triangles are listed, then open lines are written and each
       listed bin gets its end entry
   * - 3
     - draining
     - every write of the pass is issued; waiting for the last write responses
   * - 4
     - ready
     - every write of the bank has its response; waiting for its turn to replay
   * - 5
     - replaying
     - its bins are being read

A bank is never read before every write of its pass has its response, and never written while it
is ready or replaying. Passes replay in the order in which they were binned.

Opening a pass
~~~~~~~~~~~~~~

The first input beat of a frame (the first beat after a reset or after a frame end) takes a copy
of the committed configuration for the frame. While the committed configuration is not consistent,
or its check after a commit has not finished, that beat is not accepted and
``s_axis_tready_o`` stays low. Every pass of the frame, the culling against its grid, its flush,
its list checks and its replay use the frame's copy, so a commit takes effect at the next frame.

A pass opens when a kept triangle, a token or a frame-end beat needs one and none is open: at the
first of these in a frame, and after an overflow. It opens in the next bank in turn, and no write
of the new pass is issued before that bank is free. While it waits, the input stalls once the
front end's pipeline is full, so a few beats after the one that needs the pass can be accepted
before ``s_axis_tready_o`` falls. Culled, rejected and damaged packets need no pass.

When a pass opens, the current token is written as token 0 of the pass (with bit 7 cleared).
When a token opens the pass, token 0 is therefore the token before it, and the new token is
token 1 and becomes the current token.

Reservation and overflow
~~~~~~~~~~~~~~~~~~~~~~~~

Before a kept triangle enters the pass it reserves one record and, for every bin of its bin box,
one chunk, which is the most that the triangle can make the pass allocate. A token reserves one
token slot. Let R, T and C be the records, tokens and continuation chunks that the pass has used
so far, counting every earlier triangle and token of the pass, and N = NX NY. A triangle whose
bin box has B bins fits when R + 1 <= record capacity and C + B <= pool capacity - N. A token
fits when T + 1 <= token capacity. When a triangle or token does not fit, the pass ends as an
overflow pass and the triangle or token opens the next pass, where it always fits, because
every consistent configuration has a pool of at least 2N chunks and room for two tokens. C is
exact (the chunks that the earlier items did allocate), so the passes of a frame depend only on
the input and the configuration, never on timing.

Ending a pass
~~~~~~~~~~~~~

A pass ends at an overflow or at a frame-end beat; the pass that a frame end ends is the last
pass of its frame. A frame-end beat with no pass open opens one (token 0 only) and ends it at
once, so a frame without triangles replays every bin once, as empty bins. After a frame end the
frame number (16 bits, zero after reset) increments, and the pass number (8 bits) of the next
frame starts at zero.

Memory layout
-------------

Every address is a byte address of 40 bits. All multi-byte fields are little-endian, and entry
e of a beat lies in bytes 8e to 8e + 7 of the beat (``wdata[64e+63:64e]``).

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - object
     - address
     - contents
   * - record r
     - record base + 128 r
     - the triangle's three vertex beats as received, at offsets 0, 32 and 64; bytes 96 to 127
       are not written
   * - token t
     - token base + 32 t
     - the token's payload as received, with bit 7 cleared
   * - chunk c
     - pool base + 512 c
     - 64 entries of 8 bytes; entry s at offset 8 s

Records and tokens are numbered from zero in each pass, in the order of the input. Record r
holds the pass's r-th kept triangle.

Lists and entries
~~~~~~~~~~~~~~~~~

Every bin with at least one listed triangle in the pass has a list. Bin b's list starts at slot 0
of chunk b, so the first N chunks of the pool are list heads. Further chunks come from a bump
allocator that gives out N, N + 1, N + 2 and so on in the order in which the pass needs them;
which bin gets which continuation chunk is not specified, but the chunks of one list have
increasing indices. Slots 0 to 62 of a chunk hold list entries and slot 63 holds either a link
to the next chunk of the list or the list's end entry.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - kind
     - bits 63:60
     - fields
   * - triangle
     - 1
     - [55:32] record index, [31:0] primitive ID
   * - state
     - 2
     - [23:0] token index
   * - link
     - 3
     - [19:0] chunk index of the next chunk
   * - end
     - 4
     - closes the list

Every other code is unknown. Bits that no field uses are written as zero.

The entries of a bin's list follow the order of the input. For each listed triangle the bin gets
a state entry with the index of the current token when that index differs from the index in the
bin's last state entry of the pass (always, for the bin's first triangle of the pass), and then
the triangle entry. When an entry would fall into slot 63 of a chunk, the next continuation chunk
is allocated, a link to it is written into slot 63 and the entry goes into slot 0 of the new
chunk. At the end of the pass every list gets its end entry in its next free slot, which can be
slot 63. Tokens that are followed by no listed triangle in a bin leave no entry there.

Writes
~~~~~~

Every write is an INCR burst of 32-byte beats to an address that is a multiple of 32. A record is
one 3-beat burst with every strobe set, and a token is one 1-beat burst with every strobe set.
List entries are written in bursts of one or two beats within one 64-byte line of a chunk, with
the strobes of exactly the entries that the burst writes. In each pass every byte of every entry
is written exactly once, and no byte outside the pass's records, tokens and entries is written.
The order of the writes of a pass is free, and the writes of a pass are all issued before its
bank becomes ready.

A write response other than OKAY sets the write-error flag and counts in ``CNT_WR_ERR``. The write
still counts as answered, and the pass still replays with whatever the memory then holds.

Replay
------

Output stream
~~~~~~~~~~~~~

The replay takes the ready banks in pass order. For each bin of the pass's grid, in index order,
it sends a bin token and then the bin's list, if the bin has one. After the last pass of a frame
it sends one bin token with the frame-end flag. Every output beat is in the rasterizer's input
format. A bin token is a one-beat token packet (``tuser`` = 1, ``tlast`` = 1) with these fields,
all other bits zero:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7
     - one, marking a bin token
   * - 8
     - first pass of the frame
   * - 9
     - last pass of the frame (also set on the frame-end token)
   * - 10
     - empty: the bin has no list in this pass
   * - 11
     - frame end (the token after the last pass)
   * - 27:16
     - bin index
   * - 46:32, 62:48
     - x0, y0: the first pixel column and row of the bin rectangle
   * - 78:64, 94:80
     - x1, y1: one past the last column and row of the bin rectangle
   * - 111:96
     - frame number
   * - 119:112
     - pass number within the frame

The frame-end token has bits 7, 9 and 11 set, bits 8 and 10 clear, a zero bin index and
rectangle, the frame's number and the pass number of the frame's last pass.

A list is sent entry by entry. Each bin starts with an all-zero current token, which a list as
the binner writes it always replaces before its first triangle. A state entry makes its token,
as read from memory with bit 7 cleared, the bin's current token and marks it pending. Bit 7 is
cleared because memory that does not hold what the binner wrote could otherwise turn a state
token into a bin token at the rasterizer. For a triangle entry the replay sends, when a token is
pending, when the triangle's primitive ID is not one more than the ID of the previous triangle
sent for this bin in this pass, or when no triangle has been sent for this bin in this pass yet,
the bin's current token with bits [63:32] replaced by the triangle's primitive ID, and then the
three vertex beats of its record (``tuser`` = 0, ``tlast`` on the third beat only); the pending
mark is then cleared. The rasterizer thus gives every triangle the primitive ID that it has in
immediate mode, and draws it with the state that was current when it arrived. The list ends at
its end entry.

Reads
~~~~~

The replay reads with two AXI IDs. ID 0 reads chunks: a chunk that is not the list's tail is read
as one 16-beat burst, and the tail chunk as one burst of the ceil(F / 4) beats that hold its F
entries (end entry included), from its first beat. Chunk reads go out in list order: every
chunk of a bin's list is requested before any chunk of a later bin, and a continuation chunk is
requested once the beat that carries its link has arrived. ID 1 reads records (one 3-beat burst)
and tokens (one beat), in list order. The replay keeps ``m_axi_rready_o``
high and every read it issues has buffer space reserved. It never reads outside the regions of
the bank that it replays: chunk reads below pool base + 512 C_top, where C_top is one past the
highest chunk that the pass allocated, record reads below record base + 128 R, and token reads
below token base + 32 T, for the R records and T tokens that the pass wrote.

List checks and read errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replay checks every entry before it acts on it. Each of these ends the bin's list at that
entry, sets the list-error flag and counts once in ``CNT_LIST_ERR``: an unknown kind; a triangle
or state entry in slot 63; a link in slots 0 to 62 or in the list's tail chunk; a triangle entry
whose record index is not below R; a state entry whose token index is not below T; a link to a
chunk index that is below N, not below C_top, not above the current chunk, or above the list's
tail chunk; and reaching the last of the tail chunk's F entries without finding an end entry. A
list therefore never reads more chunks than its pass allocated, and never loops.

A chunk read beat with a response other than OKAY ends the bin's list before the first entry of
that beat. A token read with an error ends the bin's list at its state entry. A record read with
an error drops that triangle: nothing is sent for it, and the token that would have preceded it
stays pending. An error beat counts only when the list reaches it: a chunk beat when the list
gets to that beat's entries, a record or token read when the list gets to its entry. Each read
(one burst) with at least one error beat that the list reaches sets the read-error flag and
counts once in ``CNT_RD_ERR``, whatever the number of its error beats. The replay reads ahead, so
when a list ends early it may already have issued reads for entries after that point, or a chunk
read whose later beats lie past that point. Those reads stay inside the bank's regions, their
data past the end of the list is dropped and its errors are not counted. Entries
before the point where a list ends are sent normally, and the replay goes on with the next bin.

The replay of a bank ends when the last read of its pass has returned, and the bank is then free.
Output beats of the pass that are still buffered leave afterwards, while the next pass may
already write to the bank.

Registers
---------

The registers are reached through APB4 with 32-bit data. Apart from cycle 1 after a reset every
access completes in its access phase without wait states. Byte lanes whose ``pstrb_i`` bit is low
are left unchanged by a write. An access to an address not in the table, or a write to a
read-only register, completes with ``pslverr_o`` high and has no effect; such a read returns zero.
Unused bits read as zero and ignore writes. Counters are 32 bits and wrap.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43414201
     - block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0x2
     - [0] busy, [1] input held by the configuration, [6:4] state of bank A, [10:8] state of
       bank B
   * - 0x008
     - ``COMMIT``
     - WO
     - 0
     - [0] write one to commit the staging set; reads zero
   * - 0x010
     - ``GRID_ORIGIN``
     - RW staged
     - 0
     - [13:0] X0, [29:16] Y0
   * - 0x014
     - ``GRID_SIZE``
     - RW staged
     - 0
     - [14:0] W, [30:16] H
   * - 0x018
     - ``BIN_SIZE``
     - RW staged
     - 0
     - [2:0] log2(BW) - 4, [10:8] log2(BH) - 4
   * - 0x030
     - ``ERR``
     - RW1C
     - 0
     - [0] malformed packet, [1] invalid vertex, [2] guard band, [3] write response, [4] read
       response, [5] list check, [6] configuration
   * - 0x034
     - ``IRQ_EN``
     - RW
     - 0
     - [6:0] enable of each error flag
   * - 0x040 + 0x40 k
     - ``REC_BASE_LO``
     - RW staged
     - 0
     - [31:0] bits 31:0 of bank k's record base (k = 0 for A, 1 for B)
   * - 0x044 + 0x40 k
     - ``REC_BASE_HI``
     - RW staged
     - 0
     - [7:0] bits 39:32 of the record base
   * - 0x048 + 0x40 k
     - ``REC_CAP``
     - RW staged
     - 0
     - [23:0] record capacity, in records
   * - 0x04C + 0x40 k
     - ``TOK_BASE_LO``
     - RW staged
     - 0
     - [31:0] bits 31:0 of the token base
   * - 0x050 + 0x40 k
     - ``TOK_BASE_HI``
     - RW staged
     - 0
     - [7:0] bits 39:32 of the token base
   * - 0x054 + 0x40 k
     - ``TOK_CAP``
     - RW staged
     - 0
     - [23:0] token capacity, in tokens
   * - 0x058 + 0x40 k
     - ``POOL_BASE_LO``
     - RW staged
     - 0
     - [31:0] bits 31:0 of the chunk pool base
   * - 0x05C + 0x40 k
     - ``POOL_BASE_HI``
     - RW staged
     - 0
     - [7:0] bits 39:32 of the pool base
   * - 0x060 + 0x40 k
     - ``POOL_CAP``
     - RW staged
     - 0
     - [19:0] pool capacity, in chunks
   * - 0x100
     - ``CNT_TRI_IN``
     - RO
     - 0
     - well-formed triangles received
   * - 0x104
     - ``CNT_LISTED``
     - RO
     - 0
     - triangle entries written
   * - 0x108
     - ``CNT_CULLED``
     - RO
     - 0
     - triangles culled (zero area, facing, outside the grid)
   * - 0x10C
     - ``CNT_REJECTED``
     - RO
     - 0
     - triangles rejected (invalid vertex, guard band)
   * - 0x110
     - ``CNT_MALFORMED``
     - RO
     - 0
     - damaged packets
   * - 0x114
     - ``CNT_ENTRIES``
     - RO
     - 0
     - list entries written, of every kind
   * - 0x118
     - ``CNT_CHUNKS``
     - RO
     - 0
     - continuation chunks allocated
   * - 0x11C
     - ``CNT_PASSES``
     - RO
     - 0
     - passes ended
   * - 0x120
     - ``CNT_OVERFLOW``
     - RO
     - 0
     - passes ended by an overflow
   * - 0x124
     - ``CNT_FRAMES``
     - RO
     - 0
     - frame-end beats accepted
   * - 0x128
     - ``CNT_WR_ERR``
     - RO
     - 0
     - write responses other than OKAY
   * - 0x12C
     - ``CNT_RD_ERR``
     - RO
     - 0
     - reads acted on with at least one beat whose response is not OKAY
   * - 0x130
     - ``CNT_LIST_ERR``
     - RO
     - 0
     - lists ended by a check
   * - 0x134
     - ``CNT_TOKENS``
     - RO
     - 0
     - token beats received

Staging, commit and consistency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers marked staged are written into a staging set, which reads back what was written.
A write to ``COMMIT`` with ``pstrb_i[0]`` and ``pwdata_i[0]`` high copies the whole staging set
into the committed set at the end of that access, and the committed set is then checked. It is
consistent when all of these hold:

- 1 <= W <= 16384 and 1 <= H <= 16384, and both bin size codes are at most 4,
- NX NY <= 4096,
- for both banks, the record base is a multiple of 128, the token base a multiple of 32 and the
  pool base a multiple of 512,
- for both banks, record capacity >= 1, token capacity >= 2 and pool capacity >= 2 NX NY,
- each of the six regions (base to base + 128 records, 32 tokens or 512 chunks of capacity)
  ends at or below 2^40, and no two of them overlap.

A commit of an inconsistent set sets the configuration error flag. While the committed set is
inconsistent or still being checked, ``STATUS`` bit 1 is one and no frame can start, which holds
``s_axis_tready_o`` low at the next frame's first beat. The check takes at most 8 cycles.

Errors, interrupt and status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ``ERR`` bit is set by its event and stays set until software writes one to it; a one written
in the same cycle as a new event of that bit leaves it set. ``irq_o`` is high while any ``ERR``
bit and its ``IRQ_EN`` bit are both set, and follows a change of either one cycle later. A flag
or counter caused by an input packet is updated before ``STATUS.busy`` falls after that packet,
and one caused by a memory response is updated before the bank of that response becomes free.
A counter read that completes at the edge at which the counter counts returns the value before
the count.

``STATUS.busy`` is one from the edge that accepts an input beat until every effect of it is
complete: a bank not free, a memory transaction not answered, or an output beat not yet taken
all keep it high. It may lag by up to 8 cycles. In tiled use the rasterizer's registers may be
changed only while ``busy`` is zero, because the rasterizer takes a snapshot of its registers
with every token and the replay sends a frame's tokens long after the frame was binned.

Tiled use with the rasterizer
-----------------------------

The output stream connects to the rasterizer's input. Software sets the rasterizer's
``BIN_CTRL`` enable, a viewport that covers the grid, and the scissor and sample pattern of the
frame, commits them while the binner is idle, and leaves them unchanged until it is idle again.
A per-draw scissor is not supported in tiled use. The rasterizer then clips each bin's triangles
to the bin rectangle, so every sample of the grid that immediate mode covers is covered exactly
once, and within each bin the quads keep primitive order.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - case
     - requirement
   * - binning of mesh triangles that each list one bin, eight or more consecutive triangles in
       each bin, memory never stalling
     - at most 3.4 cycles a triangle
   * - binning of triangles listed in 1,000 bins or more
     - at least 0.9 listed bins a cycle
   * - replay of a mesh pass with a 100-cycle read latency, memory and sink never stalling
     - at least 0.9 output beats a cycle
   * - flush at the end of a pass, counted from the listing of its last triangle
     - at most one cycle a bin of the grid
   * - binning of the next pass while the previous one replays
     - both at once, when the next bank is free
