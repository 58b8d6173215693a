// ----------------------------------------------------------------------------
// ksc_rate_recovery_intake.sv : soft-bit rows into staged y sums
// ----------------------------------------------------------------------------

module ksc_rate_recovery_intake
  import ksc_pkg::*;
  import ksc_rate_recovery_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  rr_job_t    [   NUM_BUFS-1:0] params,
    input  logic                         job_ready,
    input  logic                         job_buf,
    input  logic       [   NUM_BUFS-1:0] drop,
    input  logic                         flush,
    input  logic                         flush_buf,
    output logic                         flush_ack,
    input  logic                         rsp_valid,
    input  logic       [      ROW_W-1:0] rsp_data,
    output logic       [            1:0] row_pops,
    output logic       [   NUM_BUFS-1:0] done,
    output logic                         bil_start,
    output logic                         bil_abort,
    input  logic       [GROUP_CNT_W-1:0] bil_want,
    output logic                         bil_grant,
    output llr_ch_t    [ GROUP_LLRS-1:0] bil_data,
    input  logic                         bil_busy,
    input  logic                         bil_valid,
    input  logic       [GROUP_CNT_W-1:0] bil_count,
    input  llr_ch_t    [ GROUP_LLRS-1:0] bil_out,
    input  logic                         bil_first,
    input  logic                         bil_last,
    output logic                         bil_buf,
    output logic       [STAGE_BANKS-1:0] wr_en,
    output logic                         wr_buf,
    output stage_row_t [STAGE_BANKS-1:0] wr_row,
    output logic       [STAGE_BANKS-1:0] wr_acc,
    output sum_t       [STAGE_BANKS-1:0] wr_value
);

  localparam int FIFO_PTR_W = $clog2(ROW_FIFO_DEPTH);
  localparam int TOKEN_DELAY = 3;

  function automatic sum_t widen_llr(input llr_ch_t value);
    if (value == llr_ch_t'(-LLR_CH_MAX - 1)) return SUM_W'(-LLR_CH_MAX);
    return SUM_W'(value);
  endfunction

  // ==========================================================================
  // Row FIFO
  // ==========================================================================

  logic [ROW_FIFO_DEPTH-1:0][ROW_W-1:0] fifo_data;
  logic [    FIFO_PTR_W-1:0]            fifo_wr_ptr;
  logic [    FIFO_PTR_W-1:0]            fifo_rd_ptr;
  logic [ROW_FIFO_CNT_W-1:0]            fifo_count;
  logic [         ROW_W-1:0]            head;
  logic [         ROW_W-1:0]            head_next;
  logic                                 head_valid;
  logic                                 next_valid;

  assign head       = fifo_data[fifo_rd_ptr];
  assign head_next  = fifo_data[fifo_rd_ptr+1'b1];
  assign head_valid = fifo_count != '0;
  assign next_valid = fifo_count >= ROW_FIFO_CNT_W'(2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
    end else begin
      if (rsp_valid) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      fifo_rd_ptr <= fifo_rd_ptr + FIFO_PTR_W'(row_pops);
      fifo_count  <= fifo_count + ROW_FIFO_CNT_W'(rsp_valid) - ROW_FIFO_CNT_W'(row_pops);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      fifo_data[fifo_wr_ptr] <= rsp_data;
    end
  end

  // ==========================================================================
  // Reader, one job at a time
  // ==========================================================================

  // Jobs are taken in buffer order. A UCI job waits until the deinterleaver has emptied, and a
  // cancelled job is taken at once so that its rows are discarded.
  logic    [  NUM_BUFS-1:0] pend;
  logic                     next_buf;
  logic                     rd_active;
  logic                     rd_buf;
  logic                     rd_uci;
  logic                     rd_first;
  logic    [    LANE_W-1:0] lane_ptr;
  logic    [JOB_ROWS_W-1:0] rows_left;
  logic    [   E_CNT_W-1:0] e_left;
  // Reader fields only
  /* verilator lint_off UNUSEDSIGNAL */
  rr_job_t                  next_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     rd_start;
  logic                     discard;
  logic                     abort_done;

  assign next_job   = params[next_buf];
  assign discard    = rd_active && drop[rd_buf];
  assign abort_done = discard && ((rows_left == '0) || (flush && (flush_buf == rd_buf)));
  assign flush_ack  = abort_done && flush && (flush_buf == rd_buf);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend <= '0;
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (job_ready && (job_buf == 1'(b))) begin
          pend[b] <= 1'b1;
        end else if (rd_start && (next_buf == 1'(b))) begin
          pend[b] <= 1'b0;
        end
      end
    end
  end

  // A deinterleaver group is granted whole. A DCI or PBCH group takes what the rows hold, so
  // that a job never waits for a second row while the first has LLRs left.
  logic [GROUP_CNT_W-1:0] want;
  logic [            5:0] avail;
  logic                   grant;
  logic [     LANE_W+1:0] lane_sum;
  logic [    E_CNT_W-1:0] e_after;
  logic                   job_end;

  always_comb begin
    avail = '0;
    if (head_valid) begin
      avail = 6'(LANES) - 6'(lane_ptr);
      if (next_valid && (rows_left >= JOB_ROWS_W'(2))) avail = avail + 6'(LANES);
    end
    if (rd_uci) begin
      want = bil_want;
    end else begin
      want = (e_left < E_CNT_W'(GROUP_LLRS)) ? GROUP_CNT_W'(e_left) : GROUP_CNT_W'(GROUP_LLRS);
      if (avail < 6'(want)) want = GROUP_CNT_W'(avail);
    end
    grant    = rd_active && !discard && (want != '0) && (avail >= 6'(want));
    lane_sum = (LANE_W + 2)'(lane_ptr) + (LANE_W + 2)'(want);
    e_after  = e_left - E_CNT_W'(want);
    job_end  = grant && (e_after == '0);
    if (discard) begin
      row_pops = 2'(head_valid && (rows_left != '0));
    end else if (job_end) begin
      row_pops = 2'(rows_left);
    end else if (grant && lane_sum[LANE_W]) begin
      row_pops = 2'd1;
    end else begin
      row_pops = 2'd0;
    end
  end

  // The next job starts in the cycle that the current one ends
  assign rd_start = (!rd_active || job_end || abort_done) && pend[next_buf] &&
                    (!bil_busy || drop[next_buf]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_buf  <= 1'b0;
      rd_active <= 1'b0;
      rd_buf    <= 1'b0;
      rd_uci    <= 1'b0;
      rd_first  <= 1'b0;
      lane_ptr  <= '0;
      rows_left <= '0;
      e_left    <= '0;
    end else if (rd_start) begin
      next_buf  <= !next_buf;
      rd_active <= 1'b1;
      rd_buf    <= next_buf;
      rd_uci    <= next_job.uci;
      rd_first  <= 1'b1;
      lane_ptr  <= next_job.start_lane;
      rows_left <= next_job.rows;
      e_left    <= next_job.e;
    end else if (abort_done) begin
      rd_active <= 1'b0;
    end else if (discard) begin
      rows_left <= rows_left - JOB_ROWS_W'(row_pops);
    end else if (grant) begin
      rd_first  <= 1'b0;
      lane_ptr  <= LANE_W'(lane_sum);
      rows_left <= rows_left - JOB_ROWS_W'(row_pops);
      e_left    <= e_after;
      if (job_end) rd_active <= 1'b0;
    end
  end

  // Window of up to 8 LLRs from the head row and the one behind it
  llr_ch_t [GROUP_LLRS-1:0] window;

  always_comb begin
    logic [2*ROW_W-1:0] rows_joined;
    rows_joined = {head_next, head} >> (LLR_CH_W * lane_ptr);
    for (int lane = 0; lane < GROUP_LLRS; lane++) begin
      window[lane] = rows_joined[lane*LLR_CH_W+:LLR_CH_W];
    end
  end

  // ==========================================================================
  // Deinterleaver of UCI jobs
  // ==========================================================================

  logic rd_bil;

  assign bil_start = rd_start && next_job.uci && !drop[next_buf];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bil_buf <= 1'b0;
      rd_bil  <= 1'b0;
    end else begin
      if (bil_start) bil_buf <= next_buf;
      if (rd_start) rd_bil <= bil_start;
    end
  end

  // A job cancelled while it is read is stopped with its reads, and one cancelled after them
  // is stopped in the deinterleaver. A cancel in the cycle of the last group is left to that
  // group, which completes the job, because a cancel token as well would complete it twice.
  logic bil_cancel;

  assign bil_grant  = grant && rd_uci;
  assign bil_cancel = bil_busy && drop[bil_buf] && !(rd_active && rd_bil) &&
                      !(bil_valid && bil_last);
  assign bil_abort  = (abort_done && rd_bil) || bil_cancel;

  // ==========================================================================
  // Groups in e order
  // ==========================================================================

  // Deinterleaver output or a group of a DCI or PBCH job, placed in the cycle it arrives. The
  // deinterleaver holds its busy flag until its last group has left, so the two never meet.
  logic                      s1_valid;
  logic                      s1_first;
  logic                      s1_last;
  logic                      s1_buf;
  logic    [GROUP_CNT_W-1:0] s1_count;
  llr_ch_t [ GROUP_LLRS-1:0] s1_data;

  always_comb begin
    if (bil_valid) begin
      s1_valid = 1'b1;
      s1_first = bil_first;
      s1_last  = bil_last;
      s1_buf   = bil_buf;
      s1_count = bil_count;
      s1_data  = bil_out;
    end else begin
      s1_valid = grant && !rd_uci;
      s1_first = rd_first;
      s1_last  = job_end;
      s1_buf   = rd_buf;
      s1_count = want;
      s1_data  = window;
    end
  end

  // Fill data follows its grant by one cycle
  always_ff @(posedge clk) begin
    bil_data <= window;
  end

  // ==========================================================================
  // Placement
  // ==========================================================================

  // Repetition places e_m at m mod N and adds every pass after the first. Puncturing places it
  // at m + N - E and shortening at m.
  // Placement fields only
  /* verilator lint_off UNUSEDSIGNAL */
  rr_job_t             s1_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [  POS_W:0] code_n;
  logic    [  POS_W:0] pos_base;
  logic                pass_first;
  logic    [POS_W-1:0] pos;

  assign s1_job = params[s1_buf];
  assign code_n = (POS_W + 1)'(1) << s1_job.n_log;

  // Each source keeps its own position, because a job takes all its groups from one source.
  // The select then stays off the adders and the wrap compares.
  logic [POS_W-1:0] pos_reader;
  logic             first_pass_reader;
  logic [POS_W-1:0] pos_bil;
  logic             first_pass_bil;
  logic [POS_W-1:0] pos_next_reader;
  logic             wrap_reader;
  logic [POS_W-1:0] pos_next_bil;
  logic             wrap_bil;

  always_comb begin
    pos        = bil_valid ? pos_bil : pos_reader;
    pos_base   = s1_first ? (POS_W + 1)'(s1_job.first_pos) : (POS_W + 1)'(pos);
    pass_first = s1_first || (bil_valid ? first_pass_bil : first_pass_reader);
  end

  function automatic logic [POS_W:0] pos_step(
      input logic first, input logic [POS_W-1:0] first_pos, input logic [N_LOG_W-1:0] n_log,
      input logic [POS_W-1:0] current, input logic [GROUP_CNT_W-1:0] count);
    logic [POS_W:0] after;
    logic [POS_W:0] length;
    after  = (first ? (POS_W + 1)'(first_pos) : (POS_W + 1)'(current)) + (POS_W + 1)'(count);
    length = (POS_W + 1)'(1) << n_log;
    if (after >= length) return {1'b1, POS_W'(after - length)};
    return {1'b0, POS_W'(after)};
  endfunction

  assign {wrap_reader, pos_next_reader} = pos_step(
      rd_first, params[rd_buf].first_pos, params[rd_buf].n_log, pos_reader, want
  );
  assign {wrap_bil, pos_next_bil} = pos_step(
      bil_first, params[bil_buf].first_pos, params[bil_buf].n_log, pos_bil, bil_count
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos_reader        <= '0;
      first_pass_reader <= 1'b1;
      pos_bil           <= '0;
      first_pass_bil    <= 1'b1;
    end else begin
      if (grant && !rd_uci) begin
        pos_reader        <= pos_next_reader;
        first_pass_reader <= (rd_first || first_pass_reader) && !wrap_reader;
      end
      if (bil_valid) begin
        pos_bil        <= pos_next_bil;
        first_pass_bil <= (bil_first || first_pass_bil) && !wrap_bil;
      end
    end
  end

  // Bank b takes the first position at or after the base that lies in bank b, which is in the
  // base's staging row or the next one, and row N/8 wraps to row 0 on the next pass.
  logic       [STAGE_BANKS-1:0]                   s2_en;
  logic                                           s2_buf;
  logic                                           s2_last;
  stage_row_t [STAGE_BANKS-1:0]                   s2_row;
  logic       [STAGE_BANKS-1:0]                   s2_acc;
  sum_t       [STAGE_BANKS-1:0]                   s2_value;
  logic       [STAGE_BANKS-1:0][STAGE_BANK_W-1:0] bank_lane;
  logic       [STAGE_BANKS-1:0][   STAGE_ROW_W:0] bank_row;
  logic       [STAGE_BANKS-1:0]                   bank_wrap;
  logic       [  STAGE_ROW_W:0]                   code_rows;

  always_comb begin
    code_rows = (STAGE_ROW_W + 1)'(code_n >> STAGE_BANK_W);
    for (int b = 0; b < STAGE_BANKS; b++) begin
      bank_lane[b] = STAGE_BANK_W'(b) - pos_base[STAGE_BANK_W-1:0];
      bank_row[b]  = (STAGE_ROW_W + 1)'(pos_base >> STAGE_BANK_W) +
                     (STAGE_ROW_W + 1)'(STAGE_BANK_W'(b) < pos_base[STAGE_BANK_W-1:0]);
      bank_wrap[b] = bank_row[b] == code_rows;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_en   <= '0;
      s2_last <= 1'b0;
      s2_buf  <= 1'b0;
    end else begin
      for (int b = 0; b < STAGE_BANKS; b++) begin
        s2_en[b] <= s1_valid && (GROUP_CNT_W'(bank_lane[b]) < s1_count);
      end
      s2_last <= s1_valid && s1_last;
      s2_buf  <= s1_buf;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < STAGE_BANKS; b++) begin
      s2_row[b]   <= bank_wrap[b] ? '0 : STAGE_ROW_W'(bank_row[b]);
      s2_acc[b]   <= bank_wrap[b] || !pass_first;
      s2_value[b] <= widen_llr(s1_data[bank_lane[b]]);
    end
  end

  assign wr_en    = s2_en;
  assign wr_buf   = s2_buf;
  assign wr_row   = s2_row;
  assign wr_acc   = s2_acc;
  assign wr_value = s2_value;

  // ==========================================================================
  // Completion
  // ==========================================================================

  // A cancelled job completes without a last group. Its token waits until the job's groups
  // still in flight are written, so that the drain never reads a buffer under a write.
  logic [TOKEN_DELAY-1:0][NUM_BUFS-1:0] token;
  logic [   NUM_BUFS-1:0]               token_now;

  always_comb begin
    token_now = '0;
    if (abort_done) token_now[rd_buf] = 1'b1;
    if (bil_cancel) token_now[bil_buf] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token <= '0;
    end else begin
      token <= {token[TOKEN_DELAY-2:0], token_now};
    end
  end

  always_comb begin
    done = token[TOKEN_DELAY-1];
    if (s2_last) done[s2_buf] = 1'b1;
  end

endmodule
