// ----------------------------------------------------------------------------
// ksc_tb_host.svh : host model for rings, results and interrupts
// ----------------------------------------------------------------------------

class ksc_tb_host;

  // ==========================================================================
  // State
  // ==========================================================================

  virtual ksc_tb_sys_if sys;
  ksc_tb_apb            apb;
  ksc_tb_mem            mem;
  ksc_tb_sb             sb;

  bit [39:0]            ring_base[8];
  int                   ring_log[8];
  int                   prod[8];
  int                   published[8];
  int                   cons_seen[8];
  bit [39:0]            res_base;
  int                   res_log;
  int                   res_cons;
  bit [31:0]            irq_enable;
  bit [ERR_BITS-1:0]    err_seen;
  bit [3:0]             irq_seen;

  bit                   consume_en = 1;
  bit                   consume_request;
  int                   poll_period = 2000;
  bit                   running;
  int                   accepted;
  int                   lost;
  int                   lost_seq[$];
  ksc_tb_record         accepted_records[$];
  bit                   abort_done_seen[8];
  int                   reuse_waits;

  function new(virtual ksc_tb_sys_if sys, ksc_tb_apb apb, ksc_tb_mem mem, ksc_tb_sb sb);
    this.sys = sys;
    this.apb = apb;
    this.mem = mem;
    this.sb  = sb;
  endfunction

  function void reset();
    foreach (prod[c]) begin
      prod[c]      = 0;
      published[c] = 0;
      cons_seen[c] = 0;
      abort_done_seen[c] = 0;
    end
    res_cons        = 0;
    err_seen        = 0;
    irq_seen        = 0;
    consume_request = 0;
    accepted        = 0;
    lost            = 0;
    lost_seq.delete();
    accepted_records.delete();
  endfunction

  // ==========================================================================
  // Set-up
  // ==========================================================================

  task setup_ring(int c, bit [39:0] base, int log_size);
    ring_base[c]    = base;
    ring_log[c]     = log_size;
    sb.ring_base[c] = base;
    sb.ring_log[c]  = log_size;
    apb.write(ring_reg(c, 'h00), {base[31:4], 4'h0});
    apb.write(ring_reg(c, 'h04), {24'h0, base[39:32]});
    apb.write(ring_reg(c, 'h08), 32'(log_size));
  endtask

  task setup_results(bit [39:0] base, int log_size, int coal_count = 1, int coal_timer = 0);
    res_base    = base;
    res_log     = log_size;
    sb.res_base = base;
    sb.res_log  = log_size;
    apb.write(A_RES_BASE_LO, {base[31:5], 5'h0});
    apb.write(A_RES_BASE_HI, {24'h0, base[39:32]});
    apb.write(A_RES_SIZE, 32'(log_size));
    apb.write(A_COAL_COUNT, 32'(coal_count));
    apb.write(A_COAL_TIMER, 32'(coal_timer));
  endtask

  task setup_payload(bit [39:0] base);
    sb.pay_base = base;
    apb.write(A_PAY_BASE_LO, {base[31:8], 8'h0});
    apb.write(A_PAY_BASE_HI, {24'h0, base[39:32]});
  endtask

  task enable(bit [31:0] irqs = 32'hF);
    irq_enable = irqs;
    apb.write(A_IRQ_ENABLE, irqs);
    apb.write(A_CTRL, 32'h1);
  endtask

  // ==========================================================================
  // Slot commit
  // ==========================================================================

  // With at set, the COMMIT write starts in that cycle
  task commit(ksc_tb_ctx ctx, bit expect_reject = 0, longint unsigned at = 0);
    apb.write(A_SLOT_NUM, 32'(ctx.slot));
    apb.write(A_SLOT_CTRL, {30'h0, ctx.gate_en, ctx.et_en});
    for (int a = 0; a < 5; a++) begin
      bit [63:0] bits = ctx.gate_al_word(a);
      apb.write(A_GATE_AL + 12'(8 * a), bits[31:0]);
      apb.write(A_GATE_AL + 12'(8 * a + 4), bits[63:32]);
    end
    for (int c = 0; c < 8; c++) begin
      apb.write(A_REGION + 12'(4 * c), {6'h0, 10'(ctx.region_size[c]), 9'h0, 7'(ctx.region_base[c])});
      apb.write(A_DEADLINE + 12'(4 * c), 32'(ctx.deadline[c]));
    end
    for (int r = 0; r < 16; r++) apb.write(A_RNTI + 12'(4 * r), {16'h0, ctx.rnti[r]});

    // closures that the interrupt has not reported yet
    if (running) begin
      bit [31:0] done;
      apb.read(A_SLOT_DONE, done);
      if (done[1:0] != 0) handle_status(32'(1 << IRQ_SLOT_DONE));
    end
    ctx.hw_index = sb.free_hw_index();
    while (sys.cycle < at) @(posedge sys.clk);
    apb.write(A_COMMIT, 32'h1);
    ctx.commit_cycle = apb.last_access_cycle;
    if (ctx.hw_index < 0 || expect_reject) begin
      sb.err_expected[ERRB_COMMIT_REJECT] = 1;
      return;
    end

    // known to the scoreboard before any further cycle, because a first beat accepted in the
    // next cycle already finds the context open
    ctx.id = sb.ctxs.size();
    for (int c = 0; c < 8; c++) if (ctx.llr[c].size() == 0) ctx.alloc_region(c);
    sb.ctxs.push_back(ctx);

    // the context taken must be the lowest free one, holding the slot number
    begin
      bit [31:0] status;
      apb.read(A_CTX_STATUS, status);
      if (!status[ctx.hw_index] || status[8+8*ctx.hw_index+:8] != 8'(ctx.slot)) begin
        ksc_tb_log::error($sformatf("COMMIT of slot %0d: CTX_STATUS %h, expected context %0d open with it", ctx.slot,
                                    status, ctx.hw_index));
      end
    end
  endtask

  // ==========================================================================
  // Descriptor rings
  // ==========================================================================

  task read_cons(int c);
    bit [31:0] value;
    int        cons;
    apb.read(ring_reg(c, 'h10), value);
    cons = cons_seen[c] + ((int'(value[15:0]) - cons_seen[c]) & 16'hFFFF);
    if (cons > sb.returned[c]) begin
      ksc_tb_log::error($sformatf("RING_CONS of ring %0d is %0d, but only %0d descriptors have returned", c, cons,
                                  sb.returned[c]));
    end
    if (cons > published[c]) begin
      ksc_tb_log::error($sformatf("RING_CONS of ring %0d is %0d, beyond RING_PROD %0d", c, cons, published[c]));
    end
    if (cons < cons_seen[c]) ksc_tb_log::error($sformatf("RING_CONS of ring %0d moved back", c));
    cons_seen[c] = cons;
  endtask

  // Writes one descriptor at the producer index, waiting while the entry is still the block's
  task post(ksc_tb_cand cand);
    int c    = cand.carrier;
    int size = 1 << ring_log[c];
    while (prod[c] - cons_seen[c] >= size) begin
      if (published[c] < prod[c]) publish(c);
      read_cons(c);
      if (prod[c] - cons_seen[c] >= size) begin
        reuse_waits++;
        repeat (rand_range(5, 40)) @(posedge sys.clk);
      end
    end
    if (prod[c] >= size) sb.cg_event.sample(8);
    cand.ring_idx   = prod[c];
    cand.bits       = cand.desc.pack();
    cand.post_cycle = sys.cycle;
    mem.write_beat(ring_base[c] + 40'(16 * (prod[c] % size)), cand.bits);
    sb.add_cand(cand);
    prod[c]++;
  endtask

  task publish(int c);
    sb.published[c] = prod[c];
    apb.write(ring_reg(c, 'h0C), 32'(prod[c] & 16'hFFFF));
    published[c] = prod[c];
  endtask

  task abort(int c);
    sb.abort(c, published[c]);
    apb.write(A_ABORT, 32'(1 << c));
    sb.aborts[$].write_cycle = apb.last_access_cycle;
    ksc_tb_log::info($sformatf("host aborts carrier %0d at RING_PROD %0d", c, published[c]));
  endtask

  // ==========================================================================
  // Result ring
  // ==========================================================================

  task consume();
    bit [31:0] value;
    int        res_prod;
    int        size = 1 << res_log;
    apb.read(A_RES_PROD, value);
    res_prod = res_cons + ((int'(value[15:0]) - res_cons) & 16'hFFFF);
    if (res_prod > sb.next_seq) begin
      ksc_tb_log::error($sformatf("RES_PROD %0d ahead of the %0d write responses seen", res_prod, sb.next_seq));
      res_prod = sb.next_seq;
    end
    if (res_prod == res_cons) return;
    while (res_cons < res_prod) begin
      bit [255:0]   raw = mem.read_record(res_base + 40'(32 * (res_cons % size)));
      ksc_tb_record rec = new(raw);
      bit           ok = (rec.seq == (res_cons & 16'hFFFF)) && (rec.phase == !((res_cons >> res_log) & 1));
      sb.host_record(res_cons, ok);
      if (ok) begin
        accepted++;
        accepted_records.push_back(rec);
      end else begin
        lost++;
        lost_seq.push_back(res_cons);
        ksc_tb_log::info($sformatf("host detects lost record %0d (entry holds SEQ %0d PHASE %0d)", res_cons, rec.seq,
                                   rec.phase));
      end
      res_cons++;
    end
    apb.write(A_RES_CONS, 32'(res_cons & 16'hFFFF));
    sb.set_res_cons(res_cons & 16'hFFFF, apb.last_access_cycle);
  endtask

  // ==========================================================================
  // Interrupt and polling
  // ==========================================================================

  bit started;

  task start();
    running = 1;
    if (started) return;
    started = 1;
    fork
      irq_loop();
      consume_loop();
    join_none
  endtask

  // Quiets the host before a reset of the block
  task stop();
    running = 0;
    while (apb.busy) @(posedge sys.clk);
  endtask

  // IRQ_STATUS is cleared before the sources are read, so that an event between the two
  // accesses raises the interrupt again instead of being cleared unseen
  task handle_status(bit [31:0] status);
    bit [31:0] value;
    irq_seen |= status[3:0];
    if (status != 0) apb.write(A_IRQ_STATUS, status);
    if (status[IRQ_SLOT_DONE]) begin
      apb.read(A_SLOT_DONE, value);
      for (int x = 0; x < 2; x++) if (value[x]) sb.ctx_closed(x);
      if (value != 0) apb.write(A_SLOT_DONE, value);
    end
    if (status[IRQ_ABORT_DONE]) begin
      apb.read(A_ABORT_DONE, value);
      for (int c = 0; c < 8; c++) begin
        if (value[c]) begin
          abort_done_seen[c] = 1;
          sb.abort_done(c);
        end
      end
      if (value != 0) apb.write(A_ABORT_DONE, value);
    end
    if (status[IRQ_ERROR]) begin
      apb.read(A_ERR_STATUS, value);
      err_seen |= value[ERR_BITS-1:0];
      if (value != 0) apb.write(A_ERR_STATUS, value);
    end
    if (status[IRQ_RESULT]) consume_request = 1;
  endtask

  task irq_loop();
    bit [31:0] status;
    forever begin
      @(posedge sys.clk);
      if (!sys.rst_n || !running) continue;
      if (sys.irq !== 1'b1) continue;
      apb.read(A_IRQ_STATUS, status);
      if ((status & irq_enable) == 0 && sys.irq === 1'b1) begin
        ksc_tb_log::error($sformatf("irq high with IRQ_STATUS %h and IRQ_ENABLE %h", status, irq_enable));
      end
      handle_status(status);
      repeat (2) @(posedge sys.clk);
    end
  endtask

  task consume_loop();
    longint unsigned next_poll = 0;
    bit [31:0]       status;
    forever begin
      @(posedge sys.clk);
      if (!sys.rst_n || !running) continue;
      if (sys.cycle >= next_poll) begin
        next_poll = sys.cycle + longint'(poll_period);
        apb.read(A_IRQ_STATUS, status);
        handle_status(status);
        consume_request = 1;
      end
      if (consume_request && consume_en) begin
        consume_request = 0;
        consume();
      end
    end
  endtask
endclass
