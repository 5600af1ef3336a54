# Unit inputs carry a 20 ps minimum delay against a clock tree of about 70 ps,
# so a wide configuration bus can need more hold buffers than the flow's own
# repair allows. Finish hold repair here with a higher buffer cap.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
