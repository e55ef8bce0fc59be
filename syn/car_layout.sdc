# CLOCK AND PORT BUDGETS (ps)
set clock_period 2500
set uncertainty  50
set io_latency   150
set port_early   200
set port_late    650

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty $uncertainty [get_clocks core_clk]

# A unit is laid out alone, and every port of it meets a neighbouring unit down a clock tree like
# its own. Both sides of each cut keep to one window after the ideal clock edge: a signal changes
# no earlier than port_early and settles by port_late, or by the later arrival listed below for a
# signal that logic forms after the sender's register. Inputs take the window from a virtual clock
# whose source latency stands for the neighbour's tree, and outputs are timed against the same
# clock, so the sender's output delay and the receiver's input delay add up to the period. For
# setup the uncertainty is counted on both sides, which leaves it for the wire between the units.
# For hold the sender keeps its output until port_early exactly, and the receiver adds the
# uncertainty to that.
create_clock -name io_clk -period $clock_period
set_clock_latency -source $io_latency [get_clocks io_clk]
set_clock_uncertainty $uncertainty [get_clocks io_clk]

# CUT ARRIVALS
# Latest arrival, in ps after the ideal edge, where a port is not driven straight from a register,
# given alike for the sender's output and the receiver's input. Each such cut splits the period
# between the logic in front of it and the logic behind it, in proportion to their depth in the
# synthesis of each unit alone. No port is asked for earlier than the default, because an output
# that settles well before it at WC cannot also hold until port_early at BC. The token FIFO's
# flags and the two valid lines of car_bary come from registers under clock trees of about 400
# and 460 ps, so they are listed too. The busy lines meet in an OR between the units, and the read
# data and error of the APB port are formed in the access phase from the address, so they take
# the 600 ps that the block's own constraints leave the host. The texture unit's counter events
# are registered as they enter its register group and take 1200, as the binner's memory events do.
# The block's ports keep the same arrivals when the whole block is timed on its routed units.
set late_arrival {
  car_top/prdata_o                    1850
  car_top/pslverr_o                   1850
  car_bin_top/prdata_o                1850
  car_bin_top/pslverr_o               1850
  car_bin_top/s_axis_tready_o          900
  car_regs/busy_i                     1100
  car_regs/out_ev_i                   1000
  car_regs/prdata_o                   1850
  car_regs/pslverr_o                  1850
  car_setup/busy_o                    1000
  car_setup/tok_full_i                 700
  car_setup/tok_push_o                1350
  car_coarse/busy_o                   1000
  car_coarse/tile_ready_i             1000
  car_fine/busy_o                     1000
  car_fine/tile_ready_o               1000
  car_order_group/events_o            1000
  car_order_group/issue_busy_o        1000
  car_order_group/order_busy_o        1000
  car_order_group/qq_wdata_i          1550
  car_order_group/qq_we_i              800
  car_order_group/tok_empty_o          700
  car_order_group/tok_full_o           700
  car_order_group/tok_pop_i           1150
  car_order_group/tok_push_i          1350
  car_bary/busy_o                     1000
  car_bary/bary_o                     1500
  car_bary/bary_valid_o                800
  car_bary/qq_wdata_o                 1550
  car_bary/qq_we_o                     800
  car_bary/tok_empty_i                 700
  car_bary/tok_pop_o                  1150
  car_lod/bary_i                      1500
  car_lod/bary_valid_i                 800
  car_lod/busy_o                      1000
  car_bin_regs/busy_i                 1100
  car_bin_regs/mem_events_i           1200
  car_bin_regs/prdata_o               1850
  car_bin_regs/pslverr_o              1850
  car_bin_front/bank_free_i            700
  car_bin_front/busy_o                1000
  car_bin_front/pass_o                1900
  car_bin_front/pass_open_o           1400
  car_bin_front/s_axis_tready_o        900
  car_bin_front/wr_ready_i            1200
  car_bin_walk/busy_o                 1000
  car_bin_walk/ref_ready_i             950
  car_bin_list/busy_o                 1000
  car_bin_list/ref_ready_o             950
  car_bin_list/tail_rd_o              1050
  car_bin_list/tail_rd_bin_i          2000
  car_bin_list/tail_rd_en_i           1800
  car_bin_list/wr_ready_i             1100
  car_bin_wr_group/busy_o             1000
  car_bin_wr_group/line_ready_o       1100
  car_bin_wr_group/pass_i             1900
  car_bin_wr_group/pass_open_i        1400
  car_bin_wr_group/rec_ready_o        1200
  car_bin_wr_group/replay_bank_i      1700
  car_bin_wr_group/replay_start_i     1650
  car_bin_replay/busy_o               1000
  car_bin_replay/chunk_beat_ready_o   1800
  car_bin_replay/chunk_req_ready_i    1150
  car_bin_replay/data_beat_ready_o    1300
  car_bin_replay/data_req_ready_i     1150
  car_bin_replay/rd_err_o             1200
  car_bin_replay/replay_bank_o        1700
  car_bin_replay/replay_start_o       1650
  car_bin_replay/tail_rd_bin_o        2000
  car_bin_replay/tail_rd_en_o         1800
  car_bin_replay/tail_rd_i            1050
  car_bin_axi_rd/busy_o               1000
  car_bin_axi_rd/chunk_beat_ready_i   1800
  car_bin_axi_rd/chunk_req_ready_o    1150
  car_bin_axi_rd/data_beat_ready_i    1300
  car_bin_axi_rd/data_req_ready_o     1150
  car_tex_top/prdata_o                1850
  car_tex_top/pslverr_o               1850
  car_tex_regs_group/desc_o           1050
  car_tex_regs_group/events_i         1200
  car_tex_regs_group/hold_o           1850
  car_tex_regs_group/idle_i           1100
  car_tex_regs_group/invalidate_o      900
  car_tex_regs_group/prdata_o         1850
  car_tex_regs_group/pslverr_o        1850
  car_tex_in/busy_o                   1000
  car_tex_in/desc_i                   1050
  car_tex_in/hold_i                   1850
  car_tex_in/out_ready_i               750
  car_tex_lod/busy_o                  1000
  car_tex_lod/desc_i                  1050
  car_tex_lod/in_ready_o               750
  car_tex_lod/out_ready_i             1050
  car_tex_probe/busy_o                1000
  car_tex_probe/in_ready_o            1050
  car_tex_addr/busy_o                 1000
  car_tex_addr/desc_i                 1050
  car_tex_tag/empty_o                 1000
  car_tex_tag/fifo_full_i              800
  car_tex_tag/hold_i                  1850
  car_tex_tag/invalidate_i             900
  car_tex_tag/lookup_o                1200
  car_tex_tag/miss_o                  1050
  car_tex_tag/miss_ready_i            1100
  car_tex_tag/miss_valid_o             950
  car_tex_tag/pass_o                  2000
  car_tex_tag/probe_o                 1200
  car_tex_tag/push_o                  1350
  car_tex_tag/release_line_i          1050
  car_tex_tag/release_valid_i         1400
  car_tex_tag/stall_set_o             1200
  car_tex_fill/busy_o                 1000
  car_tex_fill/desc_i                 1050
  car_tex_fill/fill_beat_o            1200
  car_tex_fill/miss_i                 1050
  car_tex_fill/miss_o                 1200
  car_tex_fill/miss_ready_o           1100
  car_tex_fill/miss_valid_i            950
  car_tex_fill/write_data_o           2050
  car_tex_data/busy_o                 1000
  car_tex_data/desc_i                 1050
  car_tex_data/full_o                  800
  car_tex_data/pass_i                 2000
  car_tex_data/push_i                 1350
  car_tex_data/release_line_o         1050
  car_tex_data/release_valid_o        1400
  car_tex_data/write_data_i           2050
  car_tex_filter/busy_o               1000
  car_tex_filter/sent_o               1200
}

proc port_late_arrival {port} {
  global late_arrival port_late
  set key "$::env(DESIGN_NAME)/[get_name $port]"
  regsub {\[[0-9]+\]$} $key {} key
  if {[dict exists $late_arrival $key]} {
    return [dict get $late_arrival $key]
  }
  return $port_late
}

# PORTS
foreach port [all_inputs -no_clocks] {
  set_input_delay -clock io_clk -max [expr {[port_late_arrival $port] - $io_latency}] $port
  set_input_delay -clock io_clk -min [expr {$port_early - $io_latency}] $port
}
foreach port [all_outputs] {
  set_output_delay -clock io_clk -max [expr {$clock_period + $io_latency - [port_late_arrival $port]}] \
    $port
  set_output_delay -clock io_clk -min [expr {$io_latency + $uncertainty - $port_early}] $port
}

# The reset reaches the asynchronous pins through a buffer tree that is built only in placement,
# so its recovery and removal are cut until then. The clock tree step takes this path off again.
set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
