+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_tex_pkg.sv
../../../rtl/car_apb_access.sv
../../../rtl/car_event_regs.sv
../../../rtl/car_tex_regs.sv
../../common/car_tb_common_pkg.sv
car_tex_regs_tb.sv
