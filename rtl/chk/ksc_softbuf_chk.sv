// ----------------------------------------------------------------------------
// ksc_softbuf_chk.sv : soft-bit buffer assertions
// ----------------------------------------------------------------------------

module ksc_softbuf_chk
  import ksc_pkg::*;
#(
    parameter int SEG_ADDR_W
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        tready,
    input logic                                                        req_valid,
    input logic                                                        req_ready,
    input logic     [     CTX_W-1:0]                                   req_bank,
    input logic     [ROW_ADDR_W-1:0]                                   req_row,
    input logic                                                        rsp_valid,
    input logic     [   NUM_CTX-1:0]                                   open,
    input logic     [   NUM_CTX-1:0]                                   valid,
    input ctx_cfg_t [   NUM_CTX-1:0]                                   cfg,
    input logic     [   NUM_CTX-1:0][NUM_CARRIERS-1:0][ROW_ADDR_W-1:0] rows,
    input logic     [   NUM_CTX-1:0][NUM_CARRIERS-1:0]                 complete,
    input logic     [   NUM_CTX-1:0][NUM_CARRIERS-1:0]                 truncated,
    input logic     [     ERR_W-1:0]                                   err,
    input logic     [   NUM_CNT-1:0]                                   cnt,
    input logic                                                        s2_valid,
    input logic                                                        s2_first,
    input logic     [ CARRIER_W-1:0]                                   s2_carrier,
    input logic     [ CARRIER_W-1:0]                                   pkt_carrier,
    input logic                                                        wr_en,
    input logic     [     CTX_W-1:0]                                   wr_bank,
    input logic     [ROW_ADDR_W-1:0]                                   wr_row,
    input logic                                                        s3_we,
    input logic     [     CTX_W-1:0]                                   s3_bank,
    input logic     [ROW_ADDR_W-1:0]                                   s3_row
);

  localparam int SUM_W = ROW_ADDR_W + 6;
  localparam int MAX_READ_WAIT = 4;

  // Region fields only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SUM_W-1:0] base_row(input ctx_cfg_t c,
                                                input logic [CARRIER_W-1:0] index);
    return SUM_W'(c.region_base[index]) * SUM_W'(REGION_UNIT_ROWS);
  endfunction

  function automatic logic [SUM_W-1:0] region_rows(input ctx_cfg_t c,
                                                   input logic [CARRIER_W-1:0] index);
    return (SUM_W'(c.region_size[index]) * SUM_W'(CCE_LLRS) + SUM_W'(LANES - 1)) / SUM_W'(LANES);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                   rd_fire;
  logic                                                   same_segment;
  logic [CARRIER_W-1:0]                                   wr_carrier;
  logic [    SUM_W-1:0]                                   wr_base;
  logic [    SUM_W-1:0]                                   wr_end;
  logic                                                   write_in_region;
  logic                                                   rst_past;
  logic                                                   refused_past;
  logic [          2:0]                                   tready_past;
  logic [  NUM_CTX-1:0]                                   open_past;
  logic [  NUM_CTX-1:0][NUM_CARRIERS-1:0][ROW_ADDR_W-1:0] rows_past;
  logic [  NUM_CTX-1:0][NUM_CARRIERS-1:0]                 rows_step;
  logic [  NUM_CTX-1:0][NUM_CARRIERS-1:0]                 rows_held;
  logic [  NUM_CTX-1:0][NUM_CARRIERS-1:0]                 rows_in_region;
  logic [  NUM_CTX-1:0][NUM_CARRIERS-1:0]                 rows_full;

  assign rd_fire = req_valid && req_ready;
  assign same_segment = s3_we && (req_bank == s3_bank) &&
      (req_row[ROW_ADDR_W-1:SEG_ADDR_W] == s3_row[ROW_ADDR_W-1:SEG_ADDR_W]);
  assign wr_carrier = s2_first ? s2_carrier : pkt_carrier;

  always_comb begin
    wr_base = base_row(cfg[wr_bank], wr_carrier);
    wr_end = wr_base + region_rows(cfg[wr_bank], wr_carrier);
    write_in_region = valid[wr_bank] && (SUM_W'(wr_row) >= wr_base) && (SUM_W'(wr_row) < wr_end);
    for (int x = 0; x < NUM_CTX; x++) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        rows_held[x][c] = rows[x][c] == rows_past[x][c];
        rows_step[x][c] = rows_held[x][c] || (rows[x][c] == rows_past[x][c] + 1'b1);
        rows_in_region[x][c] = SUM_W'(rows[x][c]) <= region_rows(cfg[x], CARRIER_W'(c));
        rows_full[x][c] = SUM_W'(rows[x][c]) == region_rows(cfg[x], CARRIER_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    rst_past     <= rst_n;
    open_past    <= open;
    rows_past    <= rows;
    refused_past <= req_valid && !req_ready;
    tready_past  <= {tready_past[1:0], tready};
  end

  // ==========================================================================
  // Ports in and out of reset
  // ==========================================================================

  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !tready);
  a_req_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready);
  a_tready_rising :
  assert property (@(posedge clk) !$past(rst_n) |-> !tready);

  // ==========================================================================
  // Buffer sharing
  // ==========================================================================

  a_tready_low_for_read :
  assert property (@(posedge clk) rst_n && rst_past && !tready |-> refused_past && tready_past[0] &&
                   tready_past[1] && tready_past[2]);
  a_tready_low_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_past && req_valid && !req_ready && tready && tready_past[0] && tready_past[1] |=> !tready);
  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |-> ##[1:MAX_READ_WAIT] req_ready);

  // ==========================================================================
  // Read port
  // ==========================================================================

  a_read_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> !same_segment);
  a_read_refused_only_on_clash :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !req_ready |-> same_segment);
  a_read_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_row < ROW_ADDR_W'(BANK_ROWS));
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> ##2 rsp_valid);
  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(rd_fire, 2));

  // ==========================================================================
  // Row writes and events
  // ==========================================================================

  a_write_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> write_in_region);
  a_write_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> s2_valid);
  a_events_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) (err != '0) || (cnt != '0) |-> $past(
      s2_valid
  ));

  // ==========================================================================
  // Fill levels
  // ==========================================================================

  for (genvar x = 0; x < NUM_CTX; x++) begin : g_ctx
    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
      a_rows_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n) rst_past && !open_past[x] |-> rows_step[x][c]);
      a_open_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
          open[x] |=> (rows[x][c] == '0) && !complete[x][c] && !truncated[x][c]);
      a_complete_sticky :
      assert property (@(posedge clk) disable iff (!rst_n) complete[x][c] && !open[x] |=> complete[x][c]);
      a_truncated_sticky :
      assert property (@(posedge clk) disable iff (!rst_n) truncated[x][c] && !open[x] |=> truncated[x][c]);
      a_truncated_frozen :
      assert property (@(posedge clk) disable iff (!rst_n)
          truncated[x][c] && !open[x] |=> rows_held[x][c]);
      a_complete_or_truncated :
      assert property (@(posedge clk) disable iff (!rst_n) !(complete[x][c] && truncated[x][c]));
      a_rows_bound :
      assert property (@(posedge clk) disable iff (!rst_n) valid[x] |-> rows_in_region[x][c]);
      a_complete_full :
      assert property (@(posedge clk) disable iff (!rst_n) valid[x] && complete[x][c] |-> rows_full[x][c]);
    end
  end

endmodule
