Memories
========

Every RAM of the block sits behind ``car_ram_1r1w``, one write port and one read port with one
cycle of read latency. An array of 4,096 bits or less stays in flops. A larger array maps to the
ASAP7 platform's 1R1W register files (``fakeregfile_32x46``, ``fakeregfile_64x64`` and
``fakeregfile_128x64``), tiled in width and depth, because the layout flow refuses memories above
4,096 bits. The wrapper is the only place that knows about the register files.

The binner's tail tables are read and written in different cycles, so they sit behind the
one-port ``car_ram_1rw`` instead, which maps to the platform's one-port SRAM
``fakeram7_2048x39`` (section `One-port RAM`_).

Macro choice
------------

For each macro the wrapper counts the tiles it needs (rows of ``ceil(Depth / words)`` by columns
of ``ceil(Width / bits)``) and takes the macro whose tiles cover the least footprint, using the
LEF sizes below. The choice is made from parameters at elaboration.

.. list-table::
   :header-rows: 1

   * - macro
     - words x bits
     - LEF size
     - footprint
   * - ``fakeregfile_32x46``
     - 32 x 46
     - 6.08 x 16.80 um
     - 102.1 um2
   * - ``fakeregfile_64x64``
     - 64 x 64
     - 8.36 x 28.00 um
     - 234.1 um2
   * - ``fakeregfile_128x64``
     - 128 x 64
     - 8.36 x 33.60 um
     - 280.9 um2

With the default of 32 slots every RAM of the block is above the limit:

.. list-table::
   :header-rows: 1

   * - unit
     - RAM
     - words x bits
     - macro
     - rows x columns
     - macros
   * - ``car_top``
     - token FIFO (``u_token_fifo``)
     - 128 x 256
     - ``fakeregfile_128x64``
     - 1 x 4
     - 4
   * - ``car_order``
     - quad queue (``u_quad_queue``)
     - 64 x 466
     - ``fakeregfile_64x64``
     - 1 x 8
     - 8
   * - ``car_order``
     - uv queue (``u_uv_queue``)
     - 64 x 464
     - ``fakeregfile_64x64``
     - 1 x 8
     - 8
   * - ``car_bary``
     - slot RAM (``u_slot_ram``)
     - 32 x 701
     - ``fakeregfile_32x46``
     - 1 x 16
     - 16
   * - ``car_lod``
     - slot RAM (``u_slot_ram``)
     - 32 x 741
     - ``fakeregfile_32x46``
     - 1 x 17
     - 17

That is 53 macros in all (4 of 128x64, 16 of 64x64, 33 of 32x46), about 8,238 um2 of footprint.
``car_regs``, ``car_setup``, ``car_coarse``, ``car_fine`` and ``car_issue`` hold no macro. The
instances are named ``g_macros.g_row[r].g_col[c].g_<macro>.u_macro`` inside each wrapper.

None of these users needs more than one row. Rows are still supported and tested: the write
enable goes to the row that the upper address bits select, the read enable likewise, and the row
of the last read is registered to pick that row's output. With the footprints above,
``fakeregfile_64x64`` is never chosen for more than one row, because two rows of it cost more than
one of ``fakeregfile_128x64``.

Pins and ties
-------------

The LEF and Liberty give every macro the same pins, with the widths of its shape.

.. list-table::
   :header-rows: 1

   * - pin
     - direction
     - wrapper connection
   * - ``wclk``, ``rclk``
     - in
     - ``clk_i``
   * - ``wen_in``
     - in
     - ``we_i`` and the row's address match
   * - ``waddr_in``
     - in
     - low bits of ``waddr_i``
   * - ``wdata_in``
     - in
     - the column's slice of ``wdata_i``, zero above ``Width``
   * - ``wmask_in``
     - in
     - one for bits below ``Width``, zero above
   * - ``ren_in``
     - in
     - ``re_i`` and the row's address match
   * - ``raddr_in``
     - in
     - low bits of ``raddr_i``
   * - ``rdata_out``
     - out
     - the column's slice of ``rdata_o``; bits above ``Width`` are left open

Padding bits of the last column are never written and never read. We take ``wmask_in`` as active
high (a one writes the bit). The Liberty makes the pin part of the write but gives no polarity,
so this is an assumption.

Read latency and same-address rule
----------------------------------

In the Liberty, ``rdata_out`` has a rising-edge arc from ``rclk`` (218 ps) and every input has
setup and hold to its clock (50 ps), so the read is synchronous. The macro output takes the place
of the wrapper's read register: read data appears one cycle after ``re_i``, as in the flop
version. The Liberty says nothing of the output while ``ren_in`` is low. We take it to hold, as
the platform's Verilog for the 32x46 register file (the one whose pins match) does, and
``car_lod`` relies on that hold in its gap cycle. With rows, the registered row select also loads
only on a read, so the held data stays selected.

