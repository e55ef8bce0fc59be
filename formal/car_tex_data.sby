[tasks]
d2
d4
reach

[options]
multiclock off
timeout 900
d2:
mode prove
--
d4:
mode prove
--
reach:
mode cover
depth 24
--

[engines]
d2:
abc pdr
--
d4:
abc pdr
--
reach:
smtbmc bitwuzla
--

[script]
d2:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_tex_pkg.sv car_ram_1r1w.sv car_fifo.sv car_tex_data.sv car_tex_data_formal.sv --top car_tex_data_formal -G FifoDepth=2
--
d4:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_tex_pkg.sv car_ram_1r1w.sv car_fifo.sv car_tex_data.sv car_tex_data_formal.sv --top car_tex_data_formal -G FifoDepth=4
--
reach:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_tex_pkg.sv car_ram_1r1w.sv car_fifo.sv car_tex_data.sv car_tex_data_formal.sv --top car_tex_data_formal -G FifoDepth=2
--
prep -top car_tex_data_formal
async2sync
memory_map -formal
opt -fast
opt_clean

[files]
../rtl/car_pkg.sv
../rtl/car_tex_pkg.sv
../rtl/car_ram_1r1w.sv
../rtl/car_fifo.sv
../rtl/car_tex_data.sv
../rtl/car_assert.svh
car_tex_data_formal.sv
