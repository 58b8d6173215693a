// ----------------------------------------------------------------------------
// ksc_core_stat_chk.sv : node statistics against plain arithmetic
// ----------------------------------------------------------------------------

module ksc_core_stat_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     load,
    input logic                                                     pass,
    input logic     [  LIST_MAX-1:0]                                live,
    input logic     [   N_LOG_W-1:0]                                stage,
    input logic                                                     gstep,
    input logic     [PASS_PATHS-1:0][ PE_COUNT-1:0]                 beta,
    input llr_t     [PASS_PATHS-1:0][ PE_COUNT-1:0]                 operand_a,
    input llr_t     [PASS_PATHS-1:0][ PE_COUNT-1:0]                 operand_b,
    input llr_abs_t [PASS_PATHS-1:0][NODE_BITS-1:0]                 a_abs,
    input llr_abs_t [PASS_PATHS-1:0][NODE_BITS-1:0]                 b_abs,
    input llr_abs_t [PASS_PATHS-1:0][NODE_BITS-1:0]                 order_magnitude,
    input llr_abs_t [PASS_PATHS-1:0][ PE_COUNT-1:0]                 neg_magnitude,
    input llr_abs_t [PASS_PATHS-1:0][ PE_COUNT-1:0]                 pos_magnitude,
    input logic     [PASS_PATHS-1:0][    SUM_W-1:0]                 neg_sum,
    input logic     [PASS_PATHS-1:0][    SUM_W-1:0]                 pos_sum,
    input logic     [  LIST_MAX-1:0][NODE_BITS-1:0]                 hard,
    input logic     [  LIST_MAX-1:0][NODE_BITS-1:0][NODE_POS_W-1:0] order,
    input llr_abs_t [  LIST_MAX-1:0][NODE_BITS-1:0]                 order_abs,
    input llr_abs_t [  LIST_MAX-1:0]                                least_abs,
    input logic     [  LIST_MAX-1:0]                                parity,
    input llr_abs_t [  LIST_MAX-1:0]                                parity_abs
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic int magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  // Lanes of the node
  int lanes;

  assign lanes = (int'(stage) >= $clog2(PE_COUNT)) ? PE_COUNT : (1 << stage);

  // Live slots of the PE pass
  logic [PASS_PATHS-1:0] pass_live;

  always_comb begin
    for (int l = 0; l < PASS_PATHS; l++) pass_live[l] = live[PASS_PATHS*int'(pass)+l];
  end

  // ==========================================================================
  // Plain sums of the node's lanes
  // ==========================================================================

  logic [PASS_PATHS-1:0][SUM_W-1:0] neg_total;
  logic [PASS_PATHS-1:0][SUM_W-1:0] pos_total;

  always_comb begin
    for (int l = 0; l < PASS_PATHS; l++) begin
      neg_total[l] = '0;
      pos_total[l] = '0;
      for (int i = 0; i < PE_COUNT; i++) begin
        if (i < lanes) begin
          neg_total[l] = neg_total[l] + SUM_W'(neg_magnitude[l][i]);
          if (i < REP_MAX) pos_total[l] = pos_total[l] + SUM_W'(pos_magnitude[l][i]);
        end
      end
    end
  end

  // ==========================================================================
  // f and g of the ordered lanes
  // ==========================================================================

  // Integer f and g of the PE operands, saturated to the internal range
  int                   value       [PASS_PATHS][NODE_BITS];
  logic [PASS_PATHS-1:0] a_abs_ok;
  logic [PASS_PATHS-1:0] b_abs_ok;
  logic [PASS_PATHS-1:0] order_ok;

  always_comb begin
    for (int l = 0; l < PASS_PATHS; l++) begin
      a_abs_ok[l] = 1'b1;
      b_abs_ok[l] = 1'b1;
      order_ok[l] = 1'b1;
      for (int i = 0; i < NODE_BITS; i++) begin
        int a;
        int b;
        int v;
        a = int'($signed(operand_a[l][i]));
        b = int'($signed(operand_b[l][i]));
        if (!gstep) begin
          v = (magnitude(a) < magnitude(b)) ? magnitude(a) : magnitude(b);
          if ((a < 0) != (b < 0)) v = -v;
        end else if (beta[l][i]) begin
          v = b - a;
        end else begin
          v = b + a;
        end
        if (v > LLR_MAX) v = LLR_MAX;
        if (v < -LLR_MAX) v = -LLR_MAX;
        value[l][i] = v;
        if (i < lanes) begin
          if (int'(a_abs[l][i]) != magnitude(a)) a_abs_ok[l] = 1'b0;
          if (int'(b_abs[l][i]) != magnitude(b)) b_abs_ok[l] = 1'b0;
          if (int'(order_magnitude[l][i]) != magnitude(v)) order_ok[l] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Order statistics of every slot
  // ==========================================================================

  // The statistics of a pass are formed from its PE cycle and hold until that pass's next PE
  // cycle, so both passes are compared in every cycle against the last load of their own pass.
  typedef struct packed {
    logic [NODE_BITS-1:0]                 used;
    logic [NODE_BITS-1:0]                 hard;
    logic [NODE_BITS-1:0][NODE_POS_W-1:0] order;
    llr_abs_t [NODE_BITS-1:0]             order_abs;
    llr_abs_t                             least_abs;
    logic                                 parity;
    llr_abs_t                             parity_abs;
  } stat_t;

  stat_t [PASS_PATHS-1:0] stat_now;

  // Ascending |value| over the node's lanes, lower lane on ties, unused lanes last
  always_comb begin
    for (int l = 0; l < PASS_PATHS; l++) begin
      int   key  [NODE_BITS];
      logic taken[NODE_BITS];
      stat_now[l] = '0;
      for (int i = 0; i < NODE_BITS; i++) begin
        key[i]   = (i < lanes) ? magnitude(value[l][i]) : LLR_MAX + 1;
        taken[i] = 1'b0;
        if (i < lanes) begin
          stat_now[l].used[i] = 1'b1;
          stat_now[l].hard[i] = value[l][i] < 0;
          stat_now[l].parity  = stat_now[l].parity ^ (value[l][i] < 0);
        end
      end
      for (int r = 0; r < NODE_BITS; r++) begin
        int best;
        best = -1;
        for (int i = 0; i < NODE_BITS; i++) begin
          if (!taken[i] && ((best < 0) || (key[i] < key[best]))) best = i;
        end
        taken[best] = 1'b1;
        stat_now[l].order[r] = NODE_POS_W'(best);
        stat_now[l].order_abs[r] = (key[best] > LLR_MAX) ? '0 : llr_abs_t'(key[best]);
      end
      stat_now[l].least_abs  = stat_now[l].order_abs[0];
      stat_now[l].parity_abs = stat_now[l].parity ? stat_now[l].least_abs : '0;
    end
  end

  stat_t [  LIST_MAX-1:0] stat_ref_q;
  logic  [  LIST_MAX-1:0] stat_live_q;
  logic  [  LIST_MAX-1:0] stat_ok;
  logic  [  LIST_MAX-1:0] hard_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_live_q <= '0;
    end else if (load) begin
      for (int l = 0; l < PASS_PATHS; l++) begin
        stat_ref_q[PASS_PATHS*int'(pass)+l]  <= stat_now[l];
        stat_live_q[PASS_PATHS*int'(pass)+l] <= pass_live[l];
      end
    end
  end

  // Only the node's lanes of the hard decisions are compared, because the others come from
  // operands outside the node.
  always_comb begin
    for (int q = 0; q < LIST_MAX; q++) begin
      hard_ok[q] = 1'b1;
      for (int i = 0; i < NODE_BITS; i++) begin
        if (stat_ref_q[q].used[i] && (hard[q][i] != stat_ref_q[q].hard[i])) hard_ok[q] = 1'b0;
      end
      stat_ok[q] = hard_ok[q] && (order[q] == stat_ref_q[q].order) &&
                   (order_abs[q] == stat_ref_q[q].order_abs) &&
                   (least_abs[q] == stat_ref_q[q].least_abs) &&
                   (parity[q] == stat_ref_q[q].parity) &&
                   (parity_abs[q] == stat_ref_q[q].parity_abs);
    end
  end

  for (genvar q = 0; q < LIST_MAX; q++) begin : g_slot

    a_order_stats :
    assert property (stat_live_q[q] |-> stat_ok[q])
    else $error("slot %0d order statistics differ from its lanes' f or g values", q);

  end

  for (genvar l = 0; l < PASS_PATHS; l++) begin : g_lane

    // ========================================================================
    // Sums in the cycle after the PE cycle
    // ========================================================================

    a_neg_sum :
    assert property (load |=> neg_sum[l] == $past(neg_total[l]))
    else $error("lane %0d neg_sum %0d, lanes sum to %0d", l, neg_sum[l], $past(neg_total[l]));

    a_pos_sum :
    assert property (load |=> pos_sum[l] == $past(pos_total[l]))
    else $error("lane %0d pos_sum %0d, lanes sum to %0d", l, pos_sum[l], $past(pos_total[l]));

    // ========================================================================
    // Magnitudes of a live slot
    // ========================================================================

    // A dead slot may read a bank that still holds its start-up value, so only live slots count
    a_operand_a_abs :
    assert property (load && pass_live[l] |-> a_abs_ok[l])
    else $error("lane %0d operand a magnitude register differs from |a|", l);

    a_operand_b_abs :
    assert property (load && pass_live[l] |-> b_abs_ok[l])
    else $error("lane %0d operand b magnitude register differs from |b|", l);

    a_order_magnitude :
    assert property (load && pass_live[l] |-> order_ok[l])
    else $error("lane %0d ordered lane magnitude differs from |f| or |g| of its operands", l);

  end

endmodule
