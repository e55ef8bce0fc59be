-F ../../rtl/car.f
../../rtl/car_bin_pkg.sv
../../rtl/car_bin_replay_pkg.sv
-F ../models/files.f
-F tb.f
../bin/car_bin_netlist_check.sv
