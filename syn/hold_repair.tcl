# Hold repair with room for more buffers

# The stock repair stops once its buffers reach 20% of the instances. A unit
# with wide inputs can need more, because every input arrives only 20 ps after
# an ideal edge while its flops see the propagated clock plus 50 ps of
# uncertainty. We repeat the hold repair with a higher limit and place again.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
