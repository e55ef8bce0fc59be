+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_tex_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fifo.sv
../../../rtl/car_tex_tag.sv
../../../rtl/car_tex_fill.sv
../../../rtl/car_tex_data.sv
car_tex_tag_tb.sv
