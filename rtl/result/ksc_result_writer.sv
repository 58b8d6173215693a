// ----------------------------------------------------------------------------
// ksc_result_writer.sv : result records to the ring over AXI4
// ----------------------------------------------------------------------------

module ksc_result_writer
  import ksc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          ksc_rec_if.writer    rec,
          ksc_axi_wr_if.master axi,
          ksc_res_if.writer    res,
          ksc_evt_if.source    evt
);

  localparam int ENTRIES = REC_WRITES_OUT;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int PTR_W = ENTRY_W + 1;
  localparam int REC_BEATS = 2;
  localparam int REC_W = REC_BEATS * AXI_DATA_W;
  localparam int REC_ADDR_LSB = $clog2(REC_BYTES);
  localparam int SPACE_W = RING_IDX_W + 1;
  localparam int COAL_SUM_W = COAL_COUNT_W + 1;
  localparam int RESP_ERR_BIT = 1;

  typedef logic [PTR_W-1:0] ptr_t;

  // ==========================================================================
  // Write buffer
  // ==========================================================================

  // Records in flight
  logic      [ENTRIES-1:0][REC_W-1:0] entry_data_q;
  axi_addr_t [ENTRIES-1:0]            entry_addr_q;
  logic      [ENTRIES-1:0]            entry_stale_q;

  ptr_t                               alloc_ptr_q;
  ptr_t                               aw_ptr_q;
  ptr_t                               w_ptr_q;
  ptr_t                               b_ptr_q;
  logic                               w_beat_q;
  logic                               running_q;

  ring_idx_t                          issue_idx_q;
  ring_idx_t                          prod_q;

  logic      [ENTRY_W-1:0]            alloc_entry;
  logic      [ENTRY_W-1:0]            aw_entry;
  logic      [ENTRY_W-1:0]            w_entry;
  logic      [ENTRY_W-1:0]            b_entry;

  always_comb begin
    alloc_entry = alloc_ptr_q[ENTRY_W-1:0];
    aw_entry    = aw_ptr_q[ENTRY_W-1:0];
    w_entry     = w_ptr_q[ENTRY_W-1:0];
    b_entry     = b_ptr_q[ENTRY_W-1:0];
  end

  // ==========================================================================
  // Ring space
  // ==========================================================================

  logic [SPACE_W-1:0] ring_capacity;
  logic [SPACE_W-1:0] ring_used;
  logic               ring_full;
  logic               buffer_full;
  logic               ring_on;
  logic               accept;

  // no hand-off in a ring reset cycle, whose index is about to be cleared
  always_comb begin
    ring_capacity = SPACE_W'(1) << res.size_log;
    ring_used     = SPACE_W'(ring_idx_t'(issue_idx_q - res.cons));
    ring_full     = ring_used >= ring_capacity;
    buffer_full   = (alloc_ptr_q - b_ptr_q) == PTR_W'(ENTRIES);
    ring_on       = running_q && (res.size_log != '0) && !res.ring_reset;
    rec.ready     = ring_on && !ring_full && !buffer_full;
    accept        = rec.valid && rec.ready;
  end

  // ==========================================================================
  // Record placement
  // ==========================================================================

  ring_idx_t             slot_mask;
  axi_addr_t             rec_addr;
  logic                  rec_phase;
  logic      [REC_W-1:0] rec_bits;

  always_comb begin
    slot_mask = ring_idx_t'((SPACE_W'(1) << res.size_log) - 1'b1);
    rec_addr  = res.base + (axi_addr_t'(ring_idx_t'(issue_idx_q & slot_mask)) << REC_ADDR_LSB);
    rec_phase = !issue_idx_q[res.size_log];
    rec_bits  = rec_pack(rec.rec, issue_idx_q, rec_phase);
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      entry_data_q[alloc_entry] <= rec_bits;
      entry_addr_q[alloc_entry] <= rec_addr;
    end
  end

  // ==========================================================================
  // AXI channels
  // ==========================================================================

  logic             aw_done;
  logic             w_done;
  logic             b_done;
  logic [REC_W-1:0] w_record;

  always_comb begin
    w_record    = entry_data_q[w_entry];

    axi.awvalid = aw_ptr_q != alloc_ptr_q;
    axi.awid    = '0;
    axi.awaddr  = entry_addr_q[aw_entry];
    axi.awlen   = AXI_LEN_W'(REC_BEATS - 1);
    axi.awsize  = AXI_SIZE_16B;
    axi.awburst = AXI_BURST_INCR;

    axi.wvalid  = w_ptr_q != alloc_ptr_q;
    axi.wdata   = w_beat_q ? w_record[AXI_DATA_W+:AXI_DATA_W] : w_record[0+:AXI_DATA_W];
    axi.wstrb   = '1;
    axi.wlast   = w_beat_q;

    axi.bready  = running_q;

    aw_done     = axi.awvalid && axi.awready;
    w_done      = axi.wvalid && axi.wready;
    b_done      = axi.bvalid && axi.bready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      alloc_ptr_q   <= '0;
      aw_ptr_q      <= '0;
      w_ptr_q       <= '0;
      b_ptr_q       <= '0;
      w_beat_q      <= 1'b0;
      issue_idx_q   <= '0;
      prod_q        <= '0;
      entry_stale_q <= '0;
    end else begin
      running_q <= 1'b1;

      if (accept) begin
        alloc_ptr_q                <= alloc_ptr_q + 1'b1;
        issue_idx_q                <= issue_idx_q + 1'b1;
        entry_stale_q[alloc_entry] <= 1'b0;
      end
      if (aw_done) aw_ptr_q <= aw_ptr_q + 1'b1;
      if (w_done) begin
        w_beat_q <= !w_beat_q;
        if (w_beat_q) w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (b_done) begin
        b_ptr_q <= b_ptr_q + 1'b1;
        if (!entry_stale_q[b_entry]) prod_q <= prod_q + 1'b1;
      end

      // Writes in flight at a ring reset complete but no longer move the producer index.
      if (res.ring_reset) begin
        issue_idx_q   <= '0;
        prod_q        <= '0;
        entry_stale_q <= '1;
      end
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic      completed;
  logic      wr_error_q;
  axi_addr_t wr_error_addr_q;
  logic      record_ok_q;

  always_comb begin
    completed = b_done && !entry_stale_q[b_entry];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_error_q  <= 1'b0;
      record_ok_q <= 1'b0;
    end else begin
      wr_error_q  <= b_done && axi.bresp[RESP_ERR_BIT];
      record_ok_q <= b_done && !axi.bresp[RESP_ERR_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (b_done && axi.bresp[RESP_ERR_BIT]) wr_error_addr_q <= entry_addr_q[b_entry];
  end

  // ==========================================================================
  // Interrupt coalescing
  // ==========================================================================

  logic [COAL_COUNT_W-1:0] coal_done_q;
  logic                    coal_armed_q;
  logic [COAL_TIMER_W-1:0] coal_elapsed_q;
  logic                    irq_result_q;

  logic [  COAL_SUM_W-1:0] coal_threshold;
  logic                    fire_count;
  logic                    fire_timer;
  logic                    fire;

  // The count is compared in every cycle, not only on a completion, so a COAL_COUNT lowered
  // to or below the records already completed fires at once.
  always_comb begin
    coal_threshold = (res.coal_count == '0) ? COAL_SUM_W'(1) : COAL_SUM_W'(res.coal_count);
    fire_count     = COAL_SUM_W'(coal_done_q) + COAL_SUM_W'(completed) >= coal_threshold;
    fire_timer     = coal_armed_q && (res.coal_timer != '0) && (coal_elapsed_q >= res.coal_timer);
    fire           = fire_count || fire_timer;
  end

  // A record that completes in the cycle of a timer pulse is covered by it.
  always_ff @(posedge clk) begin
    if (!rst_n || res.ring_reset) begin
      coal_done_q    <= '0;
      coal_armed_q   <= 1'b0;
      coal_elapsed_q <= '0;
      irq_result_q   <= 1'b0;
    end else begin
      irq_result_q <= fire;
      if (fire) begin
        coal_done_q    <= '0;
        coal_armed_q   <= 1'b0;
        coal_elapsed_q <= '0;
      end else begin
        if (completed) coal_done_q <= coal_done_q + 1'b1;
        if (coal_armed_q) begin
          if (coal_elapsed_q != '1) coal_elapsed_q <= coal_elapsed_q + 1'b1;
        end else if (completed) begin
          coal_armed_q   <= 1'b1;
          coal_elapsed_q <= COAL_TIMER_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Status and events
  // ==========================================================================

  always_comb begin
    res.prod               = prod_q;
    res.full               = ring_full;
    res.irq_result         = irq_result_q;
    res.wr_error           = wr_error_q;
    res.wr_error_addr      = wr_error_addr_q;
    res.idle               = alloc_ptr_q == b_ptr_q;

    evt.err                = '0;
    evt.err[ERR_REC_WRITE] = wr_error_q;
    evt.cnt                = '0;
    evt.cnt[CNT_RECORD]    = record_ok_q;
  end

  // the enable bit does not stop records of decodes already started
  logic unused_inputs;
  assign unused_inputs = ^{res.enable, axi.bid, axi.bresp[RESP_ERR_BIT-1:0]};

endmodule
