+incdir+../../rtl
../../rtl/car_pkg.sv
../../rtl/car_tex_pkg.sv
-F ../models/files.f
-F tb.f
car_tex_netlist_check.sv
