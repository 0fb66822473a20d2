# Hold repair after the clock tree

# Repair hold again with room for buffers up to half the cell count. The flow's own repair stops at a
# fifth, which a unit with thousands of enabled registers and port bits reaches before the fast corner
# meets hold.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose

# Place the new buffers legally
detailed_placement
check_placement -verbose
