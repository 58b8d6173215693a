# ----------------------------------------------------------------------------
# signoff.tcl : routing, constraints and slack of the final layout
# ----------------------------------------------------------------------------

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ============================================================================
# Routing
# ============================================================================

# Signal nets with two or more pins, with and without wires
set routed   0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "routed nets $routed"
puts $report "unrouted nets $unrouted"

# A net whose wire stops short of one of its pins counts as routed above, so the wires are
# also traced from pin to pin
puts $report "design routed [expr { [design_is_routed -verbose] ? "yes" : "no" }]"

# Design rules of the final layout. The detailed route's report is older than the fill cells.
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt

# Antenna violations of the final wires, the same check as the routers' reports
set antennas [check_antennas -report_file $::env(REPORTS_DIR)/6_antennas.log]
puts $report "antenna violations $antennas"

# Buffers of the hold repair, which the resizer names hold*
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match hold* [$inst getName]] } {
    incr hold_buffers
  }
}
puts $report "hold buffers $hold_buffers"

# ============================================================================
# Slack
# ============================================================================

# The final report extracts this layout's wires and reads them back from its SPEF just
# before this script, or else times estimates of the global route
set spef $::env(RESULTS_DIR)/6_final.spef
if { [env_var_exists_and_non_empty RCX_RULES] && !$::env(SKIP_DETAILED_ROUTE)
     && [file exists $spef]
     && [file mtime $spef] >= [file mtime $::env(RESULTS_DIR)/6_final.odb] } {
  puts $report "parasitics extracted"
} else {
  puts $report "parasitics estimated"
}

# Worst slack and failing endpoints per corner and check. The endpoints are counted from the
# timer's own figure, because a report rounded to tenths shows -0.036 ps as 0.0.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst {}
    foreach end [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
                   -group_path_count 1 -endpoint_path_count 1] {
      set slack [get_property $end slack]
      if { $worst eq {} || $slack < $worst } {
        set worst $slack
      }
    }

    set failing [dict create]
    foreach end [find_timing_paths -path_delay $delay -scenes $corner -slack_max 0 \
                   -group_path_count 1000000 -endpoint_path_count 1] {
      if { [$end slack] < 0 } {
        dict set failing [get_full_name [get_property $end endpoint]] 1
      }
    }

    if { $worst eq {} } {
      puts $report "$corner $check no timed path"
    } else {
      puts $report [format "%s %s slack %.4f failing endpoints %d" $corner $check $worst \
                      [dict size $failing]]
    }
  }
}

# ============================================================================
# Constraints
# ============================================================================

# Every check of the constraints, each gap with its ports, pins or clocks. It runs after the
# slack, so that the warnings of the delay calculation go to the log rather than into the file.
set gaps_file $::env(REPORTS_DIR)/6_check_setup.rpt
check_setup -verbose > $gaps_file
set gaps [open $gaps_file]
set warnings [llength [lsearch -all -regexp [split [read $gaps] \n] {\S}]]
close $gaps
puts $report "constraint warnings $warnings"

foreach clock [all_clocks] {
  puts $report [format "clock %s period %.4f" [get_name $clock] [get_property $clock period]]
}
close $report

# ============================================================================
# Path reports
# ============================================================================

# Worst endpoints per corner and check, with their start points
set paths $::env(REPORTS_DIR)/6_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set out [open $paths a]
    puts $out "corner $corner $check"
    close $out
    report_checks -path_delay $delay -scenes $corner -group_path_count 30 \
      -endpoint_path_count 1 -format summary -digits 1 >> $paths
  }
}

# Worst path of each kind through the ports per corner and check, with the external delays
set ports $::env(REPORTS_DIR)/6_ports.rpt
close [open $ports w]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach {kind from to} [list \
      "input to register"  $data_inputs                    [all_registers -data_pins] \
      "register to output" [all_registers -clock_pins]     [all_outputs] \
      "input to output"    $data_inputs                    [all_outputs]] {
      set out [open $ports a]
      puts $out "corner $corner $check, $kind"
      close $out
      report_checks -path_delay $delay -scenes $corner -from $from -to $to -format full \
        -digits 1 >> $ports
    }
  }
}
