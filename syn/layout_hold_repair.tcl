# The flow's own hold repair stops once its buffers reach a fifth of the
# instances, which left the outputs of a small unit short of the margin. This
# second pass buffers only the ends that still miss it, and keeps setup.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose

# LEGALIZE
detailed_placement
check_placement -verbose
