// ----------------------------------------------------------------------------
// ksc_core_select.sv : pipelined path selection for both list sizes
// ----------------------------------------------------------------------------

module ksc_core_select
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               list16,
    input  logic                               start,
    input  logic    [LIST_MAX-1:0]             live,
    input  metric_t [LIST_MAX-1:0]             metric,
    input  metric_t [LIST_MAX-1:0]             penalty0,
    input  metric_t [LIST_MAX-1:0]             penalty1,
    input  logic    [LIST_MAX-1:0]             scheduled,
    input  metric_t [LIST_MAX-1:0]             first_penalty1,
    output logic                               commit,
    output logic    [LIST_MAX-1:0]             new_live,
    output logic    [LIST_MAX-1:0][PATH_W-1:0] new_parent,
    output logic    [LIST_MAX-1:0][ CANDS-1:0] new_take,
    output metric_t [LIST_MAX-1:0]             new_metric,
    output metric_t                            min_metric
);

  localparam int TOTAL_W = METRIC_W + 1;
  localparam int PASS_CANDS = 2 * PASS_PATHS;

  typedef struct packed {
    logic [LIST_MAX-1:0]             live;
    logic [LIST_MAX-1:0][PATH_W-1:0] parent;
    logic [LIST_MAX-1:0][CANDS-1:0]  take;
    metric_t [LIST_MAX-1:0]          metric;
    metric_t                         min_metric;
  } slot_plan_t;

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
  // Slot assignment and rebasing
  // ==========================================================================

  // Both list sizes use this network. The eight-slot selection passes zero survivors above
  // candidate 15 and reads slots 0-7 only, so synthesis keeps just its own half of the logic.
  function automatic slot_plan_t plan_slots(input logic [CANDS-1:0] survive,
                                            input logic [CANDS-1:0] best,
                                            input metric_t [CANDS-1:0] cand);
    slot_plan_t                          plan;
    logic       [LIST_MAX-1:0]           keep;
    logic       [LIST_MAX-1:0]           extra;
    logic       [LIST_MAX-1:0][PATH_W:0] extra_rank;
    logic       [LIST_MAX-1:0][PATH_W:0] free_rank;
    metric_t    [   CANDS-1:0]           rebased;

    // Rebased candidate metrics
    plan.min_metric = '0;
    for (int c = 0; c < CANDS; c++) plan.min_metric = plan.min_metric | (best[c] ? cand[c] : '0);
    for (int c = 0; c < CANDS; c++) rebased[c] = cand[c] - plan.min_metric;

    // Free slots and second survivors
    for (int l = 0; l < LIST_MAX; l++) begin
      keep[l]  = survive[2*l] || survive[2*l+1];
      extra[l] = survive[2*l] && survive[2*l+1];
    end
    for (int l = 0; l < LIST_MAX; l++) begin
      logic [LIST_MAX-1:0] below;
      below         = (LIST_MAX'(1) << l) - LIST_MAX'(1);
      extra_rank[l] = (PATH_W + 1)'($countones(extra & below));
      free_rank[l]  = (PATH_W + 1)'($countones(~keep & below));
    end

    // One-hot candidate per slot
    for (int t = 0; t < LIST_MAX; t++) begin
      plan.take[t]        = '0;
      plan.take[t][2*t]   = survive[2*t];
      plan.take[t][2*t+1] = survive[2*t+1] && !survive[2*t];
      plan.live[t]        = keep[t];
      plan.parent[t]      = PATH_W'(t);
      for (int l = 0; l < LIST_MAX; l++) begin
        if (!keep[t] && extra[l] && (extra_rank[l] == free_rank[t])) begin
          plan.take[t][2*l+1] = 1'b1;
          plan.live[t]        = 1'b1;
          plan.parent[t]      = PATH_W'(l);
        end
      end
    end

    for (int t = 0; t < LIST_MAX; t++) begin
      plan.metric[t] = '0;
      for (int c = 0; c < CANDS; c++) begin
        if (plan.take[t][c]) plan.metric[t] = plan.metric[t] | rebased[c];
      end
    end
    return plan;
  endfunction

  // ==========================================================================
  // Candidates and pairwise compares
  // ==========================================================================

  // Candidate c < d outranks d when sat(t_c) <= sat(t_d), that is when t_c <= t_d or t_d
  // saturates, and d outranks c otherwise, so one compare serves both. The compares read the
  // metrics and penalties directly, because a sum formed ahead of them would put a second carry
  // chain and its fan-out of 31 compares into the first cycle.
  metric_t [CANDS-1:0]            penalty;
  logic    [CANDS-1:0]            full;
  metric_t [CANDS-1:0]            cand;
  logic    [CANDS-1:0]            exists;
  logic    [CANDS-1:0][CANDS-1:0] at_most;

  // Candidate penalties
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      penalty[2*l]   = penalty0[l];
      penalty[2*l+1] = scheduled[l] ? penalty1[l] : first_penalty1[l];
      exists[2*l]    = live[l];
      exists[2*l+1]  = live[l];
    end
  end

  // Saturated candidate metrics, for the last cycle only
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      full[c] = sum_full(metric[c/2], penalty[c]);
      cand[c] = full[c] ? metric_t'(METRIC_MAX) :
          metric_t'(prefix_add(metric[c/2], penalty[c], 1'b0));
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

  logic                start16;
  metric_t [CANDS-1:0] cand_q;

  assign start16 = start && list16;

  // Candidates 16 and up exist at L = 16 only
  always_ff @(posedge clk) begin
    if (start) cand_q[PASS_CANDS-1:0] <= cand[PASS_CANDS-1:0];
    if (start16) cand_q[CANDS-1:PASS_CANDS] <= cand[CANDS-1:PASS_CANDS];
  end

  // ==========================================================================
  // L = 8, first cycle: ranks of candidates 0-15
  // ==========================================================================

  // Timing-critical path at L = 8. The ranks read the compares of the low 16 candidates as they
  // are formed and never see the upper candidates or the list size.
  logic [PASS_CANDS-1:0][PASS_CANDS-1:0] outranks;
  logic [PASS_CANDS-1:0]                 survive;
  logic [PASS_CANDS-1:0]                 best;

  always_comb begin
    for (int c = 0; c < PASS_CANDS; c++) begin
      for (int d = 0; d < PASS_CANDS; d++) begin
        if (c < d) outranks[c][d] = exists[c] && at_most[c][d];
        else if (c > d) outranks[c][d] = exists[c] && !at_most[d][c];
        else outranks[c][d] = 1'b0;
      end
    end
    for (int d = 0; d < PASS_CANDS; d++) begin
      logic [PASS_CANDS-1:0] ahead;
      for (int c = 0; c < PASS_CANDS; c++) ahead[c] = outranks[c][d];
      survive[d] = exists[d] && ($countones(ahead) < PASS_PATHS);
      best[d]    = exists[d] && (ahead == '0);
    end
  end

  logic                  commit_q;
  logic [PASS_CANDS-1:0] survive_q;
  logic [PASS_CANDS-1:0] best_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      survive_q <= '0;
      best_q    <= '0;
    end else if (start && !list16) begin
      survive_q <= survive;
      best_q    <= best;
    end
  end

  // ==========================================================================
  // L = 16, first cycle: the 496 pairwise decisions
  // ==========================================================================

  // Only the upper triangle of at_most_q is read, so synthesis keeps 496 of its flops
  logic                        compared_q;
  logic [CANDS-1:0]            exists_q;
  logic [CANDS-1:0][CANDS-1:0] at_most_q;

  always_ff @(posedge clk) begin
    if (start16) begin
      exists_q  <= exists;
      at_most_q <= at_most;
    end
  end

  // ==========================================================================
  // L = 16, second cycle: ranks of all 32 candidates
  // ==========================================================================

  logic [CANDS-1:0] survive16;
  logic [CANDS-1:0] best16;

  always_comb begin
    for (int d = 0; d < CANDS; d++) begin
      logic [CANDS-1:0] ahead;
      for (int c = 0; c < CANDS; c++) begin
        if (c < d) ahead[c] = exists_q[c] && at_most_q[c][d];
        else if (c > d) ahead[c] = exists_q[c] && !at_most_q[d][c];
        else ahead[c] = 1'b0;
      end
      survive16[d] = exists_q[d] && ($countones(ahead) < LIST_MAX);
      best16[d]    = exists_q[d] && (ahead == '0);
    end
  end

  logic             pick16_q;
  logic [CANDS-1:0] survive16_q;
  logic [CANDS-1:0] best16_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      survive16_q <= '0;
      best16_q    <= '0;
    end else if (compared_q) begin
      survive16_q <= survive16;
      best16_q    <= best16;
    end
  end

  // ==========================================================================
  // Pipeline control
  // ==========================================================================

  // The L = 16 pipeline holds one selection at a time. A new start may come in the commit cycle
  // at the earliest, because cand_q is read until then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compared_q <= 1'b0;
      pick16_q   <= 1'b0;
      commit_q   <= 1'b0;
    end else begin
      compared_q <= start16;
      pick16_q   <= compared_q;
      commit_q   <= (start && !list16) || compared_q;
    end
  end

  // ==========================================================================
  // Last cycle: slots, rebasing and commit
  // ==========================================================================

  slot_plan_t plan8;
  slot_plan_t plan16;

  assign plan8 = plan_slots(
      {{(CANDS - PASS_CANDS) {1'b0}}, survive_q}, {{(CANDS - PASS_CANDS) {1'b0}}, best_q}, cand_q
  );
  assign plan16 = plan_slots(survive16_q, best16_q, cand_q);

  // Select late from a register, so the eight-slot network keeps its own depth
  always_comb begin
    new_live   = '0;
    new_parent = '0;
    new_take   = '0;
    new_metric = '0;
    if (pick16_q) begin
      new_live   = plan16.live;
      new_parent = plan16.parent;
      new_take   = plan16.take;
      new_metric = plan16.metric;
      min_metric = plan16.min_metric;
    end else begin
      for (int t = 0; t < PASS_PATHS; t++) begin
        new_live[t]   = plan8.live[t];
        new_parent[t] = plan8.parent[t];
        new_take[t]   = plan8.take[t];
        new_metric[t] = plan8.metric[t];
      end
      min_metric = plan8.min_metric;
    end
  end

  assign commit = commit_q;

endmodule
