# ----------------------------------------------------------------------------
# ksc_top.sdc : timing constraints, ASAP7 units (ps)
# ----------------------------------------------------------------------------

set clock_period 2353.0
set input_max    [expr {0.30 * $clock_period}]
set input_min    50.0
set output_max   [expr {0.30 * $clock_period}]
set output_min   50.0

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are budgets from the clock at the neighbours' registers, so they refer to a
# virtual clock of the same period, which layout gives the latency of the clock tree
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 50.0 [get_clocks {clk clk_ports}]

# Ports other than the clock
set data_inputs  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay  -clock clk_ports -max $input_max  $data_inputs
set_input_delay  -clock clk_ports -min $input_min  $data_inputs
set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]
