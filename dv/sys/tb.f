-F ../ref/files.f
+incdir+../tb
-F ../common/files.f
../tb/car_tb_pkg.sv
../bin/car_bin_mem_model.sv
../bin/car_bin_ref_pkg.sv
+incdir+.
car_sys_tb.sv
