// ----------------------------------------------------------------------------
// ksc_result_writer_chk.sv : assertions on the result writer
// ----------------------------------------------------------------------------

module ksc_result_writer_chk
  import ksc_pkg::*;
#(
    parameter int NUM_CORES = MAX_CORES
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // record hand-off
    input logic                                    rec_valid,
    input logic                                    rec_ready,
    input logic                                    rec_slot,
    input logic [      LIST_W-1:0]                 rec_list,
    // payload bursts among the writes
    input logic                                    slot_aw,
    input logic                                    slot_w,
    input logic                                    slot_b,
    // join of the UCI being prepared
    input logic                                    prep_joining,
    input logic                                    prep_ready,
    input logic                                    join_busy,
    // payload streams and the streams each buffer holds
    input logic [   NUM_CORES-1:0]                 stream_valid,
    input logic [   NUM_CORES-1:0]                 stream_ready,
    input logic [   NUM_CORES-1:0]                 stream_last,
    input logic [   NUM_CORES-1:0][AXI_DATA_W-1:0] stream_data,
    input logic [   NUM_CORES-1:0][           1:0] held,
    input logic [   NUM_CORES-1:0]                 put_pending,
    input logic [   NUM_CORES-1:0]                 join_reading,
    // AXI write
    input logic                                    awvalid,
    input logic                                    awready,
    input logic [    AXI_ID_W-1:0]                 awid,
    input logic [  AXI_ADDR_W-1:0]                 awaddr,
    input logic [   AXI_LEN_W-1:0]                 awlen,
    input logic [             2:0]                 awsize,
    input logic [             1:0]                 awburst,
    input logic                                    wvalid,
    input logic                                    wready,
    input logic [  AXI_DATA_W-1:0]                 wdata,
    input logic [  AXI_STRB_W-1:0]                 wstrb,
    input logic                                    wlast,
    input logic                                    bvalid,
    input logic                                    bready,
    // ring
    input logic [  AXI_ADDR_W-1:0]                 base,
    input logic [  AXI_ADDR_W-1:0]                 pay_base,
    input logic [  RING_LOG_W-1:0]                 size_log,
    input logic [  RING_IDX_W-1:0]                 cons,
    input logic [  RING_IDX_W-1:0]                 prod,
    input logic [  RING_IDX_W-1:0]                 issue_idx,
    input logic                                    ring_reset,
    // coalescing
    input logic                                    completed,
    input logic [COAL_COUNT_W-1:0]                 coal_count,
    input logic                                    irq_result
);

  localparam int SPACE_W = RING_IDX_W + 1;
  localparam int OUT_W = $clog2(REC_WRITES_OUT + 1) + 1;

  logic aw_done;
  logic w_done;
  logic b_done;

  assign aw_done = awvalid && awready;
  assign w_done  = wvalid && wready;
  assign b_done  = bvalid && bready;

  // ==========================================================================
  // Checker state
  // ==========================================================================

  // Each accepted record's index and address, in hand-off order. AW and W
  // must present them in the same order.
  localparam int ORDER_DEPTH = 8;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);

  logic [     OUT_W-1:0] aw_out_q;
  logic [     OUT_W-1:0] w_out_q;
  logic                  w_beat_q;
  logic [     SEQ_W-1:0] accept_idx_q;
  logic [     SEQ_W-1:0] order_seq_q  [ORDER_DEPTH];
  logic [AXI_ADDR_W-1:0] order_addr_q [ORDER_DEPTH];
  logic                  order_slot_q [ORDER_DEPTH];
  logic [    LIST_W-1:0] order_list_q [ORDER_DEPTH];
  logic                  slot_open_q;
  logic                  slot_done_q;
  logic                  rec_aw;
  logic                  rec_w_first;
  logic [     ORDER_W:0] order_put_q;
  logic [     ORDER_W:0] order_aw_q;
  logic [     ORDER_W:0] order_w_q;
  logic [     SEQ_W-1:0] slot_mask;
  logic [     SEQ_W-1:0] w_seq;
  logic                  w_first;
  logic [   ORDER_W-1:0] put_slot;
  logic [AXI_ADDR_W-1:0] accept_addr;

  assign slot_mask   = SEQ_W'((SPACE_W'(1) << size_log) - 1'b1);
  assign put_slot    = order_put_q[ORDER_W-1:0];
  assign accept_addr = base + (AXI_ADDR_W'(accept_idx_q & slot_mask) << $clog2(REC_BYTES));
  assign w_seq       = wdata[REC_SEQ_LSB+:SEQ_W];
  assign w_first     = w_done && !w_beat_q && !slot_w;
  assign rec_aw      = aw_done && !slot_aw;
  assign rec_w_first = w_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_out_q     <= '0;
      slot_open_q  <= 1'b0;
      slot_done_q  <= 1'b0;
      w_out_q      <= '0;
      w_beat_q     <= 1'b0;
      accept_idx_q <= '0;
      order_put_q  <= '0;
      order_aw_q   <= '0;
      order_w_q    <= '0;
    end else begin
      aw_out_q <= aw_out_q + OUT_W'(aw_done) - OUT_W'(b_done);
      if (aw_done && slot_aw) slot_open_q <= 1'b1;
      if (slot_b) begin
        slot_open_q <= 1'b0;
        slot_done_q <= 1'b1;
      end
      if (rec_aw) slot_done_q <= 1'b0;
      w_out_q <= w_out_q + OUT_W'(w_done && wlast) - OUT_W'(b_done);
      if (w_done && !slot_w) w_beat_q <= !w_beat_q;
      if (rec_valid && rec_ready) begin
        order_seq_q[put_slot]  <= accept_idx_q;
        order_addr_q[put_slot] <= accept_addr;
        order_slot_q[put_slot] <= rec_slot;
        order_list_q[put_slot] <= rec_list;
        order_put_q            <= order_put_q + 1'b1;
        accept_idx_q           <= accept_idx_q + 1'b1;
      end
      if (ring_reset) accept_idx_q <= '0;
      if (rec_aw) order_aw_q <= order_aw_q + 1'b1;
      if (rec_w_first) order_w_q <= order_w_q + 1'b1;
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  // no transfer started or accepted in reset or in the cycle the reset rises
  a_awvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !awvalid);

  a_wvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !wvalid);

  a_bready_reset :
  assert property (@(posedge clk) !rst_n |-> !bready);

  a_quiet_rising :
  assert property (@(posedge clk) !rst_n |=> !awvalid && !wvalid && !bready);

  // ==========================================================================
  // AXI write channels
  // ==========================================================================

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !slot_aw |-> awid == '0 && awlen == AXI_LEN_W'(1) && awsize == AXI_SIZE_16B
                              && awburst == AXI_BURST_INCR && awaddr[4:0] == '0);

  // A slot burst of 2 to 14 beats from a 256-byte aligned slot stays within its 4 KB page
  a_slot_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && slot_aw |-> awid == '0 && awlen >= AXI_LEN_W'(1) && awlen <= AXI_LEN_W'(13)
                             && awsize == AXI_SIZE_16B && awburst == AXI_BURST_INCR
                             && awaddr[$clog2(
      PAY_SLOT_BYTES
  )-1:0] == '0);

  a_w_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> wstrb == '1 && (slot_w || wlast == w_beat_q));

  // ==========================================================================
  // Payload slot before its record
  // ==========================================================================

  // A slot is written only for the next record in AW order, only when that record carries
  // pay_write, and only once
  a_slot_for_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_done && slot_aw |-> order_aw_q != order_put_q && order_slot_q[order_aw_q[ORDER_W-1:0]]
                             && !slot_open_q && !slot_done_q);

  // The record's AW follows the B of its slot burst
  a_record_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_aw |-> !slot_open_q && (order_slot_q[order_aw_q[ORDER_W-1:0]] == slot_done_q));

  a_slot_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) slot_b |-> slot_open_q);

  // A slot's AWADDR comes from PAY_BASE and RES_SIZE of the cycle before its AWVALID rises
  logic                  slot_aw_wait_q;
  logic [AXI_ADDR_W-1:0] pay_base_q;
  logic [     SEQ_W-1:0] slot_mask_q;
  logic [AXI_ADDR_W-1:0] slot_expect;

  assign slot_expect = pay_base_q + (AXI_ADDR_W'(order_seq_q[order_aw_q[ORDER_W-1:0]] &
      slot_mask_q) << $clog2(
      PAY_SLOT_BYTES
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_aw_wait_q <= 1'b0;
    end else begin
      slot_aw_wait_q <= awvalid && slot_aw && !awready;
    end
    pay_base_q  <= pay_base;
    slot_mask_q <= slot_mask;
  end

  a_slot_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && slot_aw && !slot_aw_wait_q |-> $past(
      rst_n
  ) && awaddr == slot_expect);

  // ==========================================================================
  // Payload join before its record and its slot
  // ==========================================================================

  // The join runs exactly while the writer prepares the record, and the record is neither ready
  // nor its slot burst started until the last joined beat is written
  a_join_in_prep :
  assert property (@(posedge clk) disable iff (!rst_n) join_busy == prep_joining);

  a_join_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) join_busy |-> !prep_ready);

  a_join_before_slot :
  assert property (@(posedge clk) disable iff (!rst_n) join_busy |-> !slot_aw && !slot_w);

  // A taken beat reaches the buffer a cycle late, so it must land before the join reads
  a_put_before_join :
  assert property (@(posedge clk) disable iff (!rst_n) (join_reading & put_pending) == '0);

  // ==========================================================================
  // Payload streams
  // ==========================================================================

  // Every beat taken lands in the buffer: the checker's own count of complete streams matches
  // the buffer's, a stream has at most 8 beats (7 when it is the second), and at most two
  // streams are held. The count restarts when the buffer is emptied.
  localparam int BEAT_CNT_W = 4;

  logic [NUM_CORES-1:0][BEAT_CNT_W-1:0] stream_beat_q;
  logic [NUM_CORES-1:0][           1:0] stream_count_q;
  logic [NUM_CORES-1:0][           1:0] stream_count;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_stream
    assign stream_count[c] = (held[c] == '0) ? '0 : stream_count_q[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stream_beat_q[c]  <= '0;
        stream_count_q[c] <= '0;
      end else begin
        if (stream_valid[c] && stream_ready[c]) begin
          stream_beat_q[c] <= stream_last[c] ? '0 : stream_beat_q[c] + 1'b1;
          if (stream_last[c]) stream_count_q[c] <= stream_count[c] + 1'b1;
          else stream_count_q[c] <= stream_count[c];
        end else begin
          stream_count_q[c] <= stream_count[c];
        end
      end
    end

    a_stream_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[c] && !stream_ready[c] |=> stream_valid[c] && $stable(
        {stream_data[c], stream_last[c]}
    ));

    a_stream_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[c] && stream_ready[c] |-> stream_count[c] < 2'd2
            && stream_beat_q[c] < BEAT_CNT_W'((stream_count[c] == '0) ? 8 : 7));

    a_stream_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        held[c] == '0 || held[c] == stream_count_q[c]);
  end

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_out_q <= OUT_W'(REC_WRITES_OUT) && w_out_q <= OUT_W'(REC_WRITES_OUT));

  // Response after address and data
  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) b_done |-> aw_out_q != '0 && w_out_q != '0);

  // ==========================================================================
  // Ring order
  // ==========================================================================

  a_ring_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec_ready |-> SPACE_W'(RING_IDX_W'(issue_idx - cons))
                                 < (SPACE_W'(1) << size_log));

  a_prod_behind_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      RING_IDX_W'(issue_idx - prod) <= RING_IDX_W'(REC_WRITES_OUT));

  a_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_first |-> order_w_q != order_put_q && w_seq == order_seq_q[order_w_q[ORDER_W-1:0]]);

  // The list size reaches memory as the record carried it
  a_w_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_first |-> wdata[REC_LIST_LSB+:LIST_W] == order_list_q[order_w_q[ORDER_W-1:0]]);

  a_addr_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_aw |-> order_aw_q != order_put_q && awaddr == order_addr_q[order_aw_q[ORDER_W-1:0]]);

  // ==========================================================================
  // Interrupt coalescing
  // ==========================================================================

  // Completions since the last RESULT pulse. A pulse covers everything counted up to the
  // cycle before it, and a ring reset drops the count.
  localparam int WAITING_W = COAL_COUNT_W + 1;

  logic [WAITING_W-1:0] waiting_q;
  logic [WAITING_W-1:0] waiting_now;
  logic [WAITING_W-1:0] coal_need;

  assign waiting_now = (irq_result ? '0 : waiting_q) + WAITING_W'(completed);
  assign coal_need   = (coal_count == '0) ? WAITING_W'(1) : WAITING_W'(coal_count);

  always_ff @(posedge clk) begin
    if (!rst_n || ring_reset) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_now;
    end
  end

  a_result_by_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ring_reset && waiting_now >= coal_need |=> irq_result);

  a_result_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && irq_result |-> $past(
      waiting_now
  ) != '0);

endmodule
