# Hold is repaired again without the flow's cap of 20 % added buffers. The 50 ps clock uncertainty
# applies to hold as well, so most short register-to-register paths need a buffer and the cap is
# reached on the larger units.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
