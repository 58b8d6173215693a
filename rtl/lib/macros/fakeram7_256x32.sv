// ----------------------------------------------------------------------------
// fakeram7_256x32.sv : simulation model of the 256 x 32 RAM macro
// ----------------------------------------------------------------------------

// Written from the pin list of the platform's Liberty view. The view gives no
// read-during-write behaviour, so rd_out goes unknown after a write to keep a
// caller from relying on it. rd_out holds while ce_in is low.
module fakeram7_256x32 #(
    localparam int WORDS  = 256,
    localparam int BITS   = 32,
    localparam int ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
