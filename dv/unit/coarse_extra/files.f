+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_coarse_pkg.sv
../../../rtl/car_coarse_prep.sv
../../../rtl/car_coarse_walk.sv
../../../rtl/car_coarse_test.sv
../../../rtl/car_coarse.sv
../../common/car_tb_common_pkg.sv
car_coarse_extra_tb.sv
