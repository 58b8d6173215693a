# ----------------------------------------------------------------------------
# ksc_top.sdc : timing constraints, ASAP7 units (ps)
# ----------------------------------------------------------------------------

set clock_period      2353.0
set setup_uncertainty 50.0
set hold_uncertainty  20.0
set input_max         [expr {0.30 * $clock_period}]
set input_min         50.0
set output_max        [expr {0.30 * $clock_period}]
set output_min        50.0

create_clock -name clk -period $clock_period [get_ports clk]

# Hold is given less uncertainty than setup. The setup figure includes cycle-to-cycle jitter,
# which a hold check does not see, because launch and capture happen on the same clock edge.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# Port delays are budgets from the clock at the neighbours' registers, whose tree is taken to
# match this one. In layout they count from the clock's arrival at one register of the unit, so
# after the tree they carry its insertion delay at each corner. A virtual clock loses a latency
# given without -source after the tree, which timed the ports one insertion delay early and
# padded every input path with hold buffers.
# The synthesis tool times clocks as ideal and reads -reference_pin as the clock itself, with a
# warning, so the reference is given only where a clock tree is built. It is the first flip-flop,
# because a RAM macro's clock pin sits at another depth of the tree.
set port_reference {}
if {[llength [info commands clock_tree_synthesis]] > 0} {
  foreach clock_pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $clock_pin] ref_name]]} {
      set port_reference [list -reference_pin $clock_pin]
      break
    }
  }
}

# Ports other than the clock
set data_inputs  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay  -clock clk {*}$port_reference -max $input_max  $data_inputs
set_input_delay  -clock clk {*}$port_reference -min $input_min  $data_inputs
set_output_delay -clock clk {*}$port_reference -max $output_max [all_outputs]
set_output_delay -clock clk {*}$port_reference -min $output_min [all_outputs]
