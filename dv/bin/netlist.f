+incdir+../../rtl
../../rtl/car_pkg.sv
../../rtl/car_bin_pkg.sv
../../rtl/car_bin_replay_pkg.sv
-F ../models/files.f
+incdir+.
+incdir+../ref
-F ../common/files.f
../tb/car_tb_pkg.sv
car_bin_mem_model.sv
car_bin_ref_pkg.sv
car_bin_tb_pkg.sv
car_bin_tb.sv
car_bin_netlist_check.sv
