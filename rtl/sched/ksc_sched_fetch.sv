// ----------------------------------------------------------------------------
// ksc_sched_fetch.sv : descriptor ring fetch, consumer index and aborts
// ----------------------------------------------------------------------------

module ksc_sched_fetch
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          ksc_ring_if.sched         ring,
          ksc_axi_rd_if.master      axi,
          ksc_sched_beat_if.fetch   beat,
          ksc_sched_cancel_if.fetch cancel,
          ksc_sched_free_if.user    free,
          ksc_sched_stat_if.user    stat
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int PAGE_BEATS = 4096 / DESC_BYTES;
  localparam int PAGE_W = $clog2(PAGE_BEATS);
  localparam int BYTE_SHIFT = $clog2(DESC_BYTES);
  localparam int SPAN_W = RING_LOG_MAX + 1;
  localparam int OFFSET_W = RING_LOG_MAX + BYTE_SHIFT;

  function automatic logic [RING_LOG_W-1:0] clamp_log(input logic [RING_LOG_W-1:0] size_log);
    return (size_log > RING_LOG_W'(RING_LOG_MAX)) ? RING_LOG_W'(RING_LOG_MAX) : size_log;
  endfunction

  // ==========================================================================
  // Per-ring state
  // ==========================================================================

  logic      [NUM_CARRIERS-1:0][ RING_IDX_W-1:0] fptr_q;
  logic      [NUM_CARRIERS-1:0][ RING_IDX_W-1:0] cons_q;
  logic      [NUM_CARRIERS-1:0][     HELD_W-1:0] held_q;
  logic      [NUM_CARRIERS-1:0][BURST_CNT_W-1:0] out_ring_q;
  logic      [NUM_CARRIERS-1:0]                  lock_q;
  logic      [NUM_CARRIERS-1:0][ AXI_ADDR_W-1:0] addr_q;
  logic      [NUM_CARRIERS-1:0][    BEATS_W-1:0] beats_q;
  logic                                          enable_q;
  logic      [ BURST_CNT_W-1:0]                  out_total_q;

  logic      [NUM_CARRIERS-1:0]                  pend_q;
  logic      [NUM_CARRIERS-1:0][ RING_IDX_W-1:0] snap_q;
  logic      [NUM_CARRIERS-1:0][   SETTLE_W-1:0] settle_q;
  logic      [NUM_CARRIERS-1:0]                  abort_evt_q;
  logic      [NUM_CARRIERS-1:0]                  abort_done_q;
  logic      [NUM_CARRIERS-1:0]                  abort_start;
  logic      [NUM_CARRIERS-1:0]                  abort_finish;
  ring_idx_t [NUM_CARRIERS-1:0]                  snap_distance;

  // ==========================================================================
  // Burst sizing ahead of pick
  // ==========================================================================

  logic      [      HELD_W-1:0]                  cap;

  // Cap clamped to 8
  assign cap = (ring.carrier_cap > CAP_W'(CARRIER_CAP_MAX)) ? HELD_W'(CARRIER_CAP_MAX) :
      HELD_W'(ring.carrier_cap);

  // The ring registers are sampled first to keep the register block's outputs off the sizing
  // path, and the index mask and entry count of each ring are formed before they are sampled. A
  // ring reset then locks the ring for the two cycles of sizes from old values.
  logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] prod_q;
  logic [NUM_CARRIERS-1:0][AXI_ADDR_W-1:0] base_q;
  logic [NUM_CARRIERS-1:0][RING_LOG_W-1:0] size_log_q;
  logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] mask_q;
  logic [NUM_CARRIERS-1:0][    SPAN_W-1:0] span_q;
  logic [      HELD_W-1:0]                 cap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_q     <= '0;
      base_q     <= '0;
      size_log_q <= '0;
      mask_q     <= '0;
      span_q     <= {NUM_CARRIERS{SPAN_W'(1)}};
      cap_q      <= '0;
    end else begin
      prod_q     <= ring.prod;
      base_q     <= ring.base;
      size_log_q <= ring.size_log;
      cap_q      <= cap;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        mask_q[c] <= RING_IDX_W'((1 << clamp_log(ring.size_log[c])) - 1);
        span_q[c] <= SPAN_W'(1 << clamp_log(ring.size_log[c]));
      end
    end
  end

  logic [NUM_CARRIERS-1:0][AXI_ADDR_W-1:0] addr_next;
  logic [NUM_CARRIERS-1:0][   BEATS_W-1:0] beats_next;
  logic [NUM_CARRIERS-1:0][   BEATS_W-1:0] abort_beats_next;

  // Burst limits: producer index, ring end, 4 KB page and carrier room. Each is clamped to the
  // longest burst before the tree of minimums to keep the wide subtractions short.
  function automatic logic [BEATS_W-1:0] smaller(input logic [BEATS_W-1:0] a,
                                                 input logic [BEATS_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic [RING_LOG_MAX-1:0] slot;
      logic [      SPAN_W-1:0] avail;
      logic [      SPAN_W-1:0] to_end;
      logic [      PAGE_W-1:0] page_pos;
      logic [        PAGE_W:0] to_page;
      logic [      HELD_W-1:0] room;
      logic [  RING_IDX_W-1:0] ahead;
      logic [     BEATS_W-1:0] avail_beats;
      logic [     BEATS_W-1:0] end_beats;
      logic [     BEATS_W-1:0] page_beats;
      logic [     BEATS_W-1:0] room_beats;
      logic [     BEATS_W-1:0] snap_beats;
      logic [      OFFSET_W:0] low_sum;

      // A ring holds at most 2^12 entries, so the entries not yet fetched take 13 bits. Sizes that
      // wrap come only in the two locked cycles after a ring reset.
      slot = RING_LOG_MAX'(fptr_q[c] & mask_q[c]);
      avail = SPAN_W'(prod_q[c]) - SPAN_W'(fptr_q[c]);
      to_end = span_q[c] - SPAN_W'(slot);
      page_pos = base_q[c][BYTE_SHIFT+:PAGE_W] + slot[PAGE_W-1:0];
      to_page = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(page_pos);
      room = (cap_q > held_q[c]) ? cap_q - held_q[c] : '0;
      ahead = snap_q[c] - fptr_q[c];

      avail_beats = (avail < SPAN_W'(DESC_BURST_MAX)) ? BEATS_W'(avail) : BEATS_W'(DESC_BURST_MAX);
      end_beats = (to_end < SPAN_W'(DESC_BURST_MAX)) ? BEATS_W'(to_end) : BEATS_W'(DESC_BURST_MAX);
      page_beats = (to_page < (PAGE_W + 1)'(DESC_BURST_MAX)) ? BEATS_W'(to_page) :
          BEATS_W'(DESC_BURST_MAX);
      room_beats = (room < HELD_W'(DESC_BURST_MAX)) ? BEATS_W'(room) : BEATS_W'(DESC_BURST_MAX);

      // Fetch pointer may pass snapshot
      if (ahead[RING_IDX_W-1]) snap_beats = '0;
      else if (ahead < RING_IDX_W'(DESC_BURST_MAX)) snap_beats = BEATS_W'(ahead);
      else snap_beats = BEATS_W'(DESC_BURST_MAX);

      beats_next[c] = smaller(smaller(avail_beats, end_beats), smaller(page_beats, room_beats));
      abort_beats_next[c] = smaller(beats_next[c], snap_beats);
      if (size_log_q[c] == '0) beats_next[c] = '0;
      if ((size_log_q[c] == '0) || !pend_q[c]) abort_beats_next[c] = '0;

      // The entry offset spans 16 bits, so the upper base only takes the carry, and its
      // increment is formed beside the low add.
      low_sum = (OFFSET_W + 1)'(base_q[c][OFFSET_W-1:0]) + ((OFFSET_W + 1)'(slot) << BYTE_SHIFT);
      addr_next[c][OFFSET_W-1:0] = low_sum[OFFSET_W-1:0];
      addr_next[c][AXI_ADDR_W-1:OFFSET_W] = low_sum[OFFSET_W] ?
          base_q[c][AXI_ADDR_W-1:OFFSET_W] + 1'b1 : base_q[c][AXI_ADDR_W-1:OFFSET_W];
    end
  end

  // The size is reset, because a stale size would fetch a ring whose producer index has returned
  // to zero. With ENABLE low only a ring with a pending abort has a size.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q  <= '0;
      enable_q <= 1'b0;
    end else begin
      beats_q  <= ring.enable ? beats_next : abort_beats_next;
      enable_q <= ring.enable;
    end
  end

  always_ff @(posedge clk) begin
    addr_q <= addr_next;
  end

  // ==========================================================================
  // Round-robin pick and read address
  // ==========================================================================

  localparam int CAP_LEVELS = 1 << CAP_W;

  logic [NUM_CARRIERS-1:0][  CAP_LEVELS-1:0] fits;
  logic [NUM_CARRIERS-1:0]                   room;
  logic [NUM_CARRIERS-1:0]                   eligible;
  logic [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] ahead;
  logic [NUM_CARRIERS-1:0]                   issue;
  logic [   CARRIER_W-1:0]                   issue_ring;
  logic                                      issue_any;
  logic [   CARRIER_W-1:0]                   last_q;
  logic                                      ar_valid_q;
  logic [   CARRIER_W-1:0]                   ar_ring_q;
  logic [  AXI_ADDR_W-1:0]                   ar_addr_q;
  logic [     BEATS_W-1:0]                   ar_beats_q;

  // The cap is checked again here because a lowered CARRIER_CAP reaches beats_q two cycles late.
  // The sum of held and sized entries is compared with every cap value from registers alone, and
  // the live cap only selects the answer, to keep the comparison off the issue path.
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int level = 0; level < CAP_LEVELS; level++) begin
        fits[c][level] = (held_q[c] + HELD_W'(beats_q[c])) <=
            ((level > CARRIER_CAP_MAX) ? HELD_W'(CARRIER_CAP_MAX) : HELD_W'(level));
      end
      room[c] = fits[c][ring.carrier_cap];
      eligible[c] = (beats_q[c] != '0) && !lock_q[c] && room[c];
    end

    // Sizes taken with ENABLE high are not used in the cycle in which ENABLE falls
    if ((enable_q && !ring.enable) || ar_valid_q ||
        (out_total_q >= BURST_CNT_W'(DESC_BURSTS_OUT))) begin
      eligible = '0;
    end
  end

  // Rotation order after the last ring served, from last_q alone
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int other = 0; other < NUM_CARRIERS; other++) begin
        logic [CARRIER_W-1:0] rank_c;
        logic [CARRIER_W-1:0] rank_other;
        rank_c = CARRIER_W'(c) - last_q - 1'b1;
        rank_other = CARRIER_W'(other) - last_q - 1'b1;
        ahead[c][other] = rank_other < rank_c;
      end
    end
  end

  always_comb begin
    issue_any  = eligible != '0;
    issue_ring = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      issue[c] = eligible[c] && ((eligible & ahead[c]) == '0);
      if (issue[c]) issue_ring = issue_ring | CARRIER_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      last_q     <= '0;
    end else begin
      if (issue_any) begin
        ar_valid_q <= 1'b1;
        last_q     <= issue_ring;
      end else if (axi.arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  // One-hot select, since issue has at most one bit set
  logic [AXI_ADDR_W-1:0] issue_addr;
  logic [   BEATS_W-1:0] issue_beats;

  always_comb begin
    issue_addr  = '0;
    issue_beats = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (issue[c]) begin
        issue_addr  = issue_addr | addr_q[c];
        issue_beats = issue_beats | beats_q[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_ring_q  <= '0;
      ar_beats_q <= '0;
    end else if (issue_any) begin
      ar_ring_q  <= issue_ring;
      ar_beats_q <= issue_beats;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_any) begin
      ar_addr_q <= issue_addr;
    end
  end

  assign axi.arvalid = ar_valid_q && rst_n;
  assign axi.arid    = AXI_ID_W'(ar_ring_q);
  assign axi.araddr  = ar_addr_q;
  assign axi.arlen   = AXI_LEN_W'(ar_beats_q - 1'b1);
  assign axi.arsize  = AXI_SIZE_16B;
  assign axi.arburst = AXI_BURST_INCR;

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic                  rready_q;
  logic                  r_fire;
  logic                  r_end;
  logic [ CARRIER_W-1:0] r_ring;
  logic                  b0_valid_q;
  logic [ CARRIER_W-1:0] b0_ring_q;
  logic [RING_IDX_W-1:0] b0_idx_q;
  logic                  b0_err_q;
  logic [AXI_DATA_W-1:0] b0_data_q;

  assign r_fire     = axi.rvalid && axi.rready;
  assign r_end      = r_fire && axi.rlast;
  assign r_ring     = CARRIER_W'(axi.rid);
  assign axi.rready = rready_q && rst_n;

  // Entries reserved, RREADY always high
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_q   <= 1'b0;
      b0_valid_q <= 1'b0;
    end else begin
      rready_q   <= 1'b1;
      b0_valid_q <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b0_ring_q <= '0;
      b0_idx_q  <= '0;
      b0_err_q  <= 1'b0;
    end else if (r_fire) begin
      b0_ring_q <= r_ring;
      b0_idx_q  <= cons_q[r_ring];
      b0_err_q  <= axi.rresp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      b0_data_q <= axi.rdata;
    end
  end

  assign beat.valid         = b0_valid_q;
  assign beat.ring          = b0_ring_q;
  assign beat.idx           = b0_idx_q;
  assign beat.err           = b0_err_q;
  assign beat.data          = b0_data_q;
  assign beat.abort_pending = pend_q;
  assign beat.abort_snap    = snap_q;

  // ==========================================================================
  // Indices, reservations and outstanding bursts
  // ==========================================================================

  logic [NUM_CARRIERS-1:0] freed;
  logic [NUM_CARRIERS-1:0] arrived;
  logic [NUM_CARRIERS-1:0] ended;
  logic [NUM_CARRIERS-1:0] reset_q;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      freed[c]   = free.valid && (free.carrier == CARRIER_W'(c));
      arrived[c] = r_fire && (r_ring == CARRIER_W'(c));
      ended[c]   = r_end && (r_ring == CARRIER_W'(c));
    end
  end

  // Both outcomes of an issue are formed ahead, so that issue only selects
  logic [NUM_CARRIERS-1:0][     HELD_W-1:0] held_kept;
  logic [NUM_CARRIERS-1:0][     HELD_W-1:0] held_taken;
  logic [NUM_CARRIERS-1:0][BURST_CNT_W-1:0] out_kept;
  logic [NUM_CARRIERS-1:0][BURST_CNT_W-1:0] out_taken;
  logic [NUM_CARRIERS-1:0][ RING_IDX_W-1:0] fptr_taken;
  logic [ BURST_CNT_W-1:0]                  total_kept;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      held_kept[c]  = held_q[c] - HELD_W'(freed[c]);
      held_taken[c] = held_kept[c] + HELD_W'(beats_q[c]);
      out_kept[c]   = out_ring_q[c] - BURST_CNT_W'(ended[c]);
      out_taken[c]  = out_kept[c] + 1'b1;
      fptr_taken[c] = fptr_q[c] + RING_IDX_W'(beats_q[c]);
    end
    total_kept = out_total_q - BURST_CNT_W'(r_end);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fptr_q      <= '0;
      cons_q      <= '0;
      held_q      <= '0;
      out_ring_q  <= '0;
      out_total_q <= '0;
      lock_q      <= '0;
      reset_q     <= '0;
    end else begin
      reset_q     <= ring.ring_reset;
      lock_q      <= issue | ring.ring_reset | reset_q;
      out_total_q <= issue_any ? total_kept + 1'b1 : total_kept;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        held_q[c]     <= issue[c] ? held_taken[c] : held_kept[c];
        out_ring_q[c] <= issue[c] ? out_taken[c] : out_kept[c];
        if (ring.ring_reset[c]) begin
          fptr_q[c] <= '0;
          cons_q[c] <= '0;
        end else begin
          if (issue[c]) fptr_q[c] <= fptr_taken[c];
          if (arrived[c]) cons_q[c] <= cons_q[c] + 1'b1;
        end
      end
    end
  end

  // The register block ignores a RING_SIZE write while the ring has a burst outstanding
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) ring.fetch_busy[c] = (out_ring_q[c] != '0);
  end

  assign ring.cons = cons_q;

  // ==========================================================================
  // Carrier aborts
  // ==========================================================================

  // Completion waits ABORT_SETTLE cycles, because the table reports its marks two edges after
  // abort_evt. The consumer index can be past the snapshot, and with rings of at most 2^12 the
  // sign of the 16-bit distance tells whether it was reached.
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      snap_distance[c] = cons_q[c] - snap_q[c];
      abort_start[c] = ring.abort_req[c] && !pend_q[c];
      abort_finish[c] = pend_q[c] && (settle_q[c] == SETTLE_W'(ABORT_SETTLE)) &&
          !snap_distance[c][RING_IDX_W-1] && (out_ring_q[c] == '0) &&
          !(b0_valid_q && (b0_ring_q == CARRIER_W'(c))) && !stat.check_ring_busy[c] &&
          !stat.table_ring_busy[c] && !stat.carrier_marked[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q       <= '0;
      settle_q     <= '0;
      abort_evt_q  <= '0;
      abort_done_q <= '0;
    end else begin
      abort_evt_q  <= abort_start;
      abort_done_q <= abort_finish;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (abort_start[c]) begin
          pend_q[c]   <= 1'b1;
          settle_q[c] <= '0;
        end else if (abort_finish[c]) begin
          pend_q[c] <= 1'b0;
        end else if (pend_q[c] && (settle_q[c] != SETTLE_W'(ABORT_SETTLE))) begin
          settle_q[c] <= settle_q[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (abort_start[c]) snap_q[c] <= ring.prod[c];
      end
    end
  end

  assign cancel.abort_evt   = abort_evt_q;
  assign ring.abort_pending = pend_q;
  assign ring.abort_done    = abort_done_q;

  // ==========================================================================
  // Idle
  // ==========================================================================

  logic idle_q;

  // A burst picked in the last cycle of ENABLE clears IDLE at once, so IDLE read after ENABLE
  // falls also covers it and a RING_SIZE write made then is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !issue_any && !ar_valid_q && (out_total_q == '0) && (pend_q == '0) && !b0_valid_q && !stat.check_busy &&
          !stat.records_pending && !stat.dispatch_busy && !stat.retire_busy;
    end
  end

  assign ring.idle = idle_q;

endmodule
