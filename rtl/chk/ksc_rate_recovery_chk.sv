// ----------------------------------------------------------------------------
// ksc_rate_recovery_chk.sv : rate-recovery assertions
// ----------------------------------------------------------------------------

module ksc_rate_recovery_chk
  import ksc_pkg::*;
  import ksc_rate_recovery_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         job_valid,
    input logic                                         job_uci,
    input logic    [      UCI_ER_W-1:0]                 job_uci_e,
    input logic                                         rr_ready,
    input logic                                         cb_ready,
    input logic                                         req_valid,
    input logic                                         req_ready,
    input logic    [         CTX_W-1:0]                 req_bank,
    input logic    [    ROW_ADDR_W-1:0]                 req_row,
    input logic                                         rsp_valid,
    input logic                                         chan_valid,
    input logic    [    CHAN_ROW_W-1:0]                 chan_row,
    input logic                                         chan_last,
    input logic                                         j2_valid,
    input logic                                         j2_buf,
    input rr_job_t [      NUM_BUFS-1:0]                 params,
    input logic    [ROW_FIFO_CNT_W-1:0]                 outstanding,
    input logic    [ROW_FIFO_CNT_W-1:0]                 fifo_count,
    input logic    [   STAGE_BANKS-1:0]                 stage_wr_en,
    input logic                                         stage_wr_buf,
    input logic                                         intake_last,
    input logic    [      NUM_BUFS-1:0]                 intake_done,
    input logic                                         bil_setup,
    input logic    [       E_CNT_W-1:0]                 bil_e,
    input logic    [   STAGE_BANKS-1:0]                 bil_write_en,
    input logic    [   STAGE_BANKS-1:0][BIL_ADDR_W-1:0] bil_write_addr,
    input logic    [   STAGE_BANKS-1:0]                 bil_read_en,
    input logic    [   STAGE_BANKS-1:0][BIL_ADDR_W-1:0] bil_read_addr,
    input logic                                         bil_out_last,
    input logic                                         bil_abort,
    input logic    [       N_LOG_W-1:0]                 drain_n_log,
    input logic                                         drain_d1_drop,
    input logic                                         drain_active,
    input logic                                         drain_buf,
    input logic                                         drain_d1_valid,
    input logic                                         drain_d1_buf,
    input logic    [      NUM_BUFS-1:0]                 buf_busy,
    input logic    [      NUM_BUFS-1:0]                 buf_full,
    input logic    [      NUM_BUFS-1:0]                 drop,
    input logic                                         req_buf,
    input logic                                         req_hold,
    input logic                                         flush
);

  // Cycles from a cancel to the zero row of the cancelled buffer, when no earlier job of the
  // same core holds the drain (interface specification, section 8.3)
  localparam int CUT_LIMIT = 16;

  // One bit above the largest legal count, so that an excess shows instead of wrapping
  localparam int IN_FLIGHT_W = $clog2(NUM_BUFS + 2) + 1;

  logic                   accept;
  logic                   req_fire;
  logic [IN_FLIGHT_W-1:0] in_flight;
  logic [ CHAN_ROW_W-1:0] expect_row;

  // Code length and cancel of the row now on the channel port, two cycles behind the drain's
  // first stage
  logic [    N_LOG_W-1:0] row_n_log_d1;
  logic [    N_LOG_W-1:0] row_n_log_d2;
  logic                   row_drop_d2;
  logic                   row_valid_d2;
  logic [    N_LOG_W-1:0] row_n_log_d3;
  logic                   row_drop_d3;

  always_ff @(posedge clk) begin
    if (drain_active) row_n_log_d1 <= drain_n_log;
    if (drain_d1_valid) begin
      row_n_log_d2 <= row_n_log_d1;
      row_drop_d2  <= drain_d1_drop;
    end
    if (row_valid_d2) begin
      row_n_log_d3 <= row_n_log_d2;
      row_drop_d3  <= row_drop_d2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_d2 <= 1'b0;
    end else begin
      row_valid_d2 <= drain_d1_valid;
    end
  end

  assign accept   = job_valid && rr_ready && cb_ready;
  assign req_fire = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight  <= '0;
      expect_row <= '0;
    end else begin
      in_flight <= in_flight + IN_FLIGHT_W'(accept) - IN_FLIGHT_W'(chan_valid && chan_last);
      if (chan_valid && !(row_drop_d3 && (chan_row != expect_row))) begin
        expect_row <= chan_last ? '0 : chan_row + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Job handshake
  // ==========================================================================

  // The descriptor checks keep E_r of a taken UCI segment within 1 .. 8,192, the range of the
  // coded-bit deinterleaver
  a_uci_e_range :
  assert property (@(posedge clk) disable iff (!rst_n) accept && job_uci |->
      job_uci_e != '0 && job_uci_e <= UCI_ER_W'(UCI_ER_MAX));

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !rr_ready);
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= IN_FLIGHT_W'(NUM_BUFS + 1));
  a_last_owned :
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid && chan_last |-> in_flight != '0);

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
  // A zero row of a cancelled job reads nothing that it uses
  assign drain_clash = (drain_active && (drain_buf == stage_wr_buf)) ||
                       (drain_d1_valid && !drain_d1_drop && (drain_d1_buf == stage_wr_buf));

  a_stage_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) stage_write |-> !drain_clash);
  a_stage_owned :
  assert property (@(posedge clk) disable iff (!rst_n) stage_write |-> buf_busy[stage_wr_buf]);
  a_drain_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drain_active |-> buf_busy[drain_buf]);
  // The drain holds its job's parameters from the start of its rows
  a_drain_params_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain_active |->
      drain_n_log == params[drain_buf].n_log);

  // ==========================================================================
  // Cancelled jobs
  // ==========================================================================

  a_drop_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) drop[req_buf] && !req_hold |-> !req_valid);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> fifo_count == '0 && !rsp_valid);

  // A buffer of a cancelled job sends its zero row without waiting for the drain of the other
  // buffer. The row may only wait for an earlier job of the same core, which the scheduler
  // never leaves in rate recovery, and the unit testbench checks that case from its rows.
  logic                same_core;
  logic [NUM_BUFS-1:0] cut_seen;

  assign same_core = params[0].core == params[1].core;

  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      cut_seen[b] = (drain_d1_valid && drain_d1_drop && (drain_d1_buf == 1'(b))) || !buf_busy[b];
    end
  end

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_drop
    a_drop_cut :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        drop[b]
    ) && !(buf_busy[!b] && same_core) |-> ##[0:CUT_LIMIT] cut_seen[b]);
  end

  // ==========================================================================
  // Channel rows
  // ==========================================================================

  // A zero row of a cancelled job may come between the rows of another core's job
  a_chan_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid && !row_drop_d3 |->
      chan_row == expect_row);
  a_chan_cut_row :
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid && row_drop_d3 |->
      chan_last && (chan_row == expect_row || chan_row == '0));

  // Exactly N LLRs, unless the job was cancelled
  a_chan_exact_n :
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid && !row_drop_d3 |->
      chan_last == (chan_row == CHAN_ROW_W'((1 << (row_n_log_d3 - N_LOG_W'(CHAN_ROW_LOG))) - 1)));

  // ==========================================================================
  // Staging writes
  // ==========================================================================

  // A job that completes with a last group has placed exactly E values
  logic [NUM_BUFS-1:0][E_CNT_W:0] placed;
  logic [   E_CNT_W:0]            placed_now;

  always_comb begin
    placed_now = '0;
    for (int b = 0; b < STAGE_BANKS; b++) placed_now = placed_now + (E_CNT_W + 1)'(stage_wr_en[b]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      placed <= '0;
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (j2_valid && (j2_buf == 1'(b))) begin
          placed[b] <= '0;
        end else if (stage_wr_buf == 1'(b)) begin
          placed[b] <= placed[b] + placed_now;
        end
      end
    end
  end

  a_placed_e :
  assert property (@(posedge clk) disable iff (!rst_n) intake_last |->
      placed[stage_wr_buf] + placed_now == (E_CNT_W + 1)'(params[stage_wr_buf].e));

  // ==========================================================================
  // Buffer completion
  // ==========================================================================

  // Completed since allocation
  logic [NUM_BUFS-1:0] completed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      completed <= '0;
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (!buf_busy[b]) begin
          completed[b] <= 1'b0;
        end else if (intake_done[b]) begin
          completed[b] <= 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_done
    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n) intake_done[b] |-> !completed[b]);
    a_done_owned :
    assert property (@(posedge clk) disable iff (!rst_n) intake_done[b] |->
        buf_busy[b] && !buf_full[b]);
    a_full_owned :
    assert property (@(posedge clk) disable iff (!rst_n) buf_full[b] |-> buf_busy[b]);
  end

  // ==========================================================================
  // Coded-bit deinterleaver
  // ==========================================================================

  // Every cell of E_r is written once and read once after its write, so a bank conflict can
  // never lose an LLR.
  localparam int BIL_CELLS = STAGE_BANKS * BIL_DEPTH;

  bit [BIL_CELLS-1:0] cell_written;
  bit [BIL_CELLS-1:0] cell_read;
  int                 cell_writes;
  int                 cell_reads;

  always @(posedge clk) begin
    if (!rst_n || bil_setup) begin
      cell_written = '0;
      cell_read    = '0;
      cell_writes  = 0;
      cell_reads   = 0;
    end else begin
      for (int b = 0; b < STAGE_BANKS; b++) begin
        int cell_index;
        cell_index = b * BIL_DEPTH + int'(bil_write_addr[b]);
        if (bil_write_en[b]) begin
          if (int'(bil_write_addr[b]) >= BIL_DEPTH || cell_written[cell_index])
            $error(
                "deinterleaver bank %0d address %0d written twice or out of range",
                b,
                bil_write_addr[b]
            );
          else cell_written[cell_index] = 1'b1;
          cell_writes++;
        end
        cell_index = b * BIL_DEPTH + int'(bil_read_addr[b]);
        if (bil_read_en[b]) begin
          if (int'(bil_read_addr[b]) >= BIL_DEPTH || !cell_written[cell_index] || cell_read[cell_index])
            $error(
                "deinterleaver bank %0d address %0d read before its write or twice",
                b,
                bil_read_addr[b]
            );
          else cell_read[cell_index] = 1'b1;
          cell_reads++;
        end
      end
      if (bil_out_last && !bil_abort && (cell_writes != int'(bil_e) || cell_reads != int'(bil_e)))
        $error(
            "deinterleaver wrote %0d and read %0d cells of E_r = %0d",
            cell_writes,
            cell_reads,
            bil_e
        );
    end
  end

endmodule
