+incdir+.
car_tb_common_pkg.sv
car_tb_apb_host.sv
car_tb_axis_driver.sv
