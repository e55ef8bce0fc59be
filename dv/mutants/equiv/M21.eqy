# Run in build/mutants/M21 after dv/mutants/run.sh M21. Gold is the product tree, gate the copy.
# Every register is given its reset value as initial value, so both designs start from reset.
[gold]
read_slang -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_fp_add.sv --top car_fp_add
prep -top car_fp_add
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
async2sync

[gate]
read_slang -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_fp_add.sv --top car_fp_add
prep -top car_fp_add
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
async2sync

# Stages 3 to 5 stay in one partition, so the reset value of sign_q3 meets the zero sum and the
# normal class that travel beside it
[match *]
gold-nomatch sign_q3
gate-nomatch sign_q3
gold-nomatch sign_q4
gate-nomatch sign_q4
gold-nomatch class_q3
gate-nomatch class_q3
gold-nomatch class_q4
gate-nomatch class_q4
gold-nomatch sum_q
gate-nomatch sum_q
gold-nomatch zero_d
gate-nomatch zero_d
gold-nomatch zero_q
gate-nomatch zero_q
gold-nomatch s_d
gate-nomatch s_d
gold-nomatch s_q
gate-nomatch s_q

[strategy pdr]
use sby
engine abc pdr
