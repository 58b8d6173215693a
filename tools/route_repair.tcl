# ----------------------------------------------------------------------------
# route_repair.tcl : timing repair on extracted wires after detailed route
# ----------------------------------------------------------------------------
# Run by the flow after detailed route (POST_DETAIL_ROUTE_TCL, set in tools/pnr.sh).

# The repairs before routing time estimated wires, which left hold short by up to 0.7 ps on
# the largest unit. repair_routed_timing extracts the routed wires with the platform's rules,
# as the final report does, repairs hold and setup on them, routes and extracts again, and
# undoes a round that makes things worse.
define_process_corner -ext_model_index 0 X
repair_routed_timing -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt]

# Design rules of the wires as they are now, in place of the report of the last round's
# route, and the opens, dead ends and rings that the rule check does not list
drt::check_drc -output_file $::env(REPORTS_DIR)/5_route_drc.rpt
set out [open $::env(REPORTS_DIR)/5_wiring.rpt w]
puts $out "wiring faults [check_wiring -verbose]"
close $out
