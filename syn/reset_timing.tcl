# The reset's buffer tree exists by now, so its recovery and removal are timed from here on
unset_path_exceptions -from [get_ports rst_ni] -to [all_registers -async_pins]
report_checks -from [get_ports rst_ni] -to [all_registers -async_pins] -path_delay min_max -format end
