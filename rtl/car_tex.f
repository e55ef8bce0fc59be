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
car_tex_in.sv
car_tex_lod_log2_table.sv
car_tex_lod_log2.sv
car_tex_lod.sv
car_tex_probe_coef_table.sv
car_tex_probe.sv
car_tex_addr.sv
car_tex_tag.sv
car_tex_fill.sv
car_tex_data.sv
car_tex_srgb_table.sv
car_tex_filter.sv
car_tex_regs.sv
car_tex_regs_group.sv
car_tex_top.sv
