// ----------------------------------------------------------------------------
// ksc_code_build_start_chk.sv : stream starts seen since reset
// ----------------------------------------------------------------------------

module ksc_code_build_start_chk (
    input logic clk,
    input logic rst_n,
    input logic idle,
    input logic setup,
    input logic start,
    input logic ready,
    input logic uci,
    input logic frozen_done,
    input logic info_start,
    input logic info_done
);

  // Starts since reset
  logic frozen_started_q;
  logic info_started_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen_started_q <= 1'b0;
      info_started_q   <= 1'b0;
    end else begin
      if (start) frozen_started_q <= 1'b1;
      if (info_start) info_started_q <= 1'b1;
    end
  end

  // Done flags as the sequencer may read them, matched by name in the equivalence proofs
  logic frozen_done_seen;
  logic info_done_seen;

  assign frozen_done_seen = frozen_started_q && frozen_done;
  assign info_done_seen   = info_started_q && info_done;

  // Each stream has started before the sequencer can read its done. The invariants are proved
  // on their own first, and the equivalence proofs then take them as assumptions.
`ifdef START_CHK_ASSUME
  always_comb begin
    assume (!ready || idle);
    assume (frozen_started_q || idle || setup || start);
    assume (info_started_q || idle || setup || start || uci);
  end
`else
  always_comb begin
    assert (!ready || idle);
    assert (frozen_started_q || idle || setup || start);
    assert (info_started_q || idle || setup || start || uci);
  end
`endif

endmodule

bind ksc_code_build ksc_code_build_start_chk u_start_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .idle       (state_q == ST_IDLE),
    .setup      (state_q == ST_SETUP),
    .start      (start_q),
    .ready      (ready_q),
    .uci        (uci_q),
    .frozen_done(frozen_done),
    .info_start (start_q && !uci_q),
    .info_done  (info_done)
);
