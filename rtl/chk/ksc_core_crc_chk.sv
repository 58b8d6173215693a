// ----------------------------------------------------------------------------
// ksc_core_crc_chk.sv : CRC state inheritance checks
// ----------------------------------------------------------------------------

module ksc_core_crc_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       init,
    input logic                                       valid,
    input logic         [LIST_SIZE-1:0][  PATH_W-1:0] parent,
    input logic         [LIST_SIZE-1:0]               live,
    input logic         [LIST_SIZE-1:0]               failed,
    input logic         [LIST_SIZE-1:0]               failed_next,
    input logic         [LIST_SIZE-1:0][NUM_RNTI-1:0] mask,
    input logic         [LIST_SIZE-1:0][NUM_RNTI-1:0] mask_next,
    input logic                                       all_failed,
    input logic                                       uci,
    input logic                                       crc11,
    input logic                                       node_end,
    input logic         [          3:0]               count,
    input logic         [LIST_SIZE-1:0][         7:0] dbits,
    input logic         [LIST_SIZE-1:0][ CRC11_W-1:0] remainder,
    input logic                                       final_req,
    input logic                                       final_valid,
    input logic         [LIST_SIZE-1:0]               final_live,
    input metric_t      [LIST_SIZE-1:0]               metric,
    input rnti_result_t [ NUM_RNTI-1:0]               result
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Copies and mask shrinking
  logic inherit;

  always_comb begin
    inherit = 1'b1;
    for (int t = 0; t < LIST_SIZE; t++) begin
      if (live[t] && failed[parent[t]] && !failed_next[t]) inherit = 1'b0;
      if (live[t] && ((mask_next[t] & ~mask[parent[t]]) != '0)) inherit = 1'b0;
    end
  end

  a_inherit :
  assert property (valid |-> inherit);

  // Failure is final
  a_failed_stays :
  assert property (all_failed && !init |=> all_failed || $past(init));

  // ==========================================================================
  // UCI remainders
  // ==========================================================================

  // Bit-serial division by the generators g(D) = D^6 + D^5 + 1 and
  // g(D) = D^11 + D^10 + D^9 + D^5 + 1, taps below the leading term
  localparam logic [10:0] CRC6_TAPS = 11'b00000_100001;
  localparam logic [10:0] CRC11_TAPS = 11'b110_0010_0001;

  function automatic logic [10:0] divide_bit(input logic [10:0] r, input logic b, input logic long);
    logic top;
    top = (long ? r[10] : r[5]) ^ b;
    r   = r << 1;
    if (!long) r[10:6] = '0;
    return top ? r ^ (long ? CRC11_TAPS : CRC6_TAPS) : r;
  endfunction

  logic [LIST_SIZE-1:0][10:0] reference_q;
  logic                       loaded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (init) loaded_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (init) begin
      reference_q <= '0;
    end else if (valid) begin
      for (int t = 0; t < LIST_SIZE; t++) begin
        logic [10:0] r;
        r = reference_q[parent[t]];
        if (node_end) begin
          for (int e = 0; e < int'(count); e++) r = divide_bit(r, dbits[t][e], crc11);
        end
        reference_q[t] <= r;
      end
    end
  end

  a_uci_remainder :
  assert property (loaded_q && uci |-> remainder == reference_q);

  // UCI never fails a path. The flags of the previous decode are cleared by init.
  a_uci_no_failure :
  assert property (loaded_q && uci && !init |-> failed == '0);

  // ==========================================================================
  // UCI survivor
  // ==========================================================================

  // Passing live path with the smallest metric, lowest slot on ties, else the best live path
  logic              passed_q;
  logic [PATH_W-1:0] winner_q;
  logic              pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (final_req) begin
      pending_q <= uci;
    end else if (final_valid) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (final_req) begin
      logic any;
      logic [PATH_W-1:0] best;
      logic found_best;
      any = 1'b0;
      for (int l = 0; l < LIST_SIZE; l++) if (final_live[l] && (reference_q[l] == '0)) any = 1'b1;
      best = '0;
      found_best = 1'b0;
      for (int l = 0; l < LIST_SIZE; l++) begin
        if (final_live[l] && (!any || (reference_q[l] == '0))) begin
          if (!found_best || (metric[l] < metric[best])) begin
            best = PATH_W'(l);
            found_best = 1'b1;
          end
        end
      end
      passed_q <= any;
      winner_q <= best;
    end
  end

  logic others_quiet;

  always_comb begin
    others_quiet = 1'b1;
    for (int r = 1; r < NUM_RNTI; r++) if (result[r].found) others_quiet = 1'b0;
  end

  a_uci_survivor :
  assert property (pending_q && final_valid |->
                   (result[0].path == winner_q) && (result[0].found == passed_q) && others_quiet);

  c_uci_pass :
  cover property (pending_q && final_valid && passed_q);

  c_uci_fail :
  cover property (pending_q && final_valid && !passed_q);

endmodule
