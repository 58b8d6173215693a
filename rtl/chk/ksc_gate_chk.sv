// ----------------------------------------------------------------------------
// ksc_gate_chk.sv : reliability gate assertions
// ----------------------------------------------------------------------------

module ksc_gate_chk
  import ksc_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 chan_valid,
    input logic        [          CHAN_ROW_LLRS-1:0][LLR_W-1:0] chan_data,
    input logic                                                 start,
    input logic                                                 enable,
    input logic        [ $bits(GATE_ICPT_RESET)-1:0]            icpt,
    input logic        [$bits(GATE_SLOPE_RESET)-1:0]            slope,
    input logic        [                  POS_W-1:0]            start_pos,
    input logic                                                 node_done,
    input logic        [                  POS_W-1:0]            frozen_passed,
    input metric_abs_t                                          best_metric,
    input logic                                                 reject
);

  localparam int ROWS_MAX = N_MAX / CHAN_ROW_LLRS;

  // ==========================================================================
  // Threshold from the specification
  // ==========================================================================

  function automatic longint row_mass(input logic [CHAN_ROW_LLRS-1:0][LLR_W-1:0] row);
    longint total;
    int     value;
    total = 0;
    for (int i = 0; i < CHAN_ROW_LLRS; i++) begin
      value = int'($signed(row[i]));
      if (value < 0) value = -value;
      if (value < LLR_MAX) total += longint'(value);
    end
    return total;
  endfunction

  longint mass_next;
  longint mass;
  int     rows_next;
  logic   enable_q;
  int     start_pos_q;
  longint icpt_q;
  longint slope_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mass_next <= 0;
      rows_next <= 0;
      enable_q  <= 1'b0;
    end else if (start) begin
      mass        <= mass_next;
      mass_next   <= chan_valid ? row_mass(chan_data) : 0;
      rows_next   <= chan_valid ? 1 : 0;
      enable_q    <= enable;
      start_pos_q <= int'(start_pos);
      icpt_q      <= longint'(icpt);
      slope_q     <= longint'(slope);
    end else if (chan_valid) begin
      mass_next <= mass_next + row_mass(chan_data);
      rows_next <= rows_next + 1;
    end
  end

  logic checked;
  logic fails;

  assign checked = node_done && !start && enable_q && (int'(frozen_passed) >= start_pos_q);
  assign fails = checked && (longint'(best_metric) * 65536 >
                             (16 * icpt_q + slope_q * longint'(frozen_passed)) * mass);

  // ==========================================================================
  // Inputs
  // ==========================================================================

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({chan_valid, start, node_done}));

  a_rows_per_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) rows_next <= ROWS_MAX);

  // The verdict of a boundary appears two cycles later, so the next decode may not start before.
  a_start_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) node_done |-> !start ##1 !start);

  // ==========================================================================
  // Verdict
  // ==========================================================================

  a_reject_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(reject));

  a_reject_reset :
  assert property (@(posedge clk) !rst_n |=> !reject);

  a_reject_cleared_by_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !reject);

  a_reject_stable :
  assert property (@(posedge clk) disable iff (!rst_n) reject && !start |=> reject);

  a_reject_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) reject |-> enable_q);

  a_reject_past_start :
  assert property (@(posedge clk) disable iff (!rst_n) !reject ##1 reject |-> $past(
      node_done, 2
  ) && ($past(
      int'(frozen_passed), 2
  ) >= start_pos_q));

  a_reject_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n) fails |-> ##2 reject);

  a_reject_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !reject ##1 reject |-> $past(fails, 2));

  c_reject :
  cover property (@(posedge clk) disable iff (!rst_n) !reject ##1 reject);

  c_check_at_start_pos :
  cover property (@(posedge clk) disable iff (!rst_n) checked && (int'(frozen_passed) == start_pos_q));

endmodule
