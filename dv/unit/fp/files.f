+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_fp_mul.sv
../../../rtl/car_fp_add.sv
../../../rtl/car_int2fp.sv
../../common/car_tb_common_pkg.sv
car_fp_tb.sv
