Binner reference model, memory model and checks
================================================

The tile binner is checked at its ports against a transaction-level reference model and an AXI4
memory model, both written from the binner interface specification (``doc/bin_interface.rst``)
and the rasterizer rules that it cites. Nothing is taken from the RTL: the testbench uses its
own widths and register offsets, and only the port list of ``car_bin_top`` is shared. The
model reuses the snapping and integer helpers of the rasterizer's model (``dv/ref``).

Every test passes only when the output stream, the memory image of every pass, the counters,
the error flags, ``STATUS`` and ``irq_o`` all match, the memory model saw no protocol or bank
violation, and the test reached the case it was written for.

Reference model
---------------

The model is the package ``car_bin_ref_pkg`` in ``dv/bin/car_bin_ref_pkg.sv``. The testbench
feeds it every accepted input beat and every committed register set, in that order for one
clock edge, and it keeps the passes of every frame in integers.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - class
     - contents
   * - ``car_bin_cfg``
     - grid, bin size codes and the six regions of a committed set, the consistency rule,
       ``NX``, ``NY``, ``N`` and the rectangle of a bin
   * - ``car_bin_tri``
     - one well-formed triangle: rejection, snapping, zero area and facing as in the
       rasterizer, then the pixel box against the grid, the bin box and the listed bins
   * - ``car_bin_pass``
     - records, tokens and the entries of each bin's list in input order, the continuation
       chunks in the order of need, and the byte count of the pass
   * - ``car_bin_ref_model``
     - the parser, the current token, primitive IDs, frames, pass opening and overflow,
       counters and ``ERR``

The listed bins are found by evaluating the three oriented edge functions at the four corners
of each bin's uncut square in 64-bit integers. A bin is dropped when one edge is negative at all
four. Reservation follows the specification exactly: a triangle fits when R + 1 is within the
record capacity and C + B is within the pool capacity less N, where C is the exact count of
continuation chunks that earlier entries of the pass allocated. A token fits when T + 1 is
within the token capacity. A pass opened by a token holds the previous current token as token 0
and the new token as token 1.

Chunk numbering is not fixed by the specification, so the model never predicts where a
continuation chunk lies. It only knows how many the pass allocates, (n - 1) / 63 for a list of n
entries without the link and end entries.

Memory image check
~~~~~~~~~~~~~~~~~~

When the memory model has seen every byte of a pass written, the testbench compares the image
(``car_bin_pass::check_image``) before anything is planted:

- every byte of bytes 0 to 95 of each record and of each token was written in this pass with
  the expected value (tokens with bit 7 cleared), and bytes 96 to 127 of a record were not,
- each list is followed from its head chunk. Every entry, the end entry and each link must be
  written in this pass and equal to the expected 64 bits, unused bits zero. A link must lead to
  a chunk in [N, C_top) above the current one that no other list used,
- the lists use exactly C continuation chunks,
- no other byte was written in the pass.

The walk records each list's chain of chunks and the fill of its tail chunk, which are the tail
facts that the replay relies on.

Replay expectation
~~~~~~~~~~~~~~~~~~

The expected output of a pass is computed (``car_bin_pass::replay``) from the memory image as
the memory model holds it after any planted corruption, and from the memory model's read faults.
It follows the replay rules entry by entry: bin tokens with their flags, rectangle, frame and
pass numbers, an all-zero current token at the start of each bin, state entries that make the
token read back (bit 7 cleared) current and pending, a token with the triangle's primitive ID
whenever a token is pending or the ID is not one more than the last sent, and the three record
beats. The list checks and read errors end a list exactly as specified and count in
``CNT_LIST_ERR`` and ``CNT_RD_ERR``. A record or token read with any faulted beat counts once
when the list gets to its entry. A chunk read counts once when the list gets to the first entry
of one of its faulted beats, which also ends the list there. A faulted beat that lies past the
point where its list has already ended (at a faulted token read, an end entry or a list check)
is not counted, as the specification's section "List checks and read errors" says. Reads that the
replay issues ahead of a list's early end are not counted either, and the memory model accepts
them as long as they stay inside the pass's bounds.

Self-test
~~~~~~~~~

``dv/bin/car_bin_ref_selftest.sv`` (regression line ``binner_ref_selftest``) checks the model on
hand-worked cases: the consistency rule at each of its limits, listed bins of right triangles
whose hypotenuse passes through a bin corner or one subpixel inside it, grid culling and a kept
triangle listed in no bin, facing, zero area and rejection, the passes of a frame under record
and token overflow with their tokens and entries, a list over two chunks and a pool overflow,
damaged packets and a frame end inside a packet, and the replay of a written image with each
kind of corruption and read fault, including a faulted chunk beat after an early end entry and
after an entry of unknown kind, neither of which counts. It also compares the listed bins of 300 random triangles on a
cut grid with each edge's maximum over the bin and with a scan of points inside each bin.

Memory model
------------

