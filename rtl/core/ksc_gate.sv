// ----------------------------------------------------------------------------
// ksc_gate.sv : reliability gate, per-AL metric threshold
// ----------------------------------------------------------------------------

module ksc_gate
  import ksc_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        chan_valid,
    input  logic         [CHAN_ROW_LLRS-1:0][LLR_W-1:0] chan_data,
    input  logic                                        param_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_param_t                                 param,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gate_al_cfg_t [  GATE_AL_NUM-1:0]            settings,
    input  logic                                        start,
    input  logic                                        drop,
    input  logic                                        enable,
    input  logic                                        node_done,
    input  metric_abs_t                                 best_metric,
    input  logic                                        crc_failed,
    output logic                                        reject
);

  localparam int MAG_W = LLR_W - 1;
  localparam int ROW_SUM_W = MAG_W + $clog2(CHAN_ROW_LLRS);
  localparam int MASS_W = 16;
  localparam int SPAN_W = POS_W + 1;
  localparam int DIST_W = GATE_ORIGIN_W;
  localparam int SQUARE_W = 2 * DIST_W;
  localparam int SLOPE_TERM_W = GATE_AL_SLOPE_W + DIST_W;
  localparam int SLOPE_HALF_W = GATE_AL_SLOPE_W / 2;
  localparam int SLOPE_PART_W = SLOPE_HALF_W + DIST_W;
  localparam int HALVES = 2;
  localparam int CURVE_HALF_W = GATE_CURVE_W / HALVES;
  localparam int CURVE_PART_W = CURVE_HALF_W + DIST_W;
  localparam int Q_W = 35;
  localparam int BASE_SHIFT = 14;
  localparam int SLOPE_SHIFT = 6;
  localparam int SLICE_W = 7;
  localparam int SLICES = (Q_W + SLICE_W - 1) / SLICE_W;
  localparam int MASS_PART_W = 4;
  localparam int MASS_PARTS = MASS_W / MASS_PART_W;
  localparam int PART_W = SLICE_W + MASS_PART_W;
  localparam int PRODUCT_W = Q_W + MASS_W;
  localparam int PRODUCT_SHIFT = 30;
  localparam int LIMIT_W = PRODUCT_W - PRODUCT_SHIFT;

  // ==========================================================================
  // Channel reliability of one row
  // ==========================================================================

  // A magnitude of 127 only comes from a shortened position, which carries no received energy,
  // so it counts as 0. A -128, which the buffer stores as -127, negates to 0 in 7 bits and so
  // adds nothing either.
  logic [ROW_SUM_W-1:0] row_sum;

  always_comb begin
    logic [MAG_W-1:0] magnitude;
    row_sum = '0;
    for (int i = 0; i < CHAN_ROW_LLRS; i++) begin
      magnitude = chan_data[i][LLR_W-1] ? MAG_W'(-chan_data[i]) : chan_data[i][MAG_W-1:0];
      if (magnitude != MAG_W'(LLR_MAX)) row_sum = row_sum + ROW_SUM_W'(magnitude);
    end
  end

  logic                 row_valid_q;
  logic [ROW_SUM_W-1:0] row_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= chan_valid;
    end
  end

  always_ff @(posedge clk) begin
    row_sum_q <= row_sum;
  end

  // ==========================================================================
  // Buffer sums
  // ==========================================================================

  // The row registered in the start cycle was written before the swap, so it still belongs to
  // the buffer that the new decode reads. At most 64 rows of 8 magnitudes below 127 fit a DCI
  // or PBCH buffer, so its sum cannot overflow. The 128 rows of a UCI buffer at N = 1,024 can
  // wrap the sum, which is harmless because a UCI decode is never gated and the sum is cleared
  // at its start. A dropped buffer's sum is discarded, because the next buffer's rows come only
  // after the drop.
  logic [MASS_W-1:0] mass_sum;
  logic [MASS_W-1:0] mass_next_q;
  logic [MASS_W-1:0] mass_q;

  assign mass_sum = mass_next_q + (row_valid_q ? MASS_W'(row_sum_q) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mass_next_q <= '0;
    end else if (start || drop) begin
      mass_next_q <= '0;
    end else begin
      mass_next_q <= mass_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (start) mass_q <= mass_sum;
  end

  // ==========================================================================
  // Threshold factor Q of the next decode
  // ==========================================================================

  // Q depends only on the code and the slot context, so it is built in four register stages
  // from the parameter word, which precedes the start by at least the frozen and info words.

  // Code of the next decode
  logic [ N_LOG_W-1:0] n_log_q;
  logic [     K_W-1:0] k_q;
  logic [AL_LOG_W-1:0] al_log_q;

  always_ff @(posedge clk) begin
    if (param_valid) begin
      n_log_q  <= param.n_log;
      k_q      <= param.k;
      al_log_q <= param.al_log;
    end
  end

  // D = max(min(N, E) - K - ORIGIN, 0)
  gate_al_cfg_t                setting;
  logic         [  SPAN_W-1:0] code_n;
  logic         [  SPAN_W-1:0] code_e;
  logic         [  SPAN_W-1:0] span;
  logic         [  SPAN_W+1:0] excess;

  // An AL code above 16 never reaches a gated decode, but the index is clamped so that the read
  // stays inside the five sets and the netlist matches the RTL in every state.
  logic         [AL_LOG_W-1:0] set_index;

  assign set_index = (al_log_q > AL_LOG_W'(AL_LOG_MAX)) ? AL_LOG_W'(AL_LOG_MAX) : al_log_q;
  assign setting = settings[set_index];
  assign code_n = SPAN_W'(1) << n_log_q;
  assign code_e  = (al_log_q > AL_LOG_W'(AL_LOG_MAX)) ? SPAN_W'(N_DCI_MAX) : SPAN_W'(CCE_LLRS) << al_log_q;
  assign span = ((code_n < code_e) ? code_n : code_e) - SPAN_W'(k_q);
  assign excess = (SPAN_W + 2)'(span) - (SPAN_W + 2)'(setting.origin);

  logic [         DIST_W-1:0] distance_q;
  logic [    GATE_BASE_W-1:0] base_q;
  logic [GATE_AL_SLOPE_W-1:0] slope_q;
  logic [   GATE_CURVE_W-1:0] curve_q;

  always_ff @(posedge clk) begin
    distance_q <= excess[SPAN_W+1] ? '0 : DIST_W'(excess);
    base_q     <= setting.base;
    slope_q    <= setting.slope;
    curve_q    <= setting.curve;
  end

  // D^2 and SLOPE x D
  logic [    SQUARE_W-1:0] square_q;
  logic [SLOPE_PART_W-1:0] slope_low_q;
  logic [SLOPE_PART_W-1:0] slope_high_q;
  logic [ GATE_BASE_W-1:0] base_d_q;
  logic [GATE_CURVE_W-1:0] curve_d_q;

  always_ff @(posedge clk) begin
    square_q     <= distance_q * distance_q;
    slope_low_q  <= slope_q[SLOPE_HALF_W-1:0] * distance_q;
    slope_high_q <= slope_q[GATE_AL_SLOPE_W-1:SLOPE_HALF_W] * distance_q;
    base_d_q     <= base_q;
    curve_d_q    <= curve_q;
  end

  // CURVE x D^2 is taken as four 8 x 9 partial products, because a 16 x 9 product misses
  // timing in one cycle.
  logic [      HALVES-1:0][HALVES-1:0][CURVE_PART_W-1:0] curve_part_q;
  logic [SLOPE_TERM_W-1:0]                               slope_term_d_q;
  logic [ GATE_BASE_W-1:0]                               base_dd_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < HALVES; c++) begin
      for (int h = 0; h < HALVES; h++) begin
        curve_part_q[c][h] <= CURVE_PART_W'(curve_d_q[CURVE_HALF_W*c+:CURVE_HALF_W]) *
            CURVE_PART_W'(square_q[DIST_W*h+:DIST_W]);
      end
    end
    slope_term_d_q <= SLOPE_TERM_W'(slope_low_q) + (SLOPE_TERM_W'(slope_high_q) << SLOPE_HALF_W);
    base_dd_q      <= base_d_q;
  end

  // Q = 2^14 BASE + 2^6 SLOPE D + CURVE D^2
  logic [Q_W-1:0] q_sum;
  logic [Q_W-1:0] q_next_q;

  always_comb begin
    q_sum = (Q_W'(base_dd_q) << BASE_SHIFT) + (Q_W'(slope_term_d_q) << SLOPE_SHIFT);
    for (int c = 0; c < HALVES; c++) begin
      for (int h = 0; h < HALVES; h++) begin
        q_sum = q_sum + (Q_W'(curve_part_q[c][h]) << (CURVE_HALF_W * c + DIST_W * h));
      end
    end
  end

  always_ff @(posedge clk) begin
    q_next_q <= q_sum;
  end

  // ==========================================================================
  // Threshold of the running decode
  // ==========================================================================

  logic           enable_q;
  logic [Q_W-1:0] q_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (start) begin
      enable_q <= enable;
    end
  end

  always_ff @(posedge clk) begin
    if (start) q_q <= q_next_q;
  end

  // T = floor(Q x M / 2^30), as twenty 7 x 4 partial products in the first cycle after start
  // and their sum in the second. Both settle before the first boundary, which the walk reaches
  // no earlier than two cycles after start. Wider partial products missed timing in the first
  // cycle.
  logic [   SLICES-1:0][MASS_PARTS-1:0][PART_W-1:0] part_q;
  logic [PRODUCT_W-1:0]                             product;
  logic [  LIMIT_W-1:0]                             limit_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLICES; s++) begin
      for (int m = 0; m < MASS_PARTS; m++) begin
        part_q[s][m] <= PART_W'(SLICE_W'(q_q >> (SLICE_W * s))) *
            PART_W'(mass_q[MASS_PART_W*m+:MASS_PART_W]);
      end
    end
  end

  always_comb begin
    product = '0;
    for (int s = 0; s < SLICES; s++) begin
      for (int m = 0; m < MASS_PARTS; m++) begin
        product = product + (PRODUCT_W'(part_q[s][m]) << (SLICE_W * s + MASS_PART_W * m));
      end
    end
  end

  always_ff @(posedge clk) begin
    limit_q <= LIMIT_W'(product >> PRODUCT_SHIFT);
  end

  // ==========================================================================
  // Boundary check
  // ==========================================================================

  logic        check_q;
  metric_abs_t metric_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= node_done && enable_q;
    end
  end

  always_ff @(posedge clk) begin
    metric_q <= best_metric;
  end

  logic reject_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reject_q <= 1'b0;
    end else if (start) begin
      reject_q <= 1'b0;
    end else if (check_q && (LIMIT_W'(metric_q) > limit_q)) begin
      reject_q <= 1'b1;
    end
  end

  // Every live path has failed its CRC. The core raises crc_failed in the cycle in which early
  // termination sees the same event, so the reject goes out unregistered and is then held.
  logic crc_reject_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_reject_q <= 1'b0;
    end else if (start) begin
      crc_reject_q <= 1'b0;
    end else if (enable_q && crc_failed) begin
      crc_reject_q <= 1'b1;
    end
  end

  assign reject = reject_q || crc_reject_q || (enable_q && crc_failed && !start);

endmodule
