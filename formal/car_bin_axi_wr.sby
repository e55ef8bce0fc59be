[tasks]
o2
o4

[options]
mode prove
multiclock off
timeout 600
depth 6

[engines]
smtbmc yices

[script]
o2:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_bin_pkg.sv car_ram_1r1w.sv car_fifo.sv car_bin_axi_wr.sv car_bin_axi_wr_formal.sv --top car_bin_axi_wr_formal -G Outstanding=2
--
o4:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_bin_pkg.sv car_ram_1r1w.sv car_fifo.sv car_bin_axi_wr.sv car_bin_axi_wr_formal.sv --top car_bin_axi_wr_formal -G Outstanding=4
--
prep -top car_bin_axi_wr_formal
async2sync

[files]
../rtl/car_pkg.sv
../rtl/car_bin_pkg.sv
../rtl/car_ram_1r1w.sv
../rtl/car_fifo.sv
../rtl/car_bin_axi_wr.sv
../rtl/car_assert.svh
car_bin_axi_wr_formal.sv
