# ----------------------------------------------------------------------------
# signoff.tcl : routed nets and slack at each corner
# ----------------------------------------------------------------------------

set report $::env(REPORTS_DIR)/6_signoff.rpt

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

# Antenna violations of the final wires, the same check as the routers' reports
set antennas [check_antennas -report_file $::env(REPORTS_DIR)/6_antennas.log]

# Buffers of the hold repair, which the resizer names hold*
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match hold* [$inst getName]] } {
    incr hold_buffers
  }
}

set out [open $report w]
puts $out "routed nets $routed"
puts $out "unrouted nets $unrouted"
puts $out "antenna violations $antennas"
puts $out "hold buffers $hold_buffers"
close $out

# Worst setup and hold slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set out [open $report a]
    puts $out "corner $corner $check"
    close $out
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 1 >> $report
  }
}

# Worst endpoints per corner and check, with their start points
set paths $::env(REPORTS_DIR)/6_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set out [open $paths a]
    puts $out "corner $corner $check"
    close $out
    report_checks -path_delay $delay -corner $corner -group_path_count 30 \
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
      report_checks -path_delay $delay -corner $corner -from $from -to $to -format full \
        -digits 1 >> $ports
    }
  }
}
