+incdir+.
../../rtl/car_pkg.sv
car_ref_pkg.sv
car_ref_selftest.sv
