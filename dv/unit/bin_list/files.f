+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_bin_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_ram_1rw.sv
../../../rtl/car_fifo.sv
../../../rtl/car_bin_list_lines.sv
../../../rtl/car_bin_list_out.sv
../../../rtl/car_bin_list.sv
../../../rtl/car_bin_axi_wr.sv
car_bin_list_tb.sv
