// ----------------------------------------------------------------------------
// ksc_core_stat_chk.sv : node statistics inputs and sums against plain arithmetic
// ----------------------------------------------------------------------------

module ksc_core_stat_chk
  import ksc_pkg::*;
  import ksc_core_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    load,
    input logic     [LIST_SIZE-1:0]                live,
    input logic     [  N_LOG_W-1:0]                stage,
    input logic                                    gstep,
    input logic     [LIST_SIZE-1:0][ PE_COUNT-1:0] beta,
    input llr_t     [LIST_SIZE-1:0][ PE_COUNT-1:0] operand_a,
    input llr_t     [LIST_SIZE-1:0][ PE_COUNT-1:0] operand_b,
    input llr_abs_t [LIST_SIZE-1:0][NODE_BITS-1:0] a_abs,
    input llr_abs_t [LIST_SIZE-1:0][NODE_BITS-1:0] b_abs,
    input llr_abs_t [LIST_SIZE-1:0][NODE_BITS-1:0] order_magnitude,
    input llr_abs_t [LIST_SIZE-1:0][ PE_COUNT-1:0] neg_magnitude,
    input llr_abs_t [LIST_SIZE-1:0][ PE_COUNT-1:0] pos_magnitude,
    input logic     [LIST_SIZE-1:0][    SUM_W-1:0] neg_sum,
    input logic     [LIST_SIZE-1:0][    SUM_W-1:0] pos_sum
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

  // ==========================================================================
  // Plain sums of the node's lanes
  // ==========================================================================

  logic [LIST_SIZE-1:0][SUM_W-1:0] neg_total;
  logic [LIST_SIZE-1:0][SUM_W-1:0] pos_total;

  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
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
  // Operand and output magnitudes of the ordered lanes
  // ==========================================================================

  // Integer f and g of the PE operands, saturated to the internal range, as magnitudes
  logic [LIST_SIZE-1:0] a_abs_ok;
  logic [LIST_SIZE-1:0] b_abs_ok;
  logic [LIST_SIZE-1:0] order_ok;

  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      a_abs_ok[l] = 1'b1;
      b_abs_ok[l] = 1'b1;
      order_ok[l] = 1'b1;
      for (int i = 0; i < NODE_BITS; i++) begin
        int a;
        int b;
        int value;
        a = int'($signed(operand_a[l][i]));
        b = int'($signed(operand_b[l][i]));
        if (!gstep) value = (magnitude(a) < magnitude(b)) ? magnitude(a) : magnitude(b);
        else if (beta[l][i]) value = b - a;
        else value = b + a;
        if (value > LLR_MAX) value = LLR_MAX;
        if (value < -LLR_MAX) value = -LLR_MAX;
        if (i < lanes) begin
          if (int'(a_abs[l][i]) != magnitude(a)) a_abs_ok[l] = 1'b0;
          if (int'(b_abs[l][i]) != magnitude(b)) b_abs_ok[l] = 1'b0;
          if (int'(order_magnitude[l][i]) != magnitude(value)) order_ok[l] = 1'b0;
        end
      end
    end
  end

  for (genvar l = 0; l < LIST_SIZE; l++) begin : g_path

    // ========================================================================
    // Sums in the node's first cycle
    // ========================================================================

    a_neg_sum :
    assert property (load |=> neg_sum[l] == $past(neg_total[l]))
    else $error("path %0d neg_sum %0d, lanes sum to %0d", l, neg_sum[l], $past(neg_total[l]));

    a_pos_sum :
    assert property (load |=> pos_sum[l] == $past(pos_total[l]))
    else $error("path %0d pos_sum %0d, lanes sum to %0d", l, pos_sum[l], $past(pos_total[l]));

    // ========================================================================
    // Magnitudes of a live path
    // ========================================================================

    // A dead path may read a bank that still holds its start-up value, so only live paths count
    a_operand_a_abs :
    assert property (load && live[l] |-> a_abs_ok[l])
    else $error("path %0d operand a magnitude register differs from |a|", l);

    a_operand_b_abs :
    assert property (load && live[l] |-> b_abs_ok[l])
    else $error("path %0d operand b magnitude register differs from |b|", l);

    a_order_magnitude :
    assert property (load && live[l] |-> order_ok[l])
    else $error("path %0d ordered lane magnitude differs from |f| or |g| of its operands", l);

  end

endmodule
