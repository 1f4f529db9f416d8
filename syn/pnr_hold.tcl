# Hold repair after the clock tree

# Repair hold again with room for three times as many buffers, because the flow's own pass
# stops at 20 % of the cells with fast-corner endpoints still failing
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
