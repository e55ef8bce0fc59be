-F ../../rtl/car.f
../../rtl/car_bin_pkg.sv
../../rtl/car_bin_replay_pkg.sv
-F ../models/files.f
-F ../ref/files.f
+incdir+../tb
-F ../common/files.f
../tb/car_tb_pkg.sv
../bin/car_bin_mem_model.sv
../bin/car_bin_ref_pkg.sv
../bin/car_bin_netlist_check.sv
+incdir+.
car_sys_tb.sv
