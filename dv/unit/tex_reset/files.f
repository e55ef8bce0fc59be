-F ../../../rtl/car_tex.f
../../common/car_tb_common_pkg.sv
car_tex_reset_tb.sv
