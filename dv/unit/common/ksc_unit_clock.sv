// ----------------------------------------------------------------------------
// ksc_unit_clock.sv : unit testbench clock, cycle count and watchdog
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module ksc_unit_clock #(
    parameter int     HALF_PERIOD = 5,
    parameter longint MAX_CYCLES  = 1_000_000
) (
    output logic   clk,
    output longint cycle
);

  longint limit;

  initial begin
    if (!$value$plusargs("max_cycles=%d", limit)) limit = MAX_CYCLES;
    cycle = 0;
    clk   = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // A hung design under test ends the run here as a failure, so a mutant that stalls a
  // handshake is caught by the bench rather than by the wall clock.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= limit) begin
      $display("TEST FAILED: watchdog after %0d cycles", limit);
      $fatal(1, "watchdog: the test did not end within %0d cycles", limit);
    end
  end

endmodule
