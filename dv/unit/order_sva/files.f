+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fifo.sv
../../../rtl/car_skid.sv
../../../rtl/car_issue.sv
../../../rtl/car_order.sv
../../common/car_tb_common_pkg.sv
../order/car_order_env.sv
../order/car_order_tracker.sv
car_order_sva_tb.sv
