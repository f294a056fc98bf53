# hold repair after the clock tree, continued past the flow's buffer cap
#
# The flow's own repair stops once its hold buffers reach 20% of the instances, which every layout
# reaches because many inputs feed registers at a minimum input delay of 50 ps. ro_egress then
# ended 5.5 ps short of hold at BC on 881 endpoints, so this pass carries on at the same margin
# with a higher cap.
#
# The pass keeps the setup margin of the flow's repair as well. Without it the hold buffers may
# spend setup slack down to zero on the placement estimate, which the extraction after routing
# does not hold, and ro_fbuf then missed setup at WC on input paths through chains of them.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
