# Second hold repair after the clock tree, with a larger buffer allowance.
# The flow's own repair stops once its hold buffers reach a fifth of the
# instances. A small unit with many outputs straight from flops can need more,
# because its own clock tree is shorter than the insertion delay that the port
# budget assumes. Only ends that still miss the hold margin get buffers, and
# setup is kept.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose

# LEGALIZE
detailed_placement
check_placement -verbose
