Texture unit architecture
=========================

``car_tex_top`` is a chain of eight units with a register file beside them. Requests enter at
``car_tex_in`` and leave, one beat each and in order, from ``car_tex_filter``. Every item
between two units is one of the package's stage items, passed over a valid/ready link, and no
unit reorders. The specification is ``doc/tex_interface.rst``. This note describes how the units
are put together, and the unit notes below give their insides.

.. code-block:: text

   s_axis -> car_tex_in -> car_tex_lod -> car_tex_probe -> car_tex_addr -> car_tex_tag
                                                                           |  passes   ^ releases
                                                                           |           | filled bits
                                                                           +------> car_tex_data -> car_tex_filter -> m_axis
                                                                           | misses     ^ line writes
                                                                           v            |
                                                                        car_tex_fill ---+ <-> AXI4 AR/R

   APB4 <-> car_tex_regs   desc to car_tex_in, lod, addr, data and fill; levels to car_tex_fill;
                           hold to car_tex_in; invalidate to car_tex_tag; empty and events back

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - unit
     - job
     - output buffering
   * - ``car_tex_in``
     - packet parsing with four packet buffers, malformed and invalid-slot requests, quad
       differences; one item per active pixel, or one marker per request without one
     - FIFO of 10 credits (a RAM of 16 entries)
   * - ``car_tex_lod``
     - scaled gradients, squared lengths, exact log2, probe count, LOD, level choice and filter
     - FIFO of 25 credits in two halves (RAMs of 32 entries)
   * - ``car_tex_probe``
     - one item per probe on each level, probe positions along the major axis
     - FIFO of 15 credits (a RAM of 16 entries)
   * - ``car_tex_addr``
     - fixed point, wrap modes, texel indices, blocks, border flags, repeat-edge conflicts
     - 8-entry FIFO, credits
   * - ``car_tex_tag``
     - split of conflicting probes into passes, two-stage lookup, victims, reference counts,
       miss queue
     - the latency FIFO in ``car_tex_data``; 32-line miss queue
   * - ``car_tex_fill``
     - block addresses, AXI4 reads, decoding to RGBA8, line writes
     - 32-entry FIFO of reads in flight
   * - ``car_tex_data``
     - latency FIFO, the wait for filled lines, data bank reads, border colors, releases
     - output queue of 5 places, counted over its read stage (a RAM of 8 entries)
   * - ``car_tex_filter``
     - channel expansion, bilinear, level and probe sums, 1/N, FP16, response assembly
     - the response register; the whole unit advances together behind it
   * - ``car_tex_regs``
     - descriptors, commit and invalidate, descriptor check, level table, errors, counters (in
       ``car_tex_regs_group`` with the drain flag)
     -

Latencies
~~~~~~~~~

With nothing waiting, an item spends these cycles in each unit, counted from its input
handshake to the head of its output buffer: ``car_tex_in`` 7 from issue (8 from the ``tlast``
beat), ``car_tex_lod`` 22, ``car_tex_probe`` 12, ``car_tex_addr`` 5, ``car_tex_tag`` 2 to the
latency FIFO, ``car_tex_data`` 1 from the head's read to its output queue, and
``car_tex_filter`` 12 to the response port. A miss reaches the read port four cycles after
``car_tex_fill`` takes it, and its line is written one cycle after the last beat.

Flow control
------------

The units that use the shared FP32 pipelines (``car_tex_in``, ``car_tex_lod``,
``car_tex_probe``) cannot hold those pipelines, so each issues an item only with a credit for a
place in its own output FIFO, and ``car_tex_addr`` works the same way, so a ready signal never
crosses more than one unit. Each FIFO is the least depth at which its unit takes one item a cycle
even when a held cycle of its output has sent the FIFO's pushes through its RAM, so a cycle in
which the next unit holds its ready costs no more than that cycle (``tex_front.rst``). The output
queue of ``car_tex_data`` is sized the same way.

