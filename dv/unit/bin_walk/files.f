+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_bin_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fifo.sv
../../../rtl/car_skid.sv
../../../rtl/car_bin_walk_pkg.sv
../../../rtl/car_bin_walk_prep.sv
../../../rtl/car_bin_walk.sv
../../common/car_tb_common_pkg.sv
car_bin_walk_tb.sv
