# Hold repair after the clock tree

# Repair the hold misses that are left with no cap on buffers. The flow's own
# repair stops at a fifth of the cell count, which blocks of short register
# loops need more than at the fast corner.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
