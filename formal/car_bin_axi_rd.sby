[tasks]
b2
b4

[options]
mode prove
multiclock off
timeout 600

[engines]
abc pdr

[script]
b4:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_bin_pkg.sv car_ram_1r1w.sv car_fifo.sv car_bin_axi_rd.sv car_bin_axi_rd_formal.sv --top car_bin_axi_rd_formal -G ChunkBufBeats=4 -G DataBufBeats=4
--
b2:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_bin_pkg.sv car_ram_1r1w.sv car_fifo.sv car_bin_axi_rd.sv car_bin_axi_rd_formal.sv --top car_bin_axi_rd_formal -G ChunkBufBeats=2 -G DataBufBeats=3
--
prep -top car_bin_axi_rd_formal
async2sync

[files]
../rtl/car_pkg.sv
../rtl/car_bin_pkg.sv
../rtl/car_ram_1r1w.sv
../rtl/car_fifo.sv
../rtl/car_bin_axi_rd.sv
../rtl/car_assert.svh
car_bin_axi_rd_formal.sv
