// ----------------------------------------------------------------------------
// ksc_rate_recovery_stage.sv : double-buffered y staging flops
// ----------------------------------------------------------------------------

module ksc_rate_recovery_stage
  import ksc_rate_recovery_pkg::*;
(
    input  logic                                           clk,
    input  logic       [STAGE_BANKS-1:0]                   wr_en,
    input  logic                                           wr_buf,
    input  stage_row_t [STAGE_BANKS-1:0]                   wr_row,
    input  logic       [STAGE_BANKS-1:0]                   wr_acc,
    input  sum_t       [STAGE_BANKS-1:0]                   wr_value,
    input  logic                                           rd_buf,
    input  stage_row_t                                     rd_row,
    output sum_t       [STAGE_BANKS-1:0]                   rd_data,
    input  logic       [ GROUP_LLRS-1:0][STAGE_BANK_W-1:0] small_bank,
    input  logic       [ GROUP_LLRS-1:0][ SMALL_ROW_W-1:0] small_row,
    output sum_t       [ GROUP_LLRS-1:0]                   small_data
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Flops without reset. A position is read only after the intake wrote it for the same job,
  // and the drain replaces punctured and shortened positions without using their contents.
  sum_t [NUM_BUFS-1:0][STAGE_BANKS-1:0][STAGE_ROWS-1:0] mem;

  // Repeats add to the sum of their position. Two writes of one position are at least N = 32
  // positions apart, so the sum read here is never one cycle stale.
  sum_t [STAGE_BANKS-1:0] old_value;

  for (genvar b = 0; b < STAGE_BANKS; b++) begin : g_bank
    assign old_value[b] = mem[wr_buf][b][wr_row[b]];
    assign rd_data[b]   = mem[rd_buf][b][rd_row];
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < STAGE_BANKS; b++) begin
      if (wr_en[b]) begin
        mem[wr_buf][b][wr_row[b]] <= wr_acc[b] ? old_value[b] + wr_value[b] : wr_value[b];
      end
    end
  end

  // ==========================================================================
  // Small-code port
  // ==========================================================================

  for (genvar lane = 0; lane < GROUP_LLRS; lane++) begin : g_small
    assign small_data[lane] = mem[rd_buf][small_bank[lane]][STAGE_ROW_W'(small_row[lane])];
  end

endmodule
