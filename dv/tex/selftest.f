+incdir+.
car_tex_ref_pkg.sv
car_tex_ref_selftest.sv
