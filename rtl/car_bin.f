+incdir+.
car_pkg.sv
car_bin_pkg.sv
car_bin_replay_pkg.sv
car_ram_1r1w.sv
car_ram_1rw.sv
car_fifo.sv
car_skid.sv
car_apb_access.sv
car_event_regs.sv
car_setup_vertex.sv
car_packet_parse.sv
car_setup_weight_csa.sv
car_setup_edge.sv
car_bin_regs.sv
car_bin_bank.sv
car_bin_front_pkg.sv
car_bin_front_box.sv
car_bin_front_corner.sv
car_bin_front_pass.sv
car_bin_front.sv
car_bin_walk_pkg.sv
car_bin_walk_prep.sv
car_bin_walk.sv
car_bin_list_lines.sv
car_bin_list_out.sv
car_bin_list.sv
car_bin_axi_wr.sv
car_bin_wr_group.sv
car_bin_axi_rd.sv
car_bin_replay_decode.sv
car_bin_replay_out.sv
car_bin_replay_emit.sv
car_bin_replay.sv
car_bin_top.sv
