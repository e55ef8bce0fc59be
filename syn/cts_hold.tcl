# Hold is repaired again without the flow's cap of 20 % added buffers. The 50 ps clock uncertainty
# applies to hold as well, and every output must hold until the early edge of the port window, so
# short paths and outputs need many buffers. A unit that still misses hold here goes on, and make
# pnr fails it on the layout table's figures.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
  -warn_on_max_buffer_count -verbose
detailed_placement
check_placement -verbose
