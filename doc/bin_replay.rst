Binner bank unit, replay and read port
======================================

These three units take a pass from the end of its binning to the tiled output stream.
``car_bin_bank`` keeps the state and pass record of both banks, ``car_bin_replay`` reads the
ready banks in pass order and sends their bins, and ``car_bin_axi_rd`` issues the replay's reads
on two AXI IDs and buffers their data.

Bank unit
---------

Each bank has a state register and a pass record. A pass open loads the whole record, a pass
close adds the last flag and the record and token counts, and the list's flush adds
``chunk_top``. A draining bank becomes ready in the first cycle in which the write port reports
no unanswered burst of that bank.

The list can finish its flush walk while the front's last writes still wait at the write port,
so ``flush_done`` may arrive while the bank is still binning. The bank then stores
``chunk_top``, remembers the flush in a flag, and goes from flushing to draining one cycle after
``pass_close``. The bank and pass protocol model (``doc/bin_model.rst``) found this order.
Every other event that arrives in a state that does not expect it fails an assertion.

.. list-table::
   :header-rows: 1

   * - state
     - left on
     - to
   * - free
     - ``pass_open``
     - binning
   * - binning
     - ``pass_close`` (``flush_done`` before it is kept)
     - flushing
   * - flushing
     - ``flush_done``, or the kept flush
     - draining
   * - draining
     - ``wr_idle`` of the bank
     - ready
   * - ready
     - ``replay_start``
     - replaying
   * - replaying
     - ``replay_done``
     - free

Replay
------

The replay is a chain of stages joined by queues, so that the chunk reads, the entry checks,
the data reads and the output can each run ahead of the next.

.. list-table::
   :header-rows: 1

   * - stage
     - file
     - work
   * - sequencer
     - ``car_bin_replay.sv``
     - takes the next bank in turn, walks its bins in index order one a cycle, reads the tail
       table, issues each list's chunk reads and queues one job per bin or chunk
   * - decoder
     - ``car_bin_replay_decode.sv``
     - takes one entry a cycle from the chunk beats, runs every list check, hands each link back
       to the sequencer and queues bin tokens, entries and error marks as items
   * - read issue
     - ``car_bin_replay_emit.sv``
     - issues a record or token read for each entry item in list order
   * - emitter
     - ``car_bin_replay_emit.sv``
     - keeps the bin's current token, pending mark and last primitive ID, and writes the output
       beats of each item
   * - output queue
     - ``car_bin_replay_out.sv``
     - 16 beats; an item's beats become visible when the item commits, and a record with a read
       error rolls them back

The sequencer issues the chunk reads in list order and never ahead of an unanswered link. For a
bin without a list it queues a job at once, and for a list it reads the head chunk in the same
cycle. When the tail table shows that the head is also the tail, it goes on to the next bin;
otherwise it waits for the decoder to hand back the link (or the end of the list) and then reads
the next chunk. The decoder hands a link back as soon as it reaches slot 63, and it runs up to
64 entries ahead of the data reads, so the next chunk arrives well before the data reads run
dry. A tail chunk is read as ceil(F / 4) beats and any other chunk as 16.

The decoder applies the checks of the interface specification ("List checks and read errors")
to each entry before it acts on it. A failed check queues a list-error item and drops the rest
of the chunk's beats. A chunk beat with an error response queues a read-error item before the
first entry of that beat. Both items end the bin. Because the decoder runs ahead of the data, a
bin that a token read error ends still has items after that point, whose reads may already be
issued and whose links may already be followed. The emitter marks the bin dead at the error and
drops those items, their beats and their errors, so every error is counted as the specification
lists it. These extra reads stay inside the bank's regions and below its counts.

The emitter sends, for a triangle, the bin's current token with bits 63:32 replaced by the
primitive ID when a token is pending, when it is the bin's first triangle, or when the ID does
not follow the last one sent. It reserves room for four beats before it pushes the token, then
pushes the three record beats as they arrive. A record beat with an error rolls the token and
the beats back, the token stays pending and one read error is counted for the record. The
current token starts each bin at zero and is loaded from each state entry's token with bit 7
cleared. ``m_axis_tvalid_o`` comes from a flop of the output queue.

The bank-end item reaches the emitter after every beat of every read of the bank, including the
reads of a dead bin. The emitter then pulses ``replay_done_o``, in the same cycle as any last
error event. The sequencer waits for it before it takes the other bank, so the two banks are
never replayed at once.

Read port
---------

``car_bin_axi_rd`` keeps one reservation count for each stream. A request is accepted only when
its beats fit into the stream's buffer beside every beat already reserved, and a beat frees its
space when the replay pops it. The AR register takes one request a cycle, and when both streams
have a request that fits they alternate. R beats go by ID into the chunk buffer or the data
buffer, each a ``car_fifo``. ``m_axi_rready_o`` rises in cycle 2 and stays high.

