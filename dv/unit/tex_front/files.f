+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_tex_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fifo.sv
../../../rtl/car_delay.sv
../../../rtl/car_fp_add.sv
../../../rtl/car_fp_mul.sv
../../../rtl/car_tex_in.sv
../../../rtl/car_tex_lod_log2_table.sv
../../../rtl/car_tex_lod_log2.sv
../../../rtl/car_tex_lod.sv
../../../rtl/car_tex_probe_coef_table.sv
../../../rtl/car_tex_probe.sv
../../../rtl/car_tex_addr.sv
car_tex_front_tb.sv
