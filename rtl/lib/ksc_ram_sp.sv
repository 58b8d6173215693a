// ----------------------------------------------------------------------------
// ksc_ram_sp.sv : single-port RAM wrapper
// ----------------------------------------------------------------------------

module ksc_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ==========================================================================
  // Behavioural model
  // ==========================================================================

  // The array has no initial value, so a word never written reads as X, or as the random
  // start state of a two-state run, as a macro would. A write leaves rdata unchanged.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
