# Timing constraints of a block's top (car_top, car_bin_top) in picoseconds: one 400 MHz clock and every port bounded both ways.
set clock_period 2500
set io_max 600
set io_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max $io_max $data_inputs
set_input_delay -clock core_clk -min $io_min $data_inputs
set_output_delay -clock core_clk -max $io_max [all_outputs]
set_output_delay -clock core_clk -min $io_min [all_outputs]

# The reset arrives from the integrator's synchronizer and gates the port handshakes, which is timed
# like a data input. Its tree to the asynchronous pins is built in layout, so recovery and removal
# are not timed before placement.
set_input_delay -clock core_clk -max $io_max [get_ports rst_ni]
set_input_delay -clock core_clk -min $io_min [get_ports rst_ni]
set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
