# ----------------------------------------------------------------------------
# hold.tcl : hold repair after the clock tree, with room for buffers
# ----------------------------------------------------------------------------

# The flow's repair stops once buffers reach a fifth of the cells. Register files whose
# enable loops back from their own output need one or two hold buffers on most bits at
# the fast corner, so the limit is raised here and the cells are legalized again.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
