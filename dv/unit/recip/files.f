+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_recip_table.sv
../../../rtl/car_recip.sv
../../common/car_tb_common_pkg.sv
car_recip_tb.sv
