// ----------------------------------------------------------------------------
// ksc_tb_bounds.svh : cancel bound, ring size and register timing tests
// ----------------------------------------------------------------------------

class ksc_tb_bounds extends ksc_tb_rules;

  longint unsigned size_write_cycle;

  function new(ksc_tb_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "cancel_bound", "size_ignored", "port_rules", "clear_race", "err_clear", "trunc_race", "slot_edge", "commit_beat", "commit_close": begin
        env.test = name;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        if (name == "cancel_bound") t_cancel_bound();
        else if (name == "size_ignored") t_size_ignored();
        else if (name == "port_rules") t_port_rules();
        else if (name == "clear_race") t_clear_race();
        else if (name == "err_clear") t_err_clear();
        else if (name == "trunc_race") t_trunc_race();
        else if (name == "slot_edge") t_slot_edge();
        else if (name == "commit_beat") t_commit_beat();
        else t_commit_close();
      end
      default: super.run(name);
    endcase
  endtask

  // ==========================================================================
  // Cancel bound with both cores busy (section 8.5)
  // ==========================================================================

  // Carrier 0 holds two AL8 noise candidates with A = 140 that decode in full (early
  // termination and gate off), one per core. Another carrier holds two AL1 groups whose soft
  // bits arrive right behind, so each is dispatched into the input buffer of a core that is
  // still decoding. That carrier is then aborted (round 0) or expires (round 1). In round 2 the
  // host holds the writer back with RES_CONS past RES_PROD from the commit, so both long results
  // wait for the writer when the abort comes, and lets it go 200 cycles later. Every cancelled
  // record must meet 300 writer-ready cycles, with no allowance for the decode running ahead
  // of it.
  task t_cancel_bound();
    int cancel_at = arg_int("CANCEL_AT", 750);
    int held_at   = arg_int("HELD_CANCEL_AT", 1600);

    begin_test(200000);
    env.sb.cancel_check  = 1;
    ksc_tb_log::check(env.num_cores == 2, "the cancel bound test needs both cores");
    for (int round = 0; round < 3; round++) begin
      ksc_tb_ctx       ctx = env.new_ctx();
      ksc_tb_cand      long_cands[$];
      ksc_tb_cand      cancelled[$];
      ksc_tb_packet    packet;
      int              victim = round + 1;
      int              measured = env.sb.cancel_measured;
      int              records = env.sb.next_seq;
      longint unsigned event_cycle;

      ctx.et_en   = 0;
      ctx.gate_en = 0;
      for (int c = 0; c < 8; c++) begin
        ctx.region_size[c] = (c == 0) ? 16 : 2;
        ctx.deadline[c]    = 8000;
      end
      if (round == 1) ctx.deadline[victim] = cancel_at;
      env.alloc(ctx);
      long_cands.push_back(env.make_cand(ctx, 0, 0, 3, 140, 16'h000F));
      long_cands.push_back(env.make_cand(ctx, 0, 8, 3, 140, 16'h00F0));
      cancelled.push_back(env.make_cand(ctx, victim, 0, 0, 12, 16'h0003));
      cancelled.push_back(env.make_cand(ctx, victim, 1, 0, 12, 16'h0030));
      env.wait_free_ctx();
      if (round == 2) begin
        env.host.consume_en = 0;
        env.apb.write(A_RES_CONS, 32'((env.host.res_cons + 1) & 16'hFFFF));
        env.sb.set_res_cons((env.host.res_cons + 1) & 16'hFFFF, env.apb.last_access_cycle);
      end
      env.commit(ctx);
      env.post_list(long_cands);
      env.post_list(cancelled);

      // the long decodes first, the cancelled groups right behind them
      packet             = env.packet(ctx, 0);
      packet.gap_pct     = 0;
      packet.start_cycle = ctx.commit_cycle + 300;
      env.demap.send(packet);
      packet             = env.packet(ctx, victim);
      packet.gap_pct     = 0;
      packet.start_cycle = ctx.commit_cycle + 300 + longint'(ctx.rows(0)) + 10;
      env.demap.send(packet);

      if (round != 1) begin
        env.wait_until_cycle(ctx.commit_cycle + longint'((round == 0) ? cancel_at : held_at) - ABORT_EVENT_DELAY - 3);
        env.host.abort(victim);
        event_cycle = env.sb.aborts[$].write_cycle + ABORT_EVENT_DELAY;
      end else begin
        event_cycle = ctx.expiry(victim) + EXPIRY_EVENT_DELAY;
      end
      if (round == 2) begin
        env.wait_until_cycle(event_cycle + 200);
        ksc_tb_log::check(env.sb.next_seq == records,
                          $sformatf("%0d records written while the host held the writer", env.sb.next_seq - records));
        env.apb.write(A_RES_CONS, 32'(env.host.res_cons & 16'hFFFF));
        env.sb.set_res_cons(env.host.res_cons & 16'hFFFF, env.apb.last_access_cycle);
        env.host.consume_en = 1;
      end
      env.wait_drained($sformatf("round %0d", round));

      // the worst case was reached: the cancelled groups were ready and both long decodes
      // still ran at the cancel
      foreach (cancelled[i]) begin
        longint unsigned cov = ctx.covered(victim, LLRS_PER_CCE * cancelled[i].desc.cce, LLRS_PER_CCE);
        ksc_tb_log::check(cancelled[i].fetched && cancelled[i].fetch_cycle + 2 < event_cycle && cov != NEVER &&
                          cov + FILL_DELAY + 100 < event_cycle,
                          $sformatf("%s not ready well before the cancel event at %0d", cancelled[i].describe(),
                                    event_cycle));
        ksc_tb_log::check(cancelled[i].code == ((round == 1) ? CODE_DEADLINE : CODE_ABORTED),
                          $sformatf("%s retired as %s", cancelled[i].describe(), code_name(cancelled[i].code)));
      end
      foreach (long_cands[i]) begin
        if (round == 2) continue;
        ksc_tb_log::check(is_decode(long_cands[i].code) && long_cands[i].aw_cycle > event_cycle + 200,
                          $sformatf("%s (%s, record AW at %0d) did not decode past the cancel event at %0d plus 200",
                                    long_cands[i].describe(), code_name(long_cands[i].code), long_cands[i].aw_cycle,
                                    event_cycle));
      end
      ksc_tb_log::check(env.sb.cancel_measured - measured == cancelled.size(),
                        $sformatf("round %0d measured %0d cancelled records, expected %0d", round,
                                  env.sb.cancel_measured - measured, cancelled.size()));
      ksc_tb_log::info($sformatf("round %0d: cancel event at %0d, cancelled records AW at %0d and %0d, long decodes AW at %0d and %0d",
                                 round, event_cycle, cancelled[0].aw_cycle, cancelled[1].aw_cycle,
                                 long_cands[0].aw_cycle, long_cands[1].aw_cycle));
    end
    env.finish();
  endtask

  // ==========================================================================
  // Ignored RING_SIZE writes (sections 5.3 and 5.5)
  // ==========================================================================

  // ERR_STATUS.SIZE_IGNORED and IRQ_STATUS.ERROR after one RING_SIZE write, read with the
  // host's interrupt service off so that nothing clears them first
  task size_write(int c, int value, bit taken, string what);
    bit [31:0] error;
    bit [31:0] irq;
    env.apb.write(ring_reg(c, 'h08), 32'(value));
    size_write_cycle = env.apb.last_access_cycle;
    check_reset(ring_reg(c, 'h08), taken ? 32'(value) : 32'(env.sb.ring_log[c]), {"RING_SIZE after a write ", what});
    env.apb.read(A_ERR_STATUS, error);
    env.apb.read(A_IRQ_STATUS, irq);
    ksc_tb_log::check(error[ERRB_SIZE_IGNORED] == !taken && irq[IRQ_ERROR] == !taken,
                      $sformatf("ERR_STATUS %h and IRQ_STATUS %h after a RING_SIZE write %s, expected SIZE_IGNORED %0d",
                                error, irq, what, !taken));
    env.host.err_seen |= error[ERR_BITS-1:0];
    if (!taken) env.sb.err_expected[ERRB_SIZE_IGNORED] = 1;
    env.apb.write(A_ERR_STATUS, error);
    env.apb.write(A_IRQ_STATUS, irq);
    check_reset(A_ERR_STATUS, 0, {"ERR_STATUS cleared after a write ", what});
  endtask

  task t_size_ignored();
    ksc_model_frame  frames[$];
    ksc_tb_ctx       ctx;
    ksc_tb_cand      held[$];
    ksc_tb_cand      read_late[$];
    placement_t      placed[$];
    int              three[$] = '{3};
    longint unsigned write_cycle;
    longint unsigned limit;

    begin_test(300000, -1, 1);
    env.host.poll_period = 1000000;
    env.host.irq_enable  = 0;
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    env.frames("smoke", 8, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 60000;
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:3], three, placed);
    env.make_placed(ctx, placed, read_late);
    env.commit(ctx);

    // taken with ENABLE 0 and the ring quiet, then ignored with ENABLE 1
    env.apb.write(A_CTRL, 32'h0);
    size_write(4, 5, 1, "with ENABLE 0 and the ring idle");
    env.sb.ring_log[4]   = 5;
    env.host.ring_log[4] = 5;
    env.host.enable(0);
    size_write(4, 3, 0, "with ENABLE 1");

    // ignored while a burst of the ring is outstanding, ENABLE already 0
    env.mem.rd_lat_min = 400;
    env.mem.rd_lat_max = 500;
    env.post_list(read_late);
    limit = env.sys.cycle + 5000;
    while (env.sb.issued[3] == 0 && env.sys.cycle < limit) env.wait_cycles(1);
    env.apb.write(A_CTRL, 32'h0);
    size_write(3, 2, 0, "with a burst of the ring outstanding");
    write_cycle = size_write_cycle;
    env.mem.rd_lat_min = 2;
    env.mem.rd_lat_max = 40;
    limit = env.sys.cycle + 5000;
    while (!read_late[$].fetched && env.sys.cycle < limit) env.wait_cycles(10);
    ksc_tb_log::check(env.sb.issued[3] == read_late.size() && read_late[$].fetched &&
                      read_late[$].fetch_cycle > write_cycle,
                      $sformatf("ring 3's burst ended at %0d, not after the RING_SIZE write at %0d",
                                read_late[$].fetch_cycle, write_cycle));
    env.wait_cycles(20);
    size_write(5, 5, 1, "with ENABLE 0 after another ring's burst");
    env.sb.ring_log[5]   = 5;
    env.host.ring_log[5] = 5;

    // ignored while an abort of the ring is pending: its cancelled entries cannot be handed
    // off, because the host leaves the two-entry result ring full
    env.host.enable(0);
    env.host.consume_en = 0;
    for (int i = 0; i < 4; i++) begin
      held.push_back(env.make_cand(ctx, 2, 8 * i, 3, 40, 16'h0003));
    end
    env.post_list(held);
    limit = env.sys.cycle + 5000;
    while (!held[$].fetched && env.sys.cycle < limit) env.wait_cycles(10);
    env.wait_cycles(50);
    env.apb.write(A_CTRL, 32'h0);
    env.host.abort(2);
    env.wait_cycles(200);
    ksc_tb_log::check(env.sb.next_seq <= 2, $sformatf("%0d records written into a result ring of two entries",
                                                      env.sb.next_seq));
    size_write(2, 2, 0, "with the ring's abort pending");
    begin
      bit [31:0] status;
      env.apb.read(A_STATUS, status);
      ksc_tb_log::check(status[8+2] == 1, $sformatf("STATUS %h, carrier 2's abort not pending at the RING_SIZE write",
                                                    status));
    end
    env.host.consume_en      = 1;
    env.host.consume_request = 1;
    poll_abort_done(2);

    // the rest decodes once enabled
    env.host.enable(0);
    env.stream(ctx, 3);
    env.finish();
    foreach (held[i]) ksc_tb_log::check(held[i].code == CODE_ABORTED,
                                        $sformatf("%s retired as %s", held[i].describe(), code_name(held[i].code)));
    expect_all_found(read_late);
  endtask

  // ==========================================================================
  // Counters, bases and STREAM_DROP (sections 4.3, 5.3, 5.7 and 12)
  // ==========================================================================

  function int group_count(ksc_tb_cand cands[$], int code);
    int keys[string];
    foreach (cands[i]) begin
      if (cands[i].code == code) keys[$sformatf("%0d/%0d/%0d/%0d", cands[i].carrier, cands[i].desc.cce,
                                                 cands[i].desc.al_log, cands[i].desc.a)] = 1;
    end
    return keys.size();
  endfunction

  // Groups of three noise members that early termination or the gate ends, a group that an
  // abort cancels before dispatch, new ring and result bases written with ENABLE 1, and a
  // dropped packet whose STREAM_DROP is cleared while its beats still arrive
  task t_port_rules();
    ksc_model_frame  frames[$];
    ksc_tb_ctx       ctx;
    ksc_tb_ctx       gated;
    ksc_tb_cand      early[$];
    ksc_tb_cand      gate_cands[$];
    ksc_tb_cand      cancelled[$];
    ksc_tb_cand      rebased[$];
    placement_t      placed[$];
    int              four[$] = '{4};
    ksc_tb_packet    packet;
    bit [31:0]       value;
    bit [31:0]       decodes;
    bit [31:0]       early_count;
    longint unsigned limit;

    begin_test(400000);
    env.frames("smoke", 8, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 40000;
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:3], four, placed);
    env.make_placed(ctx, placed, rebased);
    // one group per carrier, because CARRIER_CAP holds a carrier to 8 entries
    for (int k = 0; k < 3; k++) begin
      for (int m = 0; m < 3; m++) early.push_back(env.make_cand(ctx, 3 * k, 8 * k, 3, 30 + k, 16'(3 << (2 * m))));
    end
    for (int m = 0; m < 2; m++) cancelled.push_back(env.make_cand(ctx, 1, 0, 2, 40, 16'(1 << m)));
    env.commit(ctx);
    for (int i = 0; i < 8; i++) env.apb.write(A_CNT + 12'(4 * i), 32'h0);

    // three groups of three members, all in the table before their soft bits
    env.post_list(early);
    env.post_list(cancelled);
    limit = env.sys.cycle + 20000;
    while (!(early[$].fetched && cancelled[$].fetched) && env.sys.cycle < limit) env.wait_cycles(10);
    env.host.abort(1);
    wait_abort_done(1);
    ksc_tb_log::check(early[$].fetched, "the grouped candidates were not all read before their soft bits");
    for (int k = 0; k < 3; k++) env.stream(ctx, 3 * k);
    env.wait_drained("grouped noise records");
    env.check_counter(1, 3, "CNT_DECODE of three groups of three and one cancelled group");
    env.check_counter(4, group_count(early, CODE_CRC_EARLY_STOP), "CNT_EARLY of three groups of three");
    env.check_counter(5, 0, "CNT_GATE without the gate");
    ksc_tb_log::check(group_count(early, CODE_CRC_EARLY_STOP) > 0, "no group ended early; CNT_EARLY untested");
    foreach (cancelled[i]) ksc_tb_log::check(cancelled[i].code == CODE_ABORTED,
                                             $sformatf("%s retired as %s", cancelled[i].describe(),
                                                       code_name(cancelled[i].code)));

    // groups of three that the gate ends, in a second context with a gate threshold of zero
    gated = env.new_ctx();
    gated.et_en   = 0;
    gated.gate_en = 1;
    for (int c = 0; c < 8; c++) gated.deadline[c] = 40000;
    for (int a = 0; a < 5; a++) begin
      gated.gate_al[a].base   = 0;
      gated.gate_al[a].slope  = 0;
      gated.gate_al[a].curve  = 0;
      gated.gate_al[a].origin = 0;
    end
    env.alloc(gated);
    for (int k = 0; k < 2; k++) begin
      for (int m = 0; m < 3; m++) gate_cands.push_back(env.make_cand(gated, 2, 8 * k, 3, 50 + k, 16'(3 << (2 * m))));
    end
    env.commit(gated);
    env.apb.read(A_CNT + 12'(4 * 1), decodes);
    env.apb.read(A_CNT + 12'(4 * 4), early_count);
    env.post_list(gate_cands);
    limit = env.sys.cycle + 20000;
    while (!gate_cands[$].fetched && env.sys.cycle < limit) env.wait_cycles(10);
    env.stream(gated, 2);
    env.wait_drained("gated records");
    env.check_counter(1, decodes + 2, "CNT_DECODE after two gated groups of three");
    env.check_counter(5, group_count(gate_cands, CODE_GATE_REJECT), "CNT_GATE of two groups of three");
    env.check_counter(4, early_count + group_count(gate_cands, CODE_CRC_EARLY_STOP), "CNT_EARLY after two gated groups");
    ksc_tb_log::check(group_count(gate_cands, CODE_GATE_REJECT) > 0, "no group gated; CNT_GATE untested");

    // new bases with ENABLE 1 and nothing in flight on the ring or the writer
    ksc_tb_log::info("RING_BASE[4] and RES_BASE written with ENABLE 1");
    begin
      bit [39:0] ring_new = env.ring_base(4) + 40'h8_0000;
      bit [39:0] res_new  = 40'h56_7800_0000;
      env.host.ring_base[4] = ring_new;
      env.sb.ring_base[4]   = ring_new;
      env.apb.write(ring_reg(4, 'h00), {ring_new[31:4], 4'h0});
      env.apb.write(ring_reg(4, 'h04), {24'h0, ring_new[39:32]});
      env.host.res_base = res_new;
      env.sb.res_base   = res_new;
      env.apb.write(A_RES_BASE_LO, {res_new[31:5], 5'h0});
      env.apb.write(A_RES_BASE_HI, {24'h0, res_new[39:32]});
    end
    env.post_list(rebased);
    env.stream(ctx, 4);
    env.wait_drained("records after the base writes");
    expect_all_found(rebased);

    // a packet for a slot that is not open: STREAM_DROP once, not again after it is cleared
    env.host.poll_period = 1000000;
    env.host.irq_enable  = 0;
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    packet         = env.packet(ctx, 5);
    packet.slot    = ctx.slot + 100;
    packet.gap_pct = 80;
    env.demap.send(packet);
    limit = env.sys.cycle + 5000;
    while (packet.accept_cycle[0] == 0 && env.sys.cycle < limit) env.wait_cycles(1);
    env.wait_cycles(20);
    env.apb.read(A_ERR_STATUS, value);
    ksc_tb_log::check(value[ERRB_STREAM_DROP] == 1, $sformatf("ERR_STATUS %h after a packet for no open slot", value));
    env.host.err_seen |= value[ERR_BITS-1:0];
    env.sb.err_expected[ERRB_STREAM_DROP] = 1;
    env.apb.write(A_ERR_STATUS, value);
    env.apb.write(A_IRQ_STATUS, 32'hF);
    while (!env.demap.idle() && env.sys.cycle < limit) env.wait_cycles(16);
    env.wait_cycles(20);
    env.apb.read(A_ERR_STATUS, value);
    ksc_tb_log::check(value == 0, $sformatf("ERR_STATUS %h after the rest of a dropped packet", value));
    ksc_tb_log::check(packet.accept_cycle[packet.send_beats-1] > packet.accept_cycle[0] + 40,
                      "the dropped packet's beats did not outlast the ERR_STATUS clear");
    env.finish();
  endtask

  // ==========================================================================
  // Events in the cycle of a clearing write (sections 5.1, 5.7 and 11.1)
  // ==========================================================================

  // Each round holds one record's write response and releases it so that its B handshake b
  // falls from 2 cycles before to 3 cycles after the access phase W of a clearing write. With
  // COAL_COUNT 1 the RESULT event is in cycle b and IRQ_STATUS.RESULT reads 1 from b + 2, so
  // a W1C write of RESULT leaves it 1 exactly when W <= b + 1 (W = b + 1 is the same cycle).
  // The record counts in CNT_RECORD in cycle b, so a write of the counter leaves 1 exactly when
  // W <= b - 1.
  task t_clear_race();
    ksc_model_frame  frames[$];
    ksc_tb_ctx       ctx;
    ksc_tb_cand      cands[$];
    placement_t      placed[$];
    int              one[$] = '{1};
    int              lead = arg_int("APB_LEAD", 2);
    int              rounds = arg_int("CLEAR_ROUNDS", 24);
    int              seen[2][6];
    string           spread = "";
    longint unsigned limit;

    begin_test(400000);
    env.host.poll_period = 1000000;
    env.host.irq_enable  = 0;
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    env.frames("smoke", 4, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    env.pack_frames(ctx, frames, one, placed);
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.stream(ctx, 1);
    env.wait_cycles(1000);

    for (int round = 0; round < rounds; round++) begin
      ksc_tb_cand      trial[$];
      ksc_tb_cand      copy = cands[round % cands.size()];
      bit              counter = round % 2;
      int              aim = (round / 2) % 6 - 3;
      int              offset;
      longint unsigned let_go;
      longint unsigned b;
      bit [31:0]       value;
      bit              expected;

      env.apb.write(A_IRQ_STATUS, 32'hF);
      env.apb.write(A_CNT + 12'(4 * 2), 32'h0);
      env.mem.b_not_before = NEVER;
      trial.push_back(env.make_cand(ctx, 1, copy.desc.cce, copy.desc.al_log, copy.desc.a, copy.desc.mask, copy.frame));
      env.post_list(trial);
      limit = env.sys.cycle + 20000;
      while (!(env.mem.b_q.size() != 0 && env.mem.b_q[0].ready_at <= env.sys.cycle) && env.sys.cycle < limit) begin
        env.wait_cycles(1);
      end
      env.apb.read(A_IRQ_STATUS, value);
      ksc_tb_log::check(value[IRQ_RESULT] == 0, $sformatf("IRQ_STATUS %h with the record's response held", value));

      // the response goes out at let_go, and its handshake follows one cycle later
      let_go = env.sys.cycle + 20;
      env.mem.b_not_before = let_go;
      env.wait_until_cycle(let_go + 1 + longint'(aim) - longint'(lead));
      env.apb.write(counter ? A_CNT + 12'(4 * 2) : A_IRQ_STATUS, counter ? 32'h0 : 32'(1 << IRQ_RESULT));
      env.wait_until_cycle(let_go + 10);
      env.mem.b_not_before = 0;
      b      = env.mem.last_b_cycle;
      offset = int'(env.apb.last_access_cycle) - int'(b);
      if (counter) begin
        env.apb.read(A_CNT + 12'(4 * 2), value);
        expected = (offset <= -1);
        ksc_tb_log::check(value == 32'(expected),
                          $sformatf("CNT_RECORD %0d after a clearing write %0d cycles from the B handshake, expected %0d",
                                    value, offset, expected));
      end else begin
        env.apb.read(A_IRQ_STATUS, value);
        expected = (offset <= 1);
        ksc_tb_log::check(value[IRQ_RESULT] == expected,
                          $sformatf("IRQ_STATUS %h after a RESULT clear %0d cycles from the B handshake, expected RESULT %0d",
                                    value, offset, expected));
      end
      if (offset >= -2 && offset <= 3) seen[counter][offset + 2]++;
      spread = {spread, $sformatf(" %s%0d:%0d", counter ? "c" : "r", offset, counter ? value : value[IRQ_RESULT])};
    end
    ksc_tb_log::info($sformatf("clears against B handshakes (r RESULT, c CNT_RECORD, offset and value):%s", spread));
    for (int kind = 0; kind < 2; kind++) begin
      ksc_tb_log::check(seen[kind][1] != 0 && seen[kind][2] != 0 && seen[kind][3] != 0 && seen[kind][4] != 0,
                        $sformatf("%s clears did not land 1 cycle before to 2 cycles after a B handshake",
                                  kind ? "counter" : "RESULT"));
    end
    env.apb.write(A_IRQ_STATUS, 32'hF);
    env.host.consume_request = 1;
    env.finish(0);
  endtask

  // ==========================================================================
  // ERR_STATUS events in the cycle of a clearing write (sections 5.1 and 5.3)
  // ==========================================================================

  // Each round aims the event cycle E of one ERR_STATUS bit from 3 cycles before to 2 cycles
  // after the access phase W of a W1C write of that bit. STREAM_DROP comes from a one-beat
  // packet for a slot with no context (E = t + 3), DESC_BUS from a descriptor read that returns
  // SLVERR (E = R + 2) and DESC_INVALID from a descriptor for a slot with no context, which
  // retires as STALE_SLOT (E = R + 3). The bit must read 1 after the write exactly when E >= W.
  task t_err_clear();
    int    lead = arg_int("APB_LEAD", 2);
    int    rounds = arg_int("CLEAR_ROUNDS", 54);
    int    bits[3] = '{ERRB_STREAM_DROP, ERRB_DESC_BUS, ERRB_DESC_INVALID};
    int    delays[3] = '{3, 2, 3};
    string names[3] = '{"STREAM_DROP", "DESC_BUS", "DESC_INVALID"};
    string letters[3] = '{"S", "B", "I"};
    int    seen[3][6];
    string spread = "";

    begin_test(400000);
    env.host.poll_period = 1000000;
    env.host.irq_enable  = 0;
    env.apb.write(A_IRQ_ENABLE, 32'h0);

    for (int round = 0; round < rounds; round++) begin
      ksc_tb_ctx       none = env.new_ctx();
      int              kind = round % 3;
      int              aim = (round / 3) % 6 - 3;
      int              offset;
      longint unsigned at;
      longint unsigned write_cycle;
      longint unsigned event_cycle;
      longint unsigned limit = env.sys.cycle + 20000;
      bit [31:0]       value;
      bit              expected;

      for (int c = 0; c < 8; c++) none.region_size[c] = (c == 0) ? 1 : 0;
      env.apb.write(A_ERR_STATUS, 32'h1FF);
      if (kind == 0) begin
        ksc_tb_packet packet = env.packet(none, 0);
        at                 = env.sys.cycle + 100;
        packet.gap_pct     = 0;
        packet.start_cycle = at;
        env.demap.send(packet);
        env.wait_until_cycle(at + longint'(delays[kind] - aim - lead));
        env.apb.write(A_ERR_STATUS, 32'(1 << bits[kind]));
        write_cycle = env.apb.last_access_cycle;
        while (!env.demap.idle() && env.sys.cycle < limit) env.wait_cycles(1);
        event_cycle = packet.accept_cycle[0] + longint'(delays[kind]);
      end else begin
        ksc_tb_cand cand = env.make_cand(none, 0, 0, 0, 24, 16'h0001);
        ksc_tb_cand one[$];
        one.push_back(cand);

        // the read data waits until at, so that R follows at a known cycle
        env.mem.r_not_before = NEVER;
        env.post_list(one);
        if (kind == 1) begin
          bit [39:0] addr = env.ring_base(0) + 40'(16 * (cand.ring_idx % (1 << env.ring_log)));
          env.mem.inject_read_error(addr, addr, 2'b10);
        end
        env.wait_cycles(100);
        at = env.sys.cycle + 20;
        env.mem.r_not_before = at;
        env.wait_until_cycle(at + longint'(delays[kind] - aim - lead));
        env.apb.write(A_ERR_STATUS, 32'(1 << bits[kind]));
        write_cycle = env.apb.last_access_cycle;
        while (!cand.fetched && env.sys.cycle < limit) env.wait_cycles(1);
        env.mem.r_not_before = 0;
        ksc_tb_log::check(cand.fetched, $sformatf("%s round: descriptor not read", names[kind]));
        event_cycle = cand.fetch_cycle + longint'(delays[kind]);
      end

      // read back once the later of the event and the write has passed
      env.wait_until_cycle(((event_cycle > write_cycle) ? event_cycle : write_cycle) + 4);
      env.apb.read(A_ERR_STATUS, value);
      env.host.err_seen |= value[ERR_BITS-1:0];
      offset   = int'(event_cycle) - int'(write_cycle);
      expected = (offset >= 0);
      ksc_tb_log::check(value[bits[kind]] == expected,
                        $sformatf("ERR_STATUS %h after a %s clear with the event %0d cycles from its access phase, expected %0d",
                                  value, names[kind], offset, expected));
      if (offset >= -3 && offset <= 2) seen[kind][offset + 3]++;
      spread = {spread, $sformatf(" %s%0d:%0d", letters[kind], offset, value[bits[kind]])};
    end
    ksc_tb_log::info($sformatf("events against W1C writes of ERR_STATUS (S STREAM_DROP, B DESC_BUS, I DESC_INVALID, E - W, value):%s", spread));
    for (int kind = 0; kind < 3; kind++) begin
      ksc_tb_log::check(seen[kind][2] != 0 && seen[kind][3] != 0,
                        $sformatf("no %s event landed 1 cycle before and in the access phase of its clear", names[kind]));
    end
    env.apb.write(A_ERR_STATUS, 32'h1FF);
    env.host.consume_request = 1;
    env.finish();
  endtask

  // ==========================================================================
  // Truncation against an expiry (sections 4.3 and 8.6)
  // ==========================================================================

  // Each round commits a slot whose carrier 0 holds two CCEs and one AL1 candidate on the
  // second, and truncates the region with a one-beat packet accepted in cycle t. The expiry of
  // carrier 0 in cycle V is aimed from t + 2 to t + 6 and the descriptor's return R from t - 4
  // to t + 2, the read data being held. A descriptor with R >= t + 1 takes the truncation in
  // its checks, so it is UNDERRUN for V <= R + 1 and TRUNCATED otherwise. One returned earlier
  // waits and is TRUNCATED at the end of t + 4, so it is UNDERRUN for V <= t + 4.
  task t_trunc_race();
    int              rounds = arg_int("TRUNC_ROUNDS", 40);
    int              deadline = 400;
    int              returns[4] = '{-4, 0, 1, 2};
    int              seen[2][5];
    string           spread = "";

    begin_test(400000);
    for (int round = 0; round < rounds; round++) begin
      ksc_tb_ctx       ctx = env.new_ctx();
      ksc_tb_cand      one[$];
      ksc_tb_cand      cand;
      ksc_tb_packet    packet;
      int              aim_v = round % 5 + 2;
      int              aim_r = returns[(round / 5) % 4];
      int              v_off;
      int              r_off;
      int              expected;
      longint unsigned t_aim;
      longint unsigned t;
      longint unsigned expiry_event;
      longint unsigned limit = env.sys.cycle + 40000;

      for (int c = 0; c < 8; c++) begin
        ctx.region_size[c] = (c == 0) ? 2 : 0;
        ctx.deadline[c]    = deadline;
      end
      env.alloc(ctx);
      env.wait_free_ctx();
      env.commit(ctx);
      expiry_event = ctx.expiry(0) + EXPIRY_EVENT_DELAY;
      t_aim        = expiry_event - longint'(aim_v);

      // the read data waits, so that R lands near t
      cand = env.make_cand(ctx, 0, 1, 0, 24, 16'h0001);
      one.push_back(cand);
      env.mem.r_not_before = NEVER;
      env.post_list(one);
      packet             = env.packet(ctx, 0);
      packet.send_beats  = 1;
      packet.gap_pct     = 0;
      packet.start_cycle = t_aim - 1;
      env.demap.send(packet);
      env.wait_until_cycle(t_aim + longint'(aim_r) - 2);
      env.mem.r_not_before = env.sys.cycle + 1;
      while (!(cand.fetched && env.demap.idle()) && env.sys.cycle < limit) env.wait_cycles(1);
      env.mem.r_not_before = 0;
      while (cand.writes == 0 && env.sys.cycle < limit) begin
        env.wait_cycles(16);
        env.host.consume_request = 1;
      end
      ksc_tb_log::check(cand.writes != 0, $sformatf("round %0d: no record", round));
      if (cand.writes == 0) break;

      t        = packet.accept_cycle[0];
      v_off    = int'(expiry_event) - int'(t);
      r_off    = int'(cand.fetch_cycle) - int'(t);
      if (r_off >= 1) expected = (v_off <= r_off + 1) ? CODE_UNDERRUN : CODE_TRUNCATED;
      else expected = (v_off <= 4) ? CODE_UNDERRUN : CODE_TRUNCATED;
      ksc_tb_log::check(cand.code == expected,
                        $sformatf("truncation in cycle %0d, expiry in t + %0d, descriptor returned in t %s %0d: %s, expected %s",
                                  t, v_off, (r_off < 0) ? "-" : "+", (r_off < 0) ? -r_off : r_off,
                                  code_name(cand.code), code_name(expected)));
      if (v_off >= 2 && v_off <= 6) seen[r_off >= 1][v_off - 2]++;
      spread = {spread, $sformatf(" %0d/%0d:%s", r_off, v_off, (cand.code == CODE_TRUNCATED) ? "T" : "U")};
    end
    ksc_tb_log::info($sformatf("truncations against expiries (R - t / V - t, T TRUNCATED, U UNDERRUN):%s", spread));
    ksc_tb_log::check(seen[0][2] != 0 && seen[0][3] != 0 && seen[1][1] != 0 && seen[1][2] != 0,
                      "no expiry landed in t + 4 and t + 5 for a waiting descriptor and in t + 3 and t + 4 for a later one");
    env.finish();
  endtask

  // ==========================================================================
  // Slot check against a context's open and close (sections 6 and 8.6)
  // ==========================================================================

  // Each round commits a slot whose carriers all expire DEADLINE cycles later, with one
  // descriptor of it whose read data is held so that R lands from 2 cycles before to 3 cycles
  // after the COMMIT's access phase C (even rounds) or from 4 cycles before to 1 cycle after
  // k0 = C + 5 + DEADLINE (odd rounds), where a context that no descriptor holds closes. The
  // descriptor is checked against the context, and retires as UNDERRUN, exactly when
  // C + 1 <= R <= k0 - 2, and is STALE_SLOT otherwise. A STALE_SLOT descriptor of an odd round
  // holds only R + 1, so the context must still close in k0.
  task t_slot_edge();
    int              rounds = arg_int("EDGE_ROUNDS", 24);
    int              deadline = 400;
    int              seen[2][6];
    string           spread = "";

    begin_test(400000);
    for (int round = 0; round < rounds; round++) begin
      ksc_tb_ctx       ctx = env.new_ctx();
      ksc_tb_cand      one[$];
      ksc_tb_cand      cand;
      int              kind = round % 2;
      int              aim = (round / 2) % 6 - 2 - 2 * kind;
      int              offset;
      int              expected;
      longint unsigned at;
      longint unsigned first_open;
      longint unsigned close_idle;
      longint unsigned limit = env.sys.cycle + 40000;

      for (int c = 0; c < 8; c++) begin
        ctx.region_size[c] = (c == 0) ? 1 : 0;
        ctx.deadline[c]    = deadline;
      end
      env.alloc(ctx);
      env.wait_free_ctx();
      cand = env.make_cand(ctx, 0, 0, 0, 24, 16'h0001);
      one.push_back(cand);
      env.mem.r_not_before = NEVER;
      env.post_list(one);

      // the COMMIT write starts in cycle at, its access phase following one cycle later
      at = env.sys.cycle + 300;
      if (kind == 0) begin
        fork
          begin
            env.wait_until_cycle(at + 3 + longint'(aim) - 2);
            env.mem.r_not_before = env.sys.cycle + 1;
          end
        join_none
      end
      env.fill_rnti(ctx);
      env.host.commit(ctx, 0, at);
      first_open = ctx.commit_cycle + 1;
      close_idle = ctx.commit_cycle + 5 + longint'(deadline);
      if (kind == 1) begin
        env.wait_until_cycle(close_idle + longint'(aim) - 2);
        env.mem.r_not_before = env.sys.cycle + 1;
      end
      while (!cand.fetched && env.sys.cycle < limit) env.wait_cycles(1);
      env.mem.r_not_before = 0;
      while ((cand.writes == 0 || !ctx.closed) && env.sys.cycle < limit) begin
        env.wait_cycles(16);
        env.host.consume_request = 1;
      end
      ksc_tb_log::check(cand.writes != 0 && ctx.closed, $sformatf("round %0d: no record or no close", round));
      if (cand.writes == 0 || !ctx.closed) break;

      offset   = int'(cand.fetch_cycle) - int'((kind == 0) ? ctx.commit_cycle : close_idle);
      expected = (cand.fetch_cycle >= first_open && cand.fetch_cycle + 2 <= close_idle) ? CODE_UNDERRUN
                                                                                          : CODE_STALE_SLOT;
      ksc_tb_log::check(cand.code == expected,
                        $sformatf("descriptor returned %0d cycles from the %s: %s, expected %s", offset,
                                  (kind == 0) ? "COMMIT's access phase" : "close of an idle context",
                                  code_name(cand.code), code_name(expected)));
      if (kind == 1 && expected == CODE_STALE_SLOT) begin
        ksc_tb_log::check(ctx.close_low <= close_idle && close_idle <= ctx.close_cycle,
                          $sformatf("context with a STALE_SLOT descriptor closed in %0d..%0d, expected %0d",
                                    ctx.close_low, ctx.close_cycle, close_idle));
      end
      if (offset >= -4 && offset <= 3) begin
        if (kind == 0 && offset >= -2) seen[0][offset + 2]++;
        if (kind == 1 && offset <= 1) seen[1][offset + 4]++;
      end
      spread = {spread, $sformatf(" %s%0d:%s", (kind == 0) ? "C" : "K", offset,
                                  (cand.code == CODE_STALE_SLOT) ? "S" : "U")};
    end
    ksc_tb_log::info($sformatf("descriptor returns against C and k0 (R - C or R - k0, S STALE_SLOT, U UNDERRUN):%s",
                               spread));
    ksc_tb_log::check(seen[0][2] != 0 && seen[0][3] != 0 && seen[1][2] != 0 && seen[1][3] != 0,
                      "no descriptor returned in C and C + 1, and in k0 - 2 and k0 - 1");
    env.finish();
  endtask

  // ==========================================================================
  // First beat against the COMMIT of its slot (sections 4.3 and 12)
  // ==========================================================================

  // Each round commits a slot whose deadlines pass soon and sends a one-CCE packet of carrier 0
  // whose first beat is accepted from 2 cycles before to 3 cycles after the COMMIT's access
  // phase C. A first beat in cycle C or earlier finds no open context and sets STREAM_DROP.
  task t_commit_beat();
    ksc_model_frame  frames[$];
    int              lead = arg_int("BEAT_LEAD", 2);
    int              rounds = arg_int("COMMIT_ROUNDS", 12);
    int              seen[6];
    string           spread = "";

    begin_test(400000);
    env.host.poll_period = 1000000;
    env.host.irq_enable  = 0;
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    for (int round = 0; round < rounds; round++) begin
      ksc_tb_ctx       ctx = env.new_ctx();
      ksc_tb_packet    packet;
      int              aim = round % 6 - 2;
      int              offset;
      longint unsigned at;
      longint unsigned limit;
      bit [31:0]       value;
      bit [31:0]       done;

      for (int c = 0; c < 8; c++) begin
        ctx.region_size[c] = (c == 0) ? 1 : 0;
        ctx.deadline[c]    = 600;
      end
      env.alloc(ctx);

      // contexts close without the interrupt, so SLOT_DONE is polled
      limit = env.sys.cycle + 20000;
      while (env.sb.free_hw_index() < 0 && env.sys.cycle < limit) begin
        env.wait_cycles(50);
        env.apb.read(A_SLOT_DONE, done);
        for (int x = 0; x < 2; x++) if (done[x]) env.sb.ctx_closed(x);
        if (done != 0) env.apb.write(A_SLOT_DONE, done);
      end
      env.apb.write(A_ERR_STATUS, 32'h1FF);
      at                 = env.sys.cycle + 400;
      packet             = env.packet(ctx, 0);
      packet.gap_pct     = 0;
      packet.start_cycle = at + longint'(lead + aim);
      env.demap.send(packet);
      env.fill_rnti(ctx);
      env.host.commit(ctx, 0, at);
      while (!env.demap.idle() && env.sys.cycle < limit) env.wait_cycles(4);
      env.wait_cycles(20);
      offset = int'(packet.accept_cycle[0]) - int'(ctx.commit_cycle);
      env.apb.read(A_ERR_STATUS, value);
      env.host.err_seen |= value[ERR_BITS-1:0];
      ksc_tb_log::check(value[ERRB_STREAM_DROP] == (offset <= 0),
                        $sformatf("ERR_STATUS %h with a first beat %0d cycles from the COMMIT's access phase, expected STREAM_DROP %0d",
                                  value, offset, offset <= 0));
      if (offset >= -2 && offset <= 3) seen[offset + 2]++;
      spread = {spread, $sformatf(" %0d:%0d", offset, value[ERRB_STREAM_DROP])};
    end
    ksc_tb_log::info($sformatf("first beat minus COMMIT access phase, and STREAM_DROP:%s", spread));
    ksc_tb_log::check(seen[1] != 0 && seen[2] != 0 && seen[3] != 0,
                      "no first beat landed 1 cycle before, on and 1 cycle after a COMMIT's access phase");

    // a normal slot afterwards, with the interrupt served again
    env.host.irq_enable = 32'hF;
    env.apb.write(A_IRQ_ENABLE, 32'hF);
    env.frames("smoke", 19, frames);
    next_slot_decodes(frames);
    env.finish();
  endtask

  // ==========================================================================
  // COMMIT against a context's close (sections 6 and 12)
  // ==========================================================================

  // Context 0 stays open, and each round commits a slot without candidates whose carriers all
  // expire DEADLINE cycles later, so that context 1 closes in cycle k. The close is not seen at
  // the ports, but SLOT_DONE reads 1 from k + 1, and back-to-back reads started at three phases
  // pin k - C for an idle block. Later rounds aim a second COMMIT from 2 cycles before to 2
  // cycles after k. A COMMIT in cycle k or earlier finds no free context and is rejected.
  task sample_close(ksc_tb_ctx ctx, int phase, ref longint unsigned close_low, ref longint unsigned close_high);
    bit [31:0]       done;
    longint unsigned limit = env.sys.cycle + 5000;
    longint unsigned zero_at = 0;
    env.wait_until_cycle(ctx.expiry(0) + longint'(phase));
    do begin
      env.apb.read(A_SLOT_DONE, done);
      if (!done[ctx.hw_index]) zero_at = env.apb.last_access_cycle - 1;
    end while (!done[ctx.hw_index] && env.sys.cycle < limit);
    ksc_tb_log::check(done[ctx.hw_index] && zero_at != 0,
                      $sformatf("context %0d not seen closing after its deadlines", ctx.hw_index));

    // the last read of 0 had its setup in cycle k or earlier, the first read of 1 in k + 1 or later
    if (zero_at - ctx.commit_cycle > close_low) close_low = zero_at - ctx.commit_cycle;
    if (env.apb.last_access_cycle - 2 - ctx.commit_cycle < close_high)
      close_high = env.apb.last_access_cycle - 2 - ctx.commit_cycle;
    env.sb.ctx_closed(ctx.hw_index);
    env.apb.write(A_SLOT_DONE, done);
  endtask

  task t_commit_close();
    ksc_model_frame  frames[$];
    ksc_tb_ctx       blocker;
    int              deadline = 300;
    int              rounds = arg_int("CLOSE_ROUNDS", 10);
    longint unsigned close_low = 0;
    longint unsigned close_high = NEVER;
    int              seen[5];
    string           spread = "";

    begin_test(400000);
    env.host.poll_period = 1000000;
    env.host.irq_enable  = 0;
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    blocker = env.new_ctx();
    for (int c = 0; c < 8; c++) blocker.region_size[c] = 0;
    env.alloc(blocker);
    env.commit(blocker);

    // close cycle of an idle context, from SLOT_DONE at three phases
    for (int phase = 0; phase < 6; phase++) begin
      ksc_tb_ctx ctx = env.new_ctx();
      for (int c = 0; c < 8; c++) begin
        ctx.region_size[c] = 0;
        ctx.deadline[c]    = deadline;
      end
      env.alloc(ctx);
      env.commit(ctx);
      sample_close(ctx, phase % 3, close_low, close_high);
    end
    ksc_tb_log::info($sformatf("idle context closes %0d to %0d cycles after its COMMIT", close_low, close_high));
    ksc_tb_log::check(close_low == close_high,
                      $sformatf("close of an idle context pinned only to %0d..%0d cycles after its COMMIT", close_low,
                                close_high));

    // a second COMMIT aimed at the close
    for (int round = 0; round < rounds; round++) begin
      ksc_tb_ctx       closing = env.new_ctx();
      ksc_tb_ctx       next = env.new_ctx();
      int              aim = round % 5 - 2;
      int              offset;
      bit [31:0]       status;
      bit [31:0]       error;
      bit              taken;
      for (int c = 0; c < 8; c++) begin
        closing.region_size[c] = 0;
        closing.deadline[c]    = deadline;
        next.region_size[c]    = 0;
        next.deadline[c]       = deadline;
      end
      env.alloc(closing);
      env.alloc(next);
      env.commit(closing);
      env.fill_rnti(next);
      env.apb.write(A_ERR_STATUS, 32'h1FF);
      env.host.commit(next, 1, closing.commit_cycle + close_low + longint'(aim) - 3);
      offset = int'(next.commit_cycle) - int'(closing.commit_cycle + close_low);
      env.apb.read(A_CTX_STATUS, status);
      env.apb.read(A_ERR_STATUS, error);
      env.host.err_seen |= error[ERR_BITS-1:0];
      taken = status[closing.hw_index] && status[8+8*closing.hw_index+:8] == 8'(next.slot);
      ksc_tb_log::check(taken == (offset >= 1) && error[ERRB_COMMIT_REJECT] == (offset <= 0),
                        $sformatf("COMMIT %0d cycles from the close: CTX_STATUS %h, ERR_STATUS %h, expected %s",
                                  offset, status, error, (offset >= 1) ? "taken" : "rejected"));
      if (offset >= -2 && offset <= 2) seen[offset + 2]++;
      spread = {spread, $sformatf(" %0d:%s", offset, taken ? "taken" : "rejected")};

      // the scoreboard learns the close and, if taken, the new context
      env.sb.ctx_closed(closing.hw_index);
      env.apb.write(A_SLOT_DONE, 32'h3);
      if (taken) begin
        next.hw_index = closing.hw_index;
        next.id       = env.sb.ctxs.size();
        env.sb.ctxs.push_back(next);
        env.wait_until_cycle(next.commit_cycle + close_low + 10);
        env.sb.ctx_closed(next.hw_index);
        env.apb.write(A_SLOT_DONE, 32'h3);
      end
    end
    ksc_tb_log::info($sformatf("COMMIT minus close cycle, and outcome:%s", spread));
    ksc_tb_log::check(seen[2] != 0 && seen[3] != 0, "no COMMIT landed on the close cycle and the one after");

    env.host.irq_enable = 32'hF;
    env.apb.write(A_IRQ_ENABLE, 32'hF);
    env.frames("smoke", 19, frames);
    next_slot_decodes(frames);
    env.finish();
  endtask
endclass
