+incdir+.
+incdir+../ref
-F ../common/files.f
../tb/car_tb_pkg.sv
car_bin_mem_model.sv
car_bin_ref_pkg.sv
car_bin_tb_pkg.sv
car_bin_tb.sv
