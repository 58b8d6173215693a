// ----------------------------------------------------------------------------
// ksc_rate_recovery_drain.sv : deinterleaved codeword rows to the cores
// ----------------------------------------------------------------------------

module ksc_rate_recovery_drain
  import ksc_pkg::*;
  import ksc_rate_recovery_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  rr_job_t    [     NUM_BUFS-1:0]                   params,
    input  logic       [     NUM_BUFS-1:0]                   full,
    input  logic       [     NUM_BUFS-1:0]                   drop,
    input  logic       [     NUM_BUFS-1:0]                   staged,
    input  logic       [     NUM_BUFS-1:0]                   busy,
    input  logic                                             skip,
    input  logic       [       CORE_W-1:0]                   skip_core,
    output logic                                             skip_sent,
    output logic                                             start,
    output logic                                             start_buf,
    output logic                                             done,
    output logic                                             done_buf,
    output logic                                             rd_buf,
    output stage_row_t                                       rd_row,
    input  sum_t       [  STAGE_BANKS-1:0]                   rd_data,
    output logic       [   GROUP_LLRS-1:0][STAGE_BANK_W-1:0] small_bank,
    output logic       [   GROUP_LLRS-1:0][ SMALL_ROW_W-1:0] small_row,
    input  sum_t       [   GROUP_LLRS-1:0]                   small_data,
    output logic                                             chan_valid,
    output logic       [       CORE_W-1:0]                   chan_core,
    output logic       [   CHAN_ROW_W-1:0]                   chan_row,
    output logic       [CHAN_ROW_LLRS-1:0][       LLR_W-1:0] chan_data,
    output logic                                             chan_last
);

  localparam int SHIFT_W = 3;
  localparam int SMALL_Q_W = SMALL_N_LOG;

  // Divide by 2^shift, rounding half away from zero, then saturate
  function automatic logic [LLR_W-1:0] derep_scale(input sum_t value,
                                                   input logic [DEREP_SHIFT_W-1:0] shift);
    logic signed [SUM_W:0] bias;
    logic signed [SUM_W:0] scaled;
    if (shift == '0) begin
      bias = '0;
    end else begin
      bias = ((SUM_W + 1)'(1) << (shift - 1'b1)) - (SUM_W + 1)'(value[SUM_W-1]);
    end
    scaled = ((SUM_W + 1)'(value) + bias) >>> shift;
    if (scaled > (SUM_W + 1)'(LLR_MAX)) return LLR_W'(LLR_MAX);
    if (scaled < -(SUM_W + 1)'(LLR_MAX)) return LLR_W'(-LLR_MAX);
    return LLR_W'(scaled);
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
  logic    [CHAN_ROW_W-1:0] row_final;
  logic                     last_row;
  logic                     end_row;
  logic    [  NUM_BUFS-1:0] sent;
  logic    [  NUM_BUFS-1:0] cut_want;
  logic                     cut;
  logic                     cut_buf;
  logic                     same_core_ahead;
  logic                     skip_blocked;
  logic                     emit;
  logic                     release_only;

  // Job of the buffer in drain
  // The parameters are taken while the drain is idle and held through its rows, to keep the
  // buffer select off the address paths. A buffer's parameters never change while it is busy.
  always_ff @(posedge clk) begin
    if (!active) begin
      job       <= params[drain_buf];
      row_final <= CHAN_ROW_W'((1 << (params[drain_buf].n_log - N_LOG_W'(CHAN_ROW_LOG))) - 1);
    end
  end

  // A cancelled buffer ends on the current row, which is sent as zeros and marked last, so the
  // core takes the buffer and drops its group.
  assign last_row = row == row_final;
  assign end_row = last_row || drop[drain_buf];

  // Cut rows
  // A cancelled buffer that is not being drained sends its zero row at once, also between the
  // rows of another core's drain, so that it never waits for a deinterleaver or a drain ahead.
  // Its buffer is released later, in order, without rows. A core's rows never pass an earlier
  // job of the same core.
  assign same_core_ahead = busy[drain_buf] && !sent[drain_buf] &&
                           (params[drain_buf].core == params[!drain_buf].core);

  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      cut_want[b] = drop[b] && staged[b] && !sent[b] && !(active && (drain_buf == 1'(b)));
    end
    if (same_core_ahead) cut_want[!drain_buf] = 1'b0;
    cut     = cut_want != '0;
    cut_buf = cut_want[drain_buf] ? drain_buf : !drain_buf;
  end

  // Row of a skipped job, behind every buffered job of its core
  always_comb begin
    skip_blocked = 1'b0;
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (busy[b] && !sent[b] && (!staged[b] || (params[b].core == skip_core))) begin
        skip_blocked = 1'b1;
      end
    end
  end

  assign skip_sent    = skip && !cut && !skip_blocked;
  assign emit         = active && !cut && !skip_sent;
  assign start        = !active && full[drain_buf] && !cut && !skip_sent;
  assign start_buf    = drain_buf;
  assign release_only = start && sent[drain_buf];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_buf <= 1'b0;
      active    <= 1'b0;
      row       <= '0;
    end else if (release_only) begin
      drain_buf <= !drain_buf;
    end else if (start) begin
      active <= 1'b1;
      row    <= '0;
    end else if (emit) begin
      row <= row + 1'b1;
      if (end_row) begin
        active    <= 1'b0;
        drain_buf <= !drain_buf;
      end
    end
  end

  // A buffer is sent once its last row has gone and until it is released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (done && (done_buf == 1'(b))) begin
          sent[b] <= 1'b0;
        end else if ((cut && (cut_buf == 1'(b))) || (emit && end_row && (drain_buf == 1'(b)))) begin
          sent[b] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Inverse sub-block interleaver
  // ==========================================================================

  // Natural position q lies in sub-block q / B and comes from y position P^-1(q / B) B plus the
  // same offset, with B = N/32. From N = 256 a channel row lies in one sub-block and reads one
  // staging row. Smaller codes read each lane through the small-code port.
  logic [   SHIFT_W-1:0]            shift;
  logic [     POS_W-1:0]            natural_first;
  logic [     POS_W-1:0]            offset_mask;
  logic [     POS_W-1:0]            y_first;
  logic                             small_code;
  logic [GROUP_LLRS-1:0][POS_W-1:0] y_pos;
  logic [ SMALL_Q_W-1:0]            natural_small;

  always_ff @(posedge clk) begin
    if (!active) begin
      shift       <= SHIFT_W'(params[drain_buf].n_log - N_LOG_W'(SUBBLOCK_IDX_W));
      offset_mask <= POS_W'((1 << (params[drain_buf].n_log - N_LOG_W'(SUBBLOCK_IDX_W))) - 1);
      small_code  <= params[drain_buf].n_log <= N_LOG_W'(SMALL_N_LOG);
    end
  end

  always_comb begin
    natural_first = POS_W'({row, CHAN_ROW_LOG'(0)});
    y_first       = (POS_W'(SUBBLOCK_INVERSE[SUBBLOCK_IDX_W'(natural_first >> shift)]) << shift) |
                    (natural_first & offset_mask);
    for (int lane = 0; lane < GROUP_LLRS; lane++) begin
      natural_small = SMALL_Q_W'(natural_first) + SMALL_Q_W'(lane);
      if (small_code) begin
        y_pos[lane] = (POS_W'(SUBBLOCK_INVERSE[SUBBLOCK_IDX_W'(natural_small >> shift)]) << shift)
            | (POS_W'(natural_small) & offset_mask);
      end else begin
        y_pos[lane] = y_first | POS_W'(lane);
      end
    end
  end

  // ==========================================================================
  // Staging read
  // ==========================================================================

  logic                                             d1_valid;
  logic                                             d1_buf;
  logic       [       CORE_W-1:0]                   d1_core;
  logic       [   CHAN_ROW_W-1:0]                   d1_row;
  logic                                             d1_last;
  logic                                             d1_drop;
  logic                                             d1_emit;
  logic                                             d1_release;
  logic                                             d1_small;
  stage_row_t                                       d1_stage_row;
  logic       [   GROUP_LLRS-1:0][STAGE_BANK_W-1:0] d1_small_bank;
  logic       [   GROUP_LLRS-1:0][ SMALL_ROW_W-1:0] d1_small_row;
  logic       [   GROUP_LLRS-1:0]                   d1_zero;
  logic       [   GROUP_LLRS-1:0]                   d1_max;
  logic       [DEREP_SHIFT_W-1:0]                   d1_shift;
  logic       [   GROUP_LLRS-1:0][       POS_W-1:0] d1_y_pos;
  logic                                             d1_puncture;
  logic                                             d1_shorten;
  logic       [        POS_W-1:0]                   d1_first_pos;
  logic       [      E_CNT_W-1:0]                   d1_e;


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
    end else begin
      d1_valid <= emit || cut || skip_sent || release_only;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_buf     <= 1'b0;
      d1_core    <= '0;
      d1_row     <= '0;
      d1_last    <= 1'b0;
      d1_drop    <= 1'b0;
      d1_emit    <= 1'b0;
      d1_release <= 1'b0;
    end else if (cut) begin
      d1_buf     <= cut_buf;
      d1_core    <= params[cut_buf].core;
      d1_row     <= '0;
      d1_last    <= 1'b1;
      d1_drop    <= 1'b1;
      d1_emit    <= 1'b1;
      d1_release <= 1'b0;
    end else if (skip_sent) begin
      d1_core    <= skip_core;
      d1_row     <= '0;
      d1_last    <= 1'b1;
      d1_drop    <= 1'b1;
      d1_emit    <= 1'b1;
      d1_release <= 1'b0;
    end else if (release_only) begin
      d1_buf     <= drain_buf;
      d1_last    <= 1'b1;
      d1_drop    <= 1'b1;
      d1_emit    <= 1'b0;
      d1_release <= 1'b1;
    end else if (emit) begin
      d1_buf     <= drain_buf;
      d1_core    <= job.core;
      d1_row     <= row;
      d1_last    <= end_row;
      d1_drop    <= drop[drain_buf];
      d1_emit    <= 1'b1;
      d1_release <= end_row;
    end
  end

  always_ff @(posedge clk) begin
    if (active) begin
      d1_small     <= small_code;
      d1_stage_row <= STAGE_ROW_W'(y_first >> STAGE_BANK_W);
      for (int lane = 0; lane < GROUP_LLRS; lane++) begin
        d1_small_bank[lane] <= y_pos[lane][STAGE_BANK_W-1:0];
        d1_small_row[lane]  <= SMALL_ROW_W'(y_pos[lane] >> STAGE_BANK_W);
      end
      d1_y_pos     <= y_pos;
      d1_puncture  <= job.puncture;
      d1_shorten   <= job.shorten;
      d1_first_pos <= job.first_pos;
      d1_e         <= job.e;
      d1_shift     <= job.derep_shift;
    end
  end

  // Punctured and shortened positions
  always_comb begin
    for (int lane = 0; lane < GROUP_LLRS; lane++) begin
      d1_zero[lane] = d1_puncture && (d1_y_pos[lane] < d1_first_pos);
      d1_max[lane]  = d1_shorten && (E_CNT_W'(d1_y_pos[lane]) >= d1_e);
    end
  end

  assign rd_buf     = d1_buf;
  assign rd_row     = d1_stage_row;
  assign small_bank = d1_small_bank;
  assign small_row  = d1_small_row;
  assign done       = d1_valid && d1_release;
  assign done_buf   = d1_buf;

  // ==========================================================================
  // Read register
  // ==========================================================================

  // Both ports are registered before the scale. The buffer is released in the cycle of its
  // last read, and a new job writes it several cycles later, so the read data taken here
  // stays that of the released job. Nothing below reads the parameters or the buffer.
  logic                     d2_valid;
  logic                     d2_emit;
  logic [       CORE_W-1:0] d2_core;
  logic [   CHAN_ROW_W-1:0] d2_row;
  logic                     d2_last;
  logic [   GROUP_LLRS-1:0] d2_small;
  logic [   GROUP_LLRS-1:0] d2_zero;
  logic [   GROUP_LLRS-1:0] d2_max;
  logic [DEREP_SHIFT_W-1:0] d2_shift;
  sum_t [  STAGE_BANKS-1:0] d2_rd_data;
  sum_t [   GROUP_LLRS-1:0] d2_small_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_valid <= 1'b0;
      d2_emit  <= 1'b0;
      d2_core  <= '0;
      d2_row   <= '0;
      d2_last  <= 1'b0;
    end else begin
      d2_valid <= d1_valid;
      if (d1_valid) begin
        d2_emit <= d1_emit;
        d2_core <= d1_core;
        d2_row  <= d1_row;
        d2_last <= d1_last;
      end
    end
  end

  // One select copy per lane
  always_ff @(posedge clk) begin
    if (d1_valid) begin
      for (int lane = 0; lane < GROUP_LLRS; lane++) begin
        d2_small[lane] <= d1_small;
        d2_zero[lane]  <= d1_zero[lane] || d1_drop;
        d2_max[lane]   <= d1_max[lane];
      end
      d2_shift      <= d1_shift;
      d2_rd_data    <= rd_data;
      d2_small_data <= small_data;
    end
  end

  // ==========================================================================
  // Channel row
  // ==========================================================================

  logic [CHAN_ROW_LLRS-1:0][LLR_W-1:0] row_data;

  always_comb begin
    for (int lane = 0; lane < GROUP_LLRS; lane++) begin
      if (d2_zero[lane]) begin
        row_data[lane] = '0;
      end else if (d2_max[lane]) begin
        row_data[lane] = LLR_W'(LLR_MAX);
      end else begin
        row_data[lane] =
            derep_scale(d2_small[lane] ? d2_small_data[lane] : d2_rd_data[lane], d2_shift);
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
      chan_valid <= d2_valid && d2_emit;
      if (d2_valid && d2_emit) begin
        chan_core <= d2_core;
        chan_row  <= d2_row;
        chan_last <= d2_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid && d2_emit) begin
      chan_data <= row_data;
    end
  end

endmodule