RAMs and queues
---------------

.. list-table::
   :header-rows: 1

   * - queue
     - words
     - bits a word
   * - job queue (sequencer to decoder)
     - 32
     - 123
   * - entry queue (decoder to read issue)
     - 64
     - 76
   * - waiting queue (read issue to emitter)
     - 64
     - 76
   * - output queue
     - 16
     - 258
   * - chunk buffer (``ChunkBufBeats``)
     - 32
     - 258
   * - data buffer (``DataBufBeats``)
     - 128
     - 258

Every queue is a ``car_ram_1r1w``, through ``car_fifo`` except the output queue.

Verification
------------

``dv/unit/bin_replay`` runs the three units together over a memory model. The pass builder in
the testbench lays out records, tokens and lists as the interface specification describes the
list writer, and ``car_bin_replay_model.sv`` replays each pass from memory by the specification's
rules to give the expected output beats and error counts. The testbench drives the bank events
as the front and the list do, including ``flush_done`` before and in the same cycle as
``pass_close``. It runs:

- five directed passes. The first two have the flush before the close (the trace of the bank
  model), the fourth has 62 triangles in one bin, so that its end entry falls into slot 63, and
  the fifth numbers its continuation chunks from 8,192, beyond the width of a bin count,
- 120 passes over random grids and frames, about half of them with lists of several chunks, with
  each list check and read error forced in turn and then at random, random read latency up to
  150 cycles, gaps in the read data, address and sink stalls,
- a reset while a bank replays, after which a new pass must replay cleanly,
- a mesh pass of 4,096 triangles in 32 bins, eight consecutive IDs at a time, at a 100-cycle
  latency with neither memory nor sink stalling.

It checks every output beat, the read and list error counts, that a bank stays draining while
``wr_idle`` is low, that every read lies in the regions of the replayed bank and below its
counts, and that each kind of check, read error, chain, ID gap and end entry in slot 63 occurs.
``make vunit UNIT=bin_replay`` and ``make unit UNIT=bin_replay`` both pass at seed 1, and the
Verilator build also passes at seeds 2 to 5.

The mesh pass gives 12,833 output beats in 13,634 cycles from ``replay_start``, 0.941 beats a
cycle, against the specification's 0.9. It needs 12,288 record beats, 1,056 chunk beats and 32
token beats on the one read data channel over the same time, so the channel, not the replay,
sets the rate.

Synthesis
---------

Each unit was synthesized alone at the slow corner with ``make synth SYNTH_TOP=car_bin_bank``,
``SYNTH_TOP=car_bin_axi_rd`` and ``SYNTH_TOP=car_bin_replay``, under the unit constraints (ports
at a fifth of the period) and the script's default goal.

.. list-table::
   :header-rows: 1

   * - unit
     - WNS (ps)
     - area (um^2)
     - cells
     - registers
     - spare time by the layout estimate (ps)
   * - ``car_bin_bank``
     - 0
     - 358.4
     - 2,381
     - 778
     - 1,106
   * - ``car_bin_axi_rd``
     - 0
     - 1,100.7
     - 7,410
     - 2,158
     - 673
   * - ``car_bin_replay``
     - 0
     - 3,784.7
     - 25,400
     - 7,075
     - 60

RAMs above 4,096 bits are cut to one word in synthesis, so the arrays of both read buffers, the
entry and waiting queues and the output queue are not in these figures; the job queue
(3,936 bits) is. The replay's worst endpoint has 124.5 ps of slack, from the chunk beat input
through the entry checks into the entry queue. An earlier build, whose address adders took the
bases straight from the bank unit's outputs, missed by 35 ps at the record address and the chunk
address. The replay now copies the pass record at ``replay_start``.

What is not done
----------------

- Chunk reads follow list order, so a long list waits one read latency at each link. The mesh
  case keeps the data reads busy across that wait; a pass of long lists with few triangles in
  each chunk has not been measured.
- The replay of the next bank starts only after ``replay_done`` of the previous one, so each
  pass boundary costs about two read latencies.
- After a token read error the replay can read records, tokens and chunks of entries beyond the
  end of that bin's list, all within the bank. The specification asks for reads in the order in
  which the list needs them, and these reads are not needed.
- The testbench models the tail tables and the bank events; the list, the front and the write
  port are not in it.
- Synthesis cuts the RAMs above 4,096 bits to one word, so the timing of their read paths in
  macros is not measured here. ``bin_synthesis.rst`` times them in the binner's top.
