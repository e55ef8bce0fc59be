# Run in build/mutants/M86 after dv/mutants/run.sh M86. Gold is the product tree, gate the copy.
# The minimum is chosen for a biased level equal to it as well, which is then the same value, so the
# registers are matched by name and proved one cycle deep. The FP32 blocks, delay line, log2 blocks
# and output FIFO are the same in both trees and are kept as black boxes.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_tex_pkg.sv ../../../rtl/car_ram_1r1w.sv ../../../rtl/car_fifo.sv ../../../rtl/car_delay.sv ../../../rtl/car_fp_mul.sv ../../../rtl/car_fp_add.sv ../../../rtl/car_tex_lod_log2_table.sv ../../../rtl/car_tex_lod_log2.sv ../../../rtl/car_tex_lod.sv --top car_tex_lod
blackbox car_fp_mul* car_fp_add* car_delay* car_tex_lod_log2* car_fifo*
hierarchy -top car_tex_lod
prep -top car_tex_lod
opt_dff
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_tex_pkg.sv rtl/car_ram_1r1w.sv rtl/car_fifo.sv rtl/car_delay.sv rtl/car_fp_mul.sv rtl/car_fp_add.sv rtl/car_tex_lod_log2_table.sv rtl/car_tex_lod_log2.sv rtl/car_tex_lod.sv --top car_tex_lod
blackbox car_fp_mul* car_fp_add* car_delay* car_tex_lod_log2* car_fifo*
hierarchy -top car_tex_lod
prep -top car_tex_lod
opt_dff
async2sync

[collect *]
group * \1

[strategy sat]
use sat
depth 1
