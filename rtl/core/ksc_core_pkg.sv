// ----------------------------------------------------------------------------
// ksc_core_pkg.sv : decoder core widths, records and arithmetic
// ----------------------------------------------------------------------------

package ksc_core_pkg;
  import ksc_pkg::*;

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int PE_COUNT = 64;
  localparam int NODE_BITS = 8;
  localparam int NODE_POS_W = $clog2(NODE_BITS);
  localparam int NODE_COUNT_W = $clog2(NODE_BITS + 1);
  localparam int NODE_WORD = 32;
  localparam int SUM_W = 13;
  localparam int ACC_W = SUM_W;
  localparam int STAGES = N_LOG_MAX;
  localparam int CANDS = 2 * LIST_MAX;
  localparam int INFO_ROWS = (K_MAX + NODE_BITS - 1) / NODE_BITS;
  localparam int ABS_W = LLR_W - 1;
  localparam int STEP_BEAT_W = $clog2(N_MAX / 2 / PE_COUNT);

  // UCI decided bits, payload beats and the parity-check register
  localparam int UCI_BITS = UCI_K_MAX;
  localparam int UCI_ROWS = (UCI_BITS + NODE_BITS - 1) / NODE_BITS;
  localparam int DECIDED_ROW_W = $clog2(UCI_ROWS);
  localparam int PAY_BEATS = (UCI_BITS + AXI_DATA_W - 1) / AXI_DATA_W;
  localparam int PAY_BEAT_W = $clog2(PAY_BEATS);
  localparam int PAY_LANE_W = $clog2(AXI_DATA_W);
  localparam int PC_REG_W = 5;

  typedef logic [ABS_W-1:0] llr_abs_t;

  // ==========================================================================
  // Arithmetic
  // ==========================================================================

  function automatic llr_t sat_llr(input logic signed [LLR_W:0] value);
    if (value > (LLR_W + 1)'(LLR_MAX)) return llr_t'(LLR_MAX);
    if (value < -(LLR_W + 1)'(LLR_MAX)) return llr_t'(-LLR_MAX);
    return value[LLR_W-1:0];
  endfunction

  function automatic llr_abs_t llr_abs(input llr_t value);
    return value[LLR_W-1] ? llr_abs_t'(-value) : value[ABS_W-1:0];
  endfunction

  function automatic metric_t sat_metric(input logic [ACC_W:0] value);
    return (value > (ACC_W + 1)'(METRIC_MAX)) ? metric_t'(METRIC_MAX) : value[METRIC_W-1:0];
  endfunction

  function automatic metric_t metric_add(input metric_t base, input metric_t penalty);
    logic [METRIC_W:0] sum;
    sum = {1'b0, base} + {1'b0, penalty};
    return sum[METRIC_W] ? metric_t'(METRIC_MAX) : sum[METRIC_W-1:0];
  endfunction

  // Metric sum as a parallel-prefix adder, for the paths that rank metrics. It is written out in
  // gates because synthesis maps the + operator there to a ripple chain of about 1 ns. A carry
  // into bit 0 joins bit 0's generate term, so a sum plus one costs no incrementer.
  function automatic logic [METRIC_W:0] prefix_add(input metric_t left, input metric_t right,
                                                   input logic carry);
    metric_t generate_bits;
    metric_t propagate_bits;
    generate_bits    = left & right;
    propagate_bits   = left ^ right;
    generate_bits[0] = (left[0] & right[0]) | (carry & (left[0] | right[0]));
    for (int span = 1; span < METRIC_W; span = span * 2) begin
      metric_t generate_next;
      metric_t propagate_next;
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int i = span; i < METRIC_W; i++) begin
        generate_next[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-span];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    return {generate_bits[METRIC_W-1], (left ^ right) ^ {generate_bits[METRIC_W-2:0], carry}};
  endfunction

  // Compare of two metric sums, left >= right, as the carry out of left - right in a
  // parallel-prefix tree, for the same reason as prefix_add
  function automatic logic prefix_ge(input logic [METRIC_W:0] left, input logic [METRIC_W:0] right);
    logic [METRIC_W:0] generate_bits;
    logic [METRIC_W:0] propagate_bits;
    generate_bits  = left & ~right;
    propagate_bits = left | ~right;
    for (int span = 1; span <= METRIC_W; span = span * 2) begin
      logic [METRIC_W:0] generate_next;
      logic [METRIC_W:0] propagate_next;
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int i = span; i <= METRIC_W; i++) begin
        generate_next[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-span];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    return generate_bits[METRIC_W] | propagate_bits[METRIC_W];
  endfunction

  function automatic metric_abs_t offset_add(input metric_abs_t base, input metric_t amount);
    logic [METRIC_ABS_W:0] sum;
    sum = {1'b0, base} + (METRIC_ABS_W + 1)'(amount);
    return sum[METRIC_ABS_W] ? '1 : sum[METRIC_ABS_W-1:0];
  endfunction

  // Information bits of a node
  function automatic logic [K_W-1:0] node_info_bits(input node_e kind,
                                                    input logic [N_LOG_W-1:0] stage);
    case (kind)
      NODE_RATE1: return K_W'(1) << stage;
      NODE_REP:   return K_W'(1);
      NODE_SPC:   return (K_W'(1) << stage) - K_W'(1);
      default:    return '0;
    endcase
  endfunction

  // Polar transform of an 8-bit word, its own inverse
  function automatic logic [NODE_BITS-1:0] polar8(input logic [NODE_BITS-1:0] word);
    logic [NODE_BITS-1:0] x;
    x = word;
    for (int half = 1; half < NODE_BITS; half = half * 2) begin
      for (int i = 0; i < NODE_BITS; i++) begin
        if ((i & half) == 0) x[i] = x[i] ^ x[i+half];
      end
    end
    return x;
  endfunction

  // Parity-check register after amount rotations, amount below PC_REG_W. One rotation moves
  // y1 to y0 and y0 to y4.
  function automatic logic [PC_REG_W-1:0] pc_rotate(input logic [PC_REG_W-1:0] y,
                                                    input logic [2:0] amount);
    return PC_REG_W'({y, y} >> amount);
  endfunction

  // Rotations of a node of 2^stage leaves, 2^stage mod 5, from the stage's two low bits
  function automatic logic [2:0] pc_turns(input logic [1:0] stage);
    case (stage)
      2'd0:    return 3'd1;
      2'd1:    return 3'd2;
      2'd2:    return 3'd4;
      default: return 3'd3;
    endcase
  endfunction

endpackage
