# Constraints for synthesizing one unit alone: the core clock, and its ports at a fifth of the period.
create_clock -name core_clk -period 2500 [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]
set unit_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max 500 $unit_inputs
set_input_delay -clock core_clk -min 0 $unit_inputs
set_output_delay -clock core_clk -max 500 [all_outputs]
set_output_delay -clock core_clk -min 0 [all_outputs]
set_false_path -from [get_ports rst_ni]
