# Hold repair after the clock tree
#
# The tree of a large unit comes 400 ps and more after the clock port, so every
# input path needs hold padding, and the default share of new buffers runs out
# before the last input is padded.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
