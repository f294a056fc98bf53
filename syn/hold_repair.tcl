# hold repair after the clock tree, continued past the flow's buffer cap
#
# The flow's own repair stops once its hold buffers reach 20% of the instances, which every layout
# reaches because many inputs feed registers at a minimum input delay of 50 ps. ro_egress then
# ended 5.5 ps short of hold at BC on 881 endpoints, so this pass carries on at the same margin
# with a higher cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
