// ----------------------------------------------------------------------------
// tb_writer.sv : self-checking testbench for the result writer
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_writer #(
    parameter int NUM_CORES = 2
);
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
  ksc_pay_if pay[NUM_CORES] ();

  ksc_result_writer #(
      .NUM_CORES(NUM_CORES)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (rec),
      .pay  (pay),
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
    bits[61:60]   = r.list;
    bits[63]      = phase;
    bits[79:64]   = r.ring_idx;
    bits[87:80]   = r.slot;
    bits[95:88]   = r.a[7:0];
    bits[126:124] = r.a[10:8];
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
    r.list     = 2'($urandom);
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
    res.pay_base   = {8'($urandom), 24'($urandom), 8'h00};
    @(negedge clk);
    res.ring_reset = 1'b0;
    host_hold      = hold;
  endtask

  // ==========================================================================
  // Payload stream sources, one per core
  // ==========================================================================

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } beat_t;

  beat_t beats_q    [NUM_CORES][$];
  int    stream_gap_pct;
  int    streams_done [NUM_CORES];
  int    streams_claimed [NUM_CORES];
  int    stream_starts_unclaimed;
  bit    pay_taken [NUM_CORES];
  bit    pay_first [NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_stream
    always @(negedge clk) begin
      if (!rst_n) begin
        pay[c].valid <= 1'b0;
      end else if (!pay[c].valid || pay_taken[c]) begin
        if (beats_q[c].size() != 0 && $urandom_range(0, 99) >= stream_gap_pct) begin
          beat_t beat;
          beat = beats_q[c].pop_front();
          pay[c].valid <= 1'b1;
          pay[c].data  <= beat.data;
          pay[c].last  <= beat.last;
        end else begin
          pay[c].valid <= 1'b0;
          pay[c].data  <= {4{$urandom}};
          pay[c].last  <= 1'($urandom);
        end
      end
    end

    // A stream may start only while every stream already taken from this core is claimed by
    // a record handed to the writer, or the buffer has been emptied.
    always @(posedge clk) begin
      pay_taken[c] <= pay[c].valid && pay[c].ready;
      if (!rst_n) begin
        pay_first[c] <= 1'b1;
      end else if (pay[c].valid && pay[c].ready) begin
        if (pay_first[c] && streams_done[c] > streams_claimed[c]) stream_starts_unclaimed++;
        pay_first[c] <= pay[c].last;
        if (pay[c].last) streams_done[c]++;
      end
    end
  end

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

  typedef logic [AXI_DATA_W-1:0] burst_t[$];

  logic      [AXI_DATA_W-1:0] memory   [axi_addr_t];
  axi_addr_t                  aw_q     [         $];
  burst_t                     w_q      [         $];
  b_item_t                    b_q      [         $];
  burst_t                     w_beats;
  int                         write_no;
  logic      [           1:0] fail_resp[int];
  logic      [           1:0] slot_fail[int];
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
    bit               slot;
    bit               slot_done;
    bit               slot_error;
    axi_addr_t        slot_addr;
    logic [UCI_A_MAX-1:0] payload;
  } sent_t;

  // Writes in the order the bus must carry them: a payload slot burst before its record
  typedef struct {
    bit slot;
    int index;
  } write_t;

  sent_t     sent              [$];
  write_t    writes            [$];
  logic [UCI_A_MAX-1:0] uci_payload [logic [31:0]];
  axi_addr_t slot_rise_base;
  int        slot_rise_size;
  bit        slot_aw_waiting;
  axi_addr_t base_before;
  int        size_before;
  int        slot_base_moves;
  int        slot_writes;
  int        slot_errors;
  int        uci_records;
  int        epoch;
  int        handoffs;
  int        epoch_handoffs;
  int        aw_count;
  int        w_count;
  int        b_count;
  int        b_index;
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
        s.slot  = rec.rec.uci && rec.rec.pay_write;
        s.slot_done  = 1'b0;
        s.slot_error = 1'b0;
        s.slot_addr  = '0;
        s.payload    = '0;
        if (rec.rec.uci) begin
          rec_t r;
          r = rec.rec;
          uci_records++;
          streams_claimed[rec.rec.pay_core] += int'(rec.rec.pay_streams);
          if (uci_payload.exists(rec.rec.cand_id)) s.payload = uci_payload[rec.rec.cand_id];
          r.payload = (rec.rec.code == RES_UCI_FOUND) ? s.payload[A_MAX-1:0] : '0;
          s.bits = expected_bits(r, p16, !p16[cfg_size_log]);
        end else begin
          s.bits = expected_bits(rec.rec, p16, !p16[cfg_size_log]);
        end
        if (s.slot) writes.push_back('{slot: 1'b1, index: sent.size()});
        writes.push_back('{slot: 1'b0, index: sent.size()});
        sent.push_back(s);
        handoffs++;
        epoch_handoffs++;
        total_handoffs++;
      end

      // address channel
      // The slot address uses PAY_BASE and RES_SIZE of the cycle before AWVALID rises
      if (axi.awvalid && !slot_aw_waiting) begin
        slot_rise_base = base_before;
        slot_rise_size = size_before;
        if (res.pay_base != base_before && aw_count < writes.size() && writes[aw_count].slot) begin
          slot_base_moves++;
        end
      end
      slot_aw_waiting = axi.awvalid && !axi.awready;
      if (axi.awvalid && axi.awready) begin
        aw_q.push_back(axi.awaddr);
        if (aw_count < writes.size()) begin
          write_t    wr;
          axi_addr_t expected;
          int        beats;
          wr = writes[aw_count];
          if (wr.slot) begin
            logic [15:0] p16;
            p16      = 16'(sent[wr.index].p);
            expected = slot_rise_base + (axi_addr_t'(p16 & 16'((1 << slot_rise_size) - 1)) << 8);
            beats    = (int'(sent[wr.index].r.a) + 127) / 128;
            sent[wr.index].slot_addr = axi.awaddr;
            slot_writes++;
          end else begin
            expected = sent[wr.index].addr;
            beats    = 2;
            check(!sent[wr.index].slot || sent[wr.index].slot_done,
                  "record AW before the write response of its payload slot");
          end
          check(axi.awaddr == expected && int'(axi.awlen) == beats - 1, $sformatf(
                "AW %0d (%s) address 0x%010h length %0d, expected 0x%010h length %0d",
                aw_count,
                wr.slot ? "slot" : "record",
                axi.awaddr,
                axi.awlen,
                expected,
                beats - 1
                ));
          check(axi.awsize == AXI_SIZE_16B && axi.awburst == AXI_BURST_INCR && axi.awid == '0,
                "AW size, burst and ID");
        end else begin
          check(1'b0, "AW without a record handed off");
        end
        aw_count++;
      end

      // data channel
      if (axi.wvalid && axi.wready) begin
        check(axi.wstrb == '1, "WSTRB all ones");
        w_beats.push_back(axi.wdata);
        if (axi.wlast) begin
          if (w_count < writes.size()) begin
            write_t                  wr;
            logic   [AXI_DATA_W-1:0] expected[$];
            wr = writes[w_count];
            expected.delete();
            if (wr.slot) begin
              int a;
              a = int'(sent[wr.index].r.a);
              for (int b = 0; b < (a + 127) / 128; b++) begin
                logic [AXI_DATA_W-1:0] beat;
                for (int j = 0; j < AXI_DATA_W; j++) begin
                  beat[j] = (128 * b + j < a) ? sent[wr.index].payload[128*b+j] : 1'b0;
                end
                expected.push_back(beat);
              end
            end else begin
              logic [REC_W-1:0] bits;
              bits = sent[wr.index].bits;
              expected.push_back(bits[AXI_DATA_W-1:0]);
              expected.push_back(bits[REC_W-1:AXI_DATA_W]);
              if (w_count >= aw_count) w_ahead_of_aw++;
            end
            check(w_beats.size() == expected.size(), $sformatf(
                  "W burst %0d (%s): %0d beats, expected %0d",
                  w_count,
                  wr.slot ? "slot" : "record",
                  w_beats.size(),
                  expected.size()
                  ));
            for (int b = 0; b < w_beats.size() && b < expected.size(); b++) begin
              check(w_beats[b] == expected[b], $sformatf(
                    "W burst %0d (%s) beat %0d differs\n  seen     %h\n  expected %h",
                    w_count,
                    wr.slot ? "slot" : "record",
                    b,
                    w_beats[b],
                    expected[b]
                    ));
            end
          end else begin
            check(1'b0, "W without a record handed off");
          end
          w_q.push_back(w_beats);
          w_beats.delete();
          w_count++;
        end
      end

      // the slave completes a write once address and data are both in
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        axi_addr_t addr;
        burst_t    data;
        b_item_t   b;
        addr   = aw_q.pop_front();
        data   = w_q.pop_front();
        b.resp = AXI_RESP_OKAY;
        if (write_no < writes.size()) begin
          write_t wr;
          wr = writes[write_no];
          if (wr.slot && slot_fail.exists(wr.index)) b.resp = slot_fail[wr.index];
          if (!wr.slot && fail_resp.exists(wr.index)) b.resp = fail_resp[wr.index];
        end
        b.due = cycle + longint'($urandom_range(0, b_latency_max));
        if (b.resp == AXI_RESP_OKAY) begin
          foreach (data[k]) memory[addr+16*k] = data[k];
        end
        b_q.push_back(b);
        write_no++;
      end

      // response channel
      expect_error = 1'b0;
      expect_ok    = 1'b0;
      fire_count   = 1'b0;
      if (axi.bvalid && axi.bready && b_index < writes.size() && writes[b_index].slot) begin
        int i;
        i = writes[b_index].index;
        void'(b_q.pop_front());
        sent[i].slot_done = 1'b1;
        if (axi.bresp[1]) begin
          // the record goes out as PAY_ERROR with A, metric and payload kept
          expect_error            = 1'b1;
          expect_error_addr       = sent[i].slot_addr;
          sent[i].slot_error      = 1'b1;
          sent[i].bits[52:48]     = 5'(RES_PAY_ERROR);
          slot_errors++;
        end
        b_index++;
      end else if (axi.bvalid && axi.bready) begin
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
        b_index++;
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
    base_before = res.pay_base;
    size_before = int'(res.size_log);
  end

  // ==========================================================================
  // Host
  // ==========================================================================

  // indices whose write is made to fail
  bit lost_p[int];
  int fail_list[$] = '{1, 6, 10, 13, 21};

  int host_accepted;
  int host_slots;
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
          if (s.slot && !s.slot_error) begin
            axi_addr_t slot_base;
            int        a;
            a = int'(s.r.a);
            slot_base = s.slot_addr;
            for (int b = 0; b < (a + 127) / 128; b++) begin
              logic [AXI_DATA_W-1:0] beat;
              beat = mem_read(slot_base + 16 * b);
              for (int j = 0; j < AXI_DATA_W; j++) begin
                check(beat[j] == ((128 * b + j < a) ? s.payload[128*b+j] : 1'b0), $sformatf(
                      "host slot of index %0d: bit %0d", i, 128 * b + j));
              end
            end
            host_slots++;
          end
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
    writes.delete();
    w_beats.delete();
    fail_resp.delete();
    slot_fail.delete();
    lost_p.delete();
    uci_payload.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      beats_q[c].delete();
      streams_done[c]    = 0;
      streams_claimed[c] = 0;
    end
    slot_aw_waiting = 1'b0;
    write_no       = 0;
    b_index        = 0;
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

    // reset while a record write waits for AWREADY and WREADY
    traffic(0, 0, 0, 0, 100);
    send(1);
    wait (axi.awvalid && axi.wvalid);
    repeat (2) @(negedge clk);
    apply_reset(2);
    traffic(100, 100, 0, 0, 100);
    send(1);
    drain();
    check(sent.size() == 1 && sent[0].p == 0, "record after a reset in a waiting write at index 0");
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
  // UCI records and their payload streams
  // ==========================================================================

  int uci_serial;

  // Segment r of the padded payload a' (a filler 0 leads it when A is odd and C = 2) is sent as
  // ceil(a/128) beats, zero above its last bit.
  task automatic push_stream(input int core, input logic [UCI_A_MAX:0] padded, input int first,
                             input int count);
    int beats;
    beats = (count + 127) / 128;
    for (int b = 0; b < beats; b++) begin
      beat_t beat;
      for (int j = 0; j < AXI_DATA_W; j++) begin
        beat.data[j] = (128 * b + j < count) ? padded[first+128*b+j] : 1'b0;
      end
      beat.last = b == beats - 1;
      beats_q[core].push_back(beat);
    end
  endtask

  // C = 2 when A >= 1013, or A >= 360 and E_UCI >= 1088, which the caller chooses as two.
  task automatic send_uci(input int core, input int a, input bit two, input result_e code,
                          input int streams);
    rec_t                 r;
    logic [UCI_A_MAX-1:0] bits;
    logic [  UCI_A_MAX:0] padded;
    int                   seg;
    r              = random_record();
    r.cand_id      = {8'hC0, 24'(uci_serial++)};
    r.code         = code;
    r.rnti_idx     = '0;
    r.a            = UCI_A_W'(a);
    r.payload      = '0;
    r.uci          = 1'b1;
    r.two_segments = two;
    r.pay_core     = CORE_W'(core);
    r.pay_streams  = 2'(streams);
    r.pay_write    = (code == RES_UCI_FOUND) && (a > A_MAX);
    bits           = '0;
    for (int i = 0; i < a; i++) bits[i] = 1'($urandom);
    uci_payload[r.cand_id] = bits;
    padded = (two && a[0]) ? {bits, 1'b0} : {1'b0, bits};
    seg = two ? (a + 1) / 2 : a;
    for (int k = 0; k < streams; k++) push_stream(core, padded, k * seg, seg);
    source_q.push_back(r);
  endtask

  // A UCI with every segment decoded and the given code
  task automatic send_decoded(input int core, input int a, input bit two, input result_e code);
    send_uci(core, a, two, code, two ? 2 : 1);
  endtask

  task automatic drain_uci();
    drain();
    for (int c = 0; c < NUM_CORES; c++) begin
      check(beats_q[c].size() == 0 && !pay[0].valid && !pay[NUM_CORES-1].valid,
            $sformatf("core %0d payload beats left over", c));
      check(streams_done[c] == streams_claimed[c], $sformatf(
            "core %0d: %0d streams taken, %0d claimed by records", c, streams_done[c],
            streams_claimed[c]));
    end
  endtask

  // Payload sizes at the limits, both cores, random backpressure
  task automatic phase_uci_sizes();
    int sizes[$] = '{12, 100, 140, 141, 256, 257, 500, 853, 1012};
    int split[$] = '{360, 361, 700, 1012, 1013, 1014, 1705, 1706};
    $display("phase: UCI payload sizes");
    configure({8'h11, 32'h0010_0000}, 4, 1, 0);
    traffic(60, 60, 6, 20, 60);
    stream_gap_pct = 30;
    for (int round = 0; round < 2; round++) begin
      foreach (sizes[k]) send_decoded((k + round) % NUM_CORES, sizes[k], 1'b0, RES_UCI_FOUND);
      foreach (split[k]) send_decoded((k + round) % NUM_CORES, split[k], 1'b1, RES_UCI_FOUND);
      send(5);
    end
    drain_uci();
    check(host_slots > 0, "no payload slot read by the host");
  endtask

  // Cancelled and failed UCI records empty their streams and write no slot, and the next UCI
  // of the same core finds its own payload
  task automatic phase_uci_cancel();
    $display("phase: UCI cancels and CRC failures");
    configure({8'h12, 32'h0020_0000}, 3, 1, 0);
    traffic(80, 80, 4, 10, 80);
    stream_gap_pct = 20;
    for (int core = 0; core < NUM_CORES; core++) begin
      send_uci(core, 1706, 1'b1, RES_ABORTED, 1);
      send_decoded(core, 1013, 1'b1, RES_UCI_FOUND);
      send_uci(core, 900, 1'b1, RES_DEADLINE, 2);
      send_decoded(core, 141, 1'b0, RES_UCI_FOUND);
      send_uci(core, 400, 1'b1, RES_UNDERRUN, 0);
      send_decoded(core, 777, 1'b1, RES_UCI_CRC_FAIL);
      send_decoded(core, 60, 1'b0, RES_UCI_CRC_FAIL);
      send_uci(core, 300, 1'b0, RES_ABORTED, 1);
      send_decoded(core, 1500, 1'b1, RES_UCI_FOUND);
      send_decoded(core, 140, 1'b0, RES_UCI_FOUND);
      send(3);
    end
    drain_uci();
  endtask

  // SLVERR and DECERR on payload writes give PAY_ERROR records, and a failed record write after
  // a failed payload write is lost as usual
  task automatic phase_uci_errors();
    int errors_before;
    int base;
    $display("phase: UCI payload write errors");
    configure({8'h13, 32'h0030_0000}, 3, 1, 0);
    traffic(70, 70, 4, 10, 60);
    stream_gap_pct = 10;
    errors_before = error_pulses;
    base = handoffs;
    slot_fail[base + 0] = AXI_RESP_SLVERR;
    slot_fail[base + 2] = AXI_RESP_DECERR;
    slot_fail[base + 4] = AXI_RESP_SLVERR;
    fail_index(epoch_handoffs + 4, AXI_RESP_DECERR);
    for (int k = 0; k < 6; k++) send_decoded(k % NUM_CORES, 200 + 250 * k, k >= 2, RES_UCI_FOUND);
    send(4);
    drain_uci();
    check(slot_errors == 3, $sformatf("%0d payload write errors seen, expected 3", slot_errors));
    check(error_pulses - errors_before == 4, $sformatf(
          "%0d wr_error pulses, expected 4", error_pulses - errors_before));
  endtask

  // AW, W and B backpressure during payload bursts, and PAY_BASE changed while a slot's AW
  // waits
  task automatic phase_uci_backpressure();
    $display("phase: UCI payload under backpressure");
    configure({8'h14, 32'h0040_0000}, 5, 2, 0);
    traffic(15, 20, 25, 0, 50);
    stream_gap_pct = 50;
    for (int k = 0; k < 16; k++) begin
      int a;
      a = 141 + 97 * k;
      send_decoded(k % NUM_CORES, a, (a >= 1013) || (k % 3 == 0 && a >= 360), RES_UCI_FOUND);
      send(1);
    end
    fork
      drain_uci();
      repeat (60) begin
        repeat ($urandom_range(5, 40)) @(negedge clk);
        res.pay_base = {8'($urandom), 24'($urandom), 8'h00};
      end
    join
  endtask

  // A full ring holds the UCI record back, and its payload is not written before it is handed
  // off
  task automatic phase_uci_full();
    $display("phase: UCI on a full ring");
    configure({8'h15, 32'h0050_0000}, 2, 1, 0);
    traffic(100, 100, 2, 0, 100);
    stream_gap_pct = 0;
    host_hold = 1'b1;
    send(4);
    send_decoded(0, 1706, 1'b1, RES_UCI_FOUND);
    send_decoded(1 % NUM_CORES, 1200, 1'b1, RES_UCI_FOUND);
    repeat (STALL_CYCLES) @(negedge clk);
    check(epoch_handoffs == 4 && rec.valid && !rec.ready, "UCI record held on a full ring");
    check(slot_writes == 0, "payload slot written before its record was handed off");
    check(beats_q[0].size() != 0, "core 0 took a second stream before its record came");
    host_hold = 1'b0;
    drain_uci();
  endtask

  // Slot addresses over several laps and ring sizes, with PAY_BASE moving every few cycles so
  // that it often changes in the cycle before or the cycle of a slot's AWVALID rise
  task automatic phase_uci_address();
    bit moving;
    $display("phase: UCI slot addresses");
    moving = 1'b1;
    fork
      while (moving) begin
        repeat ($urandom_range(1, 4)) @(negedge clk);
        res.pay_base = {8'($urandom), 24'($urandom), 8'h00};
      end
    join_none
    for (int size = 1; size <= 6; size++) begin
      configure({8'($urandom), 27'($urandom), 5'b0}, size, 1, 0);
      traffic(90, 90, 3, 20, 50);
      stream_gap_pct = 10;
      for (int k = 0; k < 3 * (1 << size) + 3; k++) begin
        if (k % 2 == 0) send_decoded($urandom_range(0, NUM_CORES - 1), $urandom_range(141, 1012),
                                     1'b0, RES_UCI_FOUND);
        else send(1);
      end
      drain_uci();
    end
    moving = 1'b0;
    $display("writer: %0d slot bursts with PAY_BASE changed in their AWVALID rise cycle",
             slot_base_moves);
    check(slot_base_moves > 0, "PAY_BASE never changed in a slot's AWVALID rise cycle");
  endtask

  // Reset in the middle of a payload burst, then a record and a stream in the first cycle
  task automatic phase_uci_reset();
    $display("phase: reset in a payload burst");
    configure({8'h16, 32'h0060_0000}, 3, 1, 0);
    traffic(30, 30, 5, 0, 100);
    stream_gap_pct = 0;
    send_decoded(0, 1706, 1'b1, RES_UCI_FOUND);
    wait (axi.wvalid && slot_writes == 1);
    repeat (2) @(negedge clk);
    traffic(100, 100, 0, 0, 100);
    apply_reset(2);
    send_decoded(1 % NUM_CORES, 700, 1'b0, RES_UCI_FOUND);
    @(posedge clk);
    check(!rec.ready && !pay[0].ready && !pay[NUM_CORES-1].ready,
          "no hand-off or stream beat in the cycle the reset rises");
    @(posedge clk);
    check(rec.valid && rec.ready, "hand-off in the first cycle after reset");
    check(pay[1 % NUM_CORES].valid && pay[1 % NUM_CORES].ready,
          "stream beat in the first cycle after reset");
    drain_uci();
    check(sent.size() == 1 && sent[0].p == 0 && sent[0].slot_done, "UCI after reset written");

    // reset while a slot burst of 6 beats waits for AWREADY and WREADY
    traffic(0, 0, 0, 0, 100);
    send_decoded(0, 700, 1'b0, RES_UCI_FOUND);
    wait (axi.awvalid && axi.wvalid);
    repeat (2) @(negedge clk);
    check(axi.awvalid && axi.awlen == AXI_LEN_W'(5), "slot burst waits for AWREADY");
    apply_reset(2);
    traffic(100, 100, 0, 0, 100);
    send_decoded(0, 700, 1'b0, RES_UCI_FOUND);
    drain_uci();
    check(sent.size() == 1 && sent[0].p == 0 && sent[0].slot_done,
          "UCI after a reset in a waiting slot burst written");
  endtask

  // Random mix of DCI and UCI records over both cores
  task automatic phase_uci_random();
    $display("phase: random UCI traffic");
    for (int round = 0; round < 3; round++) begin
      configure({8'($urandom), 27'($urandom), 5'b0}, $urandom_range(2, 5), $urandom_range(0, 3), 0);
      traffic($urandom_range(20, 100), $urandom_range(20, 100), $urandom_range(0, 20),
              $urandom_range(0, 50), $urandom_range(10, 100));
      stream_gap_pct = $urandom_range(0, 60);
      for (int k = 0; k < 40; k++) begin
        int      a;
        bit      two;
        int      pick;
        int      core;
        result_e code;
        a    = $urandom_range(12, UCI_A_MAX);
        two  = (a >= 1013) || (a >= 360 && $urandom_range(0, 1));
        core = $urandom_range(0, NUM_CORES - 1);
        pick = $urandom_range(0, 99);
        if (pick < 30) begin
          send(1);
        end else if (pick < 70) begin
          send_decoded(core, a, two, RES_UCI_FOUND);
        end else if (pick < 80) begin
          send_decoded(core, a, two, RES_UCI_CRC_FAIL);
        end else begin
          code = (pick < 90) ? RES_ABORTED : RES_DEADLINE;
          send_uci(core, a, two, code, $urandom_range(0, two ? 2 : 1));
        end
        if ($urandom_range(0, 9) == 0) begin
          int p;
          p = handoffs + int'(source_q.size()) + $urandom_range(0, 4);
          slot_fail[p] = $urandom_range(0, 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        end
      end
      drain_uci();
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  string uci_phase;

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
    res.pay_base   = '0;
    stream_gap_pct = 0;
    traffic(100, 100, 0, 0, 100);
    apply_reset(4);

    if ($value$plusargs("UCI=%s", uci_phase)) begin
      case (uci_phase)
        "sizes":        phase_uci_sizes();
        "cancel":       phase_uci_cancel();
        "errors":       phase_uci_errors();
        "backpressure": phase_uci_backpressure();
        "full":         phase_uci_full();
        "address":      phase_uci_address();
        "reset":        phase_uci_reset();
        "random":       phase_uci_random();
        default:        check(1'b0, {"unknown UCI phase ", uci_phase});
      endcase
      $display("writer: %0d UCI records, %0d payload slots, %0d slot errors, %0d slots read",
               uci_records, slot_writes, slot_errors, host_slots);
      check(uci_records > 0, "no UCI record handed off");
      check(stream_starts_unclaimed == 0, $sformatf(
            "%0d streams started while the buffer held streams no record had taken",
            stream_starts_unclaimed));
      report.finish();
    end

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
