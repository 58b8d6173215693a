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

  localparam int TOTAL_W = METRIC_W + 1;

  // ==========================================================================
  // Sum arithmetic
  // ==========================================================================

  // Carry out of left + right + carry_in as a parallel-prefix tree
  function automatic logic carry_out(input logic [TOTAL_W-1:0] left,
                                     input logic [TOTAL_W-1:0] right, input logic carry_in);
    logic [TOTAL_W-1:0] generate_bits;
    logic [TOTAL_W-1:0] propagate_bits;
    generate_bits    = left & right;
    propagate_bits   = left ^ right;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int span = 1; span < TOTAL_W; span = span * 2) begin
      logic [TOTAL_W-1:0] generate_next;
      logic [TOTAL_W-1:0] propagate_next;
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int i = span; i < TOTAL_W; i++) begin
        generate_next[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-span];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    return generate_bits[TOTAL_W-1];
  endfunction

  // left + left_penalty <= right + right_penalty, from the sign of the four-operand difference.
  // Two carry-save layers reduce right + right_penalty + ~left + ~left_penalty + 2 to a sum and
  // a carry word, so that one carry chain decides the compare. The two constant ones enter in the
  // free low bits of the carry words.
  function automatic logic sum_at_most(input metric_t left, input metric_t left_penalty,
                                       input metric_t right, input metric_t right_penalty);
    metric_t               first_sum;
    logic    [TOTAL_W-1:0] first_carry;
    logic    [TOTAL_W-1:0] second_sum;
    logic    [TOTAL_W-1:0] second_carry;
    first_sum = right ^ right_penalty ^ ~left;
    first_carry = {(right & right_penalty) | (right & ~left) | (right_penalty & ~left), 1'b1};
    second_sum = {first_carry[METRIC_W], first_sum ^ first_carry[METRIC_W-1:0] ^ ~left_penalty};
    second_carry = {
      (first_sum & first_carry[METRIC_W-1:0]) | (first_sum & ~left_penalty) |
          (first_carry[METRIC_W-1:0] & ~left_penalty),
      1'b1
    };
    return carry_out(second_sum, second_carry, 1'b0);
  endfunction

  // metric + penalty >= METRIC_MAX, the carry out of metric + penalty + 1
  function automatic logic sum_full(input metric_t value, input metric_t penalty);
    return carry_out({1'b1, value}, {1'b0, penalty}, 1'b1);
  endfunction

  // ==========================================================================
  // Cycle one: compares, ranks and survivors
  // ==========================================================================

  // Candidate c < d outranks d when sat(t_c) <= sat(t_d), that is when t_c <= t_d or t_d
  // saturates, and d outranks c otherwise, so one compare serves both. The compares read the
  // metrics and penalties directly, because a sum formed ahead of them would put a second carry
  // chain and its fan-out of 15 compares into this cycle.
  metric_t [CANDS-1:0]            penalty;
  logic    [CANDS-1:0]            full;
  metric_t [CANDS-1:0]            cand;
  logic    [CANDS-1:0]            exists;
  logic    [CANDS-1:0][CANDS-1:0] at_most;
  logic    [CANDS-1:0][CANDS-1:0] outranks;
  logic    [CANDS-1:0]            survive;
  logic    [CANDS-1:0]            best;

  // Candidate penalties
  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      penalty[2*l]   = penalty0[l];
      penalty[2*l+1] = scheduled[l] ? penalty1[l] : first_penalty1[l];
      exists[2*l]    = live[l];
      exists[2*l+1]  = live[l];
    end
  end

  // Saturated candidate metrics, for cycle two only
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      full[c] = sum_full(metric[c/2], penalty[c]);
      cand[c] = full[c] ? metric_t'(METRIC_MAX) : metric_t'(prefix_add(metric[c/2], penalty[c]));
    end
  end

  // Pairwise compares. The two candidates of one path differ by their penalties alone.
  always_comb begin
    at_most = '0;
    for (int c = 0; c < CANDS; c++) begin
      for (int d = c + 1; d < CANDS; d++) begin
        if (c / 2 == d / 2) begin
          at_most[c][d] = prefix_ge({1'b0, penalty[d]}, {1'b0, penalty[c]}) || full[d];
        end else begin
          at_most[c][d] = sum_at_most(metric[c/2], penalty[c], metric[d/2], penalty[d]) || full[d];
        end
      end
    end
  end

  // Ranks, ties to the lower candidate
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      for (int d = 0; d < CANDS; d++) begin
        if (c < d) outranks[c][d] = exists[c] && at_most[c][d];
        else if (c > d) outranks[c][d] = exists[c] && !at_most[d][c];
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
      valid_q   <= 1'b0;
      survive_q <= '0;
      best_q    <= '0;
    end else begin
      valid_q <= start;
      if (start) begin
        survive_q <= survive;
        best_q    <= best;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) cand_q <= cand;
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
