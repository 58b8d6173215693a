# ----------------------------------------------------------------------------
# ksc_top.sdc : timing constraints, ASAP7 units (ps)
# ----------------------------------------------------------------------------

set clock_period      2353.0
set setup_uncertainty 50.0
set hold_uncertainty  20.0

# Skew allowed between the clocks of two units. Each unit's tree is built alone and its ports
# are timed from the clock at one of its registers, so the integrator's clock distribution must
# bring the clock to those registers of all units within this figure, at both corners.
set unit_skew         20.0

create_clock -name clk -period $clock_period [get_ports clk]

# Hold is given less uncertainty than setup. The setup figure includes cycle-to-cycle jitter,
# which a hold check does not see, because launch and capture happen on the same clock edge.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# ============================================================================
# Port budgets
# ============================================================================

# A path between units must fit into the usable period, the clock period less the setup
# uncertainty and the unit skew, which is counted in sixths. Each port is given the sixths that
# the path takes outside its unit, three unless listed below, and its maximum delay outside is
# that share plus the unit skew. Where two ports connect, the sixths of the driver's output and
# of the receiver's input add up to at least six, so the two budgets together fit the period.
# The minimum delays outside add up to the hold uncertainty less the unit skew. An input is taken
# to hold for the hold uncertainty after the clock, and an output must hold for the hold
# uncertainty and the skew after its own clock. The skew is carried by the driver, whose output
# already holds for a register's clock-to-output delay, rather than by the many short paths from
# inputs to registers, which would each need a hold buffer.
set usable_period     [expr {$clock_period - $setup_uncertainty - $unit_skew}]
set sixth             [expr {$usable_period / 6.0}]
set input_min         $hold_uncertainty
set output_min        [expr {-$unit_skew}]

# Port delays count from the clock at the neighbours' registers. In layout they count from the
# clock's arrival at one register of the unit, so after the tree they carry its insertion delay
# at each corner. A virtual clock loses a latency given without -source after the tree, which
# timed the ports one insertion delay early and padded every input path with hold buffers.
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

# The router gives the design by its name, the synthesis tool as an object
set unit [current_design]
if {[llength [info commands clock_tree_synthesis]] == 0} {
  set unit [get_full_name $unit]
}

proc set_port_budget {ports sixths} {
  global sixth unit_skew input_min output_min port_reference
  set delay [expr {$sixths * $sixth + $unit_skew}]
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay  -clock clk {*}$port_reference -max $delay      $port
      set_input_delay  -clock clk {*}$port_reference -min $input_min  $port
    } else {
      set_output_delay -clock clk {*}$port_reference -max $delay      $port
      set_output_delay -clock clk {*}$port_reference -min $output_min $port
    }
  }
}

proc port_sixths {name sixths port_names} {
  global unit
  if {$name ne $unit} {
    return
  }
  foreach port_name $port_names {
    set ports [get_ports -quiet $port_name]
    if {[llength $ports] == 0} {
      error "$unit has no port $port_name"
    }
    set_port_budget $ports $sixths
  }
}

set_port_budget [lsearch -inline -all -not -exact [get_ports *] [get_ports clk]] 3

# ============================================================================
# Feed-through ports
# ============================================================================

# A path that crosses a unit in one cycle, from an input to an output with no register, is split
# into thirds. The ports of the crossed unit on that path have two sixths outside, so a third of
# the usable period less the skew remains for the crossing, and the neighbours' ports facing
# them have four. The block's own ports and the core's inner units follow the same rule, although
# their other side is not laid out.

# rst_n gates every handshake output in the first cycle of a reset, so it crosses each unit that
# drives one. The units that only register it keep three sixths.
port_sixths ksc_top           2 {rst_n apb_psel apb_penable apb_pwrite apb_pwdata apb_pready
                                 apb_pslverr m_axi_arvalid m_axi_rready m_axi_awvalid
                                 m_axi_wvalid m_axi_bready s_axis_tready}
port_sixths ksc_sched         2 {rst_n axi.arvalid axi.rready}
port_sixths ksc_rate_recovery 2 {rst_n job.rr_ready}
port_sixths ksc_sched         4 {job.rr_ready}
port_sixths ksc_code_build    4 {job.rr_ready}

# PSLVERR is formed from PSEL and PENABLE, and a ring reset from a register write and the
# scheduler's abort and fetch flags, in the cycle of the access
port_sixths ksc_regs          2 {rst_n apb.psel apb.penable apb.pwrite apb.pwdata apb.pready
                                 apb.pslverr ring.abort_pending ring.fetch_busy ring.ring_reset}
port_sixths ksc_sched         4 {ring.abort_pending ring.fetch_busy ring.ring_reset}

# The result writer's ready and ring-full flags compare the ring's consumer index, size and reset
# from the registers with its own producer index
port_sixths ksc_result_writer 2 {rst_n res.cons res.size_log res.ring_reset rec.ready res.full
                                 axi.awvalid axi.wvalid axi.bready}
port_sixths ksc_regs          4 {res.cons res.size_log res.ring_reset res.full}
port_sixths ksc_sched         4 {rec.ready}

# A read request of rate recovery is compared with the stream's write in the soft-bit buffer and
# answered by req_ready in the same cycle
port_sixths ksc_softbuf       2 {rst_n axis.tready rd.req_bank rd.req_row rd.req_ready}
port_sixths ksc_rate_recovery 4 {rd.req_bank rd.req_row rd.req_ready}

# In the core, the CRC stage's all-failed flag stops the tree controller's node directly and
# through the gate, the path manager turns node valid into its idle flag, and the tree controller
# returns that as done, all in one cycle, so that path is split into sixths. The controller's
# other inputs to node valid and node cut (cancel, early termination, list size) get two.
port_sixths ksc_crc_select    5 {bits.all_failed}
port_sixths ksc_tree_ctrl     1 {bits.all_failed done}
port_sixths ksc_tree_ctrl     2 {stop cancel ctl.et_en ctl.list16}
port_sixths ksc_tree_ctrl     4 {node.idle}
