+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_coarse_pkg.sv
../../../rtl/car_fine_pkg.sv
../../../rtl/car_fine_walk.sv
../../../rtl/car_fine_test.sv
../../../rtl/car_fine_pack.sv
../../../rtl/car_fine.sv
../../common/car_tb_common_pkg.sv
car_fine_tb.sv
