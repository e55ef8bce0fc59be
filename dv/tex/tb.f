+incdir+.
-F ../common/files.f
car_tex_ref_pkg.sv
car_tex_tb_pkg.sv
car_tex_dp_pkg.sv
car_tex_mem_model.sv
car_tex_tb.sv
