// ----------------------------------------------------------------------------
// ksc_core_chk.sv : decoder core start, cancel and result checks
// ----------------------------------------------------------------------------

module ksc_core_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           start,
    input logic                           drop,
    input logic                           next_full,
    input logic                           next_cancel,
    input logic                           chan_write,
    input logic                           code_write,
    input logic                           param_write,
    input logic                           param_list16,
    input logic                           list16,
    input logic         [    GROUP_W-1:0] group_next,
    input logic                           busy,
    input logic                           running,
    input logic                           cancel_running,
    input logic                           gate_reject,
    input logic                           verdict,
    input logic                           res_valid,
    input logic                           res_ready,
    input logic         [    GROUP_W-1:0] res_group,
    input dec_status_e                    res_status,
    input logic                           res_list16,
    input rnti_result_t [   NUM_RNTI-1:0] res_rnti,
    input logic         [DEC_CYCLE_W-1:0] res_cycles,
    input logic                           res_load,
    input logic                           uci,
    input logic                           crc11,
    input logic         [        K_W-1:0] uci_k,
    input dec_status_e                    status,
    input logic                           pay_valid,
    input logic                           pay_ready,
    input logic         [ AXI_DATA_W-1:0] pay_data,
    input logic                           pay_last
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
      res_list16
  ) && $stable(
      res_rnti
  ) && $stable(
      res_cycles
  ));

  a_res_known :
  assert property (res_valid |-> !$isunknown({res_group, res_status, res_list16, res_rnti}));

  a_res_busy :
  assert property (res_valid |-> busy);

  // No pass unless DONE
  a_res_found :
  assert property (res_valid && (res_status != DEC_DONE) |->
                                (res_rnti[0].found == 1'b0) && (res_rnti[NUM_RNTI-1].found == 1'b0));

  // ==========================================================================
  // List size
  // ==========================================================================

  // The list size of the buffered job is taken from its parameter word, and the running decode
  // and its result keep the size of the job that started it.
  logic buffered_list16_q;
  logic job_list16_q;
  logic job_known_q;

  always_ff @(posedge clk) begin
    if (param_write) buffered_list16_q <= param_list16;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_known_q <= 1'b0;
    end else if (start) begin
      job_known_q  <= 1'b1;
      job_list16_q <= buffered_list16_q;
    end
  end

  a_list16_decode :
  assert property (job_known_q |-> list16 == job_list16_q);

  a_list16_result :
  assert property (res_load |=> res_list16 == $past(job_list16_q));

  // An L = 8 decode reports slots 0 to 7 only
  logic upper_path;

  always_comb begin
    upper_path = 1'b0;
    for (int r = 0; r < NUM_RNTI; r++) begin
      if (res_rnti[r].path >= PATH_W'(PASS_PATHS)) upper_path = 1'b1;
    end
  end

  a_list8_slots :
  assert property (res_valid && !res_list16 |-> !upper_path);

  c_list16_result :
  cover property (res_valid && res_list16 && (res_status == DEC_DONE));

  c_list16_upper :
  cover property (res_valid && res_list16 && upper_path);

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

  // ==========================================================================
  // UCI payload stream
  // ==========================================================================

  // Beats still owed and the payload bits of the last beat, from K and the CRC length of the
  // decode whose result is loaded
  logic [     K_W-1:0] payload_bits;
  logic [PAY_BEAT_W:0] beats_left_q;
  logic [     K_W-1:0] tail_bits_q;

  assign payload_bits = uci_k - (crc11 ? K_W'(11) : K_W'(6));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      tail_bits_q  <= '0;
    end else if (res_load && uci && (status != DEC_CANCELLED)) begin
      beats_left_q <= (PAY_BEAT_W + 1)'((int'(payload_bits) + AXI_DATA_W - 1) / AXI_DATA_W);
      tail_bits_q  <= K_W'(int'(payload_bits) - AXI_DATA_W * ((int'(payload_bits) - 1) / AXI_DATA_W));
    end else if (pay_valid && pay_ready) begin
      beats_left_q <= beats_left_q - (PAY_BEAT_W + 1)'(1);
    end
  end

  a_pay_valid_known :
  assert property (!$isunknown(pay_valid));

  a_pay_known :
  assert property (pay_valid |-> !$isunknown({pay_data, pay_last}));

  a_pay_hold :
  assert property (pay_valid && !pay_ready |=> pay_valid && $stable(pay_data) && $stable(pay_last));

  // A stream starts with its result, and only for a UCI decode that was not cancelled
  a_pay_with_result :
  assert property (res_load |=> pay_valid == $past(uci && (status != DEC_CANCELLED)));

  a_pay_owed :
  assert property (pay_valid |-> beats_left_q != '0);

  a_pay_last :
  assert property (pay_valid |-> pay_last == (beats_left_q == (PAY_BEAT_W + 1)'(1)));

  a_pay_end :
  assert property (pay_valid && pay_ready && pay_last |=> !pay_valid);

  a_pay_tail_zero :
  assert property (pay_valid && pay_last |-> (pay_data >> tail_bits_q) == '0);

  // A payload not yet taken holds the next result
  a_pay_holds_slot :
  assert property (pay_valid |-> !res_load);

  c_pay_stall :
  cover property (pay_valid && !pay_ready);

  c_pay_multi :
  cover property (pay_valid && pay_ready && !pay_last);

  c_pay_overlap :
  cover property (pay_valid && start);

  // ==========================================================================
  // Verdict
  // ==========================================================================

  // A verdict belongs to the running or the last decode, so none is held between a reset and the
  // first start
  logic started_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (start) begin
      started_q <= 1'b1;
    end
  end

  a_verdict_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) verdict |-> started_q);

  a_verdict_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !verdict);

endmodule
