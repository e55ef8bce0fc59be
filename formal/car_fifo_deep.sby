[tasks]
d8
d64

[options]
mode prove
depth 4
timeout 300
multiclock off

[engines]
smtbmc yices

[script]
d8:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_fifo_deep_formal.sv --top car_fifo_deep_formal -G Depth=8
--
d64:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_fifo_deep_formal.sv --top car_fifo_deep_formal -G Depth=64
--
prep -top car_fifo_deep_formal
async2sync

[files]
../rtl/car_pkg.sv
../rtl/car_ram_1r1w.sv
../rtl/car_fifo.sv
../rtl/car_assert.svh
car_fifo_deep_formal.sv
