+incdir+.
car_pkg.sv
car_ram_1r1w.sv
car_fifo.sv
car_skid.sv
car_apb_access.sv
car_event_regs.sv
car_fp_mul.sv
car_fp_add.sv
car_int2fp.sv
car_recip_table.sv
car_recip.sv
car_regs.sv
car_setup_vertex.sv
car_packet_parse.sv
car_setup_edge.sv
car_setup_front.sv
car_setup_weight_pkg.sv
car_setup_weight_csa.sv
car_setup_weight_cpa.sv
car_setup_weight_mul.sv
car_setup_weight_wprod.sv
car_setup_weight_terms.sv
car_setup_weight_conv.sv
car_setup_weight_sums.sv
car_setup_weight_diff.sv
car_setup_weight_lanes.sv
car_setup_weight_store.sv
car_setup_weight_entry.sv
car_setup_weight_out.sv
car_setup_weight.sv
car_setup.sv
car_coarse_pkg.sv
car_coarse_prep.sv
car_coarse_walk.sv
car_coarse_test.sv
car_coarse.sv
car_fine_pkg.sv
car_fine_walk.sv
car_fine_test.sv
car_fine_pack.sv
car_fine.sv
car_issue.sv
car_delay.sv
car_bary_add3.sv
car_bary_eval.sv
car_bary_pixel.sv
car_bary.sv
car_lod_log2_table.sv
car_lod_level.sv
car_lod.sv
car_order.sv
car_order_group.sv
car_top.sv
