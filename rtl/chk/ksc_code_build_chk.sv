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
    input logic       [            1:0] job_dtype,
    input logic       [   AL_LOG_W-1:0] job_al_log,
    input logic       [        A_W-1:0] job_a,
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

  localparam int LATENCY_MAX = 100;
  localparam int COUNT_W = 8;
  localparam int WORD_LOG = $clog2(CODE_DATA_W);
  localparam int INFO_ADDR_W = $clog2(INFO_WORDS);
  localparam int FROZEN_ADDR_W = $clog2(CODE_FROZEN_WORDS);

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

  assign accept = job_valid && job_rr_ready && job_cb_ready;
  assign ending = code_valid && code_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      age_q         <= '0;
      param_seen_q  <= 1'b0;
      frozen_seen_q <= '0;
      info_seen_q   <= '0;
      index_seen_q  <= '0;
    end else begin
      if (busy_q) begin
        age_q <= age_q + 1'b1;
      end
      param_seen_q  <= param_seen_now;
      frozen_seen_q <= frozen_seen_now;
      info_seen_q   <= info_seen_now;
      index_seen_q  <= index_seen_now;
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
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      core_q <= job_core;
    end
    param_q  <= param_now;
    frozen_q <= frozen_now;
  end

  // ==========================================================================
  // Tallies including the current write
  // ==========================================================================

  logic [   N_LOG_W-1:0] n_log;
  logic [           9:0] code_length;
  logic [           9:0] info_positions;
  logic                  high_frozen;
  logic [           2:0] frozen_words;
  logic [INFO_WORDS-1:0] info_expected;

  always_comb begin
    param_seen_now  = param_seen_q;
    param_now       = param_q;
    frozen_seen_now = frozen_seen_q;
    frozen_now      = frozen_q;
    info_seen_now   = info_seen_q;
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
        default:   ;
      endcase
    end
  end

  always_comb begin
    n_log          = param_now.n_log;
    code_length    = 10'(1) << n_log;
    frozen_words   = (n_log > N_LOG_W'(WORD_LOG)) ? 3'(1 << (n_log - N_LOG_W'(WORD_LOG))) : 3'd1;
    info_positions = '0;
    high_frozen    = 1'b1;
    for (int p = 0; p < N_MAX; p++) begin
      if (10'(p) < code_length) begin
        info_positions = info_positions + 10'(!frozen_now[p]);
      end else if (p < CODE_DATA_W * int'(frozen_words)) begin
        high_frozen = high_frozen && frozen_now[p];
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
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> age_q < COUNT_W'(LATENCY_MAX));

  // ==========================================================================
  // Job legality
  // ==========================================================================

  a_job_dtype :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept |-> job_dtype inside {DESC_DCI, DESC_PBCH});

  a_job_dci :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept && job_dtype == DESC_DCI |->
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
                   ending |-> index_seen_now == K_MAX'((K_MAX + 1)'(1) << param_now.k) - K_MAX'(1));

  // ==========================================================================
  // Write count and addresses
  // ==========================================================================

  a_param_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_PARAM |-> !param_seen_q && code_addr == '0);

  a_frozen_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_FROZEN |->
                   code_addr < 8'(CODE_FROZEN_WORDS) &&
                   !frozen_seen_q[code_addr[FROZEN_ADDR_W-1:0]]);

  a_info_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid && code_kind == CODE_INFO |->
                   code_addr < 8'(INFO_WORDS) &&
                   !info_seen_q[code_addr[INFO_ADDR_W-1:0]]);

  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_valid |-> code_kind inside {CODE_PARAM, CODE_FROZEN, CODE_INFO});

  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) code_last |-> code_valid);

  a_end_param :
  assert property (@(posedge clk) disable iff (!rst_n) ending |-> param_seen_now);

  a_end_frozen_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending |-> frozen_seen_now == CODE_FROZEN_WORDS'((1 << frozen_words) - 1));

  a_end_info_count :
  assert property (@(posedge clk) disable iff (!rst_n) ending |-> info_seen_now == info_expected);

  // ==========================================================================
  // Frozen set
  // ==========================================================================

  a_end_info_positions :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending |-> info_positions == 10'(param_now.k));

  a_end_high_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) ending |-> high_frozen);

  a_param_k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ending |-> param_now.k == param_now.a + K_W'(CRC_W) &&
                   param_now.n_log >= N_LOG_W'(N_LOG_MIN) && param_now.n_log <= N_LOG_W'(N_LOG_MAX));

endmodule
