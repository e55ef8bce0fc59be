-F ../../rtl/car.f
-F ../../rtl/car_tex.f
-F ../ref/files.f
+incdir+../tb
+incdir+../tex
-F ../common/files.f
../tb/car_tb_pkg.sv
../tex/car_tex_ref_pkg.sv
../tex/car_tex_tb_pkg.sv
../tex/car_tex_mem_model.sv
+incdir+.
car_texsys_tb.sv
