# hold is repaired again after the clock tree with no cap on new buffers, because the 60 ps
# clock uncertainty also applies to hold at the fast corner and nearly every short register
# to register path needs padding, while the flow's own repair stops at 20 % new buffers
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
