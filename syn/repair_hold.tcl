# Hold repair after the clock tree

# Repair hold again with a larger buffer budget, then legalize the new buffers. Every path into a
# register-file macro needs more than 100 ps at the fast corner (50 ps of hold in the macro's Liberty and
# 50 ps of clock uncertainty), so the units with macros need more hold buffers than the flow's own repair
# may add (20 % of the instances).
puts "hold repair of $::env(DESIGN_NAME) with at most $::env(PNR_HOLD_BUFFER_PERCENT) % buffers"
repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT) \
  -verbose
detailed_placement
check_placement -verbose
