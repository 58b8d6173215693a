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
  localparam int CCE_ROWS_W = CCE_ABS_W + 5;

  // ==========================================================================
  // Buffer ownership
  // ==========================================================================

  logic                   accept;
  logic    [NUM_BUFS-1:0] buf_busy;
  logic    [NUM_BUFS-1:0] buf_full;
  rr_job_t [NUM_BUFS-1:0] params;
  logic                   alloc_buf;
  logic                   intake_done;
  logic                   intake_done_buf;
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
  // the reads of the job ahead.
  assign buf_ready    = !j0_valid && !j1_valid && !j2_valid && !req_active && !flush_pend &&
                        !buf_busy[alloc_buf];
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
      if (intake_done) buf_full[intake_done_buf] <= 1'b1;
      if (drain_start) buf_full[drain_start_buf] <= 1'b0;
    end
  end

  // ==========================================================================
  // Cancelled groups
  // ==========================================================================

  // The cancel flag of each buffer's group is registered to keep the 64-to-1 select off the
  // request and drain paths. A flag stays set until its buffer has drained.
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
                   job.cancel[buf_group[b]];
      end
    end
  end

  // ==========================================================================
  // Job set-up, three stages
  // ==========================================================================

  logic                     j0_pbch;
  logic [        CTX_W-1:0] j0_bank;
  logic [       CORE_W-1:0] j0_core;
  logic                     j0_buf;
  logic [        CCE_W-1:0] j0_cce;
  logic [     AL_LOG_W-1:0] j0_al_log;
  logic [          A_W-1:0] j0_a;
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
      j0_bank        <= '0;
      j0_core        <= '0;
      j0_buf         <= 1'b0;
      j0_cce         <= '0;
      j0_al_log      <= '0;
      j0_a           <= '0;
      j0_region_base <= '0;
    end else if (accept) begin
      j0_pbch        <= (job.dtype == DESC_PBCH);
      j0_bank        <= job.ctx;
      j0_core        <= job.core;
      j0_buf         <= alloc_buf;
      j0_cce         <= job.cce;
      j0_al_log      <= job.al_log;
      j0_a           <= job.a;
      j0_region_base <= ctx.cfg[job.ctx].region_base[job.carrier];
    end
  end

  // K, E and CCE index
  logic [      K_W-1:0] j1_k;
  logic [      E_W-1:0] j1_e;
  logic [CCE_ABS_W-1:0] j1_cce_abs;
  logic [    CTX_W-1:0] j1_bank;
  logic [   CORE_W-1:0] j1_core;
  logic                 j1_buf;

  // An aggregation level above 16 is invalid and is read as 16, so E stays in range.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      j1_k       <= '0;
      j1_e       <= '0;
      j1_cce_abs <= '0;
      j1_bank    <= '0;
      j1_core    <= '0;
      j1_buf     <= 1'b0;
    end else if (j0_valid) begin
      j1_k <= j0_pbch ? K_W'(PBCH_K) : j0_a + K_W'(CRC_W);
      if (j0_pbch) begin
        j1_e <= E_W'(PBCH_E);
      end else if (j0_al_log > AL_LOG_W'(DCI_E_LOG_MAX)) begin
        j1_e <= E_W'(CCE_LLRS) << DCI_E_LOG_MAX;
      end else begin
        j1_e <= E_W'(CCE_LLRS) << j0_al_log;
      end
      j1_cce_abs <= (CCE_ABS_W'(j0_region_base) << $clog2(REGION_UNIT_CCES)) + CCE_ABS_W'(j0_cce);
      j1_bank    <= j0_bank;
      j1_core    <= j0_core;
      j1_buf     <= j0_buf;
    end
  end

  // N, mode and first row
  logic [   N_LOG_W-1:0] j2_n_log;
  logic                  j2_puncture;
  logic [CCE_ROWS_W-1:0] j2_cce_rows;
  logic [  E_QUAD_W-1:0] j2_e_quads;
  logic [     CTX_W-1:0] j2_bank;
  logic [    CORE_W-1:0] j2_core;
  logic                  j2_buf;
  logic [   N_LOG_W-1:0] n_log_code;

  assign n_log_code = code_n_log(j1_k, j1_e);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      j2_n_log    <= '0;
      j2_puncture <= 1'b0;
      j2_cce_rows <= '0;
      j2_e_quads  <= '0;
      j2_bank     <= '0;
      j2_core     <= '0;
      j2_buf      <= 1'b0;
    end else if (j1_valid) begin
      j2_n_log    <= (n_log_code < N_LOG_W'(RR_N_LOG_MIN)) ? N_LOG_W'(RR_N_LOG_MIN) : n_log_code;
      j2_puncture <= code_puncture(j1_k, j1_e);
      j2_cce_rows <= CCE_ROWS_W'(j1_cce_abs) * CCE_ROWS_W'(REGION_UNIT_ROWS);
      j2_e_quads  <= E_QUAD_W'(j1_e >> QUAD_LOG);
      j2_bank     <= j1_bank;
      j2_core     <= j1_core;
      j2_buf      <= j1_buf;
    end
  end

  // Staging parameters
  localparam int SHIFT_CMP_W = QUAD_IDX_W + 1 + DEREP_SHIFT_MAX;

  rr_job_t                j3;
  logic    [  E_QUAD_W:0] span_quads;
  logic    [QUAD_IDX_W:0] n_quads;
  logic                   repeat_mode;

  always_comb begin
    span_quads    = (E_QUAD_W + 1)'(j2_cce_rows[ROW_QUAD_W-1:0]) + (E_QUAD_W + 1)'(j2_e_quads);
    n_quads       = (QUAD_IDX_W + 1)'(1) << (j2_n_log - N_LOG_W'(QUAD_LOG));
    repeat_mode   = (E_QUAD_W + 1)'(j2_e_quads) >= (E_QUAD_W + 1)'(n_quads);
    j3            = '0;
    j3.core       = j2_core;
    j3.bank       = j2_bank;
    j3.first_row  = ROW_ADDR_W'(j2_cce_rows >> ROW_QUAD_W);
    j3.rows       = JOB_ROWS_W'((span_quads + (E_QUAD_W + 1)'(ROW_QUADS - 1)) >> ROW_QUAD_W);
    j3.start_quad = j2_cce_rows[ROW_QUAD_W-1:0];
    j3.tail_quads = span_quads[ROW_QUAD_W-1:0];
    j3.n_log      = j2_n_log;
    j3.puncture   = !repeat_mode && j2_puncture;
    j3.shorten    = !repeat_mode && !j2_puncture;
    j3.first_quad = j3.puncture ? n_quads - (QUAD_IDX_W + 1)'(j2_e_quads) : '0;
    j3.e_quads    = j2_e_quads;
    for (int shift = 1; shift <= DEREP_SHIFT_MAX; shift++) begin
      if (SHIFT_CMP_W'(j2_e_quads) >= (SHIFT_CMP_W'(n_quads) << shift)) begin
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
  logic                      row_pop;
  logic                      flush;

  // A cancelled job presents no new request, while a refused one is held until it is accepted.
  // The intake then takes the rows still in flight and closes the buffer short, so the drain
  // sees it full.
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
      outstanding <= outstanding + ROW_FIFO_CNT_W'(req_fire) - ROW_FIFO_CNT_W'(row_pop);
      if (j2_valid) begin
        req_active <= 1'b1;
      end else if (req_drop || (req_fire && (req_left == JOB_ROWS_W'(1)))) begin
        req_active <= 1'b0;
      end
      if (req_drop) begin
        flush_pend <= 1'b1;
      end else if (flush) begin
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
  // Intake, staging and drain
  // ==========================================================================

  logic      [SLOTS-1:0] stage_wr_en;
  logic                  stage_wr_buf;
  quad_idx_t [SLOTS-1:0] stage_wr_quad;
  quad_t     [SLOTS-1:0] stage_wr_data;
  logic                  stage_acc_buf;
  quad_idx_t [SLOTS-1:0] stage_acc_quad;
  quad_t     [SLOTS-1:0] stage_acc_data;
  logic                  stage_drain_buf;
  quad_idx_t [SLOTS-1:0] stage_drain_quad;
  quad_t     [SLOTS-1:0] stage_drain_data;

  ksc_rate_recovery_intake u_intake (
      .clk      (clk),
      .rst_n    (rst_n),
      .params   (params),
      .rsp_valid(rd.rsp_valid),
      .rsp_data (rd.rsp_data),
      .flush    (flush),
      .row_pop  (row_pop),
      .done     (intake_done),
      .done_buf (intake_done_buf),
      .wr_en    (stage_wr_en),
      .wr_buf   (stage_wr_buf),
      .wr_quad  (stage_wr_quad),
      .wr_data  (stage_wr_data),
      .acc_buf  (stage_acc_buf),
      .acc_quad (stage_acc_quad),
      .acc_data (stage_acc_data)
  );

  ksc_rate_recovery_stage u_stage (
      .clk       (clk),
      .wr_en     (stage_wr_en),
      .wr_buf    (stage_wr_buf),
      .wr_quad   (stage_wr_quad),
      .wr_data   (stage_wr_data),
      .acc_buf   (stage_acc_buf),
      .acc_quad  (stage_acc_quad),
      .acc_data  (stage_acc_data),
      .drain_buf (stage_drain_buf),
      .drain_quad(stage_drain_quad),
      .drain_data(stage_drain_data)
  );

  ksc_rate_recovery_drain u_drain (
      .clk       (clk),
      .rst_n     (rst_n),
      .params    (params),
      .full      (buf_full),
      .drop      (drop),
      .skip      (skip_pend),
      .skip_core (skip_core),
      .skip_sent (skip_sent),
      .start     (drain_start),
      .start_buf (drain_start_buf),
      .done      (drain_done),
      .done_buf  (drain_done_buf),
      .rd_buf    (stage_drain_buf),
      .rd_quad   (stage_drain_quad),
      .rd_data   (stage_drain_data),
      .chan_valid(chan.valid),
      .chan_core (chan.core),
      .chan_row  (chan.row),
      .chan_data (chan.data),
      .chan_last (chan.last)
  );

endmodule
