+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_fp_mul.sv
../../../rtl/car_fp_add.sv
car_fp_extra_tb.sv