A read of the address written in the same cycle is not allowed, because the macro does not say
which value the read returns. The wrapper asserts against it in simulation, and the macro model
returns X for such a read, so a violation also fails the data checks of a test on the macro path.
For the users:

- ``car_fifo`` (token FIFO, quad and uv queues) reads at ``rd_ptr_q`` only while the RAM holds an
  entry and writes at ``wr_ptr_q`` only when the FIFO is not full. The write pointer leads the read
  pointer by the RAM's entry count, which lies between 1 and Depth - 1 whenever both happen, so
  the two addresses differ. The wrapper's same-address assertion is also compiled into the
  proofs, so ``make formal`` proves the rule unbounded for FIFOs of depth 4, 8 and 64 and within
  ``car_order``'s credit proof. The 128-entry token FIFO is the same logic at another depth and
  is covered by the simulation assertion.
- The slot RAMs are written by setup at allocation, and a slot is allocated only after ``car_lod``
  frees it following its last read, with ``car_bary``'s reads of the slot ahead of ``car_lod``'s.
  Here the rule rests on the slot protocol and on the simulation assertion, which every test of
  ``make test`` runs with.

Contents are not reset, in flops or in macros.

One-port RAM
------------

``car_ram_1rw`` has one address and does a read or a write each cycle, with the read side of
``car_ram_1r1w``: read data appears one cycle after ``re_i`` and holds while no read is made. A
write takes its cycle, so the flop version does not read while ``we_i`` is high either. An array of
4,096 bits or less stays in flops. A larger one, under ``CAR_RAM_MACROS``, is tiled on
``fakeram7_2048x39`` in rows of 2,048 words and columns of 39 bits, and its only user is the
binner.

.. list-table::
   :header-rows: 1

   * - user
     - words x bits
     - rows x columns
     - macros
   * - ``car_bin_list``, tail table of each bank (``g_tail[k].u_tail_ram``)
     - 4,096 x 28
     - 2 x 1
     - 2, 4 for both banks

The macro is 20.33 x 166.6 um (3,387 um2 of footprint) with 94 pins on its left edge on M4,
1.776 um apart. The instances are named ``g_macros.g_row[r].g_col[c].u_macro`` inside the
wrapper.

.. list-table::
   :header-rows: 1

   * - pin
     - direction
     - wrapper connection
   * - ``clk``
     - in
     - ``clk_i``
   * - ``ce_in``
     - in
     - ``we_i`` or ``re_i``, and the row's address match
   * - ``we_in``
     - in
     - ``we_i``
   * - ``addr_in``
     - in
     - low 11 bits of ``addr_i``
   * - ``wd_in``
     - in
     - the column's slice of ``wdata_i``, zero above ``Width``
   * - ``rd_out``
     - out
     - the column's slice of the read word; bits above ``Width`` are left open

In the Liberty, ``rd_out`` has a rising-edge arc from ``clk`` (218 ps) and ``ce_in``, ``we_in``,
``addr_in`` and ``wd_in`` have setup and hold to it (50 ps). It has no write mask, so padding bits
are written as zero. The Liberty describes the output only as the read of ``addr_in``, and the
platform's own Verilog of the macro drives it to X while ``ce_in`` is low, so we do not rely on a
hold. The wrapper registers that a read was made, passes the macro's output in the cycle after it
and otherwise a copy of the last word read (``hold_q``, 28 flops for a tail table). With rows, the
row of the last read is registered as well.

A read and a write in one cycle are not allowed, and the wrapper asserts against them in
simulation (``one_access_a``), beside its address range. For the tail tables the rule rests on the
bank protocol: a bank's table is written only by the flush walk of its own pass, while the bank is
binning or flushing, and read only while it replays (``tail_read_replaying_a`` in
``car_bin_replay``). In the binner's bank model (``doc/bin_model.rst``) the table is likewise
written only by the flush, which asserts that its bank is binning or flushing, and read only by the
replay of the replaying bank. The list's cover point ``list_flush_beside_replay_c`` is a cycle in which one bank's table is written
while the other's is read.

Simulation models
-----------------

``dv/models`` holds our own model of each macro, written from the LEF pin list and the Liberty
arcs: ``fakeregfile_32x46.sv``, ``fakeregfile_64x64.sv`` and ``fakeregfile_128x64.sv`` over a
shared ``car_regfile_model.sv``. They have no delays. An unknown write enable or write address
makes every word X, an unknown read enable or read address makes the output X, and a read of the
word written on the same edge returns X. Nothing from the platform is copied. The platform's own
Verilog files for the 64x64 and 128x64 register files have the pins of a one-port RAM
(``addr_in``, ``ce_in``, ``clk``), which do not match their LEF and Liberty, so they could not be
used in any case.

