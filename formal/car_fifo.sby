[tasks]
d4
d8
d64

[options]
mode prove
multiclock off
timeout 300
d8: depth 4
d64: depth 4

[engines]
d4: abc pdr
d8: smtbmc yices
d64: smtbmc yices

[script]
d4:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_fifo_formal.sv --top car_fifo_formal -G Depth=4
--
d8:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_fifo_formal.sv --top car_fifo_formal -G Depth=8
--
d64:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_fifo_formal.sv --top car_fifo_formal -G Depth=64
--
prep -top car_fifo_formal
async2sync

[files]
../rtl/car_pkg.sv
../rtl/car_ram_1r1w.sv
../rtl/car_fifo.sv
../rtl/car_assert.svh
car_fifo_formal.sv
