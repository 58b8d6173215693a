// ----------------------------------------------------------------------------
// ksc_rate_recovery_stage.sv : double-buffered y staging flops
// ----------------------------------------------------------------------------

module ksc_rate_recovery_stage
  import ksc_rate_recovery_pkg::*;
(
    input  logic                  clk,
    input  logic      [SLOTS-1:0] wr_en,
    input  logic                  wr_buf,
    input  quad_idx_t [SLOTS-1:0] wr_quad,
    input  quad_t     [SLOTS-1:0] wr_data,
    input  logic                  acc_buf,
    input  quad_idx_t [SLOTS-1:0] acc_quad,
    output quad_t     [SLOTS-1:0] acc_data,
    input  logic                  drain_buf,
    input  quad_idx_t [SLOTS-1:0] drain_quad,
    output quad_t     [SLOTS-1:0] drain_data
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Flops without reset. A quad is used only after the intake wrote it for the same job, and
  // the drain replaces punctured and shortened quads without using their contents.
  quad_t [NUM_BUFS-1:0][STAGE_QUADS-1:0] mem;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      for (int q = 0; q < STAGE_QUADS; q++) begin
        if (wr_en[0] && (wr_buf == 1'(b)) && (wr_quad[0] == QUAD_IDX_W'(q))) begin
          mem[b][q] <= wr_data[0];
        end else if (wr_en[1] && (wr_buf == 1'(b)) && (wr_quad[1] == QUAD_IDX_W'(q))) begin
          mem[b][q] <= wr_data[1];
        end
      end
    end
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_read
    assign acc_data[slot]   = mem[acc_buf][acc_quad[slot]];
    assign drain_data[slot] = mem[drain_buf][drain_quad[slot]];
  end

endmodule
