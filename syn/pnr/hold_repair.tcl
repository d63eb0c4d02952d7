# Hold repair after the clock tree, with a larger buffer budget. Inputs that
# go straight into registers need delay against the unit's clock tree, and a
# wide unit has more of them than the default budget of the repair allows.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
