+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_tex_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fifo.sv
../../../rtl/car_setup_weight_csa.sv
../../../rtl/car_tex_srgb_table.sv
../../../rtl/car_tex_filter.sv
../../common/car_tb_common_pkg.sv
car_tex_filter_tb.sv
