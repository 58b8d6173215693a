// ----------------------------------------------------------------------------
// tb_event_timing.sv : stream and result event cycles at the registers
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_event_timing;
  import ksc_pkg::*;
  import ksc_unit_tb_pkg::*;
  import ksc_unit_bus_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam longint WATCHDOG_CYCLES = 20_000;
  localparam int WAIT_LIMIT = 200;
  localparam int COAL_TIMER_CYCLES = 20;
  localparam int RES_LOG = 4;
  localparam logic [31:0] RES_BASE_ADDR = 32'h0004_0000;

  // register offsets and bits of the Interface Specification, section 5
  localparam logic [11:0] OFS_IRQ_STATUS = 12'h010;
  localparam logic [11:0] OFS_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] OFS_ERR_STATUS = 12'h018;
  localparam logic [11:0] OFS_SLOT_DONE = 12'h02C;
  localparam logic [11:0] OFS_RES_BASE_LO = 12'h040;
  localparam logic [11:0] OFS_RES_SIZE = 12'h048;
  localparam logic [11:0] OFS_RES_PROD = 12'h04C;
  localparam logic [11:0] OFS_COAL_COUNT = 12'h054;
  localparam logic [11:0] OFS_COAL_TIMER = 12'h058;
  localparam logic [11:0] OFS_PAY_BASE_LO = 12'h05C;
  localparam logic [11:0] OFS_ERR_ADDR_LO = 12'h01C;
  localparam logic [11:0] OFS_SLOT_NUM = 12'h200;
  localparam logic [11:0] OFS_COMMIT = 12'h214;
  localparam logic [11:0] OFS_REGION = 12'h240;
  localparam logic [11:0] OFS_CNT_RECORD = 12'h308;
  localparam logic [11:0] OFS_CNT_DROPPED = 12'h31C;
  localparam int IRQ_RESULT = 0;
  localparam int ERR_BIT_STREAM_DROP = 3;
  localparam int ERR_BIT_REC_WRITE = 0;
  localparam logic [31:0] PAY_BASE_OLD = 32'h8000_0000;
  localparam logic [31:0] PAY_BASE_NEW = 32'h9000_0000;
  localparam int UCI_SIZE = 200;

  // ==========================================================================
  // Design under test: registers, soft-bit buffer and result writer
  // ==========================================================================

  logic   clk;
  longint cycle;
  logic   rst_n;
  logic   irq;

  ksc_unit_clock #(
      .MAX_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  ksc_apb_if apb ();
  ksc_ctx_if ctx ();
  ksc_ring_if ring ();
  ksc_res_if res ();
  ksc_evt_if evt_sched ();
  ksc_evt_if evt_softbuf ();
  ksc_evt_if evt_writer ();
  ksc_axis_if axis ();
  ksc_fill_if fill ();
  ksc_sbrd_if rd ();
  ksc_rec_if rec ();
  ksc_axi_wr_if axi ();
  ksc_pay_if pay[MAX_CORES] ();

  ksc_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb        (apb),
      .ctx        (ctx),
      .ring       (ring),
      .res        (res),
      .evt_sched  (evt_sched),
      .evt_softbuf(evt_softbuf),
      .evt_writer (evt_writer),
      .irq        (irq)
  );

  ksc_softbuf u_softbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .axis (axis),
      .ctx  (ctx),
      .fill (fill),
      .rd   (rd),
      .evt  (evt_softbuf)
  );

  ksc_result_writer u_writer (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (rec),
      .pay  (pay),
      .axi  (axi),
      .res  (res),
      .evt  (evt_writer)
  );

  ksc_unit_report report = new("event_timing");

  function automatic void check(input bit ok, input string what);
    report.check(ok, what, cycle);
  endfunction

  // ==========================================================================
  // Cycle helpers
  // ==========================================================================

  // Inputs change one time unit after a rising edge, so a value set in cycle n is the one
  // the design takes at the edge that ends n. Outputs are sampled at the falling edge.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_until(input longint at);
    while (cycle < at) tick();
    check(cycle == at, $sformatf("cycle %0d already passed", at));
  endtask

  // ==========================================================================
  // APB host
  // ==========================================================================

  // A write whose setup phase is the current cycle. Its access phase is the next one.
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           output longint access_cycle);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = addr;
    apb.pwdata  = data;
    tick();
    apb.penable  = 1'b1;
    access_cycle = cycle;
    @(negedge clk);
    check(apb.pready && !apb.pslverr, $sformatf("write of 0x%03h not completed", addr));
    tick();
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    longint unused_cycle;
    apb_write(addr, data, unused_cycle);
  endtask

  // A read whose setup phase is the current cycle
  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = addr;
    tick();
    apb.penable = 1'b1;
    @(negedge clk);
    check(apb.pready && !apb.pslverr, $sformatf("read of 0x%03h not completed", addr));
    data = apb.prdata;
    tick();
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
  endtask

  // ==========================================================================
  // Record source and AXI slave
  // ==========================================================================

  // Writes are taken at once, and each write response is given only in a cycle that a test
  // chooses, so every completion falls in a known cycle.
  int     writes_done;
  int     responses_given;
  longint b_cycles        [$];

  // UCI payloads come from core 0 only
  assign pay[MAX_CORES-1].valid = 1'b0;
  assign pay[MAX_CORES-1].data  = '0;
  assign pay[MAX_CORES-1].last  = 1'b0;

  logic [1:0] b_resp;

  assign axi.awready = rst_n;
  assign axi.wready  = rst_n;
  assign axi.bid     = '0;
  assign axi.bresp   = b_resp;

  // Payload slot bursts go to PAY_BASE, far from the result ring
  longint    slot_aw_cycle;
  axi_addr_t slot_aw_addr;
  logic [AXI_DATA_W-1:0] record_first_beat;
  longint    uci_handoff;

  always @(posedge clk) begin
    if (rst_n && axi.awvalid && axi.awready && axi.awaddr[31:28] >= 4'h8) begin
      slot_aw_cycle <= cycle;
      slot_aw_addr  <= axi.awaddr;
    end
    // the UCI record's first beat starts with its CAND_ID
    if (rst_n && axi.wvalid && axi.wready && !axi.wlast && axi.wdata[31:0] == 32'hC0DE) begin
      record_first_beat <= axi.wdata;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_done <= 0;
    end else if (axi.wvalid && axi.wready && axi.wlast) begin
      writes_done <= writes_done + 1;
    end
    if (rst_n && axi.bvalid && axi.bready) b_cycles.push_back(cycle);
  end

  task automatic hand_off(input int count);
    for (int i = 0; i < count; i++) begin
      rec.valid       = 1'b1;
      rec.rec         = '0;
      rec.rec.cand_id = 32'(i);
      rec.rec.code    = 5'(RES_NO_DCI);
      forever begin
        @(negedge clk);
        if (rec.ready) break;
      end
      tick();
      rec.valid = 1'b0;
    end
  endtask

  // one response in cycle at, for a write that has already completed on AW and W
  task automatic respond_in(input longint at);
    wait_until(at);
    check(writes_done > responses_given, "write response given before its write");
    axi.bvalid = 1'b1;
    @(negedge clk);
    check(axi.bready, "BREADY low");
    tick();
    axi.bvalid = 1'b0;
    responses_given++;
  endtask

  task automatic wait_written(input int count);
    int waited;
    waited = 0;
    while (writes_done - responses_given < count && waited < WAIT_LIMIT) begin
      tick();
      waited++;
    end
    check(writes_done - responses_given == count, "record writes not done");
  endtask

  // irq seen in each cycle from..to
  task automatic expect_irq(input longint from, input longint to, input bit level,
                            input string what);
    for (longint n = from; n <= to; n++) begin
      wait_until(n);
      @(negedge clk);
      check(irq == level, $sformatf("%s: irq %0b in cycle %0d", what, irq, n));
    end
  endtask

  task automatic clear_result();
    write_reg(OFS_IRQ_STATUS, 32'hF);
    @(negedge clk);
    check(!irq, "irq high after IRQ_STATUS cleared");
    tick();
  endtask

  // ==========================================================================
  // Result tests
  // ==========================================================================

  // Interface Specification, sections 9.2 and 11.1: a completion in cycle b with COAL_COUNT 1
  // counts in RES_PROD from b + 1, and shows in IRQ_STATUS.RESULT and on irq from b + 2.
  task automatic test_result_latency();
    logic   [31:0] value;
    longint        b;
    for (int run = 0; run < 4; run++) begin
      int read_offset;
      bit read_prod;
      read_prod   = run < 2;
      read_offset = read_prod ? run : run - 1;
      hand_off(1);
      wait_written(1);
      b = cycle + 4;
      fork
        respond_in(b);
        begin
          wait_until(b + read_offset);
          read_reg(read_prod ? OFS_RES_PROD : OFS_IRQ_STATUS, value);
        end
      join
      check(b_cycles[$] == b, "write response not in its cycle");
      if (read_prod) begin
        check(value[15:0] == 16'(responses_given - ((read_offset == 0) ? 1 : 0)), $sformatf(
              "RES_PROD read from b + %0d: %0d after %0d completions",
              read_offset,
              value[15:0],
              responses_given
              ));
      end else begin
        check(value[IRQ_RESULT] == (read_offset == 2), $sformatf(
              "IRQ_STATUS.RESULT read from b + %0d: %0b", read_offset, value[IRQ_RESULT]));
      end
      clear_result();
    end

    // the irq pin in every cycle around one completion
    hand_off(1);
    wait_written(1);
    b = cycle + 4;
    fork
      respond_in(b);
      expect_irq(b - 1, b + 1, 1'b0, "irq before b + 2");
    join
    expect_irq(b + 2, b + 4, 1'b1, "irq from b + 2");
    clear_result();
  endtask

  // A COAL_COUNT write in access cycle W that lowers the count to the completions waiting
  // raises RESULT in W + 1, seen on irq from W + 3.
  task automatic test_coal_count_lowered();
    longint w;
    write_reg(OFS_COAL_COUNT, 32'd8);
    hand_off(3);
    wait_written(3);
    for (int i = 0; i < 3; i++) respond_in(cycle + 2);
    expect_irq(cycle + 1, cycle + 30, 1'b0, "three completions at COAL_COUNT 8");
    apb_write(OFS_COAL_COUNT, 32'd3, w);
    expect_irq(w + 1, w + 2, 1'b0, "COAL_COUNT lowered, before W + 3");
    expect_irq(w + 3, w + 3, 1'b1, "COAL_COUNT lowered, from W + 3");
    clear_result();
    write_reg(OFS_COAL_COUNT, 32'd1);
  endtask

  // A RES_SIZE write in access cycle W keeps a timer event of cycle W and discards one of
  // W + 1. RES_PROD reads 0 from W + 2.
  task automatic test_res_size_boundary();
    logic   [31:0] value;
    longint        b;
    longint        w;
    write_reg(OFS_COAL_COUNT, 32'd255);
    write_reg(OFS_COAL_TIMER, 32'(COAL_TIMER_CYCLES));
    for (int early = 0; early < 2; early++) begin
      hand_off(1);
      wait_written(1);
      b = cycle + 4;
      respond_in(b);
      // the event falls in b + COAL_TIMER_CYCLES, which is the write's access cycle or, when
      // early is 1, the cycle after it
      wait_until(b + COAL_TIMER_CYCLES - 1 - early);
      apb_write(OFS_RES_SIZE, 32'(RES_LOG), w);
      check(w == b + COAL_TIMER_CYCLES - early, "RES_SIZE write not in its cycle");
      fork
        begin
          tick();
          read_reg(OFS_RES_PROD, value);
        end
        if (early == 0) begin
          expect_irq(w + 2, w + 2, 1'b1, "event in the RES_SIZE access cycle");
        end else begin
          expect_irq(w + 1, w + 3 * COAL_TIMER_CYCLES, 1'b0, "event in the cycle after RES_SIZE");
        end
      join
      check(value[15:0] == 16'd0, $sformatf("RES_PROD %0d from W + 2", value[15:0]));
      if (early == 0) clear_result();
    end
    write_reg(OFS_COAL_TIMER, 32'd0);
    write_reg(OFS_COAL_COUNT, 32'd1);
  endtask

  // Interface Specification, sections 5.7 and 11.1: a write completes in the cycle b of its B
  // handshake, and a clear of CNT_RECORD in access cycle W leaves it counted only when W < b.
  task automatic test_record_count_clear();
    logic   [31:0] value;
    longint        b;
    longint        w;
    for (int offset = -2; offset <= 2; offset++) begin
      write_reg(OFS_CNT_RECORD, 32'd0);
      hand_off(1);
      wait_written(1);
      b = cycle + 6;
      fork
        respond_in(b);
        begin
          wait_until(b + offset - 1);
          apb_write(OFS_CNT_RECORD, 32'd0, w);
        end
      join
      check(w == b + offset, "CNT_RECORD clear not in its cycle");
      repeat (2) tick();
      read_reg(OFS_CNT_RECORD, value);
      check(value == 32'(offset < 0), $sformatf(
            "CNT_RECORD %0d after a clear in b %s %0d",
            value,
            (offset < 0) ? "-" : "+",
            (offset < 0) ? -offset : offset
            ));
      clear_result();
    end

    // without a clear, a read from b + 2 shows the completion
    for (int read_offset = 1; read_offset <= 2; read_offset++) begin
      write_reg(OFS_CNT_RECORD, 32'd0);
      hand_off(1);
      wait_written(1);
      b = cycle + 6;
      fork
        respond_in(b);
        begin
          wait_until(b + read_offset);
          read_reg(OFS_CNT_RECORD, value);
        end
      join
      check(value == 32'(read_offset == 2), $sformatf(
            "CNT_RECORD %0d read from b + %0d", value, read_offset));
      clear_result();
    end
  endtask

  // ==========================================================================
  // UCI payload tests
  // ==========================================================================

  // One segment's payload stream of ceil(A/128) beats on core 0
  task automatic send_stream(input int a);
    int beats;
    beats = (a + 127) / 128;
    for (int b = 0; b < beats; b++) begin
      pay[0].valid = 1'b1;
      pay[0].data  = {4{$urandom}};
      pay[0].last  = b == beats - 1;
      forever begin
        @(negedge clk);
        if (pay[0].ready) break;
      end
      tick();
    end
    pay[0].valid = 1'b0;
  endtask

  // A UCI_FOUND record of A = 200 from core 0, whose slot is written. Returns the hand-off cycle.
  task automatic hand_off_uci(output longint handoff_cycle);
    rec.valid           = 1'b1;
    rec.rec             = '0;
    rec.rec.cand_id     = 32'hC0DE;
    rec.rec.code        = 5'(RES_UCI_FOUND);
    rec.rec.a           = UCI_A_W'(UCI_SIZE);
    rec.rec.uci         = 1'b1;
    rec.rec.pay_streams = 2'd1;
    rec.rec.pay_write   = 1'b1;
    forever begin
      @(negedge clk);
      if (rec.ready) break;
    end
    handoff_cycle = cycle;
    uci_handoff   = cycle;
    tick();
    rec.valid = 1'b0;
  endtask

  // Interface Specification, section 15.7: a slot burst whose AWVALID rises in cycle W + 1 or
  // earlier, W the access cycle of a PAY_BASE write, uses the old base, and one that rises in
  // W + 2 the new base. The first run measures the cycles from the hand-off to AWVALID, and the
  // others write PAY_BASE 0, 1 and 2 cycles before the rise.
  task automatic test_pay_base_edge();
    logic   [31:0] prod;
    longint        h;
    longint        latency;
    longint        w;
    latency = 0;
    for (int run = 0; run < 4; run++) begin
      write_reg(OFS_PAY_BASE_LO, PAY_BASE_OLD);
      read_reg(OFS_RES_PROD, prod);
      send_stream(UCI_SIZE);
      slot_aw_cycle = -1;
      uci_handoff   = -1;
      fork
        hand_off_uci(h);
        if (run > 0) begin
          wait (uci_handoff >= 0);
          wait_until(uci_handoff + latency - (run - 1) - 1);
          apb_write(OFS_PAY_BASE_LO, PAY_BASE_NEW, w);
        end
      join
      wait_written(1);
      check(slot_aw_cycle > h, "no slot burst after the UCI hand-off");
      if (run == 0) begin
        latency = slot_aw_cycle - h;
        check(slot_aw_addr == axi_addr_t'(PAY_BASE_OLD + 32'(256 * (prod % (1 << RES_LOG)))),
              "slot address of the first run");
      end else begin
        check(slot_aw_cycle == h + latency, "slot AWVALID moved between runs");
        check(w == slot_aw_cycle - (run - 1), "PAY_BASE write not in its cycle");
        check(
            slot_aw_addr[31:0] == ((run <= 2) ? PAY_BASE_OLD : PAY_BASE_NEW) +
              32'(256 * (prod % (1 << RES_LOG))),
            $sformatf(
            "PAY_BASE written in AWVALID's cycle - %0d: slot address 0x%010h", run - 1, slot_aw_addr
            ));
      end
      respond_in(cycle + 2);
      wait_written(1);
      respond_in(cycle + 2);
      clear_result();
    end
  endtask

  // Interface Specification, sections 5.3 and 15.6: a slot write that fails in cycle b sets
  // ERR_STATUS.REC_WRITE, read 1 from b + 2, and ERR_ADDR shows the slot address from b + 2.
  // RES_PROD and CNT_RECORD do not count the slot, and the record goes out as PAY_ERROR.
  task automatic test_pay_error_timing();
    logic   [31:0] value;
    logic   [31:0] prod_before;
    logic   [31:0] records_before;
    longint        h;
    longint        b;
    read_reg(OFS_RES_PROD, prod_before);
    read_reg(OFS_CNT_RECORD, records_before);
    for (int read_offset = 1; read_offset <= 2; read_offset++) begin
      send_stream(UCI_SIZE);
      hand_off_uci(h);
      wait_written(1);
      b = cycle + 4;
      b_resp = (read_offset == 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      fork
        respond_in(b);
        begin
          wait_until(b + read_offset);
          read_reg(OFS_ERR_STATUS, value);
        end
      join
      b_resp = AXI_RESP_OKAY;
      check(value[ERR_BIT_REC_WRITE] == (read_offset == 2), $sformatf(
            "ERR_STATUS.REC_WRITE read from b + %0d after a failed slot write: %0b",
            read_offset,
            value[ERR_BIT_REC_WRITE]
            ));
      read_reg(OFS_ERR_ADDR_LO, value);
      check(value == 32'(slot_aw_addr), $sformatf(
            "ERR_ADDR_LO 0x%08h, expected the slot address 0x%08h", value, 32'(slot_aw_addr)));
      read_reg(OFS_RES_PROD, value);
      check(value == prod_before, "RES_PROD advanced by a slot write");
      wait_written(1);
      respond_in(cycle + 2);
      check(record_first_beat[REC_CODE_LSB+:RES_CODE_W] == 5'(RES_PAY_ERROR),
            "record after a failed slot write not PAY_ERROR");
      prod_before = prod_before + 1;
      write_reg(OFS_ERR_STATUS, 32'h1FF);
      clear_result();
    end
    repeat (2) tick();
    read_reg(OFS_CNT_RECORD, value);
    check(value == records_before + 2, $sformatf(
          "CNT_RECORD %0d after two records with failed slots, expected %0d",
          value,
          records_before + 2
          ));
  endtask

  // ==========================================================================
  // Stream tests
  // ==========================================================================

  // Context 0 of slot 'slot' opens with its carrier 0 region of 2 CCEs (14 rows).
  int next_slot = 10;

  task automatic send_first_beat(input int slot, input longint at);
    wait_until(at);
    axis_beat(axis, 1'b1, 1'b0, 0, slot, '0);
    @(negedge clk);
    check(axis.tready, "first beat not taken in its cycle");
    tick();
    axis.tvalid = 1'b0;
  endtask

  task automatic close_context_in(input longint at);
    wait_until(at);
    ctx.close[0] = 1'b1;
    tick();
    ctx.close[0] = 1'b0;
  endtask

  // Outcome of one first beat: stored (one row), or dropped with STREAM_DROP
  task automatic expect_first_beat(input bit stored, input string what);
    logic [31:0] err;
    logic [31:0] dropped;
    repeat (6) tick();
    read_reg(OFS_ERR_STATUS, err);
    read_reg(OFS_CNT_DROPPED, dropped);
    if (stored) begin
      check(err[ERR_BIT_STREAM_DROP] == 1'b0 && dropped == 0 && fill.rows[0][0] == 1, $sformatf(
            "%s: STREAM_DROP %0b, %0d dropped, %0d rows, beat should be stored",
            what,
            err[ERR_BIT_STREAM_DROP],
            dropped,
            fill.rows[0][0]
            ));
    end else begin
      check(err[ERR_BIT_STREAM_DROP] == 1'b1 && dropped == 1, $sformatf(
            "%s: STREAM_DROP %0b, %0d dropped, beat should be dropped",
            what,
            err[ERR_BIT_STREAM_DROP],
            dropped
            ));
    end
    write_reg(OFS_ERR_STATUS, 32'hFF);
    write_reg(OFS_CNT_DROPPED, 32'd0);
    write_reg(OFS_IRQ_STATUS, 32'hF);
  endtask

  // Interface Specification, section 5.7: a beat dropped at its handshake in cycle t counts in
  // CNT_DROPPED only when a clear's access cycle W is before t, and a read from t + 4 shows it.
  // No context is open, so every first beat is dropped.
  task automatic send_dropped_beat(input longint at);
    wait_until(at);
    axis_beat(axis, 1'b1, 1'b1, 0, 0, '0);
    @(negedge clk);
    check(axis.tready, "beat not taken in its cycle");
    tick();
    axis.tvalid = 1'b0;
  endtask

  task automatic test_dropped_count_clear();
    logic   [31:0] value;
    longint        t;
    longint        w;
    for (int offset = -2; offset <= 3; offset++) begin
      write_reg(OFS_CNT_DROPPED, 32'd0);
      t = cycle + 6;
      fork
        send_dropped_beat(t);
        begin
          wait_until(t + offset - 1);
          apb_write(OFS_CNT_DROPPED, 32'd0, w);
        end
      join
      check(w == t + offset, "CNT_DROPPED clear not in its cycle");
      repeat (6) tick();
      read_reg(OFS_CNT_DROPPED, value);
      check(value == 32'(offset < 0), $sformatf(
            "CNT_DROPPED %0d after a clear in t %s %0d",
            value,
            (offset < 0) ? "-" : "+",
            (offset < 0) ? -offset : offset
            ));
    end
    for (int read_offset = 3; read_offset <= 4; read_offset++) begin
      write_reg(OFS_CNT_DROPPED, 32'd0);
      t = cycle + 6;
      fork
        send_dropped_beat(t);
        begin
          wait_until(t + read_offset);
          read_reg(OFS_CNT_DROPPED, value);
        end
      join
      check(value == 32'(read_offset == 4), $sformatf(
            "CNT_DROPPED %0d read from t + %0d", value, read_offset));
    end
    write_reg(OFS_CNT_DROPPED, 32'd0);
    write_reg(OFS_ERR_STATUS, 32'hFF);
    write_reg(OFS_IRQ_STATUS, 32'hF);
  endtask

  // Interface Specification, section 4.3: a first beat taken in the COMMIT's access cycle C
  // finds no open context, one taken in C + 1 is stored.
  task automatic test_commit_edge();
    longint c;
    for (int offset = 0; offset < 2; offset++) begin
      int slot;
      slot = next_slot++;
      write_reg(OFS_SLOT_NUM, 32'(slot));
      fork
        apb_write(OFS_COMMIT, 32'd1, c);
        send_first_beat(slot, cycle + 1 + offset);
      join
      expect_first_beat(offset == 1, $sformatf("first beat in C + %0d", offset));
      close_context_in(cycle + 1);
      repeat (4) tick();
    end
  endtask

  // Interface Specification, section 4.3: with the context closing in cycle k, a first beat
  // taken in k - 2 is stored and one taken in k - 1 is dropped. SLOT_DONE reads 1 from k + 1.
  task automatic test_close_edge();
    logic   [31:0] value;
    longint        c;
    longint        k;
    for (int early = 1; early <= 2; early++) begin
      int slot;
      slot = next_slot++;
      write_reg(OFS_SLOT_NUM, 32'(slot));
      apb_write(OFS_COMMIT, 32'd1, c);
      repeat (4) tick();
      k = cycle + 4;
      fork
        send_first_beat(slot, k - early);
        close_context_in(k);
        begin
          wait_until(k + 1);
          read_reg(OFS_SLOT_DONE, value);
        end
      join
      check(value[0] == 1'b1, "SLOT_DONE not read 1 in the cycle after the close");
      write_reg(OFS_SLOT_DONE, 32'h3);
      expect_first_beat(early == 2, $sformatf("first beat in k - %0d", early));
      repeat (4) tick();
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n = 1'b0;
    apb_idle(apb);
    axis_idle(axis);
    ctx.close          = '0;
    ring.cons          = '0;
    ring.abort_pending = '0;
    ring.abort_done    = '0;
    ring.fetch_busy    = '0;
    ring.idle          = 1'b1;
    evt_sched.err      = '0;
    evt_sched.cnt      = '0;
    rd.req_valid       = 1'b0;
    rd.req_bank        = '0;
    rd.req_row         = '0;
    rec.valid          = 1'b0;
    rec.rec            = '0;
    pay[0].valid       = 1'b0;
    pay[0].data        = '0;
    pay[0].last        = 1'b0;
    b_resp             = AXI_RESP_OKAY;
    axi.bvalid         = 1'b0;
    responses_given    = 0;
    repeat (4) tick();
    rst_n = 1'b1;
    tick();

    write_reg(OFS_RES_BASE_LO, RES_BASE_ADDR);
    write_reg(OFS_RES_SIZE, 32'(RES_LOG));
    write_reg(OFS_IRQ_ENABLE, 32'(1 << IRQ_RESULT));
    write_reg(OFS_REGION, 32'(2 << 16));
    test_result_latency();
    test_coal_count_lowered();
    test_res_size_boundary();
    test_record_count_clear();
    test_pay_base_edge();
    test_pay_error_timing();

    write_reg(OFS_IRQ_ENABLE, 32'd0);
    test_dropped_count_clear();
    test_commit_edge();
    test_close_edge();

    $display("event_timing: %0d record writes, %0d cycles", responses_given, cycle);
    report.finish();
  end

endmodule
