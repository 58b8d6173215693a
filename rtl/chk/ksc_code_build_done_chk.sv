// ----------------------------------------------------------------------------
// ksc_code_build_done_chk.sv : done flags of the code-construction streams
// ----------------------------------------------------------------------------

module ksc_code_build_done_chk
  import ksc_pkg::*;
  import ksc_tables_pkg::*;
#(
    parameter int STREAM_LANES = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               frozen_start,
    input logic [N_LOG_W-1:0] frozen_n_log,
    input logic               pick_valid,
    input logic               pick_last,
    input logic               frozen_done,
    input logic               info_start,
    input logic [    A_W-1:0] info_a,
    input logic               info_valid,
    input logic               info_done
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int BEATS_LONG = RELIABILITY_1024_LEN / STREAM_LANES;
  localparam int BEATS_SHORT = RELIABILITY_LEN / STREAM_LANES;
  localparam int BEAT_COUNT_W = $clog2(BEATS_LONG + 1);
  localparam int WORD_COUNT_W = $clog2(INFO_WORDS + 1);

  // ==========================================================================
  // Frozen stream
  // ==========================================================================

  // N = 1,024 reads the 1,024-entry sequence, every shorter code the 512-entry one
  logic [BEAT_COUNT_W-1:0] frozen_beats_q;
  logic [BEAT_COUNT_W-1:0] frozen_length_q;
  logic                    frozen_expect_q;
  logic                    frozen_long;

  assign frozen_long = frozen_n_log == N_LOG_W'(N_LOG_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen_beats_q  <= '0;
      frozen_length_q <= '0;
      frozen_expect_q <= 1'b0;
    end else if (frozen_start) begin
      frozen_beats_q  <= '0;
      frozen_length_q <= frozen_long ? BEAT_COUNT_W'(BEATS_LONG) : BEAT_COUNT_W'(BEATS_SHORT);
      frozen_expect_q <= 1'b0;
    end else if (pick_valid) begin
      frozen_beats_q <= frozen_beats_q + 1'b1;
      if (pick_last) begin
        frozen_expect_q <= 1'b1;
      end
    end
  end

  // A cut stream can end without its last beat, and its done then stays low
  a_frozen_beat_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid |-> frozen_beats_q < frozen_length_q);

  a_frozen_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid |-> pick_last == (frozen_beats_q == frozen_length_q - 1'b1));

  a_frozen_done_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) frozen_done == frozen_expect_q);

  // ==========================================================================
  // Info stream
  // ==========================================================================

  // A job of K = A + 24 bits has ceil(K / 3) info words
  logic [WORD_COUNT_W-1:0] info_words_q;
  logic [WORD_COUNT_W-1:0] info_words_now;
  logic [         K_W-1:0] info_k_q;
  logic                    info_started_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_words_q   <= '0;
      info_k_q       <= '0;
      info_started_q <= 1'b0;
    end else if (info_start) begin
      info_words_q   <= '0;
      info_k_q       <= K_W'(info_a) + K_W'(CRC_W);
      info_started_q <= 1'b1;
    end else if (info_valid) begin
      info_words_q <= info_words_q + 1'b1;
    end
  end

  assign info_words_now = info_words_q + WORD_COUNT_W'(info_valid);

  a_info_word_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                   info_valid |-> info_started_q &&
                   (int'(info_words_q) * INFO_PER_WORD < int'(info_k_q)));

  // Done can come after the last word, when the last beats keep no entry
  a_info_done_after_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   info_done |-> info_started_q &&
                   (int'(info_words_now) * INFO_PER_WORD >= int'(info_k_q)));

endmodule
