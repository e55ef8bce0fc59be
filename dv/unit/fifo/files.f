+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fifo.sv
../../common/car_tb_common_pkg.sv
car_fifo_tb.sv
