# Hold is repaired again without the flow's cap of 20 % added buffers. The 50 ps clock uncertainty
# applies to hold as well, and the input ports' minimum delay is counted from the ideal clock edge
# while their registers sit behind the clock tree, so short paths need many buffers. A unit that
# still misses hold here goes on, and the miss shows in the layout table.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
  -warn_on_max_buffer_count -verbose
detailed_placement
check_placement -verbose
