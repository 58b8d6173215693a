// ----------------------------------------------------------------------------
// ksc_core_node_stat.sv : penalty sums and reliability order of one path
// ----------------------------------------------------------------------------

module ksc_core_node_stat
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input  llr_t     [ PE_COUNT-1:0]      alpha,
    input  logic     [  N_LOG_W-1:0]      stage,
    output logic     [    SUM_W-1:0]      neg_sum,
    output logic     [    SUM_W-1:0]      pos_sum,
    output logic     [NODE_BITS-1:0]      hard,
    output logic     [NODE_BITS-1:0][2:0] order,
    output llr_abs_t [NODE_BITS-1:0]      order_abs
);

  localparam int REP_LANES = REP_MAX;

  // ==========================================================================
  // Lane masks
  // ==========================================================================

  logic [PE_COUNT-1:0] lane_on;

  always_comb begin
    for (int i = 0; i < PE_COUNT; i++) begin
      lane_on[i] = (stage >= N_LOG_W'(6)) || (i < (1 << stage));
    end
  end

  // ==========================================================================
  // Penalty sums
  // ==========================================================================

  always_comb begin
    neg_sum = '0;
    pos_sum = '0;
    for (int i = 0; i < PE_COUNT; i++) begin
      if (lane_on[i] && alpha[i][LLR_W-1]) neg_sum = neg_sum + SUM_W'(llr_abs(alpha[i]));
    end
    for (int i = 0; i < REP_LANES; i++) begin
      if (lane_on[i] && !alpha[i][LLR_W-1]) pos_sum = pos_sum + SUM_W'(alpha[i]);
    end
  end

  // ==========================================================================
  // Reliability order
  // ==========================================================================

  // Ascending |alpha|, lower lane first on ties. Lanes beyond the node rank after all others.
  logic [NODE_BITS-1:0][ABS_W:0] key;
  logic [NODE_BITS-1:0][    2:0] rank;

  always_comb begin
    for (int i = 0; i < NODE_BITS; i++) begin
      hard[i] = alpha[i][LLR_W-1];
      key[i]  = lane_on[i] ? {1'b0, llr_abs(alpha[i])} : {1'b1, {ABS_W{1'b0}}};
    end
    for (int i = 0; i < NODE_BITS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < NODE_BITS; j++) begin
        if ((key[j] < key[i]) || ((key[j] == key[i]) && (j < i))) rank[i] = rank[i] + 3'd1;
      end
    end
    for (int r = 0; r < NODE_BITS; r++) begin
      order[r]     = '0;
      order_abs[r] = '0;
      for (int i = 0; i < NODE_BITS; i++) begin
        if (rank[i] == 3'(r)) begin
          order[r]     = 3'(i);
          order_abs[r] = key[i][ABS_W-1:0];
        end
      end
    end
  end

endmodule