The tag unit moves a pass at one a cycle, hit or miss, into the 128-pass latency FIFO, and a
pass waits only for a set whose every way is in use, a full latency FIFO or a full miss queue.
The latency FIFO's head waits for its lines' fills, so the memory latency is absorbed there and
not by a stall. Reference counts keep every line that a queued pass reads until the head has
read it.

The filter has no FIFO. All its stages advance while its response register is free or being
taken, so a held response port stops the filter with every item in place. Its ``in_ready_o``
comes from a skid register, which keeps the response port's ready out of ``car_tex_data``.

Memories
--------

.. list-table::
   :header-rows: 1

   * - storage
     - size
     - where
   * - latency FIFO (``car_tex_data``)
     - 128 passes of 109 bits
     - ``car_fifo`` over ``car_ram_1r1w``, register-file macros
   * - data banks (``car_tex_data``)
     - 4 banks of 256 words of 128 bits
     - ``car_ram_1r1w``, register-file macros
   * - front-end output FIFOs
     - 10, 25, 15 and 8 credits, RAMs of 16, 32, 16 and 8 entries
     - ``car_fifo``, flops (each at most 4,096 bits; that of ``car_tex_lod`` is two FIFOs of half
       the item's width)
   * - tags, valid, filled and error bits, reference counts (``car_tex_tag``)
     - 256 lines
     - flops, so a lookup reads every way at once and an invalidate clears all lines in a cycle
   * - miss queue (``car_tex_tag``), reads in flight (``car_tex_fill``)
     - 32 lines each
     - flops
   * - staged and committed descriptors, level table (``car_tex_regs``)
     - 8 slots, 15 levels a slot
     - flops
   * - log2, probe offset and sRGB tables
     - 512, 16 x 16 and 256 entries
     - constant logic, generated by scripts in ``rtl/gen/``

Maintenance and drain
---------------------

``car_tex_regs`` raises ``hold_o`` for a commit or invalidate. ``car_tex_in`` then stops
accepting at the next packet boundary. The top forms the AND of every unit's idle state:
``busy_o`` low on every unit, and ``empty_o`` of ``car_tex_tag``, which covers lines whose fills
are outstanding. ``car_tex_regs_group``, which holds the registers, loads it into the flop that
drives ``empty_i`` of the registers each cycle. The registers copy the staged
descriptors, build the level table, and pulse ``invalidate_o``, which clears every line in
``car_tex_tag``. The descriptors and the level table therefore never change while an item is
in flight, and each unit reads ``desc_i[slot]`` directly.

Counter events
--------------

.. list-table::
   :header-rows: 1

   * - event
     - unit
     - signal
   * - request
     - ``car_tex_filter``
     - ``sent_o``
   * - malformed, invalid
     - ``car_tex_in``
     - ``malformed_o``, ``invalid_o``
   * - probe, lookup, stall_set
     - ``car_tex_tag``
     - ``probe_o``, ``lookup_o``, ``stall_set_o``
   * - miss, fill_beat, mem_error
     - ``car_tex_fill``
     - ``miss_o``, ``fill_beat_o``, ``mem_error_o``

Each is a one-cycle pulse. The top collects them into a ``car_tex_events_t``, and the registers
register it once before the counters and error flags.

Unit notes
----------

- ``tex_front.rst``: ``car_tex_in``, ``car_tex_lod``, ``car_tex_probe`` and ``car_tex_addr``,
  their arithmetic, tables and unit tests.
- ``tex_cache.rst``: lines and tags, ``car_tex_tag``, ``car_tex_fill`` and ``car_tex_data``,
  their checks and testbench. ``tex_model.rst`` gives the two model checks of the cache.
- ``tex_back.rst``: ``car_tex_filter``, ``car_tex_regs`` and ``car_tex_top``.
- ``tex_synthesis.rst``: both synthesis runs of ``car_tex_top``, their per-unit tables and the
  paths that were fixed to meet the clock.
