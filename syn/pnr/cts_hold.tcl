# the flow's hold repair stops at a fifth more buffers, which units with a
# register behind most port bits exceed at the fast corner
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 80 -verbose
detailed_placement
check_placement -verbose
