// ----------------------------------------------------------------------------
// ksc_code_build_beat.sv : table-read beat counter of code construction
// ----------------------------------------------------------------------------

module ksc_code_build_beat #(
    parameter  int BEATS  = 64,
    localparam int BEAT_W = $clog2(BEATS)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic              stop,
    input  logic              half,
    output logic              issue,
    output logic [BEAT_W-1:0] beat,
    output logic              last
);

  logic              issue_q;
  logic              half_q;
  logic [BEAT_W-1:0] beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      half_q  <= 1'b0;
      beat_q  <= '0;
    end else if (start) begin
      issue_q <= 1'b1;
      half_q  <= half;
      beat_q  <= '0;
    end else if (stop) begin
      issue_q <= 1'b0;
    end else if (issue_q) begin
      beat_q <= beat_q + 1'b1;
      if (beat_q == BEAT_W'(BEATS - 1)) begin
        issue_q <= 1'b0;
      end
      if (half_q && (beat_q == BEAT_W'(BEATS / 2 - 1))) begin
        issue_q <= 1'b0;
      end
    end
  end

  assign issue = issue_q;
  assign beat = beat_q;
  assign last  = issue_q && (half_q ? (beat_q == BEAT_W'(BEATS / 2 - 1)) :
                                      (beat_q == BEAT_W'(BEATS - 1)));

endmodule
