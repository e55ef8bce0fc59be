+incdir+.
car_pkg.sv
car_tex_pkg.sv
car_ram_1r1w.sv
car_fifo.sv
car_delay.sv
car_apb_access.sv
car_event_regs.sv
car_fp_add.sv
car_fp_mul.sv
car_int2fp.sv
car_setup_weight_csa.sv
car_tex_srgb_table.sv
car_tex_filter.sv
car_tex_regs.sv
