# CLOCK AND PORT BUDGETS (ps)
set clock_period 2500
set input_max  500
set input_min  50
set output_max 500
set output_min 0

set io_latency 150

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# A unit is laid out alone, but its inputs come from registers of the neighbouring units, which sit
# down a clock tree like its own. The input budgets are therefore taken from a virtual clock whose
# source latency stands for that tree. Without it an input would launch at the ideal edge, and hold
# repair would pad every input to the depth of the local tree. Outputs stay on the core clock: the
# virtual clock's latency is the same at both corners, so at BC, where the real tree is faster, it
# would ask outputs for hold that a neighbour on a tree as fast as ours does not need.
create_clock -name io_clk -period $clock_period
set_clock_latency -source $io_latency [get_clocks io_clk]
set_clock_uncertainty 50 [get_clocks io_clk]

# PORTS
set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock io_clk -max $input_max  $data_inputs
set_input_delay  -clock io_clk -min $input_min  $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# The reset reaches the asynchronous pins through a buffer tree that is built only in placement,
# so its recovery and removal are cut until then. The clock tree step takes this path off again.
set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
