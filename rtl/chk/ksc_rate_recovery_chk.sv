// ----------------------------------------------------------------------------
// ksc_rate_recovery_chk.sv : rate-recovery assertions
// ----------------------------------------------------------------------------

module ksc_rate_recovery_chk
  import ksc_pkg::*;
  import ksc_rate_recovery_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_valid,
    input logic                      rr_ready,
    input logic                      cb_ready,
    input logic                      req_valid,
    input logic                      req_ready,
    input logic [         CTX_W-1:0] req_bank,
    input logic [    ROW_ADDR_W-1:0] req_row,
    input logic                      rsp_valid,
    input logic                      chan_valid,
    input logic [    CHAN_ROW_W-1:0] chan_row,
    input logic                      chan_last,
    input logic                      j1_valid,
    input logic [           K_W-1:0] j1_k,
    input logic [           E_W-1:0] j1_e,
    input logic [ROW_FIFO_CNT_W-1:0] outstanding,
    input logic [ROW_FIFO_CNT_W-1:0] fifo_count,
    input logic [         SLOTS-1:0] stage_wr_en,
    input logic                      stage_wr_buf,
    input logic                      drain_active,
    input logic                      drain_buf,
    input logic                      drain_d1_valid,
    input logic                      drain_d1_buf,
    input logic [      NUM_BUFS-1:0] buf_busy,
    input logic [      NUM_BUFS-1:0] drop,
    input logic                      req_buf,
    input logic                      req_hold,
    input logic                      flush
);

  // Cycles from a cancel to the release of the cancelled buffer (interface specification,
  // section 8.5)
  localparam int DROP_LIMIT = 96;

  // One bit above the largest legal count, so that an excess shows instead of wrapping
  localparam int IN_FLIGHT_W = $clog2(NUM_BUFS + 2) + 1;

  logic                   accept;
  logic                   req_fire;
  logic [IN_FLIGHT_W-1:0] in_flight;
  logic [ CHAN_ROW_W-1:0] expect_row;

  // Read by an assertion only, which lint without --assert does not see.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    N_LOG_W-1:0] job_n_log;
  /* verilator lint_on UNUSEDSIGNAL */

  assign accept    = job_valid && rr_ready && cb_ready;
  assign job_n_log = code_n_log(j1_k, j1_e);
  assign req_fire = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight  <= '0;
      expect_row <= '0;
    end else begin
      in_flight <= in_flight + IN_FLIGHT_W'(accept) - IN_FLIGHT_W'(chan_valid && chan_last);
      if (chan_valid) expect_row <= chan_last ? '0 : chan_row + 1'b1;
    end
  end

  // ==========================================================================
  // Job handshake
  // ==========================================================================

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !rr_ready);
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= IN_FLIGHT_W'(NUM_BUFS + 1));
  a_last_owned :
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid && chan_last |-> in_flight != '0);
  a_job_code_length :
  assert property (@(posedge clk) disable iff (!rst_n) j1_valid |-> code_n_log(
      j1_k, j1_e
  ) >= N_LOG_W'(RR_N_LOG_MIN));

  // ==========================================================================
  // Soft-bit reads
  // ==========================================================================

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_bank
  ) && $stable(
      req_row
  ));
  a_req_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |=> !req_valid);
  a_req_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_row < ROW_ADDR_W'(BANK_ROWS));
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> outstanding < ROW_FIFO_CNT_W'(ROW_FIFO_DEPTH));
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> fifo_count < ROW_FIFO_CNT_W'(ROW_FIFO_DEPTH));
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding != '0);

  // ==========================================================================
  // Staging ownership
  // ==========================================================================

  logic stage_write;
  logic drain_clash;

  assign stage_write = stage_wr_en != '0;
  assign drain_clash = (drain_active && (drain_buf == stage_wr_buf)) ||
                       (drain_d1_valid && (drain_d1_buf == stage_wr_buf));

  a_stage_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) stage_write |-> !drain_clash);
  a_stage_owned :
  assert property (@(posedge clk) disable iff (!rst_n) stage_write |-> buf_busy[stage_wr_buf]);
  a_drain_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drain_active |-> buf_busy[drain_buf]);

  // ==========================================================================
  // Cancelled jobs
  // ==========================================================================

  a_drop_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) drop[req_buf] && !req_hold |-> !req_valid);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> fifo_count == '0 && !rsp_valid);

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_drop
    a_drop_release :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        drop[b]
    ) |-> ##[0:DROP_LIMIT] !buf_busy[b]);
  end

  // ==========================================================================
  // Channel rows
  // ==========================================================================

  a_chan_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid |-> chan_row == expect_row);

endmodule
