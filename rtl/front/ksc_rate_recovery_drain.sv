// ----------------------------------------------------------------------------
// ksc_rate_recovery_drain.sv : deinterleaved codeword rows to the cores
// ----------------------------------------------------------------------------

module ksc_rate_recovery_drain
  import ksc_pkg::*;
  import ksc_rate_recovery_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  rr_job_t   [     NUM_BUFS-1:0]            params,
    input  logic      [     NUM_BUFS-1:0]            full,
    input  logic      [     NUM_BUFS-1:0]            drop,
    input  logic                                     skip,
    input  logic      [       CORE_W-1:0]            skip_core,
    output logic                                     skip_sent,
    output logic                                     start,
    output logic                                     start_buf,
    output logic                                     done,
    output logic                                     done_buf,
    output logic                                     rd_buf,
    output quad_idx_t [        SLOTS-1:0]            rd_quad,
    input  quad_t     [        SLOTS-1:0]            rd_data,
    output logic                                     chan_valid,
    output logic      [       CORE_W-1:0]            chan_core,
    output logic      [   CHAN_ROW_W-1:0]            chan_row,
    output logic      [CHAN_ROW_LLRS-1:0][LLR_W-1:0] chan_data,
    output logic                                     chan_last
);

  localparam int SHIFT_W = 2;

  // Divide by 2^shift, rounding half away from zero
  function automatic logic [LLR_W-1:0] derep_scale(input logic [LLR_W-1:0] value,
                                                   input logic [DEREP_SHIFT_W-1:0] shift);
    logic signed [LLR_W:0] bias;
    logic signed [LLR_W:0] biased;
    if (shift == '0) return value;
    bias   = ((LLR_W + 1)'(1) << (shift - 1'b1)) - (LLR_W + 1)'(value[LLR_W-1]);
    biased = (LLR_W + 1)'(signed'(value)) + bias;
    return LLR_W'(biased >>> shift);
  endfunction

  // ==========================================================================
  // Row sequencer
  // ==========================================================================

  logic                     drain_buf;
  logic                     active;
  logic    [CHAN_ROW_W-1:0] row;
  // N and fill fields only
  /* verilator lint_off UNUSEDSIGNAL */
  rr_job_t                  job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     last_row;
  logic                     end_row;

  // A cancelled buffer ends on the current row, which is sent as zeros and marked last, so the
  // core takes the buffer and drops its group.
  assign job       = params[drain_buf];
  assign last_row  = row == CHAN_ROW_W'((1 << (job.n_log - N_LOG_W'(CHAN_ROW_LOG))) - 1);
  assign end_row   = last_row || drop[drain_buf];
  assign start     = !active && full[drain_buf];
  assign start_buf = drain_buf;

  // Row of a skipped job
  assign skip_sent = skip && !active && !start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_buf <= 1'b0;
      active    <= 1'b0;
      row       <= '0;
    end else if (start) begin
      active <= 1'b1;
      row    <= '0;
    end else if (active) begin
      row <= row + 1'b1;
      if (end_row) begin
        active    <= 1'b0;
        drain_buf <= !drain_buf;
      end
    end
  end

  // ==========================================================================
  // Inverse sub-block interleaver
  // ==========================================================================

  // Natural quad qn lies in sub-block qn / (N/128) and y quad P^-1(sub-block) * N/128 plus
  // the same offset, because a sub-block holds N/128 quads.
  logic      [SHIFT_W-1:0] shift;
  quad_idx_t [  SLOTS-1:0] y_quad;
  logic      [  SLOTS-1:0] y_zero;
  logic      [  SLOTS-1:0] y_max;
  quad_idx_t               natural;
  quad_idx_t               offset_mask;

  always_comb begin
    shift       = SHIFT_W'(job.n_log - N_LOG_W'(RR_N_LOG_MIN));
    offset_mask = QUAD_IDX_W'((1 << shift) - 1);
    for (int slot = 0; slot < SLOTS; slot++) begin
      natural = {row, slot[0]};
      y_quad[slot] = (QUAD_IDX_W'(SUBBLOCK_INVERSE[SUBBLOCK_IDX_W'(natural >> shift)]) << shift) |
                     (natural & offset_mask);
      y_zero[slot] = job.puncture && ((QUAD_IDX_W + 1)'(y_quad[slot]) < job.first_quad);
      y_max[slot] = job.shorten && (E_QUAD_W'(y_quad[slot]) >= job.e_quads);
    end
  end

  // ==========================================================================
  // Staging read
  // ==========================================================================

  logic                          d1_valid;
  logic                          d1_buf;
  logic      [       CORE_W-1:0] d1_core;
  logic      [   CHAN_ROW_W-1:0] d1_row;
  logic                          d1_last;
  logic                          d1_drop;
  logic                          d1_skip;
  quad_idx_t [        SLOTS-1:0] d1_quad;
  logic      [        SLOTS-1:0] d1_zero;
  logic      [        SLOTS-1:0] d1_max;
  logic      [DEREP_SHIFT_W-1:0] d1_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
    end else begin
      d1_valid <= active || skip_sent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_buf  <= 1'b0;
      d1_core <= '0;
      d1_row  <= '0;
      d1_last <= 1'b0;
      d1_drop <= 1'b0;
      d1_skip <= 1'b0;
    end else if (active) begin
      d1_buf  <= drain_buf;
      d1_core <= job.core;
      d1_row  <= row;
      d1_last <= end_row;
      d1_drop <= drop[drain_buf];
      d1_skip <= 1'b0;
    end else if (skip_sent) begin
      d1_core <= skip_core;
      d1_row  <= '0;
      d1_last <= 1'b1;
      d1_drop <= 1'b1;
      d1_skip <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (active) begin
      d1_quad  <= y_quad;
      d1_zero  <= y_zero;
      d1_max   <= y_max;
      d1_shift <= job.derep_shift;
    end
  end

  assign rd_buf   = d1_buf;
  assign rd_quad  = d1_quad;
  assign done     = d1_valid && d1_last && !d1_skip;
  assign done_buf = d1_buf;

  // ==========================================================================
  // Channel row
  // ==========================================================================

  logic [CHAN_ROW_LLRS-1:0][LLR_W-1:0] row_data;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < QUAD_LLRS; lane++) begin
        if (d1_zero[slot] || d1_drop) begin
          row_data[slot*QUAD_LLRS+lane] = '0;
        end else if (d1_max[slot]) begin
          row_data[slot*QUAD_LLRS+lane] = LLR_W'(LLR_MAX);
        end else begin
          row_data[slot*QUAD_LLRS+lane] = derep_scale(rd_data[slot][lane*LLR_W+:LLR_W], d1_shift);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_valid <= 1'b0;
      chan_core  <= '0;
      chan_row   <= '0;
      chan_last  <= 1'b0;
    end else begin
      chan_valid <= d1_valid;
      if (d1_valid) begin
        chan_core <= d1_core;
        chan_row  <= d1_row;
        chan_last <= d1_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d1_valid) begin
      chan_data <= row_data;
    end
  end

endmodule
