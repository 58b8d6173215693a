// ----------------------------------------------------------------------------
// ksc_core_crc_chk.sv : CRC state inheritance checks
// ----------------------------------------------------------------------------

module ksc_core_crc_chk
  import ksc_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               init,
    input logic                               valid,
    input logic [LIST_SIZE-1:0][  PATH_W-1:0] parent,
    input logic [LIST_SIZE-1:0]               live,
    input logic [LIST_SIZE-1:0]               failed,
    input logic [LIST_SIZE-1:0]               failed_next,
    input logic [LIST_SIZE-1:0][NUM_RNTI-1:0] mask,
    input logic [LIST_SIZE-1:0][NUM_RNTI-1:0] mask_next,
    input logic                               all_failed
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Copies and mask shrinking
  logic inherit;

  always_comb begin
    inherit = 1'b1;
    for (int t = 0; t < LIST_SIZE; t++) begin
      if (live[t] && failed[parent[t]] && !failed_next[t]) inherit = 1'b0;
      if (live[t] && ((mask_next[t] & ~mask[parent[t]]) != '0)) inherit = 1'b0;
    end
  end

  a_inherit :
  assert property (valid |-> inherit);

  // Failure is final
  a_failed_stays :
  assert property (all_failed && !init |=> all_failed || $past(init));

endmodule
