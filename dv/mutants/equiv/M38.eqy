# Run in build/mutants/M38 after dv/mutants/run.sh M38. Gold is the product tree, gate the copy.
# The two exponents are equal exactly where the compares differ, and either arm then loads the same
# value, so the registers are matched by name and proved one cycle deep. The multiplier, adders,
# delay line and table are the same in both trees and are kept as black boxes.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_delay.sv ../../../rtl/car_fp_mul.sv ../../../rtl/car_fp_add.sv ../../../rtl/car_lod_log2_table.sv ../../../rtl/car_lod_level.sv --top car_lod_level
blackbox car_fp_mul car_fp_add car_delay car_lod_log2_table
hierarchy -top car_lod_level
prep -top car_lod_level
opt_dff
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_delay.sv rtl/car_fp_mul.sv rtl/car_fp_add.sv rtl/car_lod_log2_table.sv rtl/car_lod_level.sv --top car_lod_level
blackbox car_fp_mul car_fp_add car_delay car_lod_log2_table
hierarchy -top car_lod_level
prep -top car_lod_level
opt_dff
async2sync

[collect *]
group * \1

[strategy sat]
use sat
depth 1
