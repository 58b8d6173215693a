// ----------------------------------------------------------------------------
// ksc_rate_recovery.sv : shared rate recovery into the cores
// ----------------------------------------------------------------------------

module ksc_rate_recovery
  import ksc_pkg::*;
  import ksc_rate_recovery_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          ksc_job_if.rr      job,
          ksc_ctx_if.user    ctx,
          ksc_sbrd_if.reader rd,
          ksc_chan_if.rr     chan
);

  localparam int DCI_E_LOG_MAX = AL_LOG_MAX;
  localparam int CCE_ABS_W = REGION_BASE_W + 3;

  // ==========================================================================
  // Buffer ownership
  // ==========================================================================

  logic                   accept;
  logic    [NUM_BUFS-1:0] buf_busy;
  logic    [NUM_BUFS-1:0] buf_full;
  rr_job_t [NUM_BUFS-1:0] params;
  logic                   alloc_buf;
  logic    [NUM_BUFS-1:0] intake_done;
  logic                   drain_start;
  logic                   drain_start_buf;
  logic                   drain_done;
  logic                   drain_done_buf;

  logic                   j0_valid;
  logic                   j1_valid;
  logic                   j2_valid;
  logic                   req_active;
  logic                   flush_pend;
  logic                   buf_ready;
  logic                   offer_drop;
  logic                   skip_pend;
  logic                   take;
  logic                   take_skip;

  // An offered job whose group is cancelled is taken without a buffer, so it does not wait for
  // the reads of the job ahead, and no job takes a buffer until that job's row has gone.
  assign buf_ready    = !j0_valid && !j1_valid && !j2_valid && !req_active && !flush_pend &&
                        !buf_busy[alloc_buf] && !skip_pend;
  assign job.rr_ready = rst_n && (buf_ready || (offer_drop && !skip_pend));
  assign take = job.valid && job.rr_ready && job.cb_ready;
  assign take_skip = take && offer_drop && !skip_pend;
  assign accept = take && !take_skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_buf <= 1'b0;
      buf_busy  <= '0;
      buf_full  <= '0;
    end else begin
      if (accept) begin
        alloc_buf           <= !alloc_buf;
        buf_busy[alloc_buf] <= 1'b1;
      end
      if (drain_done) buf_busy[drain_done_buf] <= 1'b0;
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (intake_done[b]) buf_full[b] <= 1'b1;
      end
      if (drain_start) buf_full[drain_start_buf] <= 1'b0;
    end
  end

  // ==========================================================================
  // Cancelled groups
  // ==========================================================================

  // The cancel flag of each buffer's group is registered to keep the 64-to-1 select off the
  // paths, and held to the release, as the group can retire once its zero row has gone.
  logic [NUM_BUFS-1:0][GROUP_W-1:0] buf_group;
  logic [NUM_BUFS-1:0]              drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_group <= '0;
    end else if (accept) begin
      buf_group[alloc_buf] <= job.group;
    end
  end

  // Jobs are held while offered, so the registered flag of the offered group is valid from the
  // second cycle of an offer.
  logic [CORE_W-1:0] skip_core;
  logic              skip_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_drop <= 1'b0;
      skip_pend  <= 1'b0;
    end else begin
      offer_drop <= job.valid && !take && job.cancel[job.group];
      if (take_skip) begin
        skip_pend <= 1'b1;
      end else if (skip_sent) begin
        skip_pend <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_core <= '0;
    end else if (take_skip) begin
      skip_core <= job.core;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop <= '0;
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        drop[b] <= buf_busy[b] && !(drain_done && (drain_done_buf == 1'(b))) &&
                   (drop[b] || job.cancel[buf_group[b]]);
      end
    end
  end

  // ==========================================================================
  // Job set-up, three stages
  // ==========================================================================

  logic                     j0_pbch;
  logic                     j0_uci;
  logic [        CTX_W-1:0] j0_bank;
  logic [       CORE_W-1:0] j0_core;
  logic                     j0_buf;
  logic [        CCE_W-1:0] j0_cce;
  logic [     AL_LOG_W-1:0] j0_al_log;
  logic [          A_W-1:0] j0_a;
  logic [      UCI_A_W-1:0] j0_uci_a;
  logic [      E_CNT_W-1:0] j0_uci_e;
  logic [    BIL_T_MAX-1:0] j0_bil_below;
  logic [ UCI_OFFSET_W-1:0] j0_uci_offset;
  logic [REGION_BASE_W-1:0] j0_region_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      j0_valid <= 1'b0;
      j1_valid <= 1'b0;
      j2_valid <= 1'b0;
    end else begin
      j0_valid <= accept;
      j1_valid <= j0_valid;
      j2_valid <= j1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      j0_pbch        <= 1'b0;
      j0_uci         <= 1'b0;
      j0_bank        <= '0;
      j0_core        <= '0;
      j0_buf         <= 1'b0;
      j0_cce         <= '0;
      j0_al_log      <= '0;
      j0_a           <= '0;
      j0_uci_a       <= '0;
      j0_uci_e       <= '0;
      j0_uci_offset  <= '0;
      j0_region_base <= '0;
      j0_bil_below   <= '0;
    end else if (accept) begin
      j0_pbch        <= !job.uci && (job.dtype == DESC_PBCH);
      j0_uci         <= job.uci;
      j0_bank        <= job.ctx;
      j0_core        <= job.core;
      j0_buf         <= alloc_buf;
      j0_cce         <= job.cce;
      j0_al_log      <= job.al_log;
      j0_a           <= job.a;
      j0_uci_a       <= job.uci_a;
      j0_uci_e       <= job.uci_e;
      j0_uci_offset  <= job.uci_offset;
      j0_region_base <= ctx.cfg[job.ctx].region_base[job.carrier];
      for (int t = 0; t < BIL_T_MAX; t++) begin
        j0_bil_below[t] <= E_CNT_W'(t * (t + 1) / 2) < E_CNT_W'(job.uci_e);
      end
    end
  end

  // K, E, first LLR and triangle size. The E terms of the code length are formed here, a cycle
  // ahead of the K terms, because the whole choice of N missed the clock in one cycle.
  logic [        K_W-1:0] j1_k;
  logic [    E_CNT_W-1:0] j1_e;
  logic [    N_LOG_W-1:0] j1_e_log;
  logic                   j1_e_near;
  logic [LLR_START_W-1:0] j1_llr_start;
  logic                   j1_uci;
  logic [    BIL_T_W-1:0] j1_bil_t;
  logic [      CTX_W-1:0] j1_bank;
  logic [     CORE_W-1:0] j1_core;
  logic                   j1_buf;
  logic [    BIL_T_W-1:0] bil_t_calc;
  logic [  CCE_ABS_W-1:0] cce_abs;

  // T is the count of t below 128 with t(t + 1)/2 < E. The compares are registered with the
  // job, because a search over them in one cycle with E missed the clock.
  always_comb begin
    bil_t_calc = BIL_T_W'($countones(j0_bil_below));
    cce_abs = (CCE_ABS_W'(j0_region_base) << $clog2(REGION_UNIT_CCES)) + CCE_ABS_W'(j0_cce);
  end

  // An aggregation level above 16 is invalid and is read as 16, so E stays in range.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      j1_k         <= '0;
      j1_e         <= '0;
      j1_e_log     <= '0;
      j1_e_near    <= 1'b0;
      j1_llr_start <= '0;
      j1_uci       <= 1'b0;
      j1_bil_t     <= '0;
      j1_bank      <= '0;
      j1_core      <= '0;
      j1_buf       <= 1'b0;
    end else if (j0_valid) begin
      if (j0_uci) begin
        j1_k <= K_W'(j0_uci_a) + ((j0_uci_a <= UCI_A_W'(UCI_A_PC_MAX)) ? K_W'(CRC6_W) :
                                                                         K_W'(CRC11_W));
        j1_e <= j0_uci_e;
        j1_e_log <= code_e_log(j0_uci_e);
        j1_e_near <= code_e_near(j0_uci_e, code_e_log(j0_uci_e));
        j1_llr_start <= LLR_START_W'(j0_region_base) * LLR_START_W'(REGION_UNIT_CCES * CCE_LLRS) +
            LLR_START_W'(j0_uci_offset);
      end else begin
        j1_k <= j0_pbch ? K_W'(PBCH_K) : K_W'(j0_a) + K_W'(CRC_W);
        if (j0_pbch) begin
          j1_e <= E_CNT_W'(PBCH_E);
          j1_e_log <= code_e_log(UCI_ER_W'(PBCH_E));
          j1_e_near <= code_e_near(UCI_ER_W'(PBCH_E), code_e_log(UCI_ER_W'(PBCH_E)));
        end else if (j0_al_log > AL_LOG_W'(DCI_E_LOG_MAX)) begin
          j1_e <= E_CNT_W'(CCE_LLRS) << DCI_E_LOG_MAX;
          j1_e_log <= code_e_log(UCI_ER_W'(CCE_LLRS) << DCI_E_LOG_MAX);
          j1_e_near <= code_e_near(UCI_ER_W'(CCE_LLRS) << DCI_E_LOG_MAX,
                                   code_e_log(UCI_ER_W'(CCE_LLRS) << DCI_E_LOG_MAX));
        end else begin
          j1_e <= E_CNT_W'(CCE_LLRS) << j0_al_log;
          j1_e_log <= code_e_log(UCI_ER_W'(CCE_LLRS) << j0_al_log);
          j1_e_near <= code_e_near(UCI_ER_W'(CCE_LLRS) << j0_al_log,
                                   code_e_log(UCI_ER_W'(CCE_LLRS) << j0_al_log));
        end
        j1_llr_start <= LLR_START_W'(cce_abs) * LLR_START_W'(CCE_LLRS);
      end
      j1_uci   <= j0_uci;
      j1_bil_t <= bil_t_calc;
      j1_bank  <= j0_bank;
      j1_core  <= j0_core;
      j1_buf   <= j0_buf;
    end
  end

  // N, mode, rows and empty cells
  logic [   N_LOG_W-1:0] j2_n_log;
  logic                  j2_puncture;
  logic [ROW_ADDR_W-1:0] j2_first_row;
  logic [    LANE_W-1:0] j2_start_lane;
  logic [JOB_ROWS_W-1:0] j2_rows;
  logic [   E_CNT_W-1:0] j2_e;
  logic                  j2_uci;
  logic [   BIL_T_W-1:0] j2_bil_t;
  logic [BIL_NULL_W-1:0] j2_bil_nulls;
  logic [     CTX_W-1:0] j2_bank;
  logic [    CORE_W-1:0] j2_core;
  logic                  j2_buf;
  logic [ 2*BIL_T_W-1:0] triangle;

  assign triangle = (2 * BIL_T_W)'(((2 * BIL_T_W)'(j1_bil_t) * ((2 * BIL_T_W)'(j1_bil_t) + 1'b1)) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      j2_n_log      <= '0;
      j2_puncture   <= 1'b0;
      j2_first_row  <= '0;
      j2_start_lane <= '0;
      j2_rows       <= '0;
      j2_e          <= '0;
      j2_uci        <= 1'b0;
      j2_bil_t      <= '0;
      j2_bil_nulls  <= '0;
      j2_bank       <= '0;
      j2_core       <= '0;
      j2_buf        <= 1'b0;
    end else if (j1_valid) begin
      j2_n_log <= code_n_log_split(j1_k, j1_e, j1_e_log, j1_e_near, j1_uci);
      j2_puncture <= code_puncture(j1_k, j1_e);
      j2_first_row <= ROW_ADDR_W'(j1_llr_start >> LANE_W);
      j2_start_lane <= j1_llr_start[LANE_W-1:0];
      j2_rows       <= JOB_ROWS_W'(((E_CNT_W + 1)'(j1_llr_start[LANE_W-1:0]) + (E_CNT_W + 1)'(j1_e) +
                                    (E_CNT_W + 1)'(LANES - 1)) >> LANE_W);
      j2_e <= j1_e;
      j2_uci <= j1_uci;
      j2_bil_t <= j1_bil_t;
      j2_bil_nulls <= BIL_NULL_W'(triangle - (2 * BIL_T_W)'(j1_e));
      j2_bank <= j1_bank;
      j2_core <= j1_core;
      j2_buf <= j1_buf;
    end
  end

  // Staging parameters
  localparam int SHIFT_CMP_W = E_CNT_W + 1 + DEREP_SHIFT_MAX;

  rr_job_t           j3;
  logic    [POS_W:0] code_n;
  logic              repeat_mode;

  always_comb begin
    code_n        = (POS_W + 1)'(1) << j2_n_log;
    repeat_mode   = SHIFT_CMP_W'(j2_e) >= SHIFT_CMP_W'(code_n);
    j3            = '0;
    j3.core       = j2_core;
    j3.bank       = j2_bank;
    j3.first_row  = j2_first_row;
    j3.rows       = j2_rows;
    j3.start_lane = j2_start_lane;
    j3.e          = j2_e;
    j3.n_log      = j2_n_log;
    j3.puncture   = !repeat_mode && j2_puncture;
    j3.shorten    = !repeat_mode && !j2_puncture;
    j3.first_pos  = j3.puncture ? POS_W'(code_n - (POS_W + 1)'(j2_e)) : '0;
    j3.uci        = j2_uci;
    j3.bil_t      = j2_bil_t;
    j3.bil_nulls  = j2_bil_nulls;
    for (int shift = 1; shift <= DEREP_SHIFT_MAX; shift++) begin
      if (SHIFT_CMP_W'(j2_e) >= (SHIFT_CMP_W'(code_n) << shift)) begin
        j3.derep_shift = DEREP_SHIFT_W'(shift);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      params <= '0;
    end else if (j2_valid) begin
      params[j2_buf] <= j3;
    end
  end

  // Parameters in place
  logic [NUM_BUFS-1:0] staged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= '0;
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (j2_valid && (j2_buf == 1'(b))) begin
          staged[b] <= 1'b1;
        end else if (drain_done && (drain_done_buf == 1'(b))) begin
          staged[b] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Row requests
  // ==========================================================================

  // Paced row requests
  logic [ROW_FIFO_CNT_W-1:0] outstanding;
  logic [         CTX_W-1:0] req_bank;
  logic [    ROW_ADDR_W-1:0] req_row;
  logic [    JOB_ROWS_W-1:0] req_left;
  logic                      req_buf;
  logic                      req_gap;
  logic                      req_hold;
  logic                      req_fire;
  logic                      req_drop;
  logic [               1:0] row_pops;
  logic                      flush;
  logic                      flush_ack;

  // A cancelled job presents no new request, while a refused one is held until it is accepted.
  // The intake then discards the rows still in flight and closes the buffer short, so the
  // drain sees it full. The flush is held until the intake has taken it.
  assign rd.req_valid = req_active && !req_gap && (req_hold || !drop[req_buf]) &&
                        (outstanding < ROW_FIFO_CNT_W'(ROW_FIFO_DEPTH));
  assign rd.req_bank = req_bank;
  assign rd.req_row = req_row;
  assign req_fire = rd.req_valid && rd.req_ready;
  assign req_drop = req_active && drop[req_buf] && !req_hold;

  assign flush = flush_pend && (outstanding == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_active  <= 1'b0;
      req_gap     <= 1'b0;
      req_hold    <= 1'b0;
      outstanding <= '0;
      flush_pend  <= 1'b0;
    end else begin
      req_gap     <= req_fire;
      req_hold    <= rd.req_valid && !rd.req_ready;
      outstanding <= outstanding + ROW_FIFO_CNT_W'(req_fire) - ROW_FIFO_CNT_W'(row_pops);
      if (j2_valid) begin
        req_active <= 1'b1;
      end else if (req_drop || (req_fire && (req_left == JOB_ROWS_W'(1)))) begin
        req_active <= 1'b0;
      end
      if (req_drop) begin
        flush_pend <= 1'b1;
      end else if (flush_ack) begin
        flush_pend <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_bank <= '0;
      req_row  <= '0;
      req_left <= '0;
      req_buf  <= 1'b0;
    end else if (j2_valid) begin
      req_bank <= j3.bank;
      req_row  <= j3.first_row;
      req_left <= j3.rows;
      req_buf  <= j2_buf;
    end else if (req_fire) begin
      req_row  <= req_row + 1'b1;
      req_left <= req_left - 1'b1;
    end
  end

  // ==========================================================================
  // Intake, deinterleaver, staging and drain
  // ==========================================================================

  logic                                           bil_start;
  logic                                           bil_abort;
  logic       [GROUP_CNT_W-1:0]                   bil_want;
  logic                                           bil_grant;
  llr_ch_t    [ GROUP_LLRS-1:0]                   bil_data;
  logic                                           bil_busy;
  logic                                           bil_valid;
  logic       [GROUP_CNT_W-1:0]                   bil_count;
  llr_ch_t    [ GROUP_LLRS-1:0]                   bil_out;
  logic                                           bil_first;
  logic                                           bil_last;
  logic                                           bil_job_buf;
  // Deinterleaver fields only
  /* verilator lint_off UNUSEDSIGNAL */
  rr_job_t                                        bil_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [STAGE_BANKS-1:0]                   stage_wr_en;
  logic                                           stage_wr_buf;
  stage_row_t [STAGE_BANKS-1:0]                   stage_wr_row;
  logic       [STAGE_BANKS-1:0]                   stage_wr_acc;
  sum_t       [STAGE_BANKS-1:0]                   stage_wr_value;
  logic                                           stage_rd_buf;
  stage_row_t                                     stage_rd_row;
  sum_t       [STAGE_BANKS-1:0]                   stage_rd_data;
  logic       [ GROUP_LLRS-1:0][STAGE_BANK_W-1:0] stage_small_bank;
  logic       [ GROUP_LLRS-1:0][ SMALL_ROW_W-1:0] stage_small_row;
  sum_t       [ GROUP_LLRS-1:0]                   stage_small_data;

  ksc_rate_recovery_intake u_intake (
      .clk      (clk),
      .rst_n    (rst_n),
      .params   (params),
      .job_ready(j2_valid),
      .job_buf  (j2_buf),
      .drop     (drop),
      .flush    (flush),
      .flush_buf(req_buf),
      .flush_ack(flush_ack),
      .rsp_valid(rd.rsp_valid),
      .rsp_data (rd.rsp_data),
      .row_pops (row_pops),
      .done     (intake_done),
      .bil_start(bil_start),
      .bil_abort(bil_abort),
      .bil_want (bil_want),
      .bil_grant(bil_grant),
      .bil_data (bil_data),
      .bil_busy (bil_busy),
      .bil_valid(bil_valid),
      .bil_count(bil_count),
      .bil_out  (bil_out),
      .bil_first(bil_first),
      .bil_last (bil_last),
      .bil_buf  (bil_job_buf),
      .wr_en    (stage_wr_en),
      .wr_buf   (stage_wr_buf),
      .wr_row   (stage_wr_row),
      .wr_acc   (stage_wr_acc),
      .wr_value (stage_wr_value)
  );

  assign bil_job = params[bil_job_buf];

  ksc_rate_recovery_bil u_bil (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (bil_start),
      .abort     (bil_abort),
      .e         (bil_job.e),
      .rows      (bil_job.bil_t),
      .nulls     (bil_job.bil_nulls),
      .fill_want (bil_want),
      .fill_grant(bil_grant),
      .fill_data (bil_data),
      .busy      (bil_busy),
      .out_valid (bil_valid),
      .out_count (bil_count),
      .out_data  (bil_out),
      .out_first (bil_first),
      .out_last  (bil_last)
  );

  ksc_rate_recovery_stage u_stage (
      .clk       (clk),
      .wr_en     (stage_wr_en),
      .wr_buf    (stage_wr_buf),
      .wr_row    (stage_wr_row),
      .wr_acc    (stage_wr_acc),
      .wr_value  (stage_wr_value),
      .rd_buf    (stage_rd_buf),
      .rd_row    (stage_rd_row),
      .rd_data   (stage_rd_data),
      .small_bank(stage_small_bank),
      .small_row (stage_small_row),
      .small_data(stage_small_data)
  );

  // A buffer may start its drain in the cycle of its last write, because the drain reads its
  // first row two cycles later
  logic [NUM_BUFS-1:0] drain_full;

  assign drain_full = buf_full | intake_done;

  ksc_rate_recovery_drain u_drain (
      .clk       (clk),
      .rst_n     (rst_n),
      .params    (params),
      .full      (drain_full),
      .drop      (drop),
      .staged    (staged),
      .busy      (buf_busy),
      .skip      (skip_pend),
      .skip_core (skip_core),
      .skip_sent (skip_sent),
      .start     (drain_start),
      .start_buf (drain_start_buf),
      .done      (drain_done),
      .done_buf  (drain_done_buf),
      .rd_buf    (stage_rd_buf),
      .rd_row    (stage_rd_row),
      .rd_data   (stage_rd_data),
      .small_bank(stage_small_bank),
      .small_row (stage_small_row),
      .small_data(stage_small_data),
      .chan_valid(chan.valid),
      .chan_core (chan.core),
      .chan_row  (chan.row),
      .chan_data (chan.data),
      .chan_last (chan.last)
  );

endmodule
