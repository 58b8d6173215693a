// ----------------------------------------------------------------------------
// tb_writer.sv : self-checking testbench for the result writer
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_writer;
  import ksc_pkg::*;
  import ksc_unit_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CLOCK_HALF = 5;
  localparam int ERROR_PRINTS = 30;
  localparam int DRAIN_LIMIT = 5_000;
  localparam int STALL_CYCLES = 200;
  localparam int RANDOM_RECORDS = 400;
  localparam int REC_W = 2 * AXI_DATA_W;
  localparam longint WATCHDOG_CYCLES = 15_000;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk;
  logic rst_n;

  ksc_rec_if rec ();
  ksc_axi_wr_if axi ();
  ksc_res_if res ();
  ksc_evt_if evt ();

  ksc_result_writer u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (rec),
      .axi  (axi),
      .res  (res),
      .evt  (evt)
  );

  longint cycle;

  ksc_unit_clock #(
      .HALF_PERIOD(CLOCK_HALF),
      .MAX_CYCLES (WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  ksc_unit_report report = new("writer", ERROR_PRINTS);

  function automatic void check(bit ok, string message);
    report.check(ok, message, cycle);
  endfunction

  // ==========================================================================
  // Record layout of the specification
  // ==========================================================================

  function automatic logic [REC_W-1:0] expected_bits(rec_t r, logic [15:0] seq, logic phase);
    logic [REC_W-1:0] bits;
    bits          = '0;
    bits[31:0]    = r.cand_id;
    bits[47:32]   = seq;
    bits[52:48]   = r.code;
    bits[55:53]   = r.carrier;
    bits[59:56]   = r.rnti_idx;
    bits[63]      = phase;
    bits[79:64]   = r.ring_idx;
    bits[87:80]   = r.slot;
    bits[95:88]   = r.a;
    bits[111:96]  = r.metric;
    bits[123:112] = r.payload[139:128];
    bits[255:128] = r.payload[127:0];
    return bits;
  endfunction

  function automatic rec_t random_record();
    rec_t r;
    r.cand_id  = $urandom;
    r.ring_idx = 16'($urandom);
    r.carrier  = 3'($urandom);
    r.slot     = 8'($urandom);
    r.code     = 5'($urandom);
    r.rnti_idx = 4'($urandom);
    r.metric   = 16'($urandom);
    r.a        = UCI_A_W'(8'($urandom));
    r.payload  = {12'($urandom), 32'($urandom), 32'($urandom), 32'($urandom), 32'($urandom)};
    r.uci          = 1'b0;
    r.two_segments = 1'b0;
    r.pay_core     = '0;
    r.pay_streams  = '0;
    r.pay_write    = 1'b0;
    return r;
  endfunction

  // ==========================================================================
  // Configuration seen by the writer
  // ==========================================================================

  axi_addr_t cfg_base;
  int        cfg_size_log;
  int        aw_ready_pct;
  int        w_ready_pct;
  int        b_latency_max;
  int        source_gap_pct;
  int        host_pct;
  bit        host_hold;

  // The ring reset falls in the next cycle, or in cycle reset_at when that is given.
  task automatic configure(input axi_addr_t base, input int size_log, input int coal_count,
                           input int coal_timer, input longint reset_at = -1);
    bit hold;
    hold      = host_hold;
    host_hold = 1'b1;
    @(negedge clk);
    while (cycle < reset_at) @(negedge clk);
    if (reset_at >= 0) check(cycle == reset_at, "ring reset cycle already passed");
    host_cons      = 0;
    cfg_base       = base;
    cfg_size_log   = size_log;
    res.base       = base;
    res.size_log   = RING_LOG_W'(size_log);
    res.coal_count = COAL_COUNT_W'(coal_count);
    res.coal_timer = COAL_TIMER_W'(coal_timer);
    res.ring_reset = 1'b1;
    res.cons       = '0;
    res.enable     = 1'($urandom);
    @(negedge clk);
    res.ring_reset = 1'b0;
    host_hold      = hold;
  endtask

  // ==========================================================================
  // Record source
  // ==========================================================================

  rec_t source_q[$];
  bit handoff_seen;
  int host_cons;

  always @(negedge clk) begin
    if (!rst_n) begin
      rec.valid <= 1'b0;
    end else if (!rec.valid || handoff_seen) begin
      // a new record may start only after the previous hand-off
      if (source_q.size() != 0 && $urandom_range(0, 99) >= source_gap_pct) begin
        rec.valid <= 1'b1;
        rec.rec   <= source_q.pop_front();
      end else begin
        rec.valid <= 1'b0;
        rec.rec   <= random_record();
      end
    end
  end

  // ==========================================================================
  // AXI slave with memory
  // ==========================================================================

  typedef struct {axi_addr_t addr;} aw_item_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } b_item_t;

  logic      [AXI_DATA_W-1:0] memory   [axi_addr_t];
  axi_addr_t                  aw_q     [         $];
  logic      [     REC_W-1:0] w_q      [         $];
  b_item_t                    b_q      [         $];
  logic      [AXI_DATA_W-1:0] w_first;
  bit                         w_second;
  int                         write_no;
  logic      [           1:0] fail_resp[int];
  bit                         b_hold;

  function automatic logic [AXI_DATA_W-1:0] mem_read(axi_addr_t addr);
    return memory.exists(addr) ? memory[addr] : '1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.bresp   <= '0;
      axi.bid     <= '0;
    end else begin
      axi.awready <= $urandom_range(0, 99) < aw_ready_pct;
      axi.wready  <= $urandom_range(0, 99) < w_ready_pct;
      if (b_q.size() != 0 && cycle >= b_q[0].due && !b_hold) begin
        axi.bvalid <= 1'b1;
        axi.bresp  <= b_q[0].resp;
        axi.bid    <= '0;
      end else begin
        axi.bvalid <= 1'b0;
        axi.bresp  <= 2'($urandom);
        axi.bid    <= 4'($urandom);
      end
    end
  end

  // ==========================================================================
  // Reference model and monitors
  // ==========================================================================

  typedef struct {
    rec_t             r;
    int               p;
    int               epoch;
    axi_addr_t        addr;
    logic [REC_W-1:0] bits;
  } sent_t;

  sent_t     sent              [$];
  int        epoch;
  int        handoffs;
  int        epoch_handoffs;
  int        aw_count;
  int        w_count;
  int        b_count;
  int        prod_model;
  bit        expect_error;
  axi_addr_t expect_error_addr;
  bit        expect_ok;
  int        coal_pending;
  longint    coal_first;
  bit        expect_irq;
  int        count_pulses;
  int        timer_pulses;
  int        stall_cycles;
  int        error_pulses;
  bit        running;
  int        total_handoffs;
  int        w_ahead_of_aw;
  int        buffer_stalls;
  int        record_pulses;
  longint    irq_seen          [$];
  longint    b_seen            [$];

  // the record source sees a hand-off from the value sampled at the edge
  always @(posedge clk) handoff_seen <= rec.valid && rec.ready;

  function automatic logic [15:0] used_space();
    return 16'(16'(epoch_handoffs) - res.cons);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_error <= 1'b0;
      expect_ok    <= 1'b0;
      expect_irq   <= 1'b0;
      running      <= 1'b0;
    end else begin : monitor
      bit     exp_ready;
      bit     fire;
      bit     fire_count;
      longint capacity;

      capacity = longint'(1) << res.size_log;

      // registered outputs reflect the previous edge
      check(res.prod == 16'(prod_model), $sformatf(
            "RES_PROD %0d, expected %0d", res.prod, 16'(prod_model)));
      check(res.wr_error == expect_error, "wr_error pulse");
      check(evt.err == (expect_error ? 8'h01 : 8'h00), "evt.err follows the write error");
      if (expect_error) check(res.wr_error_addr == expect_error_addr, "wr_error_addr");
      check(evt.cnt == (expect_ok ? 8'(1 << CNT_RECORD) : 8'h00), "evt.cnt[CNT_RECORD] per OKAY");
      check(res.irq_result == expect_irq, $sformatf(
            "irq_result %0d, expected %0d", res.irq_result, expect_irq));
      error_pulses += int'(res.wr_error);
      record_pulses += int'(evt.cnt[CNT_RECORD]);
      if (res.irq_result) irq_seen.push_back(cycle);
      if (axi.bvalid && axi.bready) b_seen.push_back(cycle);

      // hand-off readiness
      exp_ready = running && (res.size_log != 0) && (longint'(used_space()) < capacity)
          && (handoffs - b_count < REC_WRITES_OUT) && !res.ring_reset;
      check(rec.ready == exp_ready, $sformatf(
            "rec.ready %0d, expected %0d (used %0d of %0d, %0d in flight)",
            rec.ready,
            exp_ready,
            used_space(),
            capacity,
            handoffs - b_count
            ));
      check(res.full == (longint'(used_space()) >= capacity), "res.full");
      check(res.idle == (handoffs == b_count), "res.idle");
      if (rec.valid && !rec.ready && longint'(used_space()) >= capacity) stall_cycles++;
      if (rec.valid && !rec.ready && handoffs - b_count == REC_WRITES_OUT) buffer_stalls++;

      // hand-off
      if (rec.valid && rec.ready) begin
        sent_t s;
        logic [15:0] p16;
        p16     = 16'(epoch_handoffs);
        s.r     = rec.rec;
        s.p     = epoch_handoffs;
        s.epoch = epoch;
        s.addr  = cfg_base + (axi_addr_t'(p16 & 16'((1 << cfg_size_log) - 1)) << 5);
        s.bits  = expected_bits(rec.rec, p16, !p16[cfg_size_log]);
        sent.push_back(s);
        handoffs++;
        epoch_handoffs++;
        total_handoffs++;
      end

      // address channel
      if (axi.awvalid && axi.awready) begin
        aw_q.push_back(axi.awaddr);
        if (aw_count < sent.size()) begin
          check(
              axi.awaddr == sent[aw_count].addr, $sformatf(
              "AW %0d address 0x%010h, expected 0x%010h", aw_count, axi.awaddr, sent[aw_count].addr
              ));
        end else begin
          check(1'b0, "AW without a record handed off");
        end
        aw_count++;
      end

      // data channel
      if (axi.wvalid && axi.wready) begin
        check(axi.wlast == w_second, "WLAST on the second beat only");
        check(axi.wstrb == '1, "WSTRB all ones");
        if (!w_second) begin
          w_first  = axi.wdata;
          w_second = 1'b1;
        end else begin
          w_q.push_back({axi.wdata, w_first});
          w_second = 1'b0;
          if (w_count >= aw_count) w_ahead_of_aw++;
          if (w_count < sent.size()) begin
            check({axi.wdata, w_first} == sent[w_count].bits, $sformatf(
                  "W burst %0d: record content differs\n  seen     %h\n  expected %h",
                  w_count,
                  {
                    axi.wdata, w_first
                  },
                  sent[w_count].bits
                  ));
          end else begin
            check(1'b0, "W without a record handed off");
          end
          w_count++;
        end
      end

      // the slave completes a write once address and data are both in
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        axi_addr_t             addr;
        logic      [REC_W-1:0] data;
        b_item_t               b;
        addr   = aw_q.pop_front();
        data   = w_q.pop_front();
        b.resp = fail_resp.exists(write_no) ? fail_resp[write_no] : AXI_RESP_OKAY;
        b.due  = cycle + longint'($urandom_range(0, b_latency_max));
        if (b.resp == AXI_RESP_OKAY) begin
          memory[addr]    = data[AXI_DATA_W-1:0];
          memory[addr+16] = data[REC_W-1:AXI_DATA_W];
        end
        b_q.push_back(b);
        write_no++;
      end

      // response channel
      expect_error = 1'b0;
      expect_ok    = 1'b0;
      fire_count   = 1'b0;
      if (axi.bvalid && axi.bready) begin
        sent_t s;
        s = sent[b_count];
        void'(b_q.pop_front());
        if (axi.bresp[1]) begin
          expect_error      = 1'b1;
          expect_error_addr = s.addr;
        end else begin
          expect_ok = 1'b1;
        end
        if (s.epoch == epoch) begin
          prod_model++;
          coal_pending++;
          if (coal_pending == 1) coal_first = cycle;
        end
        b_count++;
      end

      // coalescing
      fire_count = coal_pending != 0
          && coal_pending >= ((res.coal_count == 0) ? 1 : int'(res.coal_count));
      fire = fire_count || (coal_pending != 0 && res.coal_timer != 0
          && cycle - coal_first >= longint'(res.coal_timer));
      if (fire) begin
        if (fire_count) count_pulses++;
        else timer_pulses++;
        coal_pending = 0;
      end
      expect_irq = fire;

      running = 1'b1;
      if (res.ring_reset) begin
        epoch++;
        epoch_handoffs = 0;
        prod_model     = 0;
        coal_pending   = 0;
        expect_irq     = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Host
  // ==========================================================================

  // indices whose write is made to fail
  bit lost_p[int];
  int fail_list[$] = '{1, 6, 10, 13, 21};

  int host_accepted;
  int host_lost;
  int phase_only_misses;

  // Reads entries up to RES_PROD with the rule of the ring protocol and
  // compares them with the records handed off.
  always @(negedge clk) begin
    if (rst_n && !host_hold && $urandom_range(0, 99) < host_pct) begin
      int prod_now;
      prod_now = int'(16'(res.prod - 16'(host_cons)));
      for (int k = 0; k < prod_now; k++) begin
        int                    i;
        axi_addr_t             addr;
        logic      [REC_W-1:0] entry;
        bit                    mismatch;
        bit                    seq_ok;
        bit                    phase_ok;
        sent_t                 s;
        i        = host_cons;
        s        = sent[sent.size()-epoch_handoffs+i];
        addr     = cfg_base + (axi_addr_t'(16'(i) & 16'((1 << cfg_size_log) - 1)) << 5);
        entry    = {mem_read(addr + 16), mem_read(addr)};
        mismatch = s.epoch != epoch || s.p != i;
        phase_ok = entry[63] == !(16'(i) >> cfg_size_log & 16'h1);
        seq_ok   = entry[47:32] == 16'(i);
        check(!mismatch, $sformatf("host index %0d has no matching hand-off", i));
        if (seq_ok && phase_ok) begin
          host_accepted++;
          check(entry == s.bits, $sformatf("host entry %0d differs from the record handed off", i));
          check(!lost_p.exists(i), $sformatf("host accepted the failed write at index %0d", i));
        end else begin
          host_lost++;
          check(lost_p.exists(i), $sformatf("host rejected index %0d, which was written", i));
          if (lost_p.exists(i)) lost_p.delete(i);
        end
        if (phase_ok && !seq_ok) phase_only_misses++;
        host_cons++;
      end
      res.cons = 16'(host_cons);
    end
  end

  // Makes the write of index p of the current ring epoch fail. The slave
  // numbers writes in hand-off order since reset.
  task automatic fail_index(input int p, input logic [1:0] resp);
    fail_resp[handoffs-epoch_handoffs+p] = resp;
    lost_p[p] = 1'b1;
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic send(input int count);
    for (int k = 0; k < count; k++) source_q.push_back(random_record());
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while ((source_q.size() != 0 || rec.valid || handoffs != b_count
            || host_cons != epoch_handoffs) && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(waited < DRAIN_LIMIT, "drain: writer or host did not finish");
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    source_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    sent.delete();
    fail_resp.delete();
    lost_p.delete();
    w_second       = 1'b0;
    write_no       = 0;
    handoffs       = 0;
    epoch_handoffs = 0;
    aw_count       = 0;
    w_count        = 0;
    b_count        = 0;
    prod_model     = 0;
    coal_pending   = 0;
    host_cons      = 0;
    epoch++;
    res.cons = '0;
    rst_n    = 1'b1;
  endtask

  task automatic traffic(int aw_pct, int w_pct, int b_lat, int gap_pct, int h_pct);
    aw_ready_pct   = aw_pct;
    w_ready_pct    = w_pct;
    b_latency_max  = b_lat;
    source_gap_pct = gap_pct;
    host_pct       = h_pct;
  endtask

  // Layout, SEQ and PHASE over several laps of an 8-entry ring
  task automatic phase_laps();
    $display("phase: layout, SEQ and PHASE over laps");
    configure({8'h5A, 32'h1234_5660}, 3, 1, 0);
    traffic(100, 100, 0, 0, 100);
    send(50);
    drain();
    traffic(60, 50, 6, 30, 20);
    send(60);
    drain();
    check(host_accepted == epoch_handoffs, "every record of the laps accepted");
  endtask

  // A ring without consumer progress stalls and resumes on RES_CONS writes
  task automatic phase_full();
    int previous;
    $display("phase: full ring stall and resume");
    configure({8'h01, 32'h0000_1000}, 2, 1, 0);
    traffic(80, 80, 3, 0, 100);
    host_hold = 1'b1;
    send(12);
    repeat (STALL_CYCLES) @(negedge clk);
    check(epoch_handoffs == 4, $sformatf("stalled after 4 records, saw %0d", epoch_handoffs));
    check(rec.valid && !rec.ready, "hand-off held while full");
    check(res.full, "res.full while full");
    previous = epoch_handoffs;
    @(negedge clk);
    res.cons  = 16'd1;
    host_cons = 1;
    repeat (20) @(negedge clk);
    check(epoch_handoffs == previous + 1, "one more record after RES_CONS advances by one");
    host_hold = 1'b0;
    drain();
    check(stall_cycles > STALL_CYCLES / 2, "the full ring stalled the writer");
  endtask

  // Single failed writes, and two failed writes to one entry
  task automatic phase_errors();
    int lost_before;
    int errors_before;
    $display("phase: write errors");
    configure({8'h00, 32'h8000_0000}, 2, 1, 0);
    traffic(70, 70, 4, 20, 50);
    lost_before   = host_lost;
    errors_before = error_pulses;
    // the entry of index 6 fails on two laps in a row, the entry of index 13
    // fails again two laps later
    foreach (fail_list[j])
      fail_index(fail_list[j], (j % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
    send(32);
    drain();
    check(host_lost - lost_before == fail_list.size(), $sformatf(
          "host detected %0d lost records, expected %0d", host_lost - lost_before, fail_list.size()
          ));
    check(lost_p.size() == 0, "every failed write detected by the host");
    check(error_pulses - errors_before == fail_list.size(), "one wr_error pulse per failed write");
    check(phase_only_misses > 0, "PHASE alone misses the failure two laps later");
  endtask

  // Random backpressure, latency, sizes and coalescing
  task automatic phase_random();
    $display("phase: random traffic");
    for (int round = 0; round < 4; round++) begin
      configure({8'($urandom), 27'($urandom), 5'b0}, $urandom_range(1, 6), $urandom_range(0, 5),
                (round % 2 == 0) ? 0 : $urandom_range(1, 40));
      traffic($urandom_range(10, 100), $urandom_range(10, 100), $urandom_range(0, 30),
              $urandom_range(0, 80), $urandom_range(5, 100));
      for (int k = 0; k < 8; k++) begin
        // a failure lands on a record that later sends of this round cover
        if (k < 7 && $urandom_range(0, 2) == 0) begin
          int p;
          p = epoch_handoffs + int'(source_q.size()) + 1 + $urandom_range(0, 10);
          if (!lost_p.exists(p))
            fail_index(p, $urandom_range(0, 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
        end
        send(RANDOM_RECORDS / 32);
      end
      drain();
    end
  endtask

  // Interrupt pulses by count and by timer
  task automatic phase_coalescing();
    int count_before;
    int timer_before;
    $display("phase: coalescing by count and timer");
    count_before = count_pulses;
    configure({8'h02, 32'h0000_0000}, 5, 3, 0);
    traffic(100, 100, 2, 0, 100);
    send(30);
    drain();
    check(count_pulses - count_before == 10, $sformatf(
          "30 records at COAL_COUNT 3 gave %0d pulses", count_pulses - count_before));
    count_before = count_pulses;
    configure({8'h02, 32'h0000_4000}, 5, 0, 0);
    send(6);
    drain();
    check(count_pulses - count_before == 6, $sformatf(
          "6 records at COAL_COUNT 0 gave %0d pulses", count_pulses - count_before));
    timer_before = timer_pulses;
    configure({8'h02, 32'h0000_0000}, 5, 200, 25);
    traffic(100, 100, 2, 95, 100);
    send(20);
    drain();
    repeat (40) @(negedge clk);
    check(timer_pulses - timer_before > 0, "timer pulses with a large COAL_COUNT");
    check(coal_pending == 0, "no record left unsignalled after the timer");
  endtask

  // The elapsed count of the timer stops at its maximum, so a timer enabled
  // long after the first unsignalled completion fires at once. Counting there
  // takes 2^24 cycles, so the count is forced close to its end and the model's
  // first completion is moved back by as much.
  task automatic phase_timer_saturation();
    int timer_before;
    $display("phase: coalescing timer saturation");
    configure({8'h07, 32'h0000_0000}, 3, 200, 0);
    traffic(100, 100, 0, 0, 100);
    send(1);
    drain();
    check(coal_pending == 1, "one completion waits for its interrupt");
    @(negedge clk);
    force u_dut.coal_elapsed_q = '1 - COAL_TIMER_W'(2);
    coal_first = cycle - (longint'(1) << COAL_TIMER_W);
    @(negedge clk);
    release u_dut.coal_elapsed_q;
    repeat (10) @(negedge clk);
    check(coal_pending == 1, "no interrupt while the timer is disabled");
    timer_before   = timer_pulses;
    res.coal_timer = COAL_TIMER_W'(1000);
    repeat (3) @(negedge clk);
    check(timer_pulses - timer_before == 1, "timer enabled after saturation fires at once");
    res.coal_timer = '0;
  endtask

  // A record held on a full ring may change to a cancel code, as the
  // scheduler's record does on an abort, and the code written is the one at
  // the hand-off.
  task automatic phase_stalled_abort();
    rec_t held;
    $display("phase: abort of a stalled record");
    configure({8'h06, 32'h0000_2000}, 1, 1, 0);
    traffic(100, 100, 0, 0, 100);
    host_hold = 1'b1;
    send(3);
    repeat (40) @(negedge clk);
    check(epoch_handoffs == 2 && rec.valid && !rec.ready, "third record held on a full ring");
    rec.rec.code = 5'(RES_ABORTED);
    held         = rec.rec;
    repeat (10) @(negedge clk);
    check(rec.valid && !rec.ready && rec.rec == held, "aborted record still held");
    res.cons  = 16'd2;
    host_cons = 2;
    host_hold = 1'b0;
    drain();
    check(epoch_handoffs == 3 && sent[sent.size()-1].r.code == 5'(RES_ABORTED),
          "the held record is written with ABORTED");
  endtask

  // A ring reset with writes in flight: those writes finish on the bus but
  // do not move the new producer index.
  task automatic phase_ring_reset();
    $display("phase: ring reset in flight");
    configure({8'h03, 32'h0000_0400}, 4, 2, 10);
    traffic(30, 30, 10, 0, 100);
    send(6);
    wait (handoffs - b_count >= 2);
    configure({8'h03, 32'h0010_0000}, 3, 2, 10);
    check(handoffs != b_count, "ring reset with writes in flight");
    traffic(80, 80, 5, 10, 60);
    drain();
    send(20);
    drain();
    check(sent[sent.size()-1].p == epoch_handoffs - 1, "indices restart after the ring reset");
  endtask

  // A reset in mid-traffic, and a hand-off in the first cycle after it
  task automatic phase_reset();
    $display("phase: reset in mid-traffic");
    configure({8'h04, 32'h0000_0000}, 3, 1, 0);
    traffic(50, 50, 5, 0, 50);
    send(20);
    repeat (30) @(negedge clk);
    traffic(100, 100, 0, 0, 100);
    apply_reset(3);
    source_q.push_back(random_record());
    @(posedge clk);
    check(!rec.ready, "no hand-off in the cycle the reset rises");
    @(posedge clk);
    check(rec.valid && rec.ready, "hand-off in the first cycle after reset");
    drain();
    check(sent.size() == 1 && sent[0].p == 0, "first record after reset at index 0");
  endtask

  // Lets the slave give one write response in each of the cycles at .. at + count - 1. The
  // responses must be waiting, so each handshake falls in exactly its cycle.
  task automatic release_b(input longint at, input int count = 1);
    do begin
      @(posedge clk);
      #1;
    end while (cycle < at);
    check(cycle == at && b_q.size() >= count, "write responses not ready for their cycle");
    b_hold = 1'b0;
    repeat (count) begin
      @(posedge clk);
      #1;
    end
    b_hold = 1'b1;
  endtask

  task automatic wait_written(input int count);
    int waited;
    waited = 0;
    while (b_q.size() < count && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(b_q.size() == count, "records not written");
    irq_seen.delete();
    b_seen.delete();
  endtask

  // The coalescing rules of the Interface Specification, section 11.1, at their exact cycles.
  // The writer sees a register write from the cycle after its access phase W, which here is
  // the cycle in which the testbench changes the value, and a RES_SIZE write as a ring reset
  // in cycle W + 1.
  task automatic phase_coal_rules();
    longint b1;
    longint changed_at;
    int     errors_before;
    int     records_before;
    $display("phase: coalescing rules at their cycles");
    traffic(100, 100, 0, 0, 100);

    // COAL_COUNT raised keeps the count, lowered to the count fires in the cycle it applies
    configure({8'h08, 32'h0000_0000}, 4, 8, 0);
    send(3);
    drain();
    repeat (10) @(negedge clk);
    irq_seen.delete();
    res.coal_count = 8'd5;
    repeat (20) @(negedge clk);
    check(irq_seen.size() == 0 && coal_pending == 3, "COAL_COUNT raised above 3 completions fired");
    res.coal_count = 8'd3;
    changed_at = cycle;
    repeat (5) @(negedge clk);
    check(irq_seen.size() == 1 && irq_seen[0] == changed_at + 1, $sformatf(
          "COAL_COUNT lowered to 3 completions: %0d RESULT pulses, first %0d cycles after",
          irq_seen.size(),
          (irq_seen.size() > 0) ? irq_seen[0] - changed_at : -1
          ));
    res.coal_count = 8'd5;
    send(4);
    drain();
    repeat (5) @(negedge clk);
    check(irq_seen.size() == 1, "four completions fired at COAL_COUNT 5");
    res.coal_count = 8'd5;
    b_hold = 1'b1;
    send(1);
    wait_written(1);
    release_b(cycle + 2);
    repeat (5) @(negedge clk);
    check(b_seen.size() == 1 && irq_seen.size() == 1 && irq_seen[0] == b_seen[0] + 1,
          "fifth completion at COAL_COUNT 5 not signalled in its own cycle");
    b_hold = 1'b0;
    drain();

    // a completion in the cycle of a timer event is covered by it
    configure({8'h08, 32'h0000_2000}, 4, 255, 20);
    b_hold = 1'b1;
    send(2);
    wait_written(2);
    release_b(cycle + 2);
    b1 = b_seen[0];
    release_b(b1 + 20);
    repeat (80) @(negedge clk);
    check(b_seen.size() == 2 && irq_seen.size() == 1 && irq_seen[0] == b1 + 21, $sformatf(
          "completion in the timer event cycle: %0d pulses, first %0d cycles after the first B",
          irq_seen.size(),
          (irq_seen.size() > 0) ? irq_seen[0] - b1 : -1
          ));

    // one cycle later, it starts the next timer
    send(2);
    wait_written(2);
    release_b(cycle + 2);
    b1 = b_seen[0];
    release_b(b1 + 21);
    repeat (80) @(negedge clk);
    check(irq_seen.size() == 2 && irq_seen[0] == b1 + 21 && irq_seen[1] == b1 + 42,
          "completion after the timer event did not start a new timer");

    // COAL_TIMER lowered below the cycles already passed fires in the cycle it applies
    res.coal_timer = 24'd1000;
    send(1);
    wait_written(1);
    release_b(cycle + 2);
    b1 = b_seen[0];
    while (cycle < b1 + 10) @(negedge clk);
    res.coal_timer = 24'd5;
    changed_at = cycle;
    repeat (5) @(negedge clk);
    check(irq_seen.size() == 1 && irq_seen[0] == changed_at + 1,
          "COAL_TIMER lowered below the elapsed cycles did not fire at once");
    b_hold = 1'b0;
    drain();

    // a ring reset discards an event due in its own cycle and keeps one of the cycle before
    for (int early = 0; early < 2; early++) begin
      configure({8'h08, 32'h0000_4000}, 4, 255, 20);
      b_hold = 1'b1;
      send(1);
      wait_written(1);
      release_b(cycle + 2);
      b1 = b_seen[0];
      configure({8'h08, 32'h0000_4000}, 4, 255, 20, b1 + 20 + early);
      repeat (60) @(negedge clk);
      if (early == 0) begin
        check(irq_seen.size() == 0, "event due in the ring reset cycle was raised");
      end else begin
        check(irq_seen.size() == 1 && irq_seen[0] == b1 + 21,
              "event due in the cycle before the ring reset was lost");
      end
      b_hold = 1'b0;
      drain();
    end

    // Writes outstanding across a ring reset: the one completing in the cycle before it counts,
    // the one completing with it and a later one neither advance RES_PROD nor raise RESULT,
    // but their responses still count and report errors.
    configure({8'h08, 32'h0000_6000}, 4, 1, 0);
    b_hold = 1'b1;
    fail_index(1, AXI_RESP_SLVERR);
    send(3);
    wait_written(3);
    errors_before  = error_pulses;
    records_before = record_pulses;
    b1             = cycle + 3;
    fork
      release_b(b1, 2);
      configure({8'h08, 32'h0000_8000}, 4, 1, 0, b1 + 1);
    join
    release_b(cycle + 3);
    repeat (10) @(negedge clk);
    check(b_seen.size() == 3 && b_seen[0] == b1 && b_seen[1] == b1 + 1,
          "responses around the ring reset not in their cycles");
    check(irq_seen.size() == 1 && irq_seen[0] == b1 + 1, $sformatf(
          "writes across a ring reset gave %0d RESULT pulses", irq_seen.size()));
    check(res.prod == 16'd0, "a write outstanding across the ring reset advanced RES_PROD");
    check(error_pulses - errors_before == 1 && record_pulses - records_before == 2,
          "responses across the ring reset not counted");
    lost_p.delete();
    b_hold = 1'b0;
    drain();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    epoch          = 0;
    rst_n          = 1'b0;
    host_hold      = 1'b0;
    b_hold         = 1'b0;
    res.enable     = 1'b0;
    res.base       = '0;
    res.size_log   = '0;
    res.cons       = '0;
    res.ring_reset = 1'b0;
    res.coal_count = 8'd1;
    res.coal_timer = '0;
    traffic(100, 100, 0, 0, 100);
    apply_reset(4);

    phase_laps();
    phase_full();
    phase_stalled_abort();
    phase_errors();
    phase_coalescing();
    phase_timer_saturation();
    phase_coal_rules();
    phase_ring_reset();
    phase_random();
    phase_reset();

    $display(
        "writer: %0d records, %0d accepted by the host, %0d lost, %0d count pulses, %0d timer pulses",
        total_handoffs, host_accepted, host_lost, count_pulses, timer_pulses);
    $display(
        "writer: %0d W bursts ahead of their AW, %0d cycles stalled on 4 writes, %0d on a full ring",
        w_ahead_of_aw, buffer_stalls, stall_cycles);
    check(w_ahead_of_aw > 0, "some W burst completed ahead of its AW");
    check(buffer_stalls > 0, "the writer stalled on 4 outstanding writes");
    $display("writer: %0d cycles", cycle);
    report.finish();
  end

endmodule
