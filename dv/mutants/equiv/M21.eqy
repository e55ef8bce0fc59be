# Run in build/mutants/M21 after dv/mutants/run.sh M21: gold is the product tree, gate the copy.
[gold]
read_slang -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_fp_add.sv --top car_fp_add
prep -top car_fp_add
async2sync

[gate]
read_slang -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_fp_add.sv --top car_fp_add
prep -top car_fp_add
async2sync

# Stages 3 to 5 form one partition, so the reset value of sign_q3 meets the zero sum beside it
[match *]
gold-nomatch sign_q3
gate-nomatch sign_q3
gold-nomatch sign_q4
gate-nomatch sign_q4
gold-nomatch zero_q
gate-nomatch zero_q
gold-nomatch sum_q
gate-nomatch sum_q
gold-nomatch class_q3
gate-nomatch class_q3
gold-nomatch class_q4
gate-nomatch class_q4
gold-nomatch s_d
gate-nomatch s_d

[strategy pdr]
use sby
engine abc pdr
