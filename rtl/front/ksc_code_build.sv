// ----------------------------------------------------------------------------
// ksc_code_build.sv : frozen set and CRC roles per decode
// ----------------------------------------------------------------------------

module ksc_code_build
  import ksc_pkg::*;
  import ksc_tables_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          ksc_job_if.cb  job,
          ksc_code_if.cb code
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int FROZEN_WORD_W = $clog2(CODE_FROZEN_WORDS);
  localparam int WORD_LOG = $clog2(CODE_DATA_W);
  localparam logic [NUM_RNTI-1:0] PBCH_RNTI_MASK = NUM_RNTI'(1);

  // DCI seeds, the CRC of 24 ones followed by A zeros. Entries above A_MAX are zero, so every
  // a_q reads a defined value.
  localparam int SEED_LEN = 1 << A_W;

  // verilator coverage_off
  function automatic logic [SEED_LEN-1:0][CRC_W-1:0] dci_seeds();
    logic [SEED_LEN-1:0][CRC_W-1:0] seeds;
    seeds = '0;
    for (int a = 0; a <= A_MAX; a++) begin
      for (int i = 0; i < CRC_W; i++) begin
        seeds[a] ^= CRC24C_XPOW[a+CRC_W+i];
      end
    end
    return seeds;
  endfunction
  // verilator coverage_on

  localparam logic [SEED_LEN-1:0][CRC_W-1:0] DCI_SEEDS = dci_seeds();

  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_SETUP  = 2'd1,
    ST_STREAM = 2'd2,
    ST_FROZEN = 2'd3
  } state_e;

  // ==========================================================================
  // Job acceptance
  // ==========================================================================

  state_e                state_q;
  state_e                state_next;
  logic                  ready_q;
  logic                  accept;
  logic                  start_q;
  logic                  stream_done;
  logic                  word_last;
  logic                  pbch;

  logic   [  CORE_W-1:0] core_q;
  logic   [ GROUP_W-1:0] group_q;
  logic   [ DTYPE_W-1:0] dtype_q;
  logic   [   CTX_W-1:0] ctx_q;
  logic   [NUM_RNTI-1:0] rnti_mask_q;
  logic   [     A_W-1:0] a_q;
  logic   [AL_LOG_W-1:0] al_log_q;
  logic   [     K_W-1:0] k_q;
  logic   [     E_W-1:0] e_q;
  logic   [ N_LOG_W-1:0] n_log_q;
  logic                  puncture_q;
  logic   [   CRC_W-1:0] seed_q;

  assign job.cb_ready = ready_q;
  assign accept       = job.valid && job.rr_ready && ready_q;
  assign pbch         = job.dtype == DESC_PBCH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_q      <= '0;
      group_q     <= '0;
      dtype_q     <= '0;
      ctx_q       <= '0;
      rnti_mask_q <= '0;
      a_q         <= '0;
      al_log_q    <= '0;
      k_q         <= '0;
      e_q         <= '0;
    end else if (accept) begin
      core_q      <= job.core;
      group_q     <= job.group;
      dtype_q     <= job.dtype;
      ctx_q       <= job.ctx;
      rnti_mask_q <= pbch ? PBCH_RNTI_MASK : job.rnti_mask;
      a_q         <= pbch ? A_W'(PBCH_A) : job.a;
      al_log_q    <= job.al_log;
      k_q         <= (pbch ? K_W'(PBCH_A) : K_W'(job.a)) + K_W'(CRC_W);
      e_q         <= pbch ? E_W'(PBCH_E) : E_W'(CCE_LLRS) << job.al_log;
    end
  end

  // Code length, mode and seed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_log_q    <= '0;
      puncture_q <= 1'b0;
      seed_q     <= '0;
    end else begin
      if (state_q == ST_SETUP) begin
        n_log_q    <= code_n_log(k_q, e_q);
        puncture_q <= code_puncture(k_q, e_q);
        seed_q     <= (dtype_q == DESC_PBCH) ? '0 : DCI_SEEDS[a_q];
      end
    end
  end

  // ==========================================================================
  // Streams
  // ==========================================================================

  logic                   frozen_done;
  logic [      N_MAX-1:0] frozen;
  logic                   info_valid;
  logic [CODE_ADDR_W-1:0] info_addr;
  logic [CODE_DATA_W-1:0] info_data;
  logic                   info_done;

  ksc_code_build_frozen u_frozen (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start_q),
      .k       (k_q),
      .e       (e_q),
      .n_log   (n_log_q),
      .puncture(puncture_q),
      .done    (frozen_done),
      .frozen  (frozen)
  );

  ksc_code_build_info u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_q),
      .a         (a_q),
      .word_valid(info_valid),
      .word_addr (info_addr),
      .word_data (info_data),
      .done      (info_done)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic [FROZEN_WORD_W-1:0] word_q;
  logic [FROZEN_WORD_W-1:0] word_final;

  // Done flags still hold the previous job's value while start_q is high
  assign stream_done = !start_q && frozen_done && info_done && !info_valid;
  assign word_final  = (n_log_q > N_LOG_W'(WORD_LOG)) ?
      FROZEN_WORD_W'((1 << (n_log_q - N_LOG_W'(WORD_LOG))) - 1) : '0;
  assign word_last = word_q == word_final;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ST_IDLE:   if (accept) state_next = ST_SETUP;
      ST_SETUP:  state_next = ST_STREAM;
      ST_STREAM: if (stream_done) state_next = ST_FROZEN;
      ST_FROZEN: if (word_last) state_next = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ready_q <= 1'b0;
      start_q <= 1'b0;
      word_q  <= '0;
    end else begin
      state_q <= state_next;
      ready_q <= state_next == ST_IDLE;
      start_q <= state_q == ST_SETUP;
      if (state_q == ST_FROZEN) begin
        word_q <= word_q + 1'b1;
      end else begin
        word_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Code-table writes
  // ==========================================================================

  logic                          out_valid_q;
  logic                          out_last_q;
  code_kind_e                    out_kind_q;
  logic        [CODE_ADDR_W-1:0] out_addr_q;
  logic        [CODE_DATA_W-1:0] out_data_q;
  code_param_t                   param;

  always_comb begin
    param           = '0;
    param.group     = group_q;
    param.dtype     = dtype_q;
    param.ctx       = ctx_q;
    param.n_log     = n_log_q;
    param.k         = k_q;
    param.a         = a_q;
    param.al_log    = al_log_q;
    param.rnti_mask = rnti_mask_q;
    param.crc_seed  = seed_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= start_q || info_valid || (state_q == ST_FROZEN);
      out_last_q  <= (state_q == ST_FROZEN) && word_last;
    end
  end

  // The parameter word goes out in the start cycle, two cycles before the first info word
  always_ff @(posedge clk) begin
    if (start_q) begin
      out_kind_q <= CODE_PARAM;
      out_addr_q <= '0;
      out_data_q <= CODE_DATA_W'(param);
    end else if (info_valid) begin
      out_kind_q <= CODE_INFO;
      out_addr_q <= info_addr;
      out_data_q <= info_data;
    end else begin
      out_kind_q <= CODE_FROZEN;
      out_addr_q <= CODE_ADDR_W'(word_q);
      out_data_q <= frozen[CODE_DATA_W*int'(word_q)+:CODE_DATA_W];
    end
  end

  assign code.valid = out_valid_q;
  assign code.core  = core_q;
  assign code.kind  = out_kind_q;
  assign code.addr  = out_addr_q;
  assign code.data  = out_data_q;
  assign code.last  = out_last_q;

endmodule
