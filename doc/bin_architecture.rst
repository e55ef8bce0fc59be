Tile binner architecture
========================

The binner sits in front of the rasterizer. It takes the same input stream, stores every kept
triangle once in memory during a binning pass, and appends a reference to it in the list of every
bin that it can touch. When the pass has ended and all of its writes are answered, the replay
walks the bins in raster order and sends each one as a bin token followed by its triangles and
state, in the rasterizer's input format. The specification is ``doc/bin_interface.rst``; this
note describes how the units share the work.

.. code-block:: text

   s_axis -> car_bin_front -> car_bin_walk -> car_bin_list ------> car_bin_axi_wr --> AW/W/B
                |   records and tokens ---------------------------------^
                |   pass open and close            flush done, tail tables
                v                                        |
             car_bin_bank <------------------------------+       car_bin_axi_rd <-- AR/R
                ^                                                    ^
   APB4 -> car_bin_regs                     car_bin_replay ----------+
                                                   |
                                                   +--> m_axis (bin tokens, tokens, triangles)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - unit
     - job
   * - ``car_bin_front``
     - Parses the stream with the rasterizer's packet rules, keeps the current token and the
       primitive ID counter, snaps and sets up each triangle with the rasterizer's
       ``car_setup_vertex`` and ``car_setup_edge``, culls and rejects exactly as the
       rasterizer, computes the bin box, reserves record, token and chunk space, opens and closes
       passes, and writes records and tokens.
   * - ``car_bin_walk``
     - Walks the bin box row by row, one candidate bin a cycle, and lists a bin unless an edge
       is negative at all four corners. Each row searches outward from below the previous row's
       first listed bin, as ``car_coarse`` does with tiles.
   * - ``car_bin_list``
     - Keeps the per-bin state of the pass in a RAM, appends state, triangle and link entries,
       allocates chunks, combines entries in a buffer of open 64-byte lines, and at pass end
       writes the end entries and the bank's tail table.
   * - ``car_bin_axi_wr``
     - Merges the record, token and line bursts onto AW and W and counts the unanswered writes
       of each bank.
   * - ``car_bin_bank``
     - Holds the state and the pass record of each bank.
   * - ``car_bin_replay``
     - Replays ready banks in pass order, reads chunks, records and tokens, checks every entry,
       and drives the output stream.
   * - ``car_bin_axi_rd``
     - Two in-order read streams with their own buffers and reservations.
   * - ``car_bin_regs``
     - APB4 registers, the consistency check of the committed configuration, errors, interrupt
       and counters. The access decode and the response are the rasterizer's ``car_apb_access``,
       and the errors, interrupt and counters its ``car_event_regs``.

Passes and banks
----------------

A pass is opened by the front in the next bank in turn, which must be free. The front writes the
current token as token 0, then the records and tokens of the pass. It closes the pass once its
last write has been accepted by the write port, and sends a pass-end item down the walk behind the
last triangle of the pass. The list flushes its open lines, walks every bin once, writes the end
entries and the tail table, and reports the chunk count when its last write has been accepted.
The bank then drains until the write port's count of unanswered writes for the bank is zero, and
becomes ready. The replay takes banks in the same order, and frees each one when it is done.

The write port counts a burst as unanswered from the edge that accepts its first beat at the
port's input, and the pass events above are sent only after the last write of their unit has
been accepted. So a bank can never become ready while a write of its pass is still queued.

Chunk reservation
-----------------

A triangle whose bin box has B bins can make the pass allocate at most B chunks, one for each
bin whose tail chunk fills. The front keeps the chunks that earlier triangles did allocate and
the reservations of triangles still in the walk or the list. The walk returns, per triangle, the
bins it did not list, and the list returns one credit per listed bin, with a flag when that bin
took a chunk. When the sum of allocated chunks, pending reservations and B exceeds the pool, the
front waits until nothing is pending and decides on the exact count, so the passes of a frame do
not depend on timing.

Tail tables
-----------

The replay must ask a chunk read for exactly the beats that hold entries, which it can only do
if it knows each list's tail chunk and how full it is. The flush walk therefore writes, for
every bin, a word with the nonempty flag, the tail chunk and its fill into a table of the bank.
There is one table per bank, because the next pass flushes while the previous one replays. The
per-bin state RAM itself is free again as soon as the flush walk has passed a bin.

A bank's table is written only by the flush walk of its own pass, while the bank is binning or
flushing, and read only by the replay while the bank replays. A bank replays only after its flush is
done, and it is free again, so that a new pass can open in it, only after its replay is done. One
table is therefore never read and written in the same cycle, and each is a one-port RAM whose
address is the walk's bin while it writes and the replay's otherwise. The replay of one bank and
the flush of the other do run side by side, each on its own table.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - unit
     - words x bits
   * - per-bin state
     - ``car_bin_list``
     - 4,096 x 107
   * - tail table, one per bank
     - ``car_bin_list``
     - 4,096 x 28, twice, one port
   * - chunk read buffer
     - ``car_bin_axi_rd``
     - 32 x 256 and status
   * - record and token read buffer
     - ``car_bin_axi_rd``
     - 128 x 256 and status

The tail tables sit behind the one-port ``car_ram_1rw``, which maps to the platform's one-port
SRAM (two of 2,048 x 39 for each table), and every other RAM behind ``car_ram_1r1w``, which maps to
the register-file macros. Both do so in layout and in the macro mode of synthesis
(``doc/memories.rst``).
