+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_fp_mul.sv
../../../rtl/car_fp_add.sv
../../../rtl/car_int2fp.sv
../../../rtl/car_recip_table.sv
../../../rtl/car_recip.sv
../../../rtl/car_delay.sv
../../../rtl/car_setup_weight_pkg.sv
../../../rtl/car_setup_weight_csa.sv
../../../rtl/car_setup_weight_cpa.sv
../../../rtl/car_setup_weight_mul.sv
../../../rtl/car_setup_weight_wprod.sv
../../../rtl/car_setup_weight_terms.sv
../../../rtl/car_setup_weight_conv.sv
../../../rtl/car_setup_weight_sums.sv
../../../rtl/car_setup_weight_diff.sv
../../../rtl/car_setup_weight_lanes.sv
../../../rtl/car_setup_weight_store.sv
../../../rtl/car_setup_weight_entry.sv
../../../rtl/car_setup_weight_out.sv
../../../rtl/car_setup_weight.sv
car_setup_weight_tb.sv
