+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_tex_pkg.sv
../../../rtl/car_tex_lod_log2_table.sv
../../../rtl/car_tex_lod_log2.sv
car_tex_log2_tb.sv
