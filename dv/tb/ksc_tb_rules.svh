// ----------------------------------------------------------------------------
// ksc_tb_rules.svh : register and abort rules under traffic
// ----------------------------------------------------------------------------

class ksc_tb_rules extends ksc_tb_random;

  function new(ksc_tb_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "reg_rules": begin
        env.test = name;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        t_reg_rules();
      end
      "abort_pending": begin
        env.test = name;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        t_abort_pending();
      end
      "config_edges": begin
        env.test = name;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        t_config_edges();
      end
      "cancel_tie": begin
        env.test = name;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        t_cancel_tie();
      end
      "fill_expiry": begin
        env.test = name;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        t_fill_expiry();
      end
      "close_stream": begin
        env.test = name;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        t_close_stream();
      end
      "reset_regs": begin
        env.test = name;
        ksc_tb_log::strict_reset = 1;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        t_reset_regs();
      end
      default: super.run(name);
    endcase
  endtask

  function int count_code(ksc_tb_cand cands[$], int code);
    int count = 0;
    foreach (cands[i]) if (cands[i].code == code) count++;
    return count;
  endfunction

  task wait_stream_idle();
    while (!env.demap.idle()) env.wait_cycles(16);
  endtask

  // ==========================================================================
  // Register rules of sections 5, 6, 7.2 and 12
  // ==========================================================================

  // Phase one decodes a slot while size, index and COMMIT rules are tried. Between the
  // phases the counters, the result ring and ring 0 are reset by register writes. Phase two
  // posts again from ring entry 0 while RES_CONS lies past RES_PROD, which must stall the writer.
  task t_reg_rules();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_ctx      same;
    ksc_tb_cand     first[$];
    ksc_tb_cand     second[$];
    placement_t     placed_first[$];
    placement_t     placed_second[$];
    int             low[$] = '{0, 1, 2, 3};
    int             high[$] = '{4, 5, 6, 7};
    int             groups;
    bit [31:0]      value;
    longint unsigned stall_start;

    begin_test(600000);
    env.frames("smoke", 16, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:7], low, placed_first);
    env.pack_frames(ctx, frames[8:15], high, placed_second);
    env.make_placed(ctx, placed_first, first);
    env.make_placed(ctx, placed_second, second);

    // noise candidates of their own keys, which early termination ends
    for (int c = 0; c < 4; c++) first.push_back(env.make_cand(ctx, c, 56, 3, 20 + c, 16'h00F0));
    env.commit(ctx);

    // COMMIT with the slot number of the open context
    same = env.new_ctx(ctx.slot);
    env.alloc(same);
    env.commit(same, 1);
    env.apb.read(A_CTX_STATUS, value);
    ksc_tb_log::check(value[1:0] == 2'b01 && value[15:8] == 8'(ctx.slot),
                      $sformatf("CTX_STATUS %h after a COMMIT of open slot %0d, expected context 0 alone open", value,
                                ctx.slot));

    // size writes with ENABLE 1 are ignored
    // SIZE_IGNORED is checked by size_ignored
    env.apb.write(ring_reg(6, 'h08), 32'd3);
    env.sb.err_optional[ERRB_SIZE_IGNORED] = 1;
    check_reset(ring_reg(6, 'h08), 32'(env.ring_log), "RING_SIZE[6] after a write with ENABLE 1");
    env.apb.write(A_RES_SIZE, 32'd4);
    check_reset(A_RES_SIZE, 32'(env.res_log), "RES_SIZE after a write with ENABLE 1");

    env.post_list(first);
    env.stream_all(ctx);
    env.wait_drained("first phase");
    wait_stream_idle();

    // counters of decodes, one group per candidate
    groups = 0;
    foreach (first[i]) if (is_decode(first[i].code)) groups++;
    env.check_counter(1, groups, "CNT_DECODE");
    env.check_counter(4, count_code(first, CODE_CRC_EARLY_STOP), "CNT_EARLY");
    env.check_counter(5, count_code(first, CODE_GATE_REJECT), "CNT_GATE");
    ksc_tb_log::check(count_code(first, CODE_CRC_EARLY_STOP) > 0, "no noise candidate ended early; CNT_EARLY untested");
    expect_all_found(first);

    ksc_tb_log::info("backwards RING_PROD write");

    // RING_PROD moved back by one wraps to 65,535 entries and is ignored
    env.apb.read(A_PROD_OVF, value);
    ksc_tb_log::check(value == 0, $sformatf("PROD_OVF %h before the backwards write", value));
    env.apb.write(ring_reg(0, 'h0C), 32'((env.host.published[0] - 1) & 16'hFFFF));
    env.sb.err_expected[ERRB_PROD_OVERFLOW] = 1;
    check_reset(ring_reg(0, 'h0C), 32'(env.host.published[0] & 16'hFFFF), "RING_PROD[0] after a backwards write");
    env.apb.read(A_PROD_OVF, value);
    ksc_tb_log::check(value == 32'h1, $sformatf("PROD_OVF %h after a backwards write of ring 0, expected 1", value));
    env.apb.write(A_PROD_OVF, value);

    // write-only and reserved registers
    check_reset(A_ABORT, 0, "ABORT (write-only)");
    check_reset(A_COMMIT, 0, "COMMIT (write-only)");
    for (int offset = 'h208; offset <= 'h210; offset += 4) begin
      env.apb.read(12'(offset), value, 1);
      env.apb.write(12'(offset), 32'hFFFF_FFFF, 1);
    end
    env.apb.write(A_GATE_AL + 12'd4, 32'hFFFF_FFFF);
    check_reset(A_GATE_AL + 12'd4, 32'h01FF_FFFF, "GATE_AL[0] bits 63:32 after writing all ones");

    // any write clears a counter
    for (int i = 0; i < 8; i++) env.apb.write(A_CNT + 12'(4 * i), 32'(i * 32'h0101_0101 + 1));
    for (int i = 0; i < 8; i++) env.check_counter(i, 0, $sformatf("counter %0d after a write", i));
    env.sb.cnt_desc      = 0;
    env.sb.cnt_record_ok = 0;
    env.sb.cnt_dci       = 0;
    env.sb.cnt_errcode   = 0;
    env.sb.cnt_dropped   = 0;

    // size writes with ENABLE 0 reset the indices; RES_SIZE above 12 is ignored
    ksc_tb_log::info("RES_SIZE and RING_SIZE writes with ENABLE 0");
    env.apb.write(A_CTRL, 32'h0);
    env.apb.write(A_RES_SIZE, 32'd13);
    check_reset(A_RES_SIZE, 32'(env.res_log), "RES_SIZE after writing 13");
    env.apb.write(A_RES_SIZE, 32'd5);
    check_reset(A_RES_SIZE, 32'd5, "RES_SIZE after writing 5 with ENABLE 0");
    check_reset(A_RES_PROD, 0, "RES_PROD after a RES_SIZE write");
    check_reset(A_RES_CONS, 0, "RES_CONS after a RES_SIZE write");
    env.res_log         = 5;
    env.host.res_log    = 5;
    env.sb.res_log      = 5;
    env.sb.next_seq     = 0;
    env.host.res_cons   = 0;
    env.sb.write_resp.delete();
    env.sb.set_res_cons(0, env.apb.last_access_cycle);
    env.apb.write(ring_reg(0, 'h08), 32'(env.ring_log));
    check_reset(ring_reg(0, 'h0C), 0, "RING_PROD[0] after a RING_SIZE write");
    check_reset(ring_reg(0, 'h10), 0, "RING_CONS[0] after a RING_SIZE write");
    env.host.prod[0]      = 0;
    env.host.published[0] = 0;
    env.host.cons_seen[0] = 0;
    env.sb.posted[0]      = 0;
    env.sb.published[0]   = 0;
    env.sb.issued[0]      = 0;
    env.sb.returned[0]    = 0;
    env.host.enable();
    ksc_tb_log::info("ENABLE again, RES_CONS past RES_PROD");

    // RES_CONS past RES_PROD: (0 - 5) mod 2^16 reads as a full ring
    env.host.consume_en = 0;
    env.apb.write(A_RES_CONS, 32'd5);
    env.sb.set_res_cons(5, env.apb.last_access_cycle);
    ksc_tb_log::check(first[0].carrier == 0, "the first frame was not placed on carrier 0");
    second.push_back(env.make_cand(ctx, first[0].carrier, first[0].desc.cce, first[0].desc.al_log, first[0].desc.a,
                                   first[0].desc.mask, first[0].frame));
    env.post_list(second);
    stall_start = env.sys.cycle;
    env.wait_cycles(arg_int("STALL_CYCLES", 6000));
    ksc_tb_log::check(env.sb.next_seq == 0,
                      $sformatf("%0d records written in the %0d cycles after RES_CONS was set past RES_PROD",
                                env.sb.next_seq, env.sys.cycle - stall_start));
    ksc_tb_log::check(second[$].fetched, "ring 0 entry 0 not read after the ring's indices were reset");
    env.apb.write(A_RES_CONS, 32'd0);
    env.sb.set_res_cons(0, env.apb.last_access_cycle);
    env.host.consume_en = 1;
    env.finish();
    expect_all_found(second);
    begin
      int lowest = 65536;
      foreach (second[i]) if (second[i].seq >= 0 && second[i].seq < lowest) lowest = second[i].seq;
      ksc_tb_log::check(lowest == 0, $sformatf("lowest SEQ after the RES_SIZE write is %0d, expected 0", lowest));
    end
  endtask

  // ==========================================================================
  // Abort held pending by a full result ring (sections 3, 5.5 and 8.4)
  // ==========================================================================

  // The host stops consuming, so the cancelled entries of carrier 2 cannot be handed off
  // and its abort stays pending. A second ABORT, a RING_SIZE write and STATUS are tried in
  // that window. Descriptors posted after the first abort lie above its snapshot and decode.
  task t_abort_pending();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     later[$];
    placement_t     placed[$];
    int             zero[$] = '{0};
    int             two[$] = '{2};
    int             waiting = 0;
    bit [31:0]      value;
    longint unsigned limit;

    begin_test(600000, -1, 2);
    env.host.consume_en = 0;
    env.frames("smoke", 12, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:5], zero, placed);
    env.pack_frames(ctx, frames[6:11], two, placed);
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.post_list(cands);
    for (int c = 0; c < 8; c++) if (c != 2) env.stream(ctx, c);

    // result ring of four entries full, ring 2 read completely
    limit = env.sys.cycle + 100000;
    while (env.sb.next_seq < 4 && env.sys.cycle < limit) env.wait_cycles(50);
    ksc_tb_log::check(env.sb.next_seq == 4, $sformatf("%0d records before the stall, expected 4", env.sb.next_seq));
    do begin
      env.wait_cycles(50);
      env.host.read_cons(2);
    end while (env.host.cons_seen[2] != env.host.prod[2] && env.sys.cycle < limit);
    env.wait_cycles(500);
    ksc_tb_log::check(env.sb.next_seq == 4, $sformatf("%0d records with the result ring full", env.sb.next_seq));
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[1] == 1, $sformatf("STATUS %h with the result ring full, expected RES_FULL", value));

    env.host.abort(2);
    env.wait_cycles(300);
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[0] == 0 && value[15:8] == 8'h04,
                      $sformatf("STATUS %h with carrier 2's abort held by the full ring, expected IDLE 0 and pending 04",
                                value));
    env.apb.read(A_ABORT_DONE, value);
    ksc_tb_log::check(value[2] == 0 && env.sb.aborts[0].done_cycle == NEVER,
                      $sformatf("ABORT_DONE %h before carrier 2's cancelled entries were handed off", value));

    // a descriptor above the snapshot, then a second ABORT that must be ignored
    for (int i = 0; i < 3; i++) begin
      ksc_tb_cand copy = cands[6+i];
      later.push_back(env.make_cand(ctx, 2, copy.desc.cce, copy.desc.al_log, copy.desc.a, copy.desc.mask,
                                    copy.frame));
    end
    env.post_list(later);
    env.apb.write(A_ABORT, 32'h4);

    // RING_SIZE of a ring with a pending abort is ignored, also with ENABLE 0
    env.apb.write(A_CTRL, 32'h0);
    env.apb.write(ring_reg(2, 'h08), 32'd3);
    env.sb.err_optional[ERRB_SIZE_IGNORED] = 1;
    check_reset(ring_reg(2, 'h08), 32'(env.ring_log), "RING_SIZE[2] written with its abort pending");
    env.host.enable();
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[10] == 1, $sformatf("STATUS %h, carrier 2's abort no longer pending before the ring drained",
                                                value));

    env.stream(ctx, 2);
    env.host.consume_en      = 1;
    env.host.consume_request = 1;
    env.wait_drained("records after the stall");
    wait_abort_done(2);
    env.wait_cycles(2000);
    env.apb.read(A_ABORT_DONE, value);
    ksc_tb_log::check(value == 0, $sformatf("ABORT_DONE %h after the one abort was reported", value));
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[15:8] == 0, $sformatf("STATUS %h, an abort still pending", value));
    env.finish();
    foreach (cands[i]) begin
      if (cands[i].carrier == 2) begin
        ksc_tb_log::check(cands[i].code == CODE_ABORTED,
                          $sformatf("%s below the snapshot retired as %s", cands[i].describe(), code_name(cands[i].code)));
      end
    end
    foreach (later[i]) begin
      ksc_tb_log::check(is_decode(later[i].code),
                        $sformatf("%s above the snapshot retired as %s after a second ABORT write", later[i].describe(),
                                  code_name(later[i].code)));
    end
    expect_all_found(later);
  endtask
  // ==========================================================================
  // Edge values of the configuration (sections 4.3, 5.4 and 12)
  // ==========================================================================

  // Carrier 5 has DEADLINE 0, carrier 6 a region that runs past the end of the bank, and
  // COAL_COUNT is 0, which must act as 1
  task t_config_edges();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     single[$];
    placement_t     placed[$];
    int             carriers[$] = '{0, 5};
    int             records;
    bit [31:0]      value;
    longint unsigned limit;

    begin_test(600000);
    env.frames("smoke", 8, frames);
    ctx = env.new_ctx();
    ctx.deadline[5]    = 0;
    ctx.region_base[6] = 121;
    ctx.region_size[6] = 40;
    ctx.region_size[7] = 32;
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:7], carriers, placed);
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.post_list(cands);
    env.stream_all(ctx);
    env.wait_drained("records of the slot");
    wait_stream_idle();
    foreach (cands[i]) begin
      if (cands[i].carrier == 5) begin
        ksc_tb_log::check(cands[i].code == CODE_UNDERRUN || cands[i].code == CODE_DEADLINE,
                          $sformatf("%s with DEADLINE 0 retired as %s", cands[i].describe(), code_name(cands[i].code)));
      end else begin
        ksc_tb_log::check(cands[i].code == CODE_DCI_FOUND,
                          $sformatf("%s retired as %s", cands[i].describe(), code_name(cands[i].code)));
      end
    end
    ksc_tb_log::check(env.sb.err_expected[ERRB_STREAM_DROP],
                      "the packet of the region past the bank's end was not modelled as dropped");

    // one record with COAL_COUNT 0 raises RESULT
    env.host.stop();
    env.apb.write(A_COAL_COUNT, 32'h0);
    check_reset(A_COAL_COUNT, 0, "COAL_COUNT after writing 0");
    env.apb.write(A_IRQ_STATUS, 32'hF);
    records = env.sb.records;
    foreach (cands[i]) begin
      if (cands[i].carrier == 0 && single.size() == 0) begin
        single.push_back(env.make_cand(ctx, 0, cands[i].desc.cce, cands[i].desc.al_log, cands[i].desc.a,
                                       cands[i].desc.mask, cands[i].frame));
      end
    end
    env.post_list(single);
    limit = env.sys.cycle + 20000;
    while (env.sb.records == records && env.sys.cycle < limit) env.wait_cycles(1);
    env.wait_cycles(8);
    env.apb.read(A_IRQ_STATUS, value);
    ksc_tb_log::check(env.sb.records == records + 1 && value[IRQ_RESULT] == 1,
                      $sformatf("IRQ_STATUS %h after %0d record writes with COAL_COUNT 0, expected RESULT",
                                value, env.sb.records - records));
    env.apb.write(A_COAL_COUNT, 32'h1);
    env.host.start();
    env.host.consume_request = 1;
    env.finish();
    expect_all_found(single);
  endtask
  // ==========================================================================
  // Abort against expiry on table entries (sections 8.5, 8.6 and 12)
  // ==========================================================================

  // Entries of carriers 0 to 6 wait for soft bits that never come. Each carrier is aborted
  // so that the abort's event falls from 2 cycles before to 2 cycles after its expiry. The
  // first event must win and the abort must win a tie.
  task t_cancel_tie();
    ksc_tb_cand      trial[$];
    int              offset_of[$];
    longint unsigned first_of[$];
    int              lead = arg_int("APB_LEAD", 3);
    int              rounds = arg_int("TIE_ROUNDS", 2);
    int              seen[5];
    string           spread = "";

    begin_test(400000);
    env.host.poll_period = 1000000;
    env.host.irq_enable  = 0;
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    for (int round = 0; round < rounds; round++) begin
      ksc_tb_ctx  ctx = env.new_ctx();
      ksc_tb_cand cands[$];
      for (int c = 0; c < 8; c++) ctx.deadline[c] = 3000 + 600 * c;
      env.alloc(ctx);
      for (int c = 0; c < 7; c++) begin
        cands.push_back(env.make_cand(ctx, c, 0, 2, 40, 16'h0003));
        cands.push_back(env.make_cand(ctx, c, 8, 1, 20, 16'h0005));
      end
      env.commit(ctx);
      env.post_list(cands);
      for (int c = 0; c < 7; c++) begin
        int              offset = (7 * round + c) % 5 - 2;
        longint unsigned expiry_event = ctx.expiry(c) + EXPIRY_EVENT_DELAY;
        int              actual;
        env.wait_until_cycle(expiry_event + longint'(offset - ABORT_EVENT_DELAY - lead));
        env.host.abort(c);
        actual = int'(env.sb.aborts[$].write_cycle + ABORT_EVENT_DELAY) - int'(expiry_event);
        ksc_tb_log::check(actual == offset, $sformatf("abort of carrier %0d acts %0d cycles from its expiry, aimed at %0d",
                                                      c, actual, offset));
        foreach (cands[i]) begin
          if (cands[i].carrier == c) begin
            trial.push_back(cands[i]);
            offset_of.push_back(actual);
            first_of.push_back((actual < 0) ? expiry_event + longint'(actual) : expiry_event);
          end
        end
      end
      for (int c = 0; c < 7; c++) poll_abort_done(c);
    end
    env.apb.write(A_IRQ_STATUS, 32'hF);
    env.host.enable();
    env.finish();

    foreach (trial[i]) begin
      int expected = (offset_of[i] <= 0) ? CODE_ABORTED : CODE_UNDERRUN;
      spread = {spread, $sformatf(" %0d:%s", offset_of[i], code_name(trial[i].code))};
      if (offset_of[i] >= -2 && offset_of[i] <= 2) seen[offset_of[i] + 2]++;
      ksc_tb_log::check(trial[i].fetched && trial[i].fetch_cycle + 2 < first_of[i],
                        $sformatf("%s returned at %0d, not in the table before its first event at %0d", trial[i].describe(),
                                  trial[i].fetch_cycle, first_of[i]));
      ksc_tb_log::check(trial[i].code == expected,
                        $sformatf("%s with the abort %0d cycles from the expiry retired as %s, expected %s",
                                  trial[i].describe(), offset_of[i], code_name(trial[i].code), code_name(expected)));
    end
    ksc_tb_log::check(seen[1] != 0 && seen[2] != 0 && seen[3] != 0,
                      "the aborts did not land 1 cycle before, on and 1 cycle after an expiry");
    ksc_tb_log::info($sformatf("cancel tie: abort event minus expiry event, and code:%s", spread));
  endtask
  // ==========================================================================
  // Fill against expiry (sections 4.4, 8.3 and 8.6)
  // ==========================================================================

  // Carriers 0 to 6 have regions of 4 CCEs and one AL4 candidate in the table that needs the
  // last row. The packet is timed so that its last beat is accepted from 6 cycles before the
  // expiry's event to the event's cycle. A beat counts 3 cycles after it is accepted, and the
  // expiry judges the fill level of the cycle before its event, so the last beat must be
  // accepted 4 cycles before the event or earlier for DEADLINE.
  task t_fill_expiry();
    ksc_tb_cand      trial[$];
    int              offset_of[$];
    int              lead = arg_int("STREAM_LEAD", 0);
    int              rounds = arg_int("FILL_ROUNDS", 2);
    int              seen[7];
    string           spread = "";

    begin_test(400000);
    for (int round = 0; round < rounds; round++) begin
      ksc_tb_ctx    ctx = env.new_ctx();
      ksc_tb_cand   cands[$];
      ksc_tb_packet packets[$];
      for (int c = 0; c < 8; c++) ctx.deadline[c] = 3000 + 600 * c;
      for (int c = 0; c < 7; c++) ctx.region_size[c] = 4;
      env.alloc(ctx);
      for (int c = 0; c < 7; c++) cands.push_back(env.make_cand(ctx, c, 0, 2, 40, 16'h0003));
      env.wait_free_ctx();
      env.commit(ctx);
      env.post_list(cands);
      for (int c = 0; c < 7; c++) begin
        int              offset = (7 * round + c) % 7 - 6;
        longint unsigned expiry_event = ctx.expiry(c) + EXPIRY_EVENT_DELAY;
        ksc_tb_packet    packet = env.packet(ctx, c);
        packet.gap_pct     = 0;
        packet.start_cycle = expiry_event + longint'(offset - ctx.rows(c) - lead);
        env.demap.send(packet);
        packets.push_back(packet);
      end
      env.stream(ctx, 7);
      env.wait_until_cycle(ctx.expiry(6) + 200);
      foreach (packets[c]) begin
        int last = packets[c].send_beats - 1;
        int actual = int'(packets[c].accept_cycle[last]) - int'(ctx.expiry(c) + EXPIRY_EVENT_DELAY);
        trial.push_back(cands[c]);
        offset_of.push_back(actual);
        if (actual >= -6 && actual <= 0) seen[actual + 6]++;
      end
    end
    env.finish();

    foreach (trial[i]) begin
      int expected = (offset_of[i] <= -(FILL_DELAY + 1)) ? CODE_DEADLINE : CODE_UNDERRUN;
      spread = {spread, $sformatf(" %0d:%s", offset_of[i], code_name(trial[i].code))};
      ksc_tb_log::check(trial[i].code == expected,
                        $sformatf("%s with its last beat accepted %0d cycles from the expiry's event retired as %s, expected %s",
                                  trial[i].describe(), offset_of[i], code_name(trial[i].code), code_name(expected)));
    end
    ksc_tb_log::check(seen[2] != 0 && seen[3] != 0,
                      "no last beat was accepted 4 and 3 cycles before an expiry's event");
    ksc_tb_log::info($sformatf("fill against expiry: last beat minus expiry event, and code:%s", spread));
  endtask
  // ==========================================================================
  // Context closing under an open packet (sections 4.3 and 6)
  // ==========================================================================

  // A context without candidates closes at its last expiry while a slow packet of carrier 0
  // is still arriving. The rest of the packet must be dropped without an error flag, and the
  // next slot must decode. The close is seen only through SLOT_DONE, so CNT_DROPPED is checked
  // between the beats accepted after the host saw the close and those after the last expiry.
  task t_close_stream();
    ksc_model_frame  frames[$];
    ksc_tb_ctx       ctx;
    ksc_tb_packet    packet;
    longint unsigned last_event;
    int              surely = 0;
    int              maybe = 0;
    bit [31:0]       value;

    begin_test(400000);
    env.frames("smoke", 19, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 3000;
    env.alloc(ctx);
    env.commit(ctx);
    packet             = env.packet(ctx, 0);
    packet.gap_pct     = 85;
    packet.start_cycle = ctx.commit_cycle + 1500;
    env.demap.send(packet);
    while (!env.demap.idle()) env.wait_cycles(16);
    ksc_tb_log::check(ctx.closed, "the context did not close during the packet");

    last_event = ctx.expiry(0) + EXPIRY_EVENT_DELAY;
    foreach (packet.accept_cycle[b]) begin
      if (packet.accept_cycle[b] > ctx.close_cycle) surely++;
      if (packet.accept_cycle[b] + FILL_DELAY >= last_event) maybe++;
    end
    ksc_tb_log::check(surely > 0, "no beat arrived after the close was seen");
    env.apb.read(A_CNT + 12'(4 * 7), value);
    ksc_tb_log::info($sformatf("close under a packet: CNT_DROPPED %0d, %0d beats after the close was seen, %0d after the last expiry",
                               value, surely, maybe));
    ksc_tb_log::check(value >= surely && value <= maybe,
                      $sformatf("CNT_DROPPED %0d, expected %0d to %0d beats after the close", value, surely, maybe));
    env.apb.read(A_ERR_STATUS, value);
    env.host.err_seen |= value[ERR_BITS-1:0];
    ksc_tb_log::check(env.host.err_seen == 0,
                      $sformatf("ERR_STATUS bits %b after a packet cut by its context's close", env.host.err_seen));
    env.apb.write(A_CNT + 12'(4 * 7), 32'h0);
    env.sb.cnt_dropped = 0;

    next_slot_decodes(frames);
    env.finish();
  endtask
  // ==========================================================================
  // Register values after a reset in mid-traffic (section 3)
  // ==========================================================================

  // Every register is read after a reset that meets an open context, reads in flight, a
  // pending abort, set error and overflow bits and counted events, then a slot must decode
  task t_reset_regs();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     again[$];
    bit [31:0]      value;
    longint unsigned limit;
    int             gate_reset[5][4] = '{'{1113, 768, 33792, 8}, '{1632, 2048, 12288, 48}, '{6287, 512, 8192, 232},
                                         '{8388, 1024, 9216, 328}, '{8080, 1024, 7168, 312}};

    begin_test(800000);
    env.mem.rd_lat_min = 100;
    env.mem.rd_lat_max = 300;
    env.frames("smoke", 19, frames);
    frame_slot(frames, all_carriers, ctx, cands);
    env.apb.write(A_CARRIER_CAP, 32'd5);
    env.apb.write(A_COAL_TIMER, 32'd1000);
    env.apb.write(ring_reg(7, 'h0C), 32'hFFFF);
    env.sb.err_expected[ERRB_PROD_OVERFLOW] = 1;
    limit = env.sys.cycle + 100000;
    while (env.sb.records < 2 && env.sys.cycle < limit) env.wait_cycles(1);

    // a second batch, so that reads are in flight at the reset
    foreach (cands[i]) begin
      again.push_back(env.make_cand(ctx, cands[i].carrier, cands[i].desc.cce, cands[i].desc.al_log, cands[i].desc.a,
                                    cands[i].desc.mask, cands[i].frame));
    end
    env.post_list(again);
    while (env.mem.rd_outstanding == 0 && env.sys.cycle < limit) env.wait_cycles(1);
    ksc_tb_log::check(env.sb.records >= 2 && env.mem.rd_outstanding > 0,
                      $sformatf("%0d records and %0d reads outstanding before the reset", env.sb.records,
                                env.mem.rd_outstanding));
    env.host.abort(3);
    env.wait_cycles(3);
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[11] == 1 && value[2] == 1,
                      $sformatf("STATUS %h before the reset, expected carrier 3's abort pending and context 0 open", value));
    env.apb.read(A_PROD_OVF, value);
    ksc_tb_log::check(value[7] == 1, $sformatf("PROD_OVF %h before the reset", value));
    env.reset(5, 1);

    // global registers
    check_reset(A_ID, ID_VALUE, "ID");
    check_reset(A_CTRL, 0, "CTRL");
    check_reset(A_STATUS, 1, "STATUS");
    check_reset(A_IRQ_STATUS, 0, "IRQ_STATUS");
    check_reset(A_IRQ_ENABLE, 0, "IRQ_ENABLE");
    check_reset(A_ERR_STATUS, 0, "ERR_STATUS");
    check_reset(A_ERR_ADDR_LO, 0, "ERR_ADDR_LO");
    check_reset(A_ERR_ADDR_HI, 0, "ERR_ADDR_HI");
    check_reset(A_CARRIER_CAP, 8, "CARRIER_CAP");
    check_reset(A_SLOT_DONE, 0, "SLOT_DONE");
    check_reset(A_ABORT_DONE, 0, "ABORT_DONE");
    check_reset(A_PROD_OVF, 0, "PROD_OVF");
    ksc_tb_log::check(env.sys.irq === 1'b0, "irq high after reset");

    // result ring
    check_reset(A_RES_BASE_LO, 0, "RES_BASE_LO");
    check_reset(A_RES_BASE_HI, 0, "RES_BASE_HI");
    check_reset(A_RES_SIZE, 0, "RES_SIZE");
    check_reset(A_RES_PROD, 0, "RES_PROD");
    check_reset(A_RES_CONS, 0, "RES_CONS");
    check_reset(A_COAL_COUNT, 1, "COAL_COUNT");
    check_reset(A_COAL_TIMER, 0, "COAL_TIMER");

    // descriptor rings
    for (int c = 0; c < 8; c++) begin
      for (int offset = 0; offset <= 'h10; offset += 4) check_reset(ring_reg(c, offset), 0, $sformatf("ring %0d +%02h", c, offset));
    end

    // slot configuration
    check_reset(A_SLOT_NUM, 0, "SLOT_NUM");
    check_reset(A_SLOT_CTRL, 3, "SLOT_CTRL");
    check_reset(A_CTX_STATUS, 0, "CTX_STATUS");
    for (int c = 0; c < 8; c++) begin
      check_reset(A_REGION + 12'(4 * c), 0, $sformatf("REGION[%0d]", c));
      check_reset(A_DEADLINE + 12'(4 * c), 0, $sformatf("DEADLINE[%0d]", c));
    end
    for (int r = 0; r < 16; r++) check_reset(A_RNTI + 12'(4 * r), 0, $sformatf("RNTI[%0d]", r));
    for (int a = 0; a < 5; a++) begin
      bit [63:0] bits = {7'h0, 9'(gate_reset[a][3]), 16'(gate_reset[a][2]), 16'(gate_reset[a][1]),
                         16'(gate_reset[a][0])};
      check_reset(A_GATE_AL + 12'(8 * a), bits[31:0], $sformatf("GATE_AL[%0d] LO", a));
      check_reset(A_GATE_AL + 12'(8 * a + 4), bits[63:32], $sformatf("GATE_AL[%0d] HI", a));
    end
    for (int i = 0; i < 8; i++) env.check_counter(i, 0, $sformatf("counter %0d", i));

    // a normal slot afterwards
    env.setup();
    cands.delete();
    env.next_slot = ctx.slot;
    ctx = null;
    frame_slot(frames, all_carriers, ctx, cands);
    env.finish();
    expect_all_found(cands);
  endtask
endclass
