// ----------------------------------------------------------------------------
// ksc_core_select.sv : two-cycle 16-to-8 path selection
// ----------------------------------------------------------------------------

module ksc_core_select
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                start,
    input  logic    [LIST_SIZE-1:0]             live,
    input  metric_t [LIST_SIZE-1:0]             metric,
    input  metric_t [LIST_SIZE-1:0]             penalty0,
    input  metric_t [LIST_SIZE-1:0]             penalty1,
    output logic                                commit,
    output logic    [LIST_SIZE-1:0]             new_live,
    output logic    [LIST_SIZE-1:0][PATH_W-1:0] new_parent,
    output logic    [LIST_SIZE-1:0]             new_bit,
    output metric_t [LIST_SIZE-1:0]             new_metric,
    output metric_t                             min_metric
);

  // ==========================================================================
  // Cycle one: candidate metrics and pairwise order
  // ==========================================================================

  // before_q[c][d] (c < d) is set when candidate c outranks candidate d, so equal metrics go
  // to the lower candidate index.
  logic                           valid_q;
  logic    [CANDS-1:0]            exists_q;
  metric_t [CANDS-1:0]            cand_q;
  logic    [CANDS-1:0][CANDS-1:0] before_q;
  metric_t [CANDS-1:0]            cand;

  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      cand[2*l]   = metric_add(metric[l], penalty0[l]);
      cand[2*l+1] = metric_add(metric[l], penalty1[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cand_q <= cand;
      for (int l = 0; l < LIST_SIZE; l++) begin
        exists_q[2*l]   <= live[l];
        exists_q[2*l+1] <= live[l];
      end
      before_q <= '0;
      for (int c = 0; c < CANDS; c++) begin
        for (int d = c + 1; d < CANDS; d++) before_q[c][d] <= cand[c] <= cand[d];
      end
    end
  end

  // ==========================================================================
  // Cycle two: rank, survivors and slots
  // ==========================================================================

  logic [CANDS-1:0][CANDS-1:0] outranks;
  logic [CANDS-1:0][      4:0] rank;
  logic [CANDS-1:0]            survive;

  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      for (int d = 0; d < CANDS; d++) begin
        if (c < d) outranks[c][d] = exists_q[c] && before_q[c][d];
        else if (c > d) outranks[c][d] = exists_q[c] && !before_q[d][c];
        else outranks[c][d] = 1'b0;
      end
    end
    for (int d = 0; d < CANDS; d++) begin
      rank[d] = '0;
      for (int c = 0; c < CANDS; c++) rank[d] = rank[d] + 5'(outranks[c][d]);
      survive[d] = exists_q[d] && (rank[d] < 5'(LIST_SIZE));
    end
  end

  // Smallest candidate metric, held by the candidate of rank zero
  always_comb begin
    min_metric = '0;
    for (int c = 0; c < CANDS; c++) begin
      if (exists_q[c] && (rank[c] == '0)) min_metric = cand_q[c];
    end
  end

  // A parent's first survivor keeps its slot. Second survivors take the free slots in order.
  logic [LIST_SIZE-1:0]           keep;
  logic [LIST_SIZE-1:0]           extra;
  logic [LIST_SIZE-1:0][PATH_W:0] extra_rank;
  logic [LIST_SIZE-1:0][PATH_W:0] free_rank;

  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      keep[l]  = survive[2*l] || survive[2*l+1];
      extra[l] = survive[2*l] && survive[2*l+1];
    end
    for (int l = 0; l < LIST_SIZE; l++) begin
      extra_rank[l] = '0;
      free_rank[l]  = '0;
      for (int m = 0; m < l; m++) begin
        extra_rank[l] = extra_rank[l] + (PATH_W + 1)'(extra[m]);
        free_rank[l]  = free_rank[l] + (PATH_W + 1)'(!keep[m]);
      end
    end
    for (int t = 0; t < LIST_SIZE; t++) begin
      new_live[t]   = keep[t];
      new_parent[t] = PATH_W'(t);
      new_bit[t]    = !survive[2*t];
      new_metric[t] = survive[2*t] ? cand_q[2*t] : cand_q[2*t+1];
      if (!keep[t]) begin
        for (int l = 0; l < LIST_SIZE; l++) begin
          if (extra[l] && (extra_rank[l] == free_rank[t])) begin
            new_live[t]   = 1'b1;
            new_parent[t] = PATH_W'(l);
            new_bit[t]    = 1'b1;
            new_metric[t] = cand_q[2*l+1];
          end
        end
      end
      new_metric[t] = new_metric[t] - min_metric;
    end
  end

  assign commit = valid_q;

endmodule
