# Run in build/mutants/M27 after dv/mutants/run.sh M27. Gold is the product tree, gate the copy.
# Every register is given its reset value as initial value, so both designs start from reset.
[gold]
read_slang -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_fp_mul.sv ../../../rtl/car_fp_add.sv ../../../rtl/car_lod_log2_table.sv ../../../rtl/car_lod_delay.sv ../../../rtl/car_lod_level.sv --top car_lod_level
prep -flatten -top car_lod_level
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
async2sync

[gate]
read_slang -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_fp_mul.sv rtl/car_fp_add.sv rtl/car_lod_log2_table.sv rtl/car_lod_delay.sv rtl/car_lod_level.sv --top car_lod_level
prep -flatten -top car_lod_level
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
async2sync

# The reset value of all_zero_q reaches all_zero_log_q beside the length computed from the reset
# value of norm_q, which is zero. Its path through the squares and the adders stays in the
# partition. The mantissa products are matched, because a zero operand selects a zero product.
[match *]
gold-nomatch norm_q
gate-nomatch norm_q
gold-nomatch all_zero_*
gate-nomatch all_zero_*
gold-nomatch u_delay_side.*
gate-nomatch u_delay_side.*
gold-nomatch square
gate-nomatch square
gold-nomatch u_length_*
gate-nomatch u_length_*
gold-nomatch length_*
gate-nomatch length_*
gold-nomatch lod_d
gate-nomatch lod_d
gold-nomatch gen_square*.u_square.a_*
gate-nomatch gen_square*.u_square.a_*
gold-nomatch gen_square*.u_square.b_*
gate-nomatch gen_square*.u_square.b_*
gold-nomatch gen_square*.u_square.class_*
gate-nomatch gen_square*.u_square.class_*
gold-nomatch gen_square*.u_square.sign_*
gate-nomatch gen_square*.u_square.sign_*
gold-nomatch gen_square*.u_square.p_*
gate-nomatch gen_square*.u_square.p_*

# One partition holds all logic between the matched registers, which saves a solver run per bit
[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
