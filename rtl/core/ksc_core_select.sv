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
    input  logic    [LIST_SIZE-1:0]             scheduled,
    input  metric_t [LIST_SIZE-1:0]             first_penalty1,
    output logic                                commit,
    output logic    [LIST_SIZE-1:0]             new_live,
    output logic    [LIST_SIZE-1:0][PATH_W-1:0] new_parent,
    output logic    [LIST_SIZE-1:0][ CANDS-1:0] new_take,
    output metric_t [LIST_SIZE-1:0]             new_metric,
    output metric_t                             min_metric
);

  // ==========================================================================
  // Cycle one: candidate metrics, ranks and survivors
  // ==========================================================================

  // Compares run on the unsaturated sums, because sat(x) <= sat(y) exactly when x <= y or y
  // saturates. Ties go to the lower candidate.
  logic    [CANDS-1:0][METRIC_W:0] total;
  logic    [CANDS-1:0]             full;
  metric_t [CANDS-1:0]             cand;
  logic    [CANDS-1:0]             exists;
  logic    [CANDS-1:0][ CANDS-1:0] outranks;
  logic    [CANDS-1:0]             survive;
  logic    [CANDS-1:0]             best;

  // Candidate sums, split penalty selected behind the adders
  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      logic [METRIC_W:0] first_total;
      logic [METRIC_W:0] next_total;
      first_total   = prefix_add(metric[l], first_penalty1[l]);
      next_total    = prefix_add(metric[l], penalty1[l]);
      total[2*l]    = prefix_add(metric[l], penalty0[l]);
      total[2*l+1]  = scheduled[l] ? next_total : first_total;
      exists[2*l]   = live[l];
      exists[2*l+1] = live[l];
    end
    for (int c = 0; c < CANDS; c++) begin
      full[c] = total[c] >= (METRIC_W + 1)'(METRIC_MAX);
      cand[c] = full[c] ? metric_t'(METRIC_MAX) : total[c][METRIC_W-1:0];
    end
    for (int c = 0; c < CANDS; c++) begin
      for (int d = 0; d < CANDS; d++) begin
        if (c < d) outranks[c][d] = exists[c] && ((total[c] <= total[d]) || full[d]);
        else if (c > d) outranks[c][d] = exists[c] && (total[c] < total[d]) && !full[c];
        else outranks[c][d] = 1'b0;
      end
    end
    for (int d = 0; d < CANDS; d++) begin
      logic [CANDS-1:0] ahead;
      for (int c = 0; c < CANDS; c++) ahead[c] = outranks[c][d];
      survive[d] = exists[d] && ($countones(ahead) < LIST_SIZE);
      best[d]    = exists[d] && (ahead == '0);
    end
  end

  logic                valid_q;
  metric_t [CANDS-1:0] cand_q;
  logic    [CANDS-1:0] survive_q;
  logic    [CANDS-1:0] best_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cand_q    <= cand;
      survive_q <= survive;
      best_q    <= best;
    end
  end

  // ==========================================================================
  // Cycle two: slots
  // ==========================================================================

  logic    [LIST_SIZE-1:0]                keep;
  logic    [LIST_SIZE-1:0]                extra;
  logic    [LIST_SIZE-1:0][     PATH_W:0] extra_rank;
  logic    [LIST_SIZE-1:0][     PATH_W:0] free_rank;
  logic    [LIST_SIZE-1:0][LIST_SIZE-1:0] move;
  metric_t [    CANDS-1:0]                rebased;

  // Rebased candidate metrics
  always_comb begin
    min_metric = '0;
    for (int c = 0; c < CANDS; c++) min_metric = min_metric | (best_q[c] ? cand_q[c] : '0);
    for (int c = 0; c < CANDS; c++) rebased[c] = cand_q[c] - min_metric;
  end

  // Slot assignment, one-hot candidate per slot
  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      keep[l]  = survive_q[2*l] || survive_q[2*l+1];
      extra[l] = survive_q[2*l] && survive_q[2*l+1];
    end
    for (int l = 0; l < LIST_SIZE; l++) begin
      logic [LIST_SIZE-1:0] below;
      below         = (LIST_SIZE'(1) << l) - LIST_SIZE'(1);
      extra_rank[l] = (PATH_W + 1)'($countones(extra & below));
      free_rank[l]  = (PATH_W + 1)'($countones(~keep & below));
    end

    // Second survivor of l into free slot t
    for (int t = 0; t < LIST_SIZE; t++) begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        move[t][l] = !keep[t] && extra[l] && (extra_rank[l] == free_rank[t]);
      end
    end

    for (int t = 0; t < LIST_SIZE; t++) begin
      new_take[t]        = '0;
      new_take[t][2*t]   = survive_q[2*t];
      new_take[t][2*t+1] = survive_q[2*t+1] && !survive_q[2*t];
      new_live[t]        = keep[t];
      new_parent[t]      = PATH_W'(t);
      for (int l = 0; l < LIST_SIZE; l++) begin
        if (move[t][l]) begin
          new_take[t][2*l+1] = 1'b1;
          new_live[t]        = 1'b1;
          new_parent[t]      = PATH_W'(l);
        end
      end
    end

    for (int t = 0; t < LIST_SIZE; t++) begin
      new_metric[t] = '0;
      for (int c = 0; c < CANDS; c++) begin
        if (new_take[t][c]) new_metric[t] = new_metric[t] | rebased[c];
      end
    end
  end

  assign commit = valid_q;

endmodule
