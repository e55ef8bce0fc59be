+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_skid.sv
../../../rtl/car_setup_vertex.sv
../../../rtl/car_packet_parse.sv
../../../rtl/car_setup_weight_csa.sv
../../../rtl/car_setup_edge.sv
../../../rtl/car_setup_front.sv
../../common/car_tb_common_pkg.sv
car_setup_front_model.sv
car_setup_front_tb.sv
