// ----------------------------------------------------------------------------
// ksc_result_writer.sv : result records to the ring over AXI4
// ----------------------------------------------------------------------------

module ksc_result_writer
  import ksc_pkg::*;
#(
    parameter int NUM_CORES = MAX_CORES
) (
    input logic                clk,
    input logic                rst_n,
          ksc_rec_if.writer    rec,
          ksc_pay_if.writer    pay  [NUM_CORES],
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
  localparam int SEG_BEATS = 7;
  localparam int PAY_BEAT_W = $clog2(2 * SEG_BEATS);
  localparam int LANE_W = $clog2(AXI_DATA_W);
  localparam int SLOT_ADDR_LSB = $clog2(PAY_SLOT_BYTES);
  localparam int STREAM_W = 2;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // ==========================================================================
  // Write buffer
  // ==========================================================================

  // Records in flight
  logic      [ENTRIES-1:0][   REC_W-1:0] entry_data_q;
  axi_addr_t [ENTRIES-1:0]               entry_addr_q;
  logic      [ENTRIES-1:0]               entry_stale_q;

  // A record is ready when its content is final. A UCI record is ready once its payload streams
  // are taken and its slot is written, and the AW and W channels stop at a record that is not.
  logic      [ENTRIES-1:0]               entry_ready_q;
  logic      [ENTRIES-1:0]               entry_open_q;
  logic      [ENTRIES-1:0]               entry_found_q;
  logic      [ENTRIES-1:0]               entry_slot_q;
  logic      [ENTRIES-1:0]               entry_two_q;
  logic      [ENTRIES-1:0][  CORE_W-1:0] entry_core_q;
  logic      [ENTRIES-1:0][STREAM_W-1:0] entry_streams_q;
  logic      [ENTRIES-1:0][ UCI_A_W-1:0] entry_a_q;

  ptr_t                                  alloc_ptr_q;
  ptr_t                                  aw_ptr_q;
  ptr_t                                  w_ptr_q;
  ptr_t                                  b_ptr_q;
  logic                                  w_beat_q;
  logic                                  running_q;

  ring_idx_t                             issue_idx_q;
  ring_idx_t                             prod_q;

  logic      [ENTRY_W-1:0]               alloc_entry;
  logic      [ENTRY_W-1:0]               aw_entry;
  logic      [ENTRY_W-1:0]               w_entry;
  logic      [ENTRY_W-1:0]               b_entry;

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

  // ==========================================================================
  // UCI preparation
  // ==========================================================================

  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_WAIT,
    PREP_JOIN,
    PREP_SLOT
  } prep_state_e;

  prep_state_e                                prep_state_q;
  ptr_t                                       prep_ptr_q;
  entry_t                                     prep_entry;
  logic                                       prep_found;
  ptr_t                                       prep_oldest;
  logic        [ NUM_CORES-1:0][STREAM_W-1:0] owed;
  logic        [ NUM_CORES-1:0][STREAM_W-1:0] held;
  logic        [  STREAM_W-1:0]               prep_streams;
  logic        [  STREAM_W-1:0]               prep_held;
  logic                                       streams_in;
  logic                                       join_start;
  logic                                       join_valid;
  logic        [PAY_BEAT_W-1:0]               join_beat;
  logic        [AXI_DATA_W-1:0]               join_data;
  logic                                       join_done;
  logic                                       free;
  logic                                       finish;

  logic                                       slot_aw_valid;
  logic                                       slot_w_valid;
  logic                                       slot_aw_done;
  logic                                       slot_w_done;
  logic                                       slot_b_done;
  logic                                       slot_aw_sent_q;
  logic                                       slot_w_sent_q;
  logic                                       slot_aw_held_q;
  logic                                       slot_form;
  axi_addr_t                                  slot_addr_q;
  logic        [PAY_BEAT_W-1:0]               slot_beat_q;
  logic        [PAY_BEAT_W-1:0]               slot_last_q;
  logic        [AXI_DATA_W-1:0]               slot_data;
  logic        [   UCI_A_W-1:0]               slot_beats;
  ring_idx_t                                  slot_seq_q;

  // Oldest record that is not ready, and per core the streams owed by its oldest open record
  always_comb begin
    logic [NUM_CORES-1:0] seen;
    ptr_t                 live;
    live        = alloc_ptr_q - b_ptr_q;
    prep_found  = 1'b0;
    prep_oldest = b_ptr_q;
    seen        = '0;
    owed        = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      ptr_t ptr;
      ptr = b_ptr_q + PTR_W'(i);
      if ((live > PTR_W'(i)) && !entry_ready_q[ptr[ENTRY_W-1:0]]) begin
        prep_found  = 1'b1;
        prep_oldest = ptr;
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      entry_t entry;
      entry = entry_t'(b_entry + ENTRY_W'(i));
      for (int c = 0; c < NUM_CORES; c++) begin
        if ((live > PTR_W'(i)) && entry_open_q[entry] && !seen[c] &&
            (entry_core_q[entry] == CORE_W'(c))) begin
          seen[c] = 1'b1;
          owed[c] = entry_streams_q[entry];
        end
      end
    end
  end

  // A record that owes no stream does not wait, because its core's buffer may already hold
  // the first stream of the next UCI.
  always_comb begin
    prep_entry = prep_ptr_q[ENTRY_W-1:0];
    prep_streams = entry_streams_q[prep_entry];
    prep_held = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (entry_core_q[prep_entry] == CORE_W'(c)) prep_held = held[c];
    end
    streams_in = (prep_streams == '0) || (prep_held == prep_streams);
    join_start   = (prep_state_q == PREP_WAIT) && streams_in &&
        (entry_found_q[prep_entry] || entry_slot_q[prep_entry]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_state_q <= PREP_IDLE;
      prep_ptr_q   <= '0;
    end else begin
      unique case (prep_state_q)
        PREP_IDLE: begin
          if (prep_found) begin
            prep_state_q <= PREP_WAIT;
            prep_ptr_q   <= prep_oldest;
          end
        end
        PREP_WAIT: begin
          if (join_start) prep_state_q <= PREP_JOIN;
          else if (streams_in) prep_state_q <= PREP_IDLE;
        end
        PREP_JOIN: begin
          if (join_done) prep_state_q <= entry_slot_q[prep_entry] ? PREP_SLOT : PREP_IDLE;
        end
        PREP_SLOT: begin
          if (slot_b_done) prep_state_q <= PREP_IDLE;
        end
        default: prep_state_q <= PREP_IDLE;
      endcase
    end
  end

  // The buffer is released once its last beat is on the bus, and the record waits for the
  // slot's write response.
  always_comb begin
    finish = 1'b0;
    free   = 1'b0;
    unique case (prep_state_q)
      PREP_WAIT: begin
        finish = streams_in && !join_start;
        free   = finish && (prep_streams != '0);
      end
      PREP_JOIN: begin
        finish = join_done && !entry_slot_q[prep_entry];
        free   = finish;
      end
      PREP_SLOT: begin
        finish = slot_b_done;
        free   = slot_w_done && axi.wlast;
      end
      default: ;
    endcase
  end

  ksc_result_payload #(
      .NUM_CORES(NUM_CORES)
  ) u_payload (
      .clk         (clk),
      .rst_n       (rst_n),
      .running     (running_q),
      .pay         (pay),
      .owed        (owed),
      .held        (held),
      .join_start  (join_start),
      .core        (entry_core_q[prep_entry]),
      .a           (entry_a_q[prep_entry]),
      .two_segments(entry_two_q[prep_entry]),
      .join_valid  (join_valid),
      .join_beat   (join_beat),
      .join_data   (join_data),
      .join_done   (join_done),
      .read_beat   (slot_beat_q),
      .read_data   (slot_data),
      .free        (free)
  );

  // ==========================================================================
  // Payload slot burst
  // ==========================================================================

  // The slot address and length are formed in every join and slot cycle until AWVALID rises,
  // so AWADDR takes PAY_BASE and RES_SIZE of the cycle before the rise and comes from a register.
  always_comb begin
    slot_beats = (entry_a_q[prep_entry] + UCI_A_W'(AXI_DATA_W - 1)) >> LANE_W;
    slot_aw_valid = (prep_state_q == PREP_SLOT) && !slot_aw_sent_q && (aw_ptr_q == prep_ptr_q);
    slot_form = ((prep_state_q == PREP_JOIN) || (prep_state_q == PREP_SLOT)) &&
        !slot_aw_valid && !slot_aw_held_q;
    slot_w_valid = (prep_state_q == PREP_SLOT) && !slot_w_sent_q && (w_ptr_q == prep_ptr_q);
    slot_aw_done = slot_aw_valid && rst_n && axi.awready;
    slot_w_done = slot_w_valid && rst_n && axi.wready;
    slot_b_done   = axi.bvalid && axi.bready && (prep_state_q == PREP_SLOT) &&
        !entry_ready_q[b_entry];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (prep_state_q != PREP_SLOT)) begin
      slot_aw_sent_q <= 1'b0;
      slot_w_sent_q  <= 1'b0;
      slot_aw_held_q <= 1'b0;
      slot_beat_q    <= '0;
    end else begin
      if (slot_aw_valid) slot_aw_held_q <= 1'b1;
      if (slot_aw_done) slot_aw_sent_q <= 1'b1;
      if (slot_w_done) begin
        slot_beat_q <= slot_beat_q + PAY_BEAT_W'(1);
        if (slot_beat_q == slot_last_q) slot_w_sent_q <= 1'b1;
      end
    end
  end

  // The sequence number is taken while the record waits, ahead of its first join cycle
  always_ff @(posedge clk) begin
    slot_seq_q <= entry_data_q[prep_entry][REC_SEQ_LSB+:SEQ_W];
    if (slot_form) begin
      slot_addr_q <= res.pay_base +
          (axi_addr_t'(ring_idx_t'(slot_seq_q & slot_mask)) << SLOT_ADDR_LSB);
      slot_last_q <= PAY_BEAT_W'(slot_beats - UCI_A_W'(1));
    end
  end

  // Record content
  always_ff @(posedge clk) begin
    if (accept) begin
      entry_data_q[alloc_entry]    <= rec_bits;
      entry_addr_q[alloc_entry]    <= rec_addr;
      entry_found_q[alloc_entry]   <= rec.rec.uci && (rec.rec.code == RES_UCI_FOUND);
      entry_slot_q[alloc_entry]    <= rec.rec.uci && rec.rec.pay_write;
      entry_two_q[alloc_entry]     <= rec.rec.two_segments;
      entry_core_q[alloc_entry]    <= rec.rec.pay_core;
      entry_streams_q[alloc_entry] <= rec.rec.uci ? rec.rec.pay_streams : '0;
      entry_a_q[alloc_entry]       <= rec.rec.a;
    end

    // joined payload bits a_0 .. a_139 into the record
    if (join_valid && entry_found_q[prep_entry]) begin
      if (join_beat == PAY_BEAT_W'(0)) begin
        entry_data_q[prep_entry][REC_PAYLOAD_LO_LSB+:REC_PAYLOAD_LO_W] <= join_data;
      end
      if (join_beat == PAY_BEAT_W'(1)) begin
        entry_data_q[prep_entry][REC_PAYLOAD_HI_LSB+:REC_PAYLOAD_HI_W] <=
            join_data[REC_PAYLOAD_HI_W-1:0];
      end
    end
    if (slot_b_done && axi.bresp[RESP_ERR_BIT]) begin
      entry_data_q[prep_entry][REC_CODE_LSB+:RES_CODE_W] <= RES_PAY_ERROR;
    end
  end

  // ==========================================================================
  // AXI channels
  // ==========================================================================

  logic             aw_done;
  logic             w_done;
  logic             b_done;
  logic [REC_W-1:0] w_record;

  logic             rec_aw_valid;
  logic             rec_w_valid;

  always_comb begin
    w_record     = entry_data_q[w_entry];
    rec_aw_valid = (aw_ptr_q != alloc_ptr_q) && entry_ready_q[aw_entry];
    rec_w_valid  = (w_ptr_q != alloc_ptr_q) && entry_ready_q[w_entry];

    axi.awvalid  = (rec_aw_valid || slot_aw_valid) && rst_n;
    axi.awid     = '0;
    axi.awaddr   = slot_aw_valid ? slot_addr_q : entry_addr_q[aw_entry];
    axi.awlen    = slot_aw_valid ? AXI_LEN_W'(slot_last_q) : AXI_LEN_W'(REC_BEATS - 1);
    axi.awsize   = AXI_SIZE_16B;
    axi.awburst  = AXI_BURST_INCR;

    axi.wvalid   = (rec_w_valid || slot_w_valid) && rst_n;
    if (slot_w_valid) axi.wdata = slot_data;
    else axi.wdata = w_beat_q ? w_record[AXI_DATA_W+:AXI_DATA_W] : w_record[0+:AXI_DATA_W];
    axi.wstrb  = '1;
    axi.wlast  = slot_w_valid ? (slot_beat_q == slot_last_q) : w_beat_q;

    axi.bready = running_q && rst_n;

    aw_done    = rec_aw_valid && rst_n && axi.awready;
    w_done     = rec_w_valid && rst_n && axi.wready;
    b_done     = axi.bvalid && axi.bready && entry_ready_q[b_entry];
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
      entry_ready_q <= '0;
      entry_open_q  <= '0;
    end else begin
      running_q <= 1'b1;

      if (accept) begin
        alloc_ptr_q                <= alloc_ptr_q + 1'b1;
        issue_idx_q                <= issue_idx_q + 1'b1;
        entry_stale_q[alloc_entry] <= 1'b0;
        entry_ready_q[alloc_entry] <= !rec.rec.uci;
        entry_open_q[alloc_entry]  <= rec.rec.uci && (rec.rec.pay_streams != '0);
      end
      if (finish) entry_ready_q[prep_entry] <= 1'b1;
      if (free || finish) entry_open_q[prep_entry] <= 1'b0;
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
      wr_error_q  <= (b_done || slot_b_done) && axi.bresp[RESP_ERR_BIT];
      record_ok_q <= b_done && !axi.bresp[RESP_ERR_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (b_done && axi.bresp[RESP_ERR_BIT]) wr_error_addr_q <= entry_addr_q[b_entry];
    if (slot_b_done && axi.bresp[RESP_ERR_BIT]) wr_error_addr_q <= slot_addr_q;
  end

  // ==========================================================================
  // Interrupt coalescing
  // ==========================================================================

  logic [COAL_COUNT_W-1:0] coal_done_q;
  logic                    coal_armed_q;
  logic [COAL_TIMER_W-1:0] coal_elapsed_q;
  logic                    irq_result_q;

  logic [  COAL_SUM_W-1:0] coal_threshold;
  logic                    reach_now;
  logic                    reach_next;
  logic                    fire_count;
  logic                    fire_timer;
  logic                    fire;

  // The count is compared in every cycle, not only on a completion, so a COAL_COUNT lowered
  // to or below the records already completed fires at once. Both compares read registers, and a
  // write response only selects the second, to keep the adder off the BVALID input's path.
  always_comb begin
    coal_threshold = (res.coal_count == '0) ? COAL_SUM_W'(1) : COAL_SUM_W'(res.coal_count);
    reach_now      = COAL_SUM_W'(coal_done_q) >= coal_threshold;
    reach_next     = COAL_SUM_W'(coal_done_q) + COAL_SUM_W'(1) >= coal_threshold;
    fire_count     = reach_now || (completed && reach_next);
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
