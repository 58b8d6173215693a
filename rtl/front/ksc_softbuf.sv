// ----------------------------------------------------------------------------
// ksc_softbuf.sv : double-buffered soft-bit slot buffer
// ----------------------------------------------------------------------------

module ksc_softbuf
  import ksc_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          ksc_axis_if.sink    axis,
          ksc_ctx_if.user     ctx,
          ksc_fill_if.softbuf fill,
          ksc_sbrd_if.softbuf rd,
          ksc_evt_if.source   evt
);

  // ==========================================================================
  // Bank geometry
  // ==========================================================================

  // A segment is one row of macros (256 rows), and its depth is a power of two, so every
  // segment address is legal. The last segment is half used.
  localparam int SEG_ADDR_W = 8;
  localparam int SEG_ROWS = 1 << SEG_ADDR_W;
  localparam int NUM_SEGS = (BANK_ROWS + SEG_ROWS - 1) / SEG_ROWS;
  localparam int SEG_W = ROW_ADDR_W - SEG_ADDR_W;
  localparam int REGION_END_W = ROW_ADDR_W + 2;
  localparam int SIZE_LLRS_W = CCE_CNT_W + $clog2(CCE_LLRS);

  typedef enum logic [1:0] {
    PKT_DISCARD,
    PKT_IDLE,
    PKT_WRITE,
    PKT_FULL
  } pkt_state_e;

  typedef logic [NUM_CARRIERS-1:0][ROW_ADDR_W-1:0] carrier_rows_t;

  // Stream LLR to channel range
  function automatic llr_ch_t clamp_lane(input llr_t value);
    if (value > llr_t'(LLR_CH_MAX)) return LLR_CH_W'(LLR_CH_MAX);
    if (value < llr_t'(-LLR_CH_MAX)) return LLR_CH_W'(-LLR_CH_MAX);
    return value[LLR_CH_W-1:0];
  endfunction

  // ==========================================================================
  // Port ready
  // ==========================================================================

  // Ready rises one cycle after reset is released. Holding it low in the cycle reset rises
  // keeps the stream and the reader quiet until every stage has left reset. After that it
  // drops only for a cycle that a waiting read claims (see the read port).
  localparam int WRITE_LATENCY = 3;

  logic                     out_of_reset_q;
  logic [WRITE_LATENCY-1:0] yield_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign axis.tready = out_of_reset_q && rst_n && !yield_q[0];

  // ==========================================================================
  // Stage 1: accepted beat
  // ==========================================================================

  logic                 beat;
  logic                 s1_valid;
  logic [    ROW_W-1:0] s1_row;
  logic                 s1_first;
  logic                 s1_last;
  logic [CARRIER_W-1:0] s1_carrier;
  logic [   SLOT_W-1:0] s1_slot;

  assign beat = axis.tvalid && axis.tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      for (int lane = 0; lane < LANES; lane++) begin
        s1_row[lane*LLR_CH_W+:LLR_CH_W] <= clamp_lane(axis.tdata[lane*LLR_W+:LLR_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_first   <= 1'b0;
      s1_last    <= 1'b0;
      s1_carrier <= '0;
      s1_slot    <= '0;
    end else if (beat) begin
      s1_first   <= axis.tuser[TUSER_FIRST_BIT];
      s1_last    <= axis.tlast;
      s1_carrier <= axis.tuser[TUSER_CARRIER_LSB+:CARRIER_W];
      s1_slot    <= axis.tuser[TUSER_SLOT_LSB+:SLOT_W];
    end
  end

  // ==========================================================================
  // Stage 1: region lookup
  // ==========================================================================

  logic [      NUM_CTX-1:0] ctx_match;
  logic                     lookup_hit;
  logic [        CTX_W-1:0] lookup_ctx;
  logic [REGION_BASE_W-1:0] lookup_base;
  logic [    CCE_CNT_W-1:0] lookup_size;
  logic [ REGION_END_W-1:0] lookup_base_row;
  logic [ REGION_END_W-1:0] lookup_rows;
  logic [ REGION_END_W-1:0] lookup_end;

  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      ctx_match[x] = ctx.valid[x] && (ctx.cfg[x].slot == s1_slot);
    end
    lookup_ctx = '0;
    for (int x = NUM_CTX - 1; x >= 0; x--) begin
      if (ctx_match[x]) lookup_ctx = CTX_W'(x);
    end
    lookup_base = ctx.cfg[lookup_ctx].region_base[s1_carrier];
    lookup_size = ctx.cfg[lookup_ctx].region_size[s1_carrier];
    lookup_base_row = REGION_END_W'(lookup_base) * REGION_END_W'(REGION_UNIT_ROWS);
    lookup_rows = REGION_END_W'((SIZE_LLRS_W'(lookup_size) * SIZE_LLRS_W'(CCE_LLRS) +
                                SIZE_LLRS_W'(LANES - 1)) >> $clog2(LANES));
    lookup_end = lookup_base_row + lookup_rows;
    lookup_hit = (|ctx_match) && (lookup_size != '0) && (lookup_end <= REGION_END_W'(BANK_ROWS));
  end

  // ==========================================================================
  // Stage 2: packet state and fill levels
  // ==========================================================================

  logic                  s2_valid;
  logic [     ROW_W-1:0] s2_row;
  logic                  s2_first;
  logic                  s2_last;
  logic [ CARRIER_W-1:0] s2_carrier;
  logic                  s2_hit;
  logic [     CTX_W-1:0] s2_ctx;
  logic [ROW_ADDR_W-1:0] s2_base_row;
  logic [ROW_ADDR_W-1:0] s2_region_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_row <= s1_row;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_first       <= 1'b0;
      s2_last        <= 1'b0;
      s2_carrier     <= '0;
      s2_hit         <= 1'b0;
      s2_ctx         <= '0;
      s2_base_row    <= '0;
      s2_region_rows <= '0;
    end else if (s1_valid) begin
      s2_first       <= s1_first;
      s2_last        <= s1_last;
      s2_carrier     <= s1_carrier;
      s2_hit         <= lookup_hit;
      s2_ctx         <= lookup_ctx;
      s2_base_row    <= lookup_base_row[ROW_ADDR_W-1:0];
      s2_region_rows <= lookup_rows[ROW_ADDR_W-1:0];
    end
  end

  pkt_state_e                                       pkt_state;
  pkt_state_e                                       pkt_state_next;
  logic          [     CTX_W-1:0]                   pkt_ctx;
  logic          [     CTX_W-1:0]                   pkt_ctx_next;
  logic          [ CARRIER_W-1:0]                   pkt_carrier;
  logic          [ CARRIER_W-1:0]                   pkt_carrier_next;
  logic          [ROW_ADDR_W-1:0]                   pkt_row;
  logic          [ROW_ADDR_W-1:0]                   pkt_row_next;
  logic          [ROW_ADDR_W-1:0]                   pkt_left;
  logic          [ROW_ADDR_W-1:0]                   pkt_left_next;

  carrier_rows_t [   NUM_CTX-1:0]                   rows_q;
  carrier_rows_t [   NUM_CTX-1:0]                   rows_next;
  logic          [   NUM_CTX-1:0][NUM_CARRIERS-1:0] complete_q;
  logic          [   NUM_CTX-1:0][NUM_CARRIERS-1:0] complete_next;
  logic          [   NUM_CTX-1:0][NUM_CARRIERS-1:0] truncated_q;
  logic          [   NUM_CTX-1:0][NUM_CARRIERS-1:0] truncated_next;

  logic                                             abandon;
  pkt_state_e                                       state_now;
  logic                                             region_used;
  logic                                             wr_en;
  logic          [     CTX_W-1:0]                   wr_bank;
  logic          [ROW_ADDR_W-1:0]                   wr_row;
  logic                                             err_drop;
  logic                                             err_overrun;
  logic                                             err_trunc;
  logic                                             beat_dropped;

  always_comb begin
    pkt_state_next = pkt_state;
    pkt_ctx_next = pkt_ctx;
    pkt_carrier_next = pkt_carrier;
    pkt_row_next = pkt_row;
    pkt_left_next = pkt_left;
    rows_next = rows_q;
    complete_next = complete_q;
    truncated_next = truncated_q;
    wr_en = 1'b0;
    wr_bank = pkt_ctx;
    wr_row = pkt_row;
    err_drop = 1'b0;
    err_overrun = 1'b0;
    err_trunc = 1'b0;
    beat_dropped = 1'b0;

    // A closed or reopened context ends its open packet, whose remaining beats are dropped.
    abandon = ((pkt_state == PKT_WRITE) || (pkt_state == PKT_FULL)) &&
              (ctx.open[pkt_ctx] || !ctx.valid[pkt_ctx]);
    state_now = abandon ? PKT_DISCARD : pkt_state;
    pkt_state_next = state_now;

    region_used = (rows_q[s2_ctx][s2_carrier] != '0) || complete_q[s2_ctx][s2_carrier] ||
                  truncated_q[s2_ctx][s2_carrier];

    if (s2_valid && s2_first) begin
      // first beat while a packet is open
      if (state_now == PKT_WRITE) begin
        truncated_next[pkt_ctx][pkt_carrier] = 1'b1;
        err_trunc = 1'b1;
      end

      if (!s2_hit || ctx.open[s2_ctx] || !ctx.valid[s2_ctx]) begin
        err_drop       = 1'b1;
        beat_dropped   = 1'b1;
        pkt_state_next = s2_last ? PKT_IDLE : PKT_DISCARD;
      end else if (region_used) begin
        err_overrun    = 1'b1;
        beat_dropped   = 1'b1;
        pkt_state_next = s2_last ? PKT_IDLE : PKT_DISCARD;
      end else begin
        wr_en                         = 1'b1;
        wr_bank                       = s2_ctx;
        wr_row                        = s2_base_row;
        rows_next[s2_ctx][s2_carrier] = ROW_ADDR_W'(1);
        pkt_ctx_next                  = s2_ctx;
        pkt_carrier_next              = s2_carrier;
        pkt_row_next                  = s2_base_row + 1'b1;
        pkt_left_next                 = s2_region_rows - 1'b1;
        if (s2_region_rows == ROW_ADDR_W'(1)) begin
          complete_next[s2_ctx][s2_carrier] = 1'b1;
          pkt_state_next = s2_last ? PKT_IDLE : PKT_FULL;
        end else if (s2_last) begin
          truncated_next[s2_ctx][s2_carrier] = 1'b1;
          err_trunc = 1'b1;
          pkt_state_next = PKT_IDLE;
        end else begin
          pkt_state_next = PKT_WRITE;
        end
      end
    end else if (s2_valid) begin
      unique case (state_now)
        PKT_WRITE: begin
          wr_en                           = 1'b1;
          rows_next[pkt_ctx][pkt_carrier] = rows_q[pkt_ctx][pkt_carrier] + 1'b1;
          pkt_row_next                    = pkt_row + 1'b1;
          pkt_left_next                   = pkt_left - 1'b1;
          if (pkt_left == ROW_ADDR_W'(1)) begin
            complete_next[pkt_ctx][pkt_carrier] = 1'b1;
            pkt_state_next = s2_last ? PKT_IDLE : PKT_FULL;
          end else if (s2_last) begin
            truncated_next[pkt_ctx][pkt_carrier] = 1'b1;
            err_trunc = 1'b1;
            pkt_state_next = PKT_IDLE;
          end
        end
        PKT_FULL: begin
          err_overrun    = 1'b1;
          beat_dropped   = 1'b1;
          pkt_state_next = s2_last ? PKT_IDLE : PKT_DISCARD;
        end
        PKT_IDLE: begin
          err_drop       = 1'b1;
          beat_dropped   = 1'b1;
          pkt_state_next = s2_last ? PKT_IDLE : PKT_DISCARD;
        end
        default: begin
          beat_dropped   = 1'b1;
          pkt_state_next = s2_last ? PKT_IDLE : PKT_DISCARD;
        end
      endcase
    end

    // context open clears its regions last, so it wins over a write in the same cycle
    for (int x = 0; x < NUM_CTX; x++) begin
      if (ctx.open[x]) begin
        rows_next[x]      = '0;
        complete_next[x]  = '0;
        truncated_next[x] = '0;
        if (wr_en && (wr_bank == CTX_W'(x))) wr_en = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkt_state   <= PKT_DISCARD;
      pkt_ctx     <= '0;
      pkt_carrier <= '0;
      pkt_row     <= '0;
      pkt_left    <= '0;
      rows_q      <= '0;
      complete_q  <= '0;
      truncated_q <= '0;
    end else begin
      pkt_state   <= pkt_state_next;
      pkt_ctx     <= pkt_ctx_next;
      pkt_carrier <= pkt_carrier_next;
      pkt_row     <= pkt_row_next;
      pkt_left    <= pkt_left_next;
      rows_q      <= rows_next;
      complete_q  <= complete_next;
      truncated_q <= truncated_next;
    end
  end

  assign fill.rows      = rows_q;
  assign fill.complete  = complete_q;
  assign fill.truncated = truncated_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  logic [  ERR_W-1:0] evt_err_q;
  logic [NUM_CNT-1:0] evt_cnt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_err_q <= '0;
      evt_cnt_q <= '0;
    end else begin
      evt_err_q                     <= '0;
      evt_cnt_q                     <= '0;
      evt_err_q[ERR_STREAM_DROP]    <= err_drop;
      evt_err_q[ERR_STREAM_OVERRUN] <= err_overrun;
      evt_err_q[ERR_STREAM_TRUNC]   <= err_trunc;
      evt_cnt_q[CNT_DROPPED]        <= beat_dropped;
    end
  end

  assign evt.err = evt_err_q;
  assign evt.cnt = evt_cnt_q;

  // ==========================================================================
  // Stage 3: bank write
  // ==========================================================================

  logic                  s3_we;
  logic [     CTX_W-1:0] s3_bank;
  logic [ROW_ADDR_W-1:0] s3_row;
  logic [     ROW_W-1:0] s3_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_we <= 1'b0;
    end else begin
      s3_we <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      s3_bank <= wr_bank;
      s3_row  <= wr_row;
      s3_data <= s2_row;
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  // A read of the segment that the stream writes in this cycle waits. It holds TREADY low for
  // one cycle, and no further gap is taken while one is on its way (yield_q not zero), so the
  // stream keeps three cycles in four and a read waits at most four cycles.
  logic             read_clash;
  logic             yield_now;
  logic             rd_fire;
  logic             rd_take;
  logic             r1_valid;
  logic [CTX_W-1:0] r1_bank;
  logic [SEG_W-1:0] r1_seg;
  logic             rsp_valid_q;
  logic [ROW_W-1:0] rsp_data_q;

  assign read_clash = s3_we && (s3_bank == rd.req_bank) &&
                      (s3_row[SEG_ADDR_W+:SEG_W] == rd.req_row[SEG_ADDR_W+:SEG_W]);
  assign yield_now = rd.req_valid && read_clash && (yield_q == '0);
  assign rd.req_ready = out_of_reset_q && rst_n && !read_clash;
  assign rd_fire = rd.req_valid && rd.req_ready;

  // The RAM enable leaves out rst_n, which has no buffer tree until layout. A read that
  // reaches a RAM in the first reset cycle changes nothing, because its response is dropped.
  assign rd_take = rd.req_valid && out_of_reset_q && !read_clash;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      yield_q <= '0;
    end else begin
      yield_q <= {yield_q[WRITE_LATENCY-2:0], yield_now};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid    <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      r1_valid    <= rd_fire;
      rsp_valid_q <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) begin
      r1_bank <= rd.req_bank;
      r1_seg  <= rd.req_row[SEG_ADDR_W+:SEG_W];
    end
  end

  // ==========================================================================
  // Bank macros
  // ==========================================================================

  // The segment select spans 16 values and the bank 14 segments, so the two spare entries
  // read zero and every select value is legal.
  localparam int SEG_SLOTS = 1 << SEG_W;

  logic [NUM_CTX-1:0][SEG_SLOTS-1:0][ROW_W-1:0] seg_rdata;

  for (genvar b = 0; b < NUM_CTX; b++) begin : g_bank
    for (genvar s = 0; s < NUM_SEGS; s++) begin : g_seg
      logic                  write_here;
      logic                  read_here;
      logic                  en;
      logic [SEG_ADDR_W-1:0] addr;

      assign write_here = s3_we && (s3_bank == CTX_W'(b)) && (s3_row[SEG_ADDR_W+:SEG_W] == SEG_W'(s));
      assign read_here  = rd_take && (rd.req_bank == CTX_W'(b)) &&
                          (rd.req_row[SEG_ADDR_W+:SEG_W] == SEG_W'(s));
      assign en = write_here || read_here;
      assign addr = write_here ? s3_row[SEG_ADDR_W-1:0] : rd.req_row[SEG_ADDR_W-1:0];

      ksc_ram_sp #(
          .DEPTH(SEG_ROWS),
          .WIDTH(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (write_here),
          .addr (addr),
          .wdata(s3_data),
          .rdata(seg_rdata[b][s])
      );
    end

    for (genvar s = NUM_SEGS; s < SEG_SLOTS; s++) begin : g_spare
      assign seg_rdata[b][s] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid) begin
      rsp_data_q <= seg_rdata[r1_bank][r1_seg];
    end
  end

  assign rd.rsp_valid = rsp_valid_q;
  assign rd.rsp_data  = rsp_data_q;

endmodule
