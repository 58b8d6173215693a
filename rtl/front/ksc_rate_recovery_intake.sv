// ----------------------------------------------------------------------------
// ksc_rate_recovery_intake.sv : soft-bit rows into staged y quads
// ----------------------------------------------------------------------------

module ksc_rate_recovery_intake
  import ksc_pkg::*;
  import ksc_rate_recovery_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  rr_job_t   [NUM_BUFS-1:0] params,
    input  logic                     flush,
    input  logic                     rsp_valid,
    input  logic      [   ROW_W-1:0] rsp_data,
    output logic                     row_pop,
    output logic                     done,
    output logic                     done_buf,
    output logic      [   SLOTS-1:0] wr_en,
    output logic                     wr_buf,
    output quad_idx_t [   SLOTS-1:0] wr_quad,
    output quad_t     [   SLOTS-1:0] wr_data,
    output logic                     acc_buf,
    output quad_idx_t [   SLOTS-1:0] acc_quad,
    input  quad_t     [   SLOTS-1:0] acc_data
);

  localparam int FIFO_PTR_W = $clog2(ROW_FIFO_DEPTH);
  localparam int CH_QUAD_W = QUAD_LLRS * LLR_CH_W;

  // Clamp and widen
  function automatic llr_t widen_llr(input llr_ch_t value);
    if (value == llr_ch_t'(-LLR_CH_MAX - 1)) return LLR_W'(-LLR_CH_MAX);
    return LLR_W'(value);
  endfunction

  function automatic quad_t widen_quad(input logic [CH_QUAD_W-1:0] value);
    quad_t result;
    for (int lane = 0; lane < QUAD_LLRS; lane++) begin
      result[lane*LLR_W+:LLR_W] = widen_llr(value[lane*LLR_CH_W+:LLR_CH_W]);
    end
    return result;
  endfunction

  function automatic quad_t sat_add_quad(input quad_t lhs, input quad_t rhs);
    quad_t                 result;
    logic signed [LLR_W:0] sum;
    for (int lane = 0; lane < QUAD_LLRS; lane++) begin
      sum = (LLR_W + 1)'(signed'(lhs[lane*LLR_W+:LLR_W])) +
            (LLR_W + 1)'(signed'(rhs[lane*LLR_W+:LLR_W]));
      if (sum > (LLR_W + 1)'(LLR_MAX)) begin
        result[lane*LLR_W+:LLR_W] = LLR_W'(LLR_MAX);
      end else if (sum < -(LLR_W + 1)'(LLR_MAX)) begin
        result[lane*LLR_W+:LLR_W] = LLR_W'(-LLR_MAX);
      end else begin
        result[lane*LLR_W+:LLR_W] = sum[LLR_W-1:0];
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Row FIFO
  // ==========================================================================

  logic [ROW_FIFO_DEPTH-1:0][ROW_W-1:0] fifo_data;
  logic [    FIFO_PTR_W-1:0]            fifo_wr_ptr;
  logic [    FIFO_PTR_W-1:0]            fifo_rd_ptr;
  logic [ROW_FIFO_CNT_W-1:0]            fifo_count;
  logic [         ROW_W-1:0]            head;
  logic                                 head_valid;
  logic                                 phase;

  assign head       = fifo_data[fifo_rd_ptr];
  assign head_valid = fifo_count != '0;
  assign row_pop    = head_valid && phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
    end else begin
      if (rsp_valid) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (row_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      fifo_count <= fifo_count + ROW_FIFO_CNT_W'(rsp_valid) - ROW_FIFO_CNT_W'(row_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      fifo_data[fifo_wr_ptr] <= rsp_data;
    end
  end

  // ==========================================================================
  // Quad placement, two quads per cycle
  // ==========================================================================

  // Two phases per row
  logic                       proc_buf;
  logic      [JOB_ROWS_W-1:0] row_index;
  quad_idx_t                  quad_next;
  logic                       first_pass;
  // Placement fields only
  /* verilator lint_off UNUSEDSIGNAL */
  rr_job_t                    job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       first_row;
  logic                       last_row;
  logic      [  QUAD_IDX_W:0] n_quads;
  logic      [     SLOTS-1:0] slot_valid;
  quad_idx_t [     SLOTS-1:0] slot_quad;
  logic      [     SLOTS-1:0] slot_acc;
  quad_idx_t                  quad_after;
  logic                       pass_after;
  quad_idx_t                  position;
  logic                       pass_now;
  logic      [ROW_QUAD_W-1:0] row_quad;

  assign job       = params[proc_buf];
  assign first_row = row_index == '0;
  assign last_row  = row_index == job.rows - 1'b1;
  assign n_quads   = (QUAD_IDX_W + 1)'(1) << (job.n_log - N_LOG_W'(QUAD_LOG));

  always_comb begin
    if (first_row && !phase) begin
      position = QUAD_IDX_W'(job.first_quad);
      pass_now = 1'b1;
    end else begin
      position = quad_next;
      pass_now = first_pass;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      row_quad = {phase, slot[0]};
      slot_valid[slot] = head_valid && !(first_row && (row_quad < job.start_quad)) &&
                         !(last_row && (job.tail_quads != '0) && (row_quad >= job.tail_quads));
      slot_quad[slot] = position;
      slot_acc[slot] = !pass_now;
      if (slot_valid[slot]) begin
        if ((QUAD_IDX_W + 1)'(position) + 1'b1 == n_quads) begin
          position = '0;
          pass_now = 1'b0;
        end else begin
          position = position + 1'b1;
        end
      end
    end
    quad_after = position;
    pass_after = pass_now;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase     <= 1'b0;
      proc_buf  <= 1'b0;
      row_index <= '0;
    end else if (flush) begin
      row_index <= '0;
      proc_buf  <= !proc_buf;
    end else if (head_valid) begin
      phase <= !phase;
      if (phase) begin
        if (last_row) begin
          row_index <= '0;
          proc_buf  <= !proc_buf;
        end else begin
          row_index <= row_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quad_next  <= '0;
      first_pass <= 1'b1;
    end else if (head_valid) begin
      quad_next  <= quad_after;
      first_pass <= pass_after;
    end
  end

  // ==========================================================================
  // Accumulate and write
  // ==========================================================================

  logic      [SLOTS-1:0] p_valid;
  quad_idx_t [SLOTS-1:0] p_quad;
  logic      [SLOTS-1:0] p_acc;
  quad_t     [SLOTS-1:0] p_data;
  logic                  p_buf;
  logic                  p_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= '0;
      p_done  <= 1'b0;
    end else begin
      p_valid <= slot_valid;
      p_done  <= (head_valid && phase && last_row) || flush;
    end
  end

  // Buffer of a row or flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_buf <= 1'b0;
    end else if (head_valid || flush) begin
      p_buf <= proc_buf;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        p_quad[slot] <= slot_quad[slot];
        p_acc[slot]  <= slot_acc[slot];
        p_data[slot] <= widen_quad(head[{phase, slot[0]}*CH_QUAD_W+:CH_QUAD_W]);
      end
    end
  end

  assign acc_buf  = p_buf;
  assign acc_quad = p_quad;
  assign wr_en    = p_valid;
  assign wr_buf   = p_buf;
  assign wr_quad  = p_quad;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign wr_data[slot] = p_acc[slot] ? sat_add_quad(acc_data[slot], p_data[slot]) : p_data[slot];
  end

  assign done     = p_done;
  assign done_buf = p_buf;

endmodule