``fakeram7_2048x39.sv`` models the one-port SRAM from its own LEF and Liberty. With ``ce_in`` high
it writes ``wd_in`` when ``we_in`` is high and reads otherwise. The output is X after a write and
after a cycle with ``ce_in`` low, because the Liberty gives it no value there, so a wrapper that
relied on a hold would fail its tests on the model. An unknown enable or address of a possible
write makes every word X, and an unknown read makes the output X.

The define ``CAR_RAM_MACROS`` selects the macro path. Without it every array stays in flops, and
that remains the default for lint, ``make synth`` and every test except these, which select the
macro path:

- ``dv/tb/macros.f``, the top-level testbench with the macro models, used by the ``macro`` tests of
  ``dv/regress.list`` (smoke, one random test and back-to-back tokens);
- ``dv/unit/ram/files.f``, the wrapper's own testbench (``make unit UNIT=ram``);
- the macro mode of synthesis used by ``make netlist-sim``.

Tests
-----

``make unit UNIT=ram`` drives eight wrapper shapes with random writes and reads, a quarter of the
reads aimed at the word written the cycle before, and checks every read of a written word against
an array in the testbench. It also compares each shape's macro, rows and columns with the values
worked out by hand from the footprints. In words x bits, the shapes are 64 x 92 (32x46, 2 rows x
2 columns), 200 x 70 (128x64, 2 x 2, last row partly used), 64 x 466 (64x64, 1 x 8), 32 x 701
(32x46, 1 x 16), 128 x 256 (128x64, 1 x 4), 16 x 32 (flops), 16 x 300 (32x46, 1 x 7, fewer
address bits than the macro) and 96 x 46 (128x64, 1 x 1).

A directed sequence on one macro model checks the read latency, the hold while the read enable is
low, the write mask, the X of a same-address read and the loss of every word after an unknown
write enable. Under Verilator, which has two states, the checks that expect X are skipped and the
run says so.

The ``macro`` tests of ``dv/regress.list`` run the smoke, random and back-to-back token top-level
tests with every RAM of the block on the macro models, from a random start state like the other
top-level tests.

``car_ram_1rw`` has no testbench of its own and no regression test on its macro path. Its flop
version runs in every binner and system test. Its macro path runs on the model in ``make
netlist-sim-bin``, and it was run by hand at the RTL with ``CAR_RAM_MACROS`` and the models of
``dv/models``: the binner tests ``smoke``, ``random``, ``perf_overlap``, ``frames``,
``reset_mid``, ``passes_wrap`` and ``max_grid``, the list's unit testbench and ``sys_smoke``
passed. On a copy of the wrapper without the read hold, ``smoke`` failed on the model with two
chunk reads of the wrong length, because the replay holds a tail word across cycles.

Netlist simulation
------------------

``make netlist-sim`` synthesizes the whole design with the macros kept as cells and runs the smoke
test on that netlist with the ASAP7 standard-cell models and our macro models, started from X with
no random start state and without timing. The testbench checks every cycle after reset that
``s_axis_tready_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``, ``pready_o``, ``pslverr_o`` and
``irq_o`` are known, and during reset that the first four of them are low.

.. list-table::
   :header-rows: 1

   * - quantity
     - result
   * - macros in the netlist
     - 4 ``fakeregfile_128x64``, 16 ``fakeregfile_64x64``, 33 ``fakeregfile_32x46``
   * - cells and area (macros included) at the slow corner
     - 141,314.9 um2, WNS 0 and a worst endpoint of +81.9 ps at this commit; WNS -33.5 ps before
       the coarse fix (``doc/synthesis.rst``)
   * - smoke test on the netlist
     - passes: 566 cycles, 241 output beats, every control output known from the first cycle
       after reset
   * - random test on the netlist (``make netlist-sim TEST=random``)
     - passes: 151,158 cycles, 44,661 quads and 145 tokens against the reference model

The timing of this run rests on estimated wires and ideal clocks. Before the accept-corner offset
of ``car_coarse`` was split over two stages it missed by 33.5 ps at the corner sums
(``u_prep.sum_q``), a stage that met with slack in ``make synth`` of the same RTL; the macro
mode now meets the clock, by 81.9 ps at its worst endpoint. The balanced goal shapes each path only as far as its own estimate needs, so a
different design around the path (here the macros in place of the one-word RAMs) moves it. The
netlist is used here for function only. No other top-level test has been run on the netlist.
