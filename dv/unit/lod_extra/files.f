+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fp_mul.sv
../../../rtl/car_fp_add.sv
../../../rtl/car_lod_log2_table.sv
../../../rtl/car_delay.sv
../../../rtl/car_lod_level.sv
../../../rtl/car_lod.sv
../../common/car_tb_common_pkg.sv
car_lod_extra_tb.sv
