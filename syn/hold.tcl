# ----------------------------------------------------------------------------
# hold.tcl : hold repair after the clock tree, with room for buffers
# ----------------------------------------------------------------------------

# The flow's repair stops once buffers reach a fifth of the cells. The limit is raised here
# so that a unit with many short register-to-register paths is still repaired in full, and
# the cells are legalized again.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
