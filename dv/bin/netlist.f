+incdir+../../rtl
../../rtl/car_pkg.sv
../../rtl/car_bin_pkg.sv
../../rtl/car_bin_replay_pkg.sv
-F ../models/files.f
-F tb.f
car_bin_netlist_check.sv
