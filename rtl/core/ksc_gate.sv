// ----------------------------------------------------------------------------
// ksc_gate.sv : reliability gate, scaled metric threshold
// ----------------------------------------------------------------------------

module ksc_gate
  import ksc_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 chan_valid,
    input  logic        [          CHAN_ROW_LLRS-1:0][LLR_W-1:0] chan_data,
    input  logic                                                 start,
    input  logic                                                 enable,
    input  logic        [ $bits(GATE_ICPT_RESET)-1:0]            icpt,
    input  logic        [$bits(GATE_SLOPE_RESET)-1:0]            slope,
    input  logic        [                  POS_W-1:0]            start_pos,
    input  logic                                                 node_done,
    input  logic        [                  POS_W-1:0]            frozen_passed,
    input  metric_abs_t                                          best_metric,
    output logic                                                 reject
);

  localparam int ICPT_W = $bits(GATE_ICPT_RESET);
  localparam int SLOPE_W = $bits(GATE_SLOPE_RESET);
  localparam int MAG_W = LLR_W - 1;
  localparam int ROW_SUM_W = MAG_W + $clog2(CHAN_ROW_LLRS);
  localparam int MASS_W = 16;
  localparam int SLOPE_FRAC = 4;
  localparam int METRIC_FRAC = 16;
  localparam int BASE_W = ICPT_W + MASS_W + SLOPE_FRAC;
  localparam int STEP_W = SLOPE_W + MASS_W;
  localparam int MARGIN_W = POS_W + STEP_W + 2;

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
  // the buffer that the new decode reads. At most 64 rows of 8 magnitudes below 127 fit one
  // buffer, so the sum cannot overflow.
  logic [MASS_W-1:0] mass_sum;
  logic [MASS_W-1:0] mass_next_q;
  logic [MASS_W-1:0] mass_q;

  assign mass_sum = mass_next_q + (row_valid_q ? MASS_W'(row_sum_q) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mass_next_q <= '0;
    end else if (start) begin
      mass_next_q <= '0;
    end else begin
      mass_next_q <= mass_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (start) mass_q <= mass_sum;
  end

  // ==========================================================================
  // Decode settings and threshold factors
  // ==========================================================================

  logic               enable_q;
  logic [  POS_W-1:0] start_pos_q;
  logic [ ICPT_W-1:0] icpt_q;
  logic [SLOPE_W-1:0] slope_q;
  logic [ BASE_W-1:0] base_q;
  logic [ STEP_W-1:0] step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (start) begin
      enable_q <= enable;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      start_pos_q <= start_pos;
      icpt_q      <= icpt;
      slope_q     <= slope;
    end
  end

  // Products settle in the second cycle after start and hold for the decode. The +1 fills the
  // zero bits below the intercept and turns the compare below into a sign test.
  logic [ICPT_W+MASS_W-1:0] icpt_mass;
  logic [       STEP_W-1:0] slope_mass;

  assign icpt_mass  = icpt_q * mass_q;
  assign slope_mass = slope_q * mass_q;

  always_ff @(posedge clk) begin
    base_q <= {icpt_mass, SLOPE_FRAC'(1)};
    step_q <= slope_mass;
  end

  // ==========================================================================
  // Boundary check
  // ==========================================================================

  logic                    check_q;
  logic        [POS_W-1:0] frozen_q;
  metric_abs_t             metric_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= node_done && enable_q && (frozen_passed >= start_pos_q);
    end
  end

  always_ff @(posedge clk) begin
    frozen_q <= frozen_passed;
    metric_q <= best_metric;
  end

  // Reject when metric x 2^16 > (16 x icpt + slope x F) x M, that is when the margin below is
  // not negative. One sum, so that the product and both subtractions can share one carry-save
  // tree and one carry chain.
  logic [POS_W+STEP_W-1:0] slope_total;
  logic [    MARGIN_W-1:0] margin;
  logic                    exceeds;

  assign slope_total = frozen_q * step_q;
  assign margin = MARGIN_W'({metric_q, METRIC_FRAC'(0)}) - MARGIN_W'(base_q) - MARGIN_W'(slope_total);
  assign exceeds = !margin[MARGIN_W-1];

  logic reject_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reject_q <= 1'b0;
    end else if (start) begin
      reject_q <= 1'b0;
    end else if (check_q && exceeds) begin
      reject_q <= 1'b1;
    end
  end

  assign reject = reject_q;

endmodule
