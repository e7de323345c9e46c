# Hold repair after the clock tree, with room for more buffers
# The 50 ps clock uncertainty also applies to hold, so most short register paths need a delay cell,
# and the default buffer budget of repair_timing runs out before every endpoint is fixed.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
detailed_placement
