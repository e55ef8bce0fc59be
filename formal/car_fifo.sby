[tasks]
prove

[options]
mode prove
depth 20
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_ram_1r1w.sv car_fifo.sv car_fifo_formal.sv --top car_fifo_formal
prep -top car_fifo_formal
async2sync

[files]
../rtl/car_pkg.sv
../rtl/car_ram_1r1w.sv
../rtl/car_fifo.sv
../rtl/car_assert.svh
car_fifo_formal.sv
