// ----------------------------------------------------------------------------
// ksc_pbch_mib_chk.sv : PBCH MIB unit assertions
// ----------------------------------------------------------------------------

module ksc_pbch_mib_chk
  import ksc_pkg::*;
  import ksc_pbch_pkg::*;
  import ksc_pbch_tables_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic [   PBCH_A-1:0] in_payload,
    input logic [CELL_ID_W-1:0] cell_id,
    input logic [   LMAX_W-1:0] lmax,
    input logic                 out_valid,
    input logic [   PBCH_A-1:0] mib
);

  // ==========================================================================
  // Input history
  // ==========================================================================

  logic [PBCH_MIB_LATENCY-1:0] valid_history;
  logic [          PBCH_A-1:0] payload_history[PBCH_MIB_LATENCY];
  logic [          LMAX_W-1:0] lmax_history   [PBCH_MIB_LATENCY];
  logic [          PBCH_A-1:0] sent_payload;
  logic                        sent_lmax_64;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_history <= '0;
    else valid_history <= {valid_history[PBCH_MIB_LATENCY-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    payload_history[0] <= in_payload;
    lmax_history[0]    <= lmax;
    for (int k = 1; k < PBCH_MIB_LATENCY; k++) begin
      payload_history[k] <= payload_history[k-1];
      lmax_history[k]    <= lmax_history[k-1];
    end
  end

  assign sent_payload = payload_history[PBCH_MIB_LATENCY-1];
  assign sent_lmax_64 = lmax_history[PBCH_MIB_LATENCY-1] >= LMAX_64;

  // ==========================================================================
  // Valid and latency
  // ==========================================================================

  a_out_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history[PBCH_MIB_LATENCY-1]);
  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_payload, cell_id, lmax}
  ));
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(mib));

  // ==========================================================================
  // Bits that TS 38.212 section 7.1.2 leaves unscrambled pass through
  // ==========================================================================

  a_sfn_3rd :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      mib[BIT_SFN_LOW+1] == sent_payload[PBCH_INTERLEAVER[J_SFN_3RD]]);
  a_sfn_2nd :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      mib[BIT_SFN_LOW+2] == sent_payload[PBCH_INTERLEAVER[J_SFN_2ND]]);
  a_hrf :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      mib[BIT_HRF] == sent_payload[PBCH_INTERLEAVER[J_HRF]]);

  for (genvar k = 0; k < SSB_BITS; k++) begin : g_ssb
    a_ssb :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid && sent_lmax_64 |->
        mib[BIT_SSB+k] == sent_payload[PBCH_INTERLEAVER[J_SSB+k]]);
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid [* 3]);
  c_lmax_64 :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && sent_lmax_64);
  c_lmax_short :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !sent_lmax_64);

endmodule
