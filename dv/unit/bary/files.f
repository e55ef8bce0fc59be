+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fp_mul.sv
../../../rtl/car_fp_add.sv
../../../rtl/car_int2fp.sv
../../../rtl/car_recip_table.sv
../../../rtl/car_recip.sv
../../../rtl/car_delay.sv
../../../rtl/car_bary_add3.sv
../../../rtl/car_bary_eval.sv
../../../rtl/car_bary_pixel.sv
../../../rtl/car_bary.sv
../../common/car_tb_common_pkg.sv
car_bary_tb.sv
