# Hold repair past the buffer cap

# The input ports get their minimum delay against the ideal clock, while the
# registers behind them see the clock tree, so every input path needs about
# one tree insertion delay of padding. On units with wide inputs that is more
# buffers than the default cap of repair_timing (a fifth of the cells) allows.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -setup_margin $::env(HOLD_REPAIR_SETUP_MARGIN) -max_buffer_percent 100
detailed_placement
