+incdir+.
../../rtl/car_pkg.sv
../common/car_tb_common_pkg.sv
car_ref_pkg.sv
car_ref_selftest.sv
