// ----------------------------------------------------------------------------
// ksc_core_chk.sv : decoder core start, cancel and result checks
// ----------------------------------------------------------------------------

module ksc_core_chk
  import ksc_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           start,
    input logic                           drop,
    input logic                           next_full,
    input logic                           next_cancel,
    input logic                           chan_write,
    input logic                           code_write,
    input logic         [    GROUP_W-1:0] group_next,
    input logic                           busy,
    input logic                           running,
    input logic                           cancel_running,
    input logic                           gate_reject,
    input logic                           res_valid,
    input logic                           res_ready,
    input logic         [    GROUP_W-1:0] res_group,
    input dec_status_e                    res_status,
    input rnti_result_t [   NUM_RNTI-1:0] res_rnti,
    input logic         [DEC_CYCLE_W-1:0] res_cycles
);

  localparam int CANCEL_BOUND = 32;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Start and busy
  // ==========================================================================

  a_no_x :
  assert property (!$isunknown({start, drop, busy, res_valid}));

  a_start_busy :
  assert property (start |=> busy);

  a_start_idle :
  assert property (start |-> !running);

  // ==========================================================================
  // Drop of a cancelled input buffer
  // ==========================================================================

  // A complete buffer whose group is cancelled leaves within one cycle, whatever the core is
  // doing. A cancel that rises in the cycle of the start is left to the running decode.
  a_drop_time :
  assert property (next_full && next_cancel && !start && !drop |=> drop);

  a_drop_cancelled :
  assert property (drop |-> next_full && next_cancel && !start);

  a_drop_frees :
  assert property (drop |=> !next_full);

  // The buffer is never written while it is complete, so a drop cannot discard rows or code
  // words of the job that follows it.
  a_full_no_row :
  assert property (next_full |-> !chan_write);

  a_full_no_code :
  assert property (next_full |-> !code_write);

  // The registered cancel lookup names the buffered group only when the group number was set at
  // least one cycle before the buffer became complete.
  a_full_group_settled :
  assert property (next_full |-> $stable(group_next));

  c_drop_busy :
  cover property (drop && running);

  // ==========================================================================
  // Result hold
  // ==========================================================================

  a_res_hold :
  assert property (res_valid && !res_ready |=> res_valid && $stable(
      res_group
  ) && $stable(
      res_status
  ) && $stable(
      res_rnti
  ) && $stable(
      res_cycles
  ));

  a_res_known :
  assert property (res_valid |-> !$isunknown({res_group, res_status, res_rnti}));

  a_res_busy :
  assert property (res_valid |-> busy);

  // No pass unless DONE
  a_res_found :
  assert property (res_valid && (res_status != DEC_DONE) |->
                                (res_rnti[0].found == 1'b0) && (res_rnti[NUM_RNTI-1].found == 1'b0));

  // ==========================================================================
  // Cancel
  // ==========================================================================

  a_cancel_stop :
  assert property (running && cancel_running |-> ##[1:CANCEL_BOUND] !running);

  c_cancel :
  cover property (running && cancel_running);

  // ==========================================================================
  // Reliability gate
  // ==========================================================================

  a_gate_stop :
  assert property (running && gate_reject |-> ##[1:CANCEL_BOUND] !running);

  a_gate_quiet :
  assert property (start |=> !gate_reject);

  c_gate :
  cover property (res_valid && (res_status == DEC_GATE));

endmodule
