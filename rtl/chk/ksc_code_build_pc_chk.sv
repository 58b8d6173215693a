// ----------------------------------------------------------------------------
// ksc_code_build_pc_chk.sv : parity-check placement handshake checks
// ----------------------------------------------------------------------------

module ksc_code_build_pc_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic lane_valid_q,
    input logic beat_valid_q,
    input logic beat_last_q,
    input logic done
);

  // ==========================================================================
  // Beat pipeline
  // ==========================================================================

  // A beat follows its lane register by one cycle, and none is left over from reset
  logic beat_expect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_expect_q <= 1'b0;
    end else begin
      beat_expect_q <= lane_valid_q;
    end
  end

  a_beat_follows_lane :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_q == beat_expect_q);

  // ==========================================================================
  // Done of a job
  // ==========================================================================

  // done holds from the job's last beat until the next start, and is low from reset until then
  logic done_expect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_expect_q <= 1'b0;
    end else if (start) begin
      done_expect_q <= 1'b0;
    end else if (beat_valid_q) begin
      done_expect_q <= beat_last_q;
    end
  end

  a_done_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) done == done_expect_q);

endmodule
