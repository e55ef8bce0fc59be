+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_bin_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fifo.sv
../../../rtl/car_skid.sv
../../../rtl/car_setup_vertex.sv
../../../rtl/car_packet_parse.sv
../../../rtl/car_setup_weight_csa.sv
../../../rtl/car_setup_edge.sv
../../../rtl/car_bin_front_pkg.sv
../../../rtl/car_bin_front_box.sv
../../../rtl/car_bin_front_corner.sv
../../../rtl/car_bin_front_pass.sv
../../../rtl/car_bin_front.sv
../../common/car_tb_common_pkg.sv
car_bin_front_tb.sv