``car_bin_mem_model`` in ``dv/bin/car_bin_mem_model.sv`` is the slave side of the binner's
``m_axi_*`` ports. It stores bytes sparsely; a byte never written reads as a hash of its address,
so stale or unwritten memory is defined and never X. The store, faults and pass bookkeeping are
a class (``car_bin_mem_store``) that the testbench and the model read directly.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - mode
     - timing
   * - 0
     - every ready high, fixed latency (2 cycles)
   * - 1
     - random: AW, W and AR ready 60 % of cycles, B and R valid offered 70 % of cycles, latency
       1 to 40 cycles, read beats of the two IDs interleaved
   * - 2
     - bursty: runs of 1 to 80 ready cycles and 1 to 60 stalled cycles per channel, most
       latencies 1 to 4 cycles and one in five 30 to 160
   * - 3
     - read latency 100 cycles, write latency 2, nothing ever stalls

A test can also hold ``awready`` or ``wready`` low for as long as it likes (``aw_hold`` and
``w_hold``), which ``ring_full`` uses to back the writes up into the front end.

Two further knobs make legal but strict slaves: ``aw_waits_w`` takes an AW only once all its W
beats are in, and ``w_waits_aw`` takes W beats only for an accepted AW. The binner promises to
raise W without waiting for AW and the other way round, so it must not deadlock under either.

The memory model checks, and counts as errors:

- INCR bursts of 32-byte beats at multiples of 32, none crossing 4 KB, ``wlast`` on the last
  beat only, and AW, W and AR payloads held while their valid waits,
- every write lies in a region of the bank of an open pass: records as one 3-beat burst at a
  record boundary, tokens as one beat, entries as one or two beats within a 64-byte line, with
  all strobes set for records and tokens and whole 8-byte entries for the pool,
- no byte is written twice in a pass, and a pass writes no more bytes than the model expects,
- no read of a bank before its pass has written every byte and every write has its response,
  reads with ID 0 for chunks (16 beats, or ceil(F / 4) for a tail chunk of an intact pass) and
  ID 1 for records (3 beats) and tokens (1 beat), all below the pass's R, T and C_top,
- no write to a bank while reads of its previous pass are outstanding, and no read of a pass
  once the next pass of its bank has begun writing,
- in a pass that is intact and without read faults, the order of the reads: chunks in list
  order (every chunk of a bin before any of a later bin, a continuation chunk only after the
  beat with its link has arrived), and the record and token reads in list order, one for each
  triangle and state entry, all of them issued by the end of the test.

A pass may open before its bank is free, but writes nothing until then, so the memory model
gives a write to the oldest pass of its bank that has not written all its bytes, and a read to
the newest pass that has.

Faults are address ranges with a response and a kind. A faulted write may keep or drop its data;
the image check then skips the dropped bytes and the replay sees what memory still holds.
Planted corruption goes through ``store.plant``, which fails unless the pass has completed its
writes and no read of it has been issued.

Registers and protocol
----------------------

The APB requester and the input stream driver are the shared ones in ``dv/common/`` (see
"Reference model and scoreboard", section "Shared testbench code"). A staging tracker rebuilds
the staged registers and ``IRQ_EN`` from the testbench's own completed writes, with byte strobes
and unused bits. Every APB completion is checked for ``pslverr_o`` and, where the value is
known, ``prdata_o``. After the final drain the testbench polls ``STATUS`` until busy falls, then
reads every counter, ``ERR``, ``STATUS`` and ``ID`` and compares them with the model.
``CNT_WR_ERR`` and the write flag are taken from the number of non-OKAY write responses that the
memory model sent. ``irq_o`` must equal any ``ERR`` bit with its ``IRQ_EN`` bit.

While traffic runs, some tests poll ``STATUS`` and the counters. ``STATUS`` may hold only bank
codes 0 to 5, busy and the configuration bit. A counter must never go back, and a counter of
input events (triangles in, culled, rejected, damaged, passes, overflows, frames, tokens) must
never pass the model's value, since the model counts when the beat is accepted.

At every edge the monitor also checks that ``m_axis_tvalid_o`` holds with a stable payload while
stalled, that no handshake output is unknown, that ``bready`` and ``rready`` are high from cycle
2, that an APB access completes without wait states from cycle 2, and that the outputs named in
the specification are low in reset.

Not checked
-----------

- Timing promises: busy lag, the collision rules of ``ERR`` and counter reads, and the
  performance table. The 8-cycle release of the input after a commit is measured in ``smoke``,
  ``err_config``, ``reset_states`` and ``commit_checking``, and the one-cycle response of
  ``irq_o`` to ``IRQ_EN`` and ``ERR`` writes in ``regs`` only.
- ``STATUS`` bank states while the block is busy (only the idle value is compared).
- The block's state right after a reset in the middle of traffic beyond the output low and the
  cycle 1 checks: ``reset_mid`` only checks that everything after the reset is right.
- Counter wrap. Frame and pass numbers wrap in ``frames_wrap`` and ``passes_wrap``.
- Tiled use with the rasterizer.
- The order of reads in passes with planted corruption or read faults, where the replay may
  read ahead of a list's end.

Ambiguities in the specification
--------------------------------

- A two-beat entry burst with one beat of no strobes is allowed by the model.
