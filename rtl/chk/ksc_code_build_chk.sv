// ----------------------------------------------------------------------------
// ksc_code_build_chk.sv : assertions on code construction
// ----------------------------------------------------------------------------

module ksc_code_build_chk
  import ksc_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         job_valid,
    input logic                         job_rr_ready,
    input logic                         job_cb_ready,
    input logic       [     CORE_W-1:0] job_core,
    input logic       [    GROUP_W-1:0] job_group,
    input logic       [TABLE_DEPTH-1:0] job_cancel,
    input logic       [            1:0] job_dtype,
    input logic       [   AL_LOG_W-1:0] job_al_log,
    input logic       [        A_W-1:0] job_a,
    input logic                         job_uci,
    input logic                         job_list16,
    input logic       [    UCI_A_W-1:0] job_uci_a,
    input logic       [   UCI_ER_W-1:0] job_uci_e,
    input logic                         code_valid,
    input logic       [     CORE_W-1:0] code_core,
    input code_kind_e                   code_kind,
    input logic       [            7:0] code_addr,
    input logic       [CODE_DATA_W-1:0] code_data,
    input logic                         code_last
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // A UCI code of N = 1,024 streams 128 beats and writes 16 words after the parameter word
  localparam int LATENCY_MAX = 100;
  localparam int LATENCY_UCI_MAX = 160;
  // A cancelled job ends within this many cycles of its acceptance or its cancel
  localparam int CUT_LIMIT = 8;
  localparam int COUNT_W = 8;
  localparam int WORD_LOG = $clog2(CODE_DATA_W);
  localparam int INFO_ADDR_W = $clog2(INFO_WORDS);
  localparam int FROZEN_ADDR_W = $clog2(CODE_FROZEN_WORDS);
  localparam int POSITION_W = POS_W + 1;
  localparam int FROZEN_COUNT_W = FROZEN_ADDR_W + 1;

  // ==========================================================================
  // Job tracking
  // ==========================================================================

  // A job ends with its last write, and the next may be accepted in that same cycle
  logic                                accept;
  logic                                ending;
  logic                                busy_q;
  logic        [           CORE_W-1:0] core_q;
  logic        [          COUNT_W-1:0] age_q;
  logic                                param_seen_q;
  code_param_t                         param_q;
  logic        [CODE_FROZEN_WORDS-1:0] frozen_seen_q;
  logic        [       INFO_WORDS-1:0] info_seen_q;
  logic        [            N_MAX-1:0] frozen_q;
  logic                                param_seen_now;
  code_param_t                         param_now;
  logic        [CODE_FROZEN_WORDS-1:0] frozen_seen_now;
  logic        [       INFO_WORDS-1:0] info_seen_now;
  logic        [            N_MAX-1:0] frozen_now;
  logic        [            K_MAX-1:0] index_seen_q;
  logic        [            K_MAX-1:0] index_seen_now;
  logic        [CODE_FROZEN_WORDS-1:0] pc_seen_q;
  logic        [CODE_FROZEN_WORDS-1:0] pc_seen_now;
  logic        [            N_MAX-1:0] pc_q;
  logic        [            N_MAX-1:0] pc_now;
  logic                                uci_q;
  logic                                list16_q;
  logic        [              K_W-1:0] uci_k_q;
  logic                                uci_crc11_q;
  logic        [              K_W-1:0] uci_pc_q;
  logic        [          GROUP_W-1:0] group_q;
  logic                                cancel_seen_q;
  logic                                cancelled;
  logic        [          COUNT_W-1:0] cancel_age_q;

  assign accept = job_valid && job_rr_ready && job_cb_ready;
  assign ending = code_valid && code_last;

  // A cancelled job may end early with any last word, so the table checks below hold only for
  // a job whose cancel was never seen
  assign cancelled = busy_q && (cancel_seen_q || job_cancel[group_q]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_seen_q <= 1'b0;
      cancel_age_q  <= '0;
    end else if (accept) begin
      cancel_seen_q <= 1'b0;
      cancel_age_q  <= '0;
    end else if (cancelled) begin
      cancel_seen_q <= 1'b1;
      cancel_age_q  <= cancel_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      age_q         <= '0;
      param_seen_q  <= 1'b0;
      frozen_seen_q <= '0;
      info_seen_q   <= '0;
      index_seen_q  <= '0;
      pc_seen_q     <= '0;
    end else begin
      if (busy_q) begin
        age_q <= age_q + 1'b1;
      end
      param_seen_q  <= param_seen_now;
      frozen_seen_q <= frozen_seen_now;
      info_seen_q   <= info_seen_now;
      index_seen_q  <= index_seen_now;
      pc_seen_q     <= pc_seen_now;
      if (ending) begin
        busy_q <= 1'b0;
      end
      if (accept) begin
        busy_q        <= 1'b1;
        age_q         <= '0;
        param_seen_q  <= 1'b0;
        frozen_seen_q <= '0;
        info_seen_q   <= '0;
        index_seen_q  <= '0;
        pc_seen_q     <= '0;
      end
    end
  end

  // CRC6 and three parity-check bits up to 19 payload bits, else CRC11
  logic job_crc11;

  assign job_crc11 = job_uci_a > UCI_A_W'(UCI_A_PC_MAX);

  always_ff @(posedge clk) begin
    if (accept) begin
      core_q      <= job_core;
      group_q     <= job_group;
      uci_q       <= job_uci;
      list16_q    <= job_list16;
      uci_crc11_q <= job_crc11;
      uci_k_q     <= K_W'(job_uci_a) + (job_crc11 ? K_W'(CRC11_W) : K_W'(CRC6_W));
      uci_pc_q    <= job_crc11 ? '0 : K_W'(UCI_PC_BITS);
    end
    param_q  <= param_now;
    frozen_q <= frozen_now;
    pc_q     <= pc_now;
  end

  // ==========================================================================
  // Tallies including the current write
  // ==========================================================================

  logic [       N_LOG_W-1:0] n_log;
  logic [    POSITION_W-1:0] code_length;
  logic [    POSITION_W-1:0] info_positions;
  logic [    POSITION_W-1:0] pc_positions;
  logic [    POSITION_W-1:0] pc_written;
  logic                      pc_frozen;
  logic                      high_frozen;
  logic [FROZEN_COUNT_W-1:0] frozen_words;
  logic [    INFO_WORDS-1:0] info_expected;

  always_comb begin
    param_seen_now  = param_seen_q;
    param_now       = param_q;
    frozen_seen_now = frozen_seen_q;
    frozen_now      = frozen_q;
    info_seen_now   = info_seen_q;
    pc_seen_now     = pc_seen_q;
    pc_now          = pc_q;
    if (code_valid) begin
      unique case (code_kind)
        CODE_PARAM: begin
          param_seen_now = 1'b1;
          param_now      = code_param_t'(code_data[$bits(code_param_t)-1:0]);
        end
        CODE_FROZEN: begin
          frozen_seen_now[code_addr[FROZEN_ADDR_W-1:0]]                           = 1'b1;
          frozen_now[CODE_DATA_W*int'(code_addr[FROZEN_ADDR_W-1:0])+:CODE_DATA_W] = code_data;
        end
        CODE_INFO: info_seen_now[code_addr[INFO_ADDR_W-1:0]] = 1'b1;
        CODE_PC: begin
          pc_seen_now[code_addr[FROZEN_ADDR_W-1:0]]                           = 1'b1;
          pc_now[CODE_DATA_W*int'(code_addr[FROZEN_ADDR_W-1:0])+:CODE_DATA_W] = code_data;
        end
        default:   ;
      endcase
    end
  end

  always_comb begin
    n_log          = param_now.n_log;
    code_length    = POSITION_W'(1) << n_log;
    frozen_words   = FROZEN_COUNT_W'((code_length + POSITION_W'(CODE_DATA_W - 1)) >> WORD_LOG);
    info_positions = '0;
    pc_positions   = '0;
    pc_written     = '0;
    pc_frozen      = 1'b0;
    high_frozen    = 1'b1;
    for (int p = 0; p < N_MAX; p++) begin
      if (POSITION_W'(p) < code_length) begin
        info_positions = info_positions + POSITION_W'(!frozen_now[p]);
        pc_positions   = pc_positions + POSITION_W'(pc_now[p]);
        pc_frozen      = pc_frozen || (pc_now[p] && frozen_now[p]);
      end else if (p < CODE_DATA_W * int'(frozen_words)) begin
        high_frozen = high_frozen && frozen_now[p];
      end
      if (p < CODE_DATA_W * int'(frozen_words)) begin
        pc_written = pc_written + POSITION_W'(pc_now[p]);
      end
    end
    info_expected = '0;
    for (int w = 0; w < INFO_WORDS; w++) begin
      info_expected[w] = INFO_PER_WORD * w < int'(param_now.k);
    end
  end

  // ==========================================================================
  // Reset and handshake
  // ==========================================================================

  // Quiet through reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !job_cb_ready && !code_valid);

  a_no_accept_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && !ending |-> !job_cb_ready);

  a_write_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid |-> busy_q);

  a_write_core :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid |-> code_core == core_q);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   busy_q |-> age_q < COUNT_W'(uci_q ? LATENCY_UCI_MAX : LATENCY_MAX));

  a_cut_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cancelled |-> cancel_age_q < COUNT_W'(CUT_LIMIT));

  // ==========================================================================
  // Job legality
  // ==========================================================================

  a_job_dtype :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept |-> job_uci ? job_dtype == DESC_UCI : job_dtype inside {DESC_DCI, DESC_PBCH});

  // K <= 1,023 and K + n_PC <= E_r <= 8,192
  a_job_uci :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept && job_uci |->
                   job_uci_a >= UCI_A_W'(UCI_A_MIN) &&
                   job_uci_a <= UCI_A_W'(UCI_K_MAX - CRC11_W) &&
                   job_uci_e <= UCI_ER_W'(UCI_ER_MAX) &&
                   (UCI_ER_W'(job_uci_a) + ((job_uci_a > UCI_A_W'(UCI_A_PC_MAX)) ?
                    UCI_ER_W'(CRC11_W) : UCI_ER_W'(CRC6_W + UCI_PC_BITS))) <= job_uci_e);

  a_job_dci :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept && !job_uci && job_dtype == DESC_DCI |->
                   job_a >= A_W'(A_MIN) && job_a <= A_W'(A_MAX) &&
                   job_al_log <= AL_LOG_W'(AL_LOG_MAX) &&
                   (E_W'(job_a) + E_W'(CRC_W)) <= (E_W'(CCE_LLRS) << job_al_log));

  // ==========================================================================
  // Info entries
  // ==========================================================================

  // Roles below K, zeros above
  logic entries_ok;

  always_comb begin
    info_entry_t entry;
    int          position;
    entries_ok     = 1'b1;
    index_seen_now = index_seen_q;
    if (code_valid && (code_kind == CODE_INFO)) begin
      for (int slot = 0; slot < INFO_PER_WORD; slot++) begin
        entry    = code_data[INFO_ENTRY_W*slot+:INFO_ENTRY_W];
        position = INFO_PER_WORD * int'(code_addr) + slot;
        if (position < int'(param_now.k)) begin
          if ((entry.index >= param_now.k) || index_seen_now[entry.index] ||
              (entry.is_crc != (entry.index >= K_W'(param_now.a))) ||
              (entry.is_crc && (entry.value != CRC_W'(entry.index - K_W'(param_now.a))))) begin
            entries_ok = 1'b0;
          end
          if (entry.index < K_W'(K_MAX)) index_seen_now[entry.index] = 1'b1;
        end else if (entry != '0) begin
          entries_ok = 1'b0;
        end
      end
    end
  end

  a_info_after_param :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_INFO |-> param_seen_q);

  a_info_entries :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok);

  a_end_info_indices :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending && !cancelled && !uci_q |->
                   index_seen_now == K_MAX'((K_MAX + 1)'(1) << param_now.k) - K_MAX'(1));

  // ==========================================================================
  // Write count and addresses
  // ==========================================================================

  a_param_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_PARAM |-> !param_seen_q && code_addr == '0);

  a_frozen_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_FROZEN && !cancelled |->
                   code_addr < 8'(CODE_FROZEN_WORDS) &&
                   !frozen_seen_q[code_addr[FROZEN_ADDR_W-1:0]]);

  a_info_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_INFO |->
                   code_addr < 8'(INFO_WORDS) &&
                   !info_seen_q[code_addr[INFO_ADDR_W-1:0]]);

  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid |-> uci_q ? code_kind inside {CODE_PARAM, CODE_FROZEN, CODE_PC} :
                   code_kind inside {CODE_PARAM, CODE_FROZEN, CODE_INFO});

  a_frozen_after_param :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_FROZEN |-> param_seen_q);

  a_pc_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_PC |->
                   code_addr < 8'(CODE_FROZEN_WORDS) &&
                   !pc_seen_q[code_addr[FROZEN_ADDR_W-1:0]]);

  a_pc_after_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_PC |->
                   frozen_seen_q == CODE_FROZEN_WORDS'((1 << frozen_words) - 1));

  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) code_last |-> code_valid);

  a_end_param :
  assert property (@(posedge clk) disable iff (!rst_n) ending |-> param_seen_now);

  a_end_frozen_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending && !cancelled |->
                   frozen_seen_now == CODE_FROZEN_WORDS'((1 << frozen_words) - 1));

  a_end_pc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending && !cancelled |-> pc_seen_now == (uci_q ?
                   CODE_FROZEN_WORDS'((1 << frozen_words) - 1) : '0));

  a_end_info_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending && !cancelled |-> info_seen_now == (uci_q ? '0 : info_expected));

  // ==========================================================================
  // Frozen set
  // ==========================================================================

  // |Q_I| = K + n_PC, with n_PC = 0 outside UCI
  a_end_info_positions :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending && !cancelled |-> info_positions == POSITION_W'(param_now.k) +
                   (uci_q ? POSITION_W'(uci_pc_q) : '0));

  a_end_high_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) ending && !cancelled |-> high_frozen);

  // The list size travels with the job to the core, also for a cancelled job
  a_param_list :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_PARAM |-> param_now.list16 == list16_q);

  a_param_k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending && !cancelled && !uci_q |-> param_now.k == param_now.a + K_W'(CRC_W) &&
                   !param_now.uci && !param_now.crc11 &&
                   param_now.n_log >= N_LOG_W'(N_LOG_MIN) &&
                   param_now.n_log <= N_LOG_W'(N_LOG_DCI_MAX));

  // ==========================================================================
  // UCI code
  // ==========================================================================

  a_uci_param :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending && !cancelled && uci_q |-> param_now.uci && param_now.dtype == DESC_UCI &&
                   param_now.crc11 == uci_crc11_q && param_now.k == uci_k_q &&
                   param_now.a == '0 && param_now.rnti_mask == '0 && param_now.crc_seed == '0 &&
                   param_now.al_log == '0 && param_now.n_log >= N_LOG_W'(N_LOG_MIN) &&
                   param_now.n_log <= N_LOG_W'(N_LOG_MAX));

  a_uci_pc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending && !cancelled && uci_q |-> pc_positions == POSITION_W'(uci_pc_q) &&
                   pc_written == POSITION_W'(uci_pc_q));

  a_uci_pc_not_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) ending && !cancelled && uci_q |-> !pc_frozen);

endmodule
