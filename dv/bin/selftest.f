+incdir+.
+incdir+../ref
../common/car_tb_common_pkg.sv
car_bin_mem_model.sv
car_bin_ref_pkg.sv
car_bin_ref_selftest.sv
