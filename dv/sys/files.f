-F ../../rtl/car.f
../../rtl/car_bin_pkg.sv
../../rtl/car_bin_replay_pkg.sv
../../rtl/car_bin_regs.sv
../../rtl/car_bin_bank.sv
../../rtl/car_bin_front_pkg.sv
../../rtl/car_bin_front_box.sv
../../rtl/car_bin_front_corner.sv
../../rtl/car_bin_front_pass.sv
../../rtl/car_bin_front.sv
../../rtl/car_bin_walk_pkg.sv
../../rtl/car_bin_walk_prep.sv
../../rtl/car_bin_walk.sv
../../rtl/car_ram_1rw.sv
../../rtl/car_bin_list_lines.sv
../../rtl/car_bin_list_out.sv
../../rtl/car_bin_list.sv
../../rtl/car_bin_axi_wr.sv
../../rtl/car_bin_wr_group.sv
../../rtl/car_bin_axi_rd.sv
../../rtl/car_bin_replay_decode.sv
../../rtl/car_bin_replay_out.sv
../../rtl/car_bin_replay_emit.sv
../../rtl/car_bin_replay.sv
../../rtl/car_bin_top.sv
-F tb.f
