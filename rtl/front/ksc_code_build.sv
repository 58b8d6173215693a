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
  localparam int STREAM_LANES = 8;
  localparam logic [NUM_RNTI-1:0] PBCH_RNTI_MASK = NUM_RNTI'(1);
  localparam int CUT_CYCLES = 3;
  localparam int CUT_W = $clog2(CUT_CYCLES);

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

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SETUP  = 3'd1,
    ST_STREAM = 3'd2,
    ST_FROZEN = 3'd3,
    ST_PC     = 3'd4,
    ST_CUT    = 3'd5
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
  logic                  short_crc;
  logic                  cancel_q;
  logic                  cut;
  logic                  finish;
  logic   [   CUT_W-1:0] cut_count_q;

  logic   [  CORE_W-1:0] core_q;
  logic   [ GROUP_W-1:0] group_q;
  logic   [ DTYPE_W-1:0] dtype_q;
  logic   [   CTX_W-1:0] ctx_q;
  logic   [NUM_RNTI-1:0] rnti_mask_q;
  logic   [     A_W-1:0] a_q;
  logic   [AL_LOG_W-1:0] al_log_q;
  logic   [     K_W-1:0] k_q;
  logic   [UCI_ER_W-1:0] e_q;
  logic                  uci_q;
  logic                  list16_q;
  logic                  crc11_q;
  logic                  parity_q;
  logic   [ N_LOG_W-1:0] n_log_q;
  logic                  puncture_q;
  logic                  weight_min_q;
  logic   [     K_W-1:0] count_q;
  logic   [   CRC_W-1:0] seed_q;

  assign job.cb_ready = ready_q;
  assign accept       = job.valid && job.rr_ready && ready_q;
  assign pbch         = job.dtype == DESC_PBCH;
  assign short_crc    = job.uci_a <= UCI_A_W'(UCI_A_PC_MAX);

  // A UCI segment takes CRC6 and three parity-check bits up to 19 payload bits, else CRC11
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_q      <= '0;
      group_q     <= '0;
      ctx_q       <= '0;
      uci_q       <= 1'b0;
      list16_q    <= 1'b0;
      dtype_q     <= '0;
      rnti_mask_q <= '0;
      a_q         <= '0;
      al_log_q    <= '0;
      k_q         <= '0;
      e_q         <= '0;
      crc11_q     <= 1'b0;
      parity_q    <= 1'b0;
    end else if (accept) begin
      core_q   <= job.core;
      group_q  <= job.group;
      ctx_q    <= job.ctx;
      uci_q    <= job.uci;
      list16_q <= job.list16;
      if (job.uci) begin
        dtype_q     <= DESC_UCI;
        rnti_mask_q <= '0;
        a_q         <= '0;
        al_log_q    <= '0;
        k_q         <= K_W'(job.uci_a) + (short_crc ? K_W'(CRC6_W) : K_W'(CRC11_W));
        e_q         <= job.uci_e;
        crc11_q     <= !short_crc;
        parity_q    <= short_crc;
      end else begin
        dtype_q     <= job.dtype;
        rnti_mask_q <= pbch ? PBCH_RNTI_MASK : job.rnti_mask;
        a_q         <= pbch ? A_W'(PBCH_A) : job.a;
        al_log_q    <= job.al_log;
        k_q         <= (pbch ? K_W'(PBCH_A) : K_W'(job.a)) + K_W'(CRC_W);
        e_q         <= pbch ? UCI_ER_W'(PBCH_E) : UCI_ER_W'(CCE_LLRS) << job.al_log;
        crc11_q     <= 1'b0;
        parity_q    <= 1'b0;
      end
    end
  end

  // Row-weight rule E - K + 3 > 192 without a subtraction
  logic [CODE_SELECT_W-1:0] weight_lhs;
  logic [CODE_SELECT_W-1:0] weight_rhs;

  assign weight_lhs = CODE_SELECT_W'(e_q) + CODE_SELECT_W'(UCI_PC_BITS);
  assign weight_rhs = CODE_SELECT_W'(k_q) + CODE_SELECT_W'(UCI_PC_WM_LIMIT);

  // Code length, mode, parity checks and seed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_log_q      <= '0;
      puncture_q   <= 1'b0;
      weight_min_q <= 1'b0;
      count_q      <= '0;
      seed_q       <= '0;
    end else if (state_q == ST_SETUP) begin
      n_log_q      <= code_n_log(k_q, e_q, uci_q);
      puncture_q   <= code_puncture(k_q, e_q);
      weight_min_q <= parity_q && (weight_lhs > weight_rhs);
      count_q      <= k_q + (parity_q ? K_W'(UCI_PC_BITS) : '0);
      seed_q       <= (uci_q || (dtype_q == DESC_PBCH)) ? '0 : DCI_SEEDS[a_q];
    end
  end

  // ==========================================================================
  // Streams
  // ==========================================================================

  logic                               frozen_done;
  logic [       N_MAX-1:0]            frozen;
  logic                               pick_valid;
  logic                               pick_last;
  logic [STREAM_LANES-1:0]            pick;
  logic [STREAM_LANES-1:0][  K_W-1:0] pick_left;
  logic [STREAM_LANES-1:0][POS_W-1:0] pick_pos;
  logic                               pc_done;
  logic [ UCI_PC_BITS-1:0]            pc_valid;
  logic [ UCI_PC_BITS-1:0][POS_W-1:0] pc_pos;
  logic                               info_valid;
  logic [ CODE_ADDR_W-1:0]            info_addr;
  logic [ CODE_DATA_W-1:0]            info_data;
  logic                               info_done;

  ksc_code_build_frozen #(
      .STREAM_LANES(STREAM_LANES)
  ) u_frozen (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_q),
      .stop      (cut),
      .count     (count_q),
      .e         (e_q),
      .n_log     (n_log_q),
      .puncture  (puncture_q),
      .done      (frozen_done),
      .frozen    (frozen),
      .pick_valid(pick_valid),
      .pick_last (pick_last),
      .pick      (pick),
      .pick_left (pick_left),
      .pick_pos  (pick_pos)
  );

  ksc_code_build_pc #(
      .STREAM_LANES(STREAM_LANES)
  ) u_pc (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_q),
      .parity    (parity_q),
      .weight_min(weight_min_q),
      .pick_valid(pick_valid),
      .pick_last (pick_last),
      .pick      (pick),
      .pick_left (pick_left),
      .pick_pos  (pick_pos),
      .done      (pc_done),
      .pc_valid  (pc_valid),
      .pc_pos    (pc_pos)
  );

  // A UCI code has no info words
  ksc_code_build_info u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_q && !uci_q),
      .stop      (cut),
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
  assign stream_done = !start_q && frozen_done && (uci_q ? pc_done : (info_done && !info_valid));
  assign word_final  = (n_log_q > N_LOG_W'(WORD_LOG)) ?
      FROZEN_WORD_W'((1 << (n_log_q - N_LOG_W'(WORD_LOG))) - 1) : '0;
  assign word_last = word_q == word_final;

  // Cancelled job
  // A job whose group is cancelled stops its streams and ends with one frozen word marked last,
  // so the core can drop the group without waiting for the build. The word waits until the
  // beats still in flight have settled, because the next start must not meet them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else begin
      cancel_q <= job.cancel[group_q];
    end
  end

  assign finish = word_last && (((state_q == ST_FROZEN) && !uci_q) || (state_q == ST_PC));
  assign cut = cancel_q && !start_q && !finish && (state_q inside {ST_STREAM, ST_FROZEN, ST_PC});

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ST_IDLE:   if (accept) state_next = ST_SETUP;
      ST_SETUP:  state_next = ST_STREAM;
      ST_STREAM: if (stream_done) state_next = ST_FROZEN;
      ST_FROZEN: if (word_last) state_next = uci_q ? ST_PC : ST_IDLE;
      ST_PC:     if (word_last) state_next = ST_IDLE;
      ST_CUT:    if (cut_count_q == '0) state_next = ST_IDLE;
      default:   state_next = ST_IDLE;
    endcase
    if (cut) state_next = ST_CUT;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      ready_q     <= 1'b0;
      start_q     <= 1'b0;
      word_q      <= '0;
      cut_count_q <= '0;
    end else begin
      state_q <= state_next;
      ready_q <= state_next == ST_IDLE;
      start_q <= state_q == ST_SETUP;
      if ((state_q == ST_FROZEN || state_q == ST_PC) && !word_last && !cut) begin
        word_q <= word_q + 1'b1;
      end else begin
        word_q <= '0;
      end
      if (cut) begin
        cut_count_q <= CUT_W'(CUT_CYCLES - 1);
      end else if (cut_count_q != '0) begin
        cut_count_q <= cut_count_q - 1'b1;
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
  logic        [CODE_DATA_W-1:0] pc_word;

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
    param.uci       = uci_q;
    param.list16    = list16_q;
    param.crc11     = crc11_q;
  end

  always_comb begin
    pc_word = '0;
    for (int place = 0; place < UCI_PC_BITS; place++) begin
      if (pc_valid[place] && (pc_pos[place][POS_W-1:WORD_LOG] == word_q)) begin
        pc_word[pc_pos[place][WORD_LOG-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= start_q || (info_valid && (state_q == ST_STREAM) && !cut) ||
          (((state_q == ST_FROZEN) || (state_q == ST_PC)) && !cut) ||
          ((state_q == ST_CUT) && (cut_count_q == '0));
      out_last_q <= finish || ((state_q == ST_CUT) && (cut_count_q == '0));
    end
  end

  // The parameter word goes out in the start cycle, two cycles before the first info word
  always_ff @(posedge clk) begin
    if (start_q) begin
      out_kind_q <= CODE_PARAM;
      out_addr_q <= '0;
      out_data_q <= CODE_DATA_W'(param);
    end else if (state_q == ST_CUT) begin
      out_kind_q <= CODE_FROZEN;
      out_addr_q <= '0;
      out_data_q <= '1;
    end else if (info_valid) begin
      out_kind_q <= CODE_INFO;
      out_addr_q <= info_addr;
      out_data_q <= info_data;
    end else if (state_q == ST_PC) begin
      out_kind_q <= CODE_PC;
      out_addr_q <= CODE_ADDR_W'(word_q);
      out_data_q <= pc_word;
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
