// ----------------------------------------------------------------------------
// ksc_tb_tests.svh : top-level tests
// ----------------------------------------------------------------------------

class ksc_tb_tests;
  ksc_tb_env env;
  int        all_carriers[$] = '{0, 1, 2, 3, 4, 5, 6, 7};

  function new(ksc_tb_env env);
    this.env = env;
  endfunction

  // ==========================================================================
  // Shared steps
  // ==========================================================================

  task begin_test(int timeout_cycles, int ring_log = -1, int res_log = -1);
    env.timeout = longint'(arg_int("TIMEOUT", timeout_cycles));
    env.start_models();
    env.reset();
    env.setup(ring_log, res_log);
  endtask

  // One slot with the frames packed over the given carriers, one candidate each
  task frame_slot(ksc_model_frame frames[$], int carriers[$], ref ksc_tb_ctx ctx, ref ksc_tb_cand cands[$],
                  input int extra = 3);
    placement_t placed[$];
    if (ctx == null) ctx = env.new_ctx();
    env.alloc(ctx);
    env.pack_frames(ctx, frames, carriers, placed);
    env.make_placed(ctx, placed, cands, extra);
    env.commit(ctx);
    env.post_list(cands);
    env.stream_all(ctx);
  endtask

  // Frames over as many slots as they need, each slot holding up to 384 CCEs of them;
  // contexts close by deadline, so a new slot waits for a free context
  task frame_slots(ksc_model_frame frames[$], bit et_en, bit gate_en, ref ksc_tb_cand all[$]);
    int count = frames.size();
    for (int first = 0; first < count;) begin
      ksc_model_frame chunk[$];
      ksc_tb_ctx      ctx;
      ksc_tb_cand     cands[$];
      int             cces = 0;
      while (first < count && cces + frames[first].al <= 384) begin
        cces += frames[first].al;
        chunk.push_back(frames[first]);
        first++;
      end
      ctx = env.new_ctx();
      ctx.et_en   = et_en;
      ctx.gate_en = gate_en;
      for (int c = 0; c < 8; c++) ctx.deadline[c] = arg_int("SLOT_DEADLINE", 60000);
      env.wait_free_ctx();
      frame_slot(chunk, all_carriers, ctx, cands);
      all = {all, cands};
    end
  endtask

  function bit is_decode(int code);
    return code >= CODE_DCI_FOUND && code <= CODE_MIB_CRC_FAIL;
  endfunction

  // True when the candidate carries a transmitted codeword of its own size under an RNTI
  // that its mask selects
  function bit should_find(ksc_tb_cand cand);
    ksc_tb_ctx ctx;
    if (cand.frame == null || cand.frame.kind != "dci" || cand.frame.a != cand.desc.a ||
        cand.frame.al != (1 << cand.desc.al_log))
      return 0;
    foreach (env.sb.ctxs[i]) if (env.sb.ctxs[i].slot == cand.desc.slot) ctx = env.sb.ctxs[i];
    if (ctx == null) return 0;
    for (int r = 0; r < 16; r++) if (cand.desc.mask[r] && ctx.rnti[r] == cand.frame.rnti) return 1;
    return 0;
  endfunction

  // True when the model misses a frame's transmitted DCI, in floating point from the 6-bit LLRs
  // or in the block's fixed point
  function bit model_error(ksc_model_scl scl, ksc_model_frame frame, bit fixed_point, int list_size);
    ksc_model_code code = new(frame.a, frame.e);
    real           chan[];
    bit            bits[];
    bit            ok = 0;
    scl.fixed_point   = fixed_point;
    scl.list_size     = list_size;
    scl.et_en         = 0;
    scl.gate_on       = 0;
    scl.group_mask    = 16'h1;
    scl.rnti_table[0] = frame.rnti;
    if (fixed_point) begin
      int llr[];
      llr = frame.llr;
      code.recover_fixed(llr, chan);
    end else begin
      real llr[];
      llr = new[frame.e];
      foreach (llr[m]) llr[m] = real'(frame.llr[m]);
      code.recover_float(llr, chan);
    end
    scl.decode(code, chan);
    if (scl.result[0].found) begin
      scl.payload(scl.result[0].path, bits);
      ok = 1;
      foreach (bits[b]) if (bits[b] != frame.payload[b]) ok = 0;
    end
    return !ok;
  endfunction

  // The frames of a high-SNR test must all be found
  function void expect_all_found(ksc_tb_cand cands[$]);
    foreach (cands[i]) begin
      if (should_find(cands[i]) && cands[i].code != CODE_DCI_FOUND) begin
        ksc_tb_log::error($sformatf("high-SNR frame %0d not found (%s): %s", cands[i].frame.index,
                                    code_name(cands[i].code), cands[i].describe()));
      end
    end
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  task t_regs();
    bit [31:0] value;
    begin_test(20000);
    env.reset(8, 1);
    env.apb.read(A_ID, value);
    ksc_tb_log::check(value == ID_VALUE, $sformatf("ID %h", value));
    env.apb.read(A_BUILD, value);
    ksc_tb_log::check(value == {26'h0, env.gate_en, env.pbch_en, 2'h0, 2'(env.num_cores)},
                      $sformatf("BUILD %h for %0d cores, PBCH %0d, gate %0d", value, env.num_cores, env.pbch_en,
                                env.gate_en));
    check_reset(A_CTRL, 0, "CTRL");
    check_reset(A_STATUS, 1, "STATUS");
    check_reset(A_IRQ_STATUS, 0, "IRQ_STATUS");
    check_reset(A_CARRIER_CAP, 8, "CARRIER_CAP");
    check_reset(A_COAL_COUNT, 1, "COAL_COUNT");
    check_reset(A_SLOT_CTRL, 3, "SLOT_CTRL");
    // reset values of the interface specification, section 13.1: BASE, SLOPE, CURVE, ORIGIN
    for (int a = 0; a < ksc_pkg::GATE_AL_NUM; a++) begin
      int        reset_values[5][4] = '{'{1113, 768, 33792, 8}, '{1632, 2048, 12288, 48}, '{6287, 512, 8192, 232},
                                        '{8388, 1024, 9216, 328}, '{8080, 1024, 7168, 312}};
      bit [63:0] bits;
      bits = {7'h0, 9'(reset_values[a][3]), 16'(reset_values[a][2]), 16'(reset_values[a][1]), 16'(reset_values[a][0])};
      check_reset(A_GATE_AL + 12'(8 * a), bits[31:0], $sformatf("GATE_AL[%0d] LO", a));
      check_reset(A_GATE_AL + 12'(8 * a + 4), bits[63:32], $sformatf("GATE_AL[%0d] HI", a));
    end
    check_reset(A_CTX_STATUS, 0, "CTX_STATUS");
    check_reset(A_RES_PROD, 0, "RES_PROD");

    // read-only and unmapped
    env.apb.write(A_ID, 32'h0);
    check_reset(A_ID, ID_VALUE, "ID after a write");
    env.apb.read(12'h064, value, 1);
    env.apb.read(12'h002, value, 1);
    env.apb.write(A_CARRIER_CAP + 12'd1, 32'd2, 1);
    check_reset(A_CARRIER_CAP, 8, "CARRIER_CAP after an unaligned write");
    env.apb.read(12'hFFC, value, 1);
    env.apb.write(12'h0FC, 32'h1234, 1);

    // RW fields
    env.apb.write(A_REGION + 12'd8, {6'h0, 10'd517, 9'h1FF, 7'd42});
    check_reset(A_REGION + 12'd8, {6'h0, 10'd517, 9'h0, 7'd42}, "REGION[2] with reserved bits written");
    env.apb.write(A_CARRIER_CAP, 32'd3);
    check_reset(A_CARRIER_CAP, 3, "CARRIER_CAP after writing 3");
    env.apb.write(A_CARRIER_CAP, 32'd9);
    check_reset(A_CARRIER_CAP, 3, "CARRIER_CAP after writing 9");
    env.apb.write(A_CARRIER_CAP, 32'd0);
    check_reset(A_CARRIER_CAP, 3, "CARRIER_CAP after writing 0");
    env.apb.write(A_CARRIER_CAP, 32'd8);

    // RING_PROD overflow on a ring of four entries
    env.apb.write(A_CTRL, 32'h0);
    env.host.setup_ring(5, env.ring_base(5), 2);
    env.apb.write(ring_reg(5, 'h0C), 32'd5);
    check_reset(ring_reg(5, 'h0C), 0, "RING_PROD after an overfilling write");
    env.apb.read(A_PROD_OVF, value);
    ksc_tb_log::check(value == 32'h20, $sformatf("PROD_OVF %h, expected 20", value));
    env.apb.write(A_PROD_OVF, value);
    check_reset(A_PROD_OVF, 0, "PROD_OVF after W1C");
    env.apb.read(A_ERR_STATUS, value);
    ksc_tb_log::check(value[ERRB_PROD_OVERFLOW], $sformatf("ERR_STATUS %h without PROD_OVERFLOW", value));
    env.apb.write(A_ERR_STATUS, value);
    check_reset(A_ERR_STATUS, 0, "ERR_STATUS after W1C");
    env.apb.read(A_IRQ_STATUS, value);
    ksc_tb_log::check(value[IRQ_ERROR], $sformatf("IRQ_STATUS %h without ERROR", value));
    env.apb.write(A_IRQ_STATUS, value);
    env.host.setup_ring(5, env.ring_base(5), env.ring_log);

    // interrupt level follows IRQ_STATUS and IRQ_ENABLE
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    env.apb.write(A_CTRL, 32'h0);
    env.host.setup_ring(5, env.ring_base(5), 2);
    env.apb.write(ring_reg(5, 'h0C), 32'd7);
    env.wait_cycles(4);
    ksc_tb_log::check(env.sys.irq === 1'b0, "irq high with IRQ_ENABLE clear");
    env.apb.write(A_IRQ_ENABLE, 32'h8);
    env.wait_cycles(4);
    ksc_tb_log::check(env.sys.irq === 1'b1, "irq low with IRQ_STATUS.ERROR enabled");
    env.apb.write(A_IRQ_STATUS, 32'hF);
    env.apb.write(A_ERR_STATUS, 32'h1FF);
    env.apb.write(A_PROD_OVF, 32'hFF);
    env.wait_cycles(4);
    ksc_tb_log::check(env.sys.irq === 1'b0, "irq high after IRQ_STATUS was cleared");
    ksc_tb_log::check(ksc_tb_log::checks > 20, "register test made too few checks");
    ksc_tb_log::info("register checks done");
  endtask

  task check_reset(bit [11:0] addr, bit [31:0] expected, string name);
    bit [31:0] value;
    env.apb.read(addr, value);
    ksc_tb_log::check(value == expected, $sformatf("%s reads %h, expected %h", name, value, expected));
  endtask

  // ==========================================================================
  // Decoding
  // ==========================================================================

  task t_frames(string set_name, int default_count);
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    begin_test(400000);
    env.frames(set_name, arg_int("FRAMES", default_count), frames);
    frame_slot(frames, all_carriers, ctx, cands);
    env.finish();
    if (set_name != "repetition") expect_all_found(cands);
  endtask

  // Same key under several masks, posted together before any soft bits arrive, so that
  // they form one group; then the same key again once the group has been decoded
  task t_dedup();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     group[$];
    placement_t     placed[$];
    int             carriers[$] = '{1, 6, 3};
    begin_test(400000);
    env.frames("smoke", 19, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:5], carriers, placed);
    foreach (placed[i]) begin
      ksc_model_frame frame = placed[i].frame;
      int             index = env.rnti_index(ctx, frame.rnti);
      bit [15:0]      with_rnti = 16'(1 << index);
      bit [15:0]      other = env.mask_for(ctx, frame.rnti, 2) & ~with_rnti;
      int             al_log = env.log2(frame.al);
      cands.push_back(env.make_cand(ctx, placed[i].carrier, placed[i].cce, al_log, frame.a, with_rnti, frame));
      cands.push_back(env.make_cand(ctx, placed[i].carrier, placed[i].cce, al_log, frame.a, other, frame));
      cands.push_back(env.make_cand(ctx, placed[i].carrier, placed[i].cce, al_log, frame.a, other | with_rnti, frame));
      if (i == 0) begin
        cands.push_back(env.make_cand(ctx, placed[i].carrier, placed[i].cce, al_log, frame.a, other, frame));
        cands.push_back(env.make_cand(ctx, placed[i].carrier, placed[i].cce, al_log, frame.a, 16'hFFFF, frame));
      end
    end
    env.commit(ctx);
    env.post_list(cands);
    env.wait_cycles(3000);
    env.stream_all(ctx);
    env.wait_drained("grouped records");

    // a later match after dispatch starts a new group and decodes again
    begin
      ksc_tb_cand again[$];
      ksc_model_frame frame = placed[0].frame;
      again.push_back(env.make_cand(ctx, placed[0].carrier, placed[0].cce, env.log2(frame.al), frame.a,
                                    16'(1 << env.rnti_index(ctx, frame.rnti)), frame));
      env.post_list(again);
      cands.push_back(again[0]);
    end
    env.finish();
    expect_group_order(cands);

    // at most 8 descriptors per carrier, all in the table before any soft bits, so one
    // decode per key and one more for the later match
    env.check_counter(1, placed.size() + 1, "CNT_DECODE");
    expect_all_found(cands);
  endtask

  // Members of one group are handed off in arrival order
  function void expect_group_order(ksc_tb_cand cands[$]);
    foreach (cands[i]) begin
      foreach (cands[j]) begin
        if (j <= i) continue;
        if (cands[i].carrier == cands[j].carrier && cands[i].desc.cce == cands[j].desc.cce &&
            cands[i].desc.al_log == cands[j].desc.al_log && cands[i].desc.a == cands[j].desc.a &&
            cands[i].post_cycle == cands[j].post_cycle && cands[i].ring_idx < cands[j].ring_idx &&
            cands[i].seq > cands[j].seq) begin
          ksc_tb_log::error($sformatf("group members out of arrival order: ring %0d written at %0d, ring %0d at %0d",
                                      cands[i].ring_idx, cands[i].seq, cands[j].ring_idx, cands[j].seq));
        end
      end
    end
  endfunction

  // All-zero and saturated LLRs; saturated lanes also carry values beyond +-31
  task t_zero_sat();
    ksc_model_frame zeros[$];
    ksc_model_frame sat[$];
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    begin_test(400000);
    env.frames("zeros", 19, zeros);
    env.frames("saturated", arg_int("FRAMES", 19), sat);
    foreach (sat[i]) begin
      if (i % 2 == 1) foreach (sat[i].llr[m]) sat[i].llr[m] = (sat[i].llr[m] < 0) ? -128 + rand_range(0, 90) : 127 - rand_range(0, 90);
    end
    frames = {zeros, sat};
    frame_slot(frames, all_carriers, ctx, cands);
    env.finish();
    ksc_tb_log::check(env.sb.dci_false <= 1, $sformatf("%0d false DCIs on all-zero and saturated LLRs", env.sb.dci_false));
  endtask

  // Candidates of every aggregation level on every carrier of one slot
  task t_eight_carriers();
    ksc_model_frame frames[$];
    ksc_model_frame chosen[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    placement_t     placed[$];
    begin_test(400000);
    env.frames("smoke", 38, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    for (int c = 0; c < 8; c++) begin
      int one[$] = '{c};
      chosen = '{frames[(3 * c) % 38], frames[(3 * c + 1) % 38], frames[(3 * c + 2) % 38]};
      env.pack_frames(ctx, chosen, one, placed);
    end
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.post_list(cands);
    env.stream_all(ctx);
    env.finish();
    expect_all_found(cands);
    for (int c = 0; c < 8; c++) begin
      int found = 0;
      foreach (cands[i]) if (cands[i].carrier == c && cands[i].code == CODE_DCI_FOUND) found++;
      ksc_tb_log::check(found > 0, $sformatf("no DCI found on carrier %0d", c));
    end
  endtask

  // Frames on all carriers, read with R beats of different IDs interleaved. The read latency
  // hardly varies, so that bursts issued together become ready together.
  task t_axi_interleave();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    begin_test(400000);
    env.mem.interleave   = 1;
    env.mem.r_gap_pct    = 0;
    env.mem.ar_ready_pct = 100;
    env.mem.rd_lat_min   = 60;
    env.mem.rd_lat_max   = 64;
    env.frames("smoke", 38, frames);
    frame_slot(frames, all_carriers, ctx, cands);
    env.finish();
    expect_all_found(cands);
    ksc_tb_log::info($sformatf("%0d read beats returned inside another ID's burst", env.mem.interleaved_beats));
    ksc_tb_log::check(env.mem.interleaved_beats > 0, "no read beat was interleaved with another ID's burst");
  endtask

  // ==========================================================================
  // Deadlines
  // ==========================================================================

  // Carrier 0 expires while its list decodes run; carrier 1 keeps its deadline
  task t_deadline_decode();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    placement_t     placed[$];
    int             zero[$] = '{0};
    int             one[$] = '{1};
    env.sb.cancel_check = 1;
    begin_test(400000);
    env.frames("uc1", 48, frames);
    ctx = env.new_ctx();
    ctx.et_en = 0;
    env.alloc(ctx);
    for (int i = 0; i < 24; i++) begin
      ksc_model_frame f[$] = '{frames[i]};
      if (frames[i].al > 8) continue;
      if (i % 2) env.pack_frames(ctx, f, one, placed);
      else env.pack_frames(ctx, f, zero, placed);
    end
    env.make_placed(ctx, placed, cands);
    // several candidates per position, so that decodes are still queued
    foreach (placed[i]) begin
      ksc_model_frame frame = placed[i].frame;
      int             a = 13 + i;
      cands.push_back(env.make_cand(ctx, placed[i].carrier, placed[i].cce, env.log2(frame.al), a,
                                    env.mask_for(ctx, frame.rnti), (a == frame.a) ? frame : null));
    end

    // carrier 0's soft bits complete shortly before its deadline, so that its decodes run
    // into it
    ctx.deadline[0] = arg_int("DEADLINE0", 20000);
    env.commit(ctx);
    env.post_list(cands);
    env.stream(ctx, 1);
    env.stream(ctx, 0, ctx.deadline[0] - arg_int("DEADLINE_LEAD", 2500));
    env.finish();
    begin
      int late = 0;
      foreach (cands[i]) if (cands[i].carrier == 0 && (cands[i].code == CODE_DEADLINE)) late++;
      ksc_tb_log::info($sformatf("carrier 0: %0d of its candidates retired as DEADLINE", late));
      ksc_tb_log::check(late > 0, "no candidate of carrier 0 met its deadline; the deadline did not hit a decode");
    end
  endtask

  // DR-01 and DR-02: a deadline passes with carrier 3's descriptors still in the ring and
  // with a decoded result waiting on a full result ring. The context must still close.
  task t_deadline_ring();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_ctx      next;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     more[$];
    placement_t     placed[$];
    int             three[$] = '{3};
    int             five[$] = '{5};
    bit [31:0]      value;
    begin_test(600000, -1, 2);
    env.apb.write(A_CARRIER_CAP, 32'd2);
    env.frames("smoke", 19, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 40000;
    ctx.deadline[3] = 6000;
    ctx.deadline[5] = 12000;
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:7], five, placed);
    env.make_placed(ctx, placed, cands);
    for (int i = 0; i < 40; i++) begin
      cands.push_back(env.make_cand(ctx, 3, (i % 16) * 4, 2, 12 + (i % 20), env.mask_for(ctx, frames[0].rnti), null));
    end
    env.commit(ctx);

    // results wait on a ring of four entries that the host leaves full
    env.host.consume_en = 0;
    env.post_list(cands);
    env.stream(ctx, 5);
    env.wait_until_cycle(ctx.expiry(3) + 2000);
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[1] == 1, $sformatf("STATUS.RES_FULL is 0 with the host not consuming (%h)", value));
    env.sb.cg_event.sample(7);
    env.wait_until_cycle(ctx.expiry(5) + 2000);
    env.host.consume_en = 1;
    env.wait_drained("slot records");
    ksc_tb_log::check(env.sb.code_count[CODE_UNDERRUN] >= 30,
                      $sformatf("%0d UNDERRUN records for the 40 descriptors left in ring 3",
                                env.sb.code_count[CODE_UNDERRUN]));
    env.wait_closed();

    // the next slot decodes normally
    next = env.new_ctx();
    env.alloc(next);
    placed.delete();
    more.delete();
    env.pack_frames(next, frames[8:15], three, placed);
    env.make_placed(next, placed, more);
    env.commit(next);
    env.post_list(more);
    env.stream(next, 3);
    env.finish();
    expect_all_found(more);
  endtask

  // ==========================================================================
  // Rings, reset and bus errors
  // ==========================================================================

  // DR-03: an eight-entry ring reused as soon as RING_CONS passes, under long read latency
  task t_ring_reuse();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    placement_t     placed[$];
    int             two[$] = '{2};
    int             total = arg_int("CANDS", 40);
    begin_test(600000, 3);
    env.mem.rd_lat_min = 150;
    env.mem.rd_lat_max = 400;
    env.frames("smoke", 19, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:5], two, placed);
    env.make_placed(ctx, placed, cands);
    for (int i = cands.size(); i < total; i++) begin
      placement_t p = placed[i % placed.size()];
      cands.push_back(env.make_cand(ctx, 2, p.cce, env.log2(p.frame.al), p.frame.a,
                                    env.mask_for(ctx, p.frame.rnti), p.frame));
    end
    env.commit(ctx);
    env.stream(ctx, 2);
    foreach (cands[i]) begin
      env.post(cands[i]);
      if (i % 3 == 2) env.host.publish(2);
    end
    env.publish_all();
    env.finish();
    ksc_tb_log::check(env.host.reuse_waits > 0, "the host never had to wait for ring space");
    expect_all_found(cands);
  endtask

  // DR-04: reset in mid-packet and mid-burst, an APB access in the first cycle after
  // reset, the rest of the old packet after reset, then a normal slot
  task t_reset_mid();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_packet   rest;
    int             waited = 0;
    begin_test(800000);
    env.mem.rd_lat_min = 100;
    env.mem.rd_lat_max = 300;
    env.frames("smoke", 19, frames);
    frame_slot(frames, all_carriers, ctx, cands);
    while (!(env.demap.current != null && env.mem.rd_q[0].size() + env.mem.rd_q[1].size() +
             env.mem.rd_q[2].size() + env.mem.rd_q[3].size() + env.mem.rd_q[4].size() +
             env.mem.rd_q[5].size() + env.mem.rd_q[6].size() + env.mem.rd_q[7].size() > 0 &&
             env.demap.beats_sent > 40) && waited < 100000) begin
      @(posedge env.sys.clk);
      waited++;
    end
    ksc_tb_log::check(env.demap.current != null, "no packet was in flight at the reset");
    ksc_tb_log::check(env.mem.rd_outstanding > 0, "no descriptor read was outstanding at the reset");
    env.sb.cg_event.sample(1);
    env.sb.cg_event.sample(2);
    ksc_tb_log::info($sformatf("reset with %0d reads outstanding and a packet in flight", env.mem.rd_outstanding));
    env.reset(5, 1);
    env.mem.rd_lat_min = 2;
    env.mem.rd_lat_max = 40;

    // the tail of a packet without its first beat must be dropped
    rest = env.packet(ctx, 4);
    rest.first_flag = 0;
    env.demap.send(rest);
    env.setup();
    env.wait_cycles(500);

    cands.delete();
    env.next_slot = ctx.slot;
    ctx = null;
    frame_slot(frames, all_carriers, ctx, cands);
    env.finish();
    expect_all_found(cands);
  endtask

  // A SLVERR beat and a DECERR beat on ring bursts retire as BUS_ERROR
  task t_desc_slverr();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    begin_test(400000);
    env.mem.inject_read_error(env.ring_base(0) + 16 * 1, env.ring_base(0) + 16 * 1, 2'b10);
    env.mem.inject_read_error(env.ring_base(4), env.ring_base(4) + 16 * 3, 2'b11, 1, 1);
    env.frames("smoke", 19, frames);
    frame_slot(frames, all_carriers, ctx, cands);
    env.wait_drained("slot with read errors");
    next_slot_decodes(frames);
    env.finish();
    ksc_tb_log::check(env.sb.code_count[CODE_BUS_ERROR] == 2,
                      $sformatf("%0d BUS_ERROR records, expected 2", env.sb.code_count[CODE_BUS_ERROR]));
  endtask

  // After an error slot, the next slot's codewords must decode as the model decodes them
  task next_slot_decodes(ksc_model_frame frames[$]);
    ksc_tb_ctx  next;
    ksc_tb_cand more[$];
    env.wait_free_ctx();
    frame_slot(frames, all_carriers, next, more);
    env.wait_drained("next slot");
    expect_all_found(more);
    ksc_tb_log::info($sformatf("next slot: %0d candidates after the errors", more.size()));
  endtask

  // A failed record write detected by PHASE, and two failed writes to one entry two
  // laps apart that only SEQ can reveal
  task t_rec_write_err();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    bit [31:0]      lo;
    bit [31:0]      hi;
    bit [39:0]      entry1;
    begin_test(400000, -1, 2);
    entry1 = 40'h34_5678_0000 + 32;
    env.mem.inject_write_error(entry1, entry1, 2'b10, 2, 1);
    env.mem.inject_write_error(40'h34_5678_0000 + 96, 40'h34_5678_0000 + 96, 2'b11, 1, 0);
    env.frames("smoke", 19, frames);
    frame_slot(frames, all_carriers, ctx, cands);
    env.wait_drained("slot with write errors");
    ksc_tb_log::check(env.mem.pending_errors() == 0, "write errors left for the next slot");
    next_slot_decodes(frames);
    env.finish();
    ksc_tb_log::check(env.host.lost == 3, $sformatf("host detected %0d lost records, expected 3", env.host.lost));
    begin
      bit found_seq_only = 0;
      foreach (env.host.lost_seq[i]) if (env.host.lost_seq[i] == 9) found_seq_only = 1;
      ksc_tb_log::check(found_seq_only, "the lost record 9 was not detected");
      if (found_seq_only) env.sb.cg_event.sample(5);
    end
    env.apb.read(A_ERR_ADDR_LO, lo);
    env.apb.read(A_ERR_ADDR_HI, hi);
    ksc_tb_log::check({hi[7:0], lo} == entry1, $sformatf("ERR_ADDR %h%h, expected %h", hi[7:0], lo, entry1));
  endtask

  // DR-07: regions of sizes that are not multiples of 4 CCEs, packed next to each other,
  // with candidates in their last CCEs
  task t_region_pack();
    ksc_model_frame frames[$];
    ksc_model_frame short_frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    placement_t     placed[$];
    int             sizes[8] = '{3, 5, 2, 7, 1, 6, 9, 2};
    int             base = 0;
    begin_test(400000);
    env.frames("smoke", 19, frames);
    foreach (frames[i]) if (frames[i].al <= 2) short_frames.push_back(frames[i]);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) begin
      ctx.region_base[c] = base;
      ctx.region_size[c] = sizes[c];
      base += (sizes[c] + 3) / 4;
    end
    env.alloc(ctx);
    for (int c = 0; c < 8; c++) begin
      ksc_model_frame frame = short_frames[c % short_frames.size()];
      placement_t     p;
      if (frame.al > sizes[c]) frame = short_frames[0];
      if (frame.al > sizes[c]) continue;
      p.carrier = c;
      p.cce     = sizes[c] - frame.al;
      p.frame   = frame;
      env.place(ctx, c, p.cce, frame);
      placed.push_back(p);
    end
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.post_list(cands);
    env.stream_all(ctx);
    env.finish();
    expect_all_found(cands);
  endtask

  // ==========================================================================
  // Scheduling fairness
  // ==========================================================================

  // DR-10: carrier 3's stream is late, the others must decode meanwhile; then four
  // carriers wait for the next slot while four others finish the current one
  task t_late_stream();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_ctx      next;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     late[$];
    ksc_tb_cand     early[$];
    placement_t     placed[$];
    int             others[$] = '{0, 1, 2, 4, 5, 6, 7};
    int             three[$] = '{3};
    int             low[$] = '{0, 1, 2, 3};
    int             high[$] = '{4, 5, 6, 7};
    longint unsigned late_start;
    begin_test(1000000);
    env.frames("smoke", 38, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 30000;
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:11], three, placed);
    env.make_placed(ctx, placed, late);
    for (int i = 0; i < 12; i++) late.push_back(env.make_cand(ctx, 3, 4 * i, 2, 20 + i, 16'h0003, null));
    placed.delete();
    env.pack_frames(ctx, frames[12:37], others, placed);
    env.make_placed(ctx, placed, early);
    env.commit(ctx);
    env.post_list(late);
    env.post_list(early);
    env.stream_all(ctx);
    late_start = env.sys.cycle + 20000;
    env.demap.queue[3].start_cycle = late_start;
    foreach (env.demap.queue[i]) if (i > 3) env.demap.queue[i].start_cycle = 0;
    begin
      ksc_tb_packet third = env.demap.queue[3];
      env.demap.queue.delete(3);
      env.demap.queue.push_back(third);
    end
    while (env.sys.cycle < late_start) begin
      int pending = 0;
      foreach (early[i]) if (early[i].writes == 0) pending++;
      if (pending == 0) break;
      env.wait_cycles(100);
    end
    foreach (early[i]) begin
      if (early[i].writes == 0) ksc_tb_log::error($sformatf("starved while carrier 3 waits for its stream: %s",
                                                           early[i].describe()));
    end
    env.wait_drained("first part");

    // four carriers post the next slot, whose stream is late, while four decode this one
    next = env.new_ctx();
    env.alloc(next);
    ctx  = env.new_ctx();
    env.alloc(ctx);
    cands.delete();
    late.delete();
    placed.delete();
    env.pack_frames(next, frames[0:15], low, placed);
    env.make_placed(next, placed, late);
    for (int i = 0; i < 16; i++) late.push_back(env.make_cand(next, i % 4, 4 * (i / 4) + 32, 2, 30 + i, 16'h0001, null));
    placed.delete();
    env.pack_frames(ctx, frames[16:37], high, placed);
    env.make_placed(ctx, placed, cands);
    for (int c = 0; c < 8; c++) begin
      ctx.deadline[c]  = 40000;
      next.deadline[c] = 80000;
    end
    ksc_tb_log::info("second part: the last slot's context must close before two more commits");
    env.wait_closed();
    env.commit(ctx);
    env.commit(next);
    env.post_list(late);
    env.post_list(cands);
    for (int c = 4; c < 8; c++) env.stream(ctx, c);
    for (int c = 0; c < 4; c++) env.stream(next, c, 25000);
    late_start = env.sys.cycle + 25000;
    while (env.sys.cycle < late_start) begin
      int pending = 0;
      foreach (cands[i]) if (cands[i].writes == 0) pending++;
      if (pending == 0) break;
      env.wait_cycles(100);
    end
    foreach (cands[i]) begin
      if (cands[i].writes == 0) ksc_tb_log::error($sformatf("starved by next-slot candidates: %s", cands[i].describe()));
    end
    env.finish();
    expect_all_found(cands);
  endtask

  // ==========================================================================
  // Host reconfiguration
  // ==========================================================================

  // Abort of carrier 2 in mid-slot, then the same candidate posted again, which must decode
  task t_abort_repost();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     again[$];
    placement_t     placed[$];
    int             two[$] = '{2};
    int             others[$] = '{0, 1, 4};
    env.sb.cancel_check = 1;
    begin_test(600000);
    env.mem.rd_lat_min = arg_int("ABORT_LAT_MIN", 100);
    env.mem.rd_lat_max = arg_int("ABORT_LAT_MAX", 300);
    env.frames("smoke", 19, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:9], two, placed);
    env.pack_frames(ctx, frames[10:18], others, placed);
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.post_list(cands);
    for (int c = 0; c < 8; c++) if (c != 2) env.stream(ctx, c);

    // abort while ring 2 still has reads in flight
    while (env.mem.rd_q[2].size() == 0 && env.host.cons_seen[2] == 0) env.wait_cycles(1);
    env.wait_cycles(20);
    ksc_tb_log::info($sformatf("abort with %0d ring 2 bursts in flight", env.mem.rd_q[2].size()));
    env.host.abort(2);
    env.mem.rd_lat_min = 2;
    env.mem.rd_lat_max = 40;

    // reposted while the abort is still pending, so above its snapshot
    foreach (cands[i]) begin
      if (cands[i].carrier == 2 && arg_int("REPOST", 1)) begin
        ksc_tb_cand copy = env.make_cand(ctx, 2, cands[i].desc.cce, cands[i].desc.al_log, cands[i].desc.a,
                                         cands[i].desc.mask, cands[i].frame);
        again.push_back(copy);
      end
    end
    env.post_list(again);
    ksc_tb_log::check(!arg_int("REPOST", 1) || !env.host.abort_done_seen[2],
                      "the abort completed before the repost; the test lost its point");
    env.stream(ctx, 2);
    env.wait_drained("records after the abort");
    wait_abort_done(2);

    // a second abort meets carrier 2's entries waiting, decoding and holding results
    begin
      ksc_tb_cand busy[$];
      int         aborted = 0;
      foreach (again[i]) begin
        busy.push_back(env.make_cand(ctx, 2, again[i].desc.cce, again[i].desc.al_log, again[i].desc.a,
                                     again[i].desc.mask, again[i].frame));
      end
      env.post_list(busy);
      while (busy[0].writes == 0 && busy[1].writes == 0) env.wait_cycles(1);
      env.wait_cycles(arg_int("ABORT_DELAY", 0));
      env.host.abort(2);
      env.wait_drained("records after the second abort");
      wait_abort_done(2);
      foreach (busy[i]) if (busy[i].code == CODE_ABORTED) aborted++;
      ksc_tb_log::info($sformatf("second abort: %0d of %0d descriptors retired as ABORTED", aborted, busy.size()));
      ksc_tb_log::check(aborted > 0 && aborted < busy.size(),
                        "the second abort did not meet both finished and unfinished descriptors");
    end
    env.finish();
    foreach (again[i]) begin
      ksc_tb_log::check(is_decode(again[i].code), $sformatf("reposted candidate after abort retired as %s: %s",
                                                          code_name(again[i].code), again[i].describe()));
    end
    expect_all_found(again);
  endtask

  // An abort written in the cycles around the return of a descriptor of its ring. Every such
  // descriptor must retire as ABORTED: one that returns after the write meets check 2, and one
  // that returns before it is in the table and long from a finished decode.
  task t_abort_race();
    ksc_model_frame  frames[$];
    ksc_tb_ctx       ctx;
    ksc_tb_cand      cands[$];
    ksc_tb_cand      raced[$];
    placement_t      placed[$];
    int              latency = 20;
    int              rounds = arg_int("RACE_ROUNDS", 3);
    int              escaped = 0;
    string           spread = "";
    env.sb.cancel_check = 1;
    begin_test(800000);
    env.mem.rd_lat_min   = latency;
    env.mem.rd_lat_max   = latency;
    env.mem.r_gap_pct    = 0;
    env.mem.ar_ready_pct = 100;
    env.host.poll_period = 1000000;
    env.host.irq_enable  = 0;
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    env.frames("smoke", 38, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    for (int c = 0; c < 8; c++) begin
      int one[$] = '{c};
      env.pack_frames(ctx, frames[c:c], one, placed);
    end
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.stream_all(ctx);
    env.wait_cycles(6000);

    // the abort's write lands from 8 cycles before the read data to 15 cycles after it
    for (int i = 0; i < 8 * rounds; i++) begin
      int              c = i % 8;
      int              offset = i - 8;
      ksc_tb_cand      cand = cands[c];
      ksc_tb_cand      copy;
      longint unsigned ar;
      if (i >= 8) poll_abort_done(c);
      copy = env.make_cand(ctx, c, cand.desc.cce, cand.desc.al_log, cand.desc.a, cand.desc.mask, cand.frame);
      raced.push_back(copy);
      env.post(copy);
      env.host.publish(c);
      while (env.mem.rd_q[c].size() == 0) @(posedge env.sys.clk);
      ar = env.sys.cycle;
      env.wait_until_cycle(ar + longint'(latency + offset - 2));
      env.host.abort(c);
    end
    for (int c = 0; c < 8; c++) poll_abort_done(c);
    env.apb.write(A_IRQ_STATUS, 32'hF);
    env.host.enable();
    env.finish();
    foreach (raced[i]) begin
      abort_t ab = env.sb.aborts[i];
      spread = {spread, $sformatf(" %0d", int'(raced[i].fetch_cycle) - int'(ab.write_cycle))};
      if (raced[i].code != CODE_ABORTED) begin
        escaped++;
        ksc_tb_log::error($sformatf("%s returned at %0d, abort written at %0d, retired as %s", raced[i].describe(),
                                    raced[i].fetch_cycle, ab.write_cycle, code_name(raced[i].code)));
      end
    end
    ksc_tb_log::info($sformatf("abort race: %0d descriptors, %0d not ABORTED, returns at these cycles after the ABORT write:%s",
                               raced.size(), escaped, spread));
  endtask

  // A deadline that expires in the cycles around the return of a descriptor of its carrier.
  // Every such descriptor must retire as DEADLINE: one that returns after the expiry meets
  // check 7 with its region covered, and one that returns before it is a table entry far from
  // a finished decode. The AR handshake is held back so that the return falls where wanted.
  // Carrier 7 expires last and races nothing, because its expiry closes the context, after
  // which a descriptor is STALE_SLOT.
  task t_deadline_race();
    ksc_model_frame  frames[$];
    ksc_tb_cand      raced[$];
    ksc_tb_ctx       owner[$];
    int              latency = 20;
    int              rounds = arg_int("RACE_ROUNDS", 4);
    int              missed = 0;
    string           spread = "";
    env.sb.cancel_check = 1;
    begin_test(800000);
    env.mem.rd_lat_min   = latency;
    env.mem.rd_lat_max   = latency;
    env.mem.r_gap_pct    = 0;
    env.mem.ar_ready_pct = 0;
    env.frames("smoke", 38, frames);
    for (int round = 0; round < rounds; round++) begin
      ksc_tb_ctx  ctx = env.new_ctx();
      ksc_tb_cand cands[$];
      placement_t placed[$];
      for (int c = 0; c < 8; c++) ctx.deadline[c] = 4000 + 500 * c;
      ctx.deadline[7] = 9000;
      env.alloc(ctx);
      for (int c = 0; c < 8; c++) begin
        int one[$] = '{c};
        env.pack_frames(ctx, frames[(8 * round + c) % 38:(8 * round + c) % 38], one, placed);
      end
      env.make_placed(ctx, placed, cands);
      env.wait_free_ctx();
      env.commit(ctx);
      env.stream_all(ctx);
      for (int c = 0; c < 7; c++) begin
        int offset = 7 * round + c - 14;
        env.post(cands[c]);
        env.host.publish(c);
        env.wait_until_cycle(ctx.expiry(c) + longint'(offset - latency - 3));
        env.mem.ar_ready_pct = 100;
        while (env.mem.rd_q[c].size() == 0) @(posedge env.sys.clk);
        env.mem.ar_ready_pct = 0;
        raced.push_back(cands[c]);
        owner.push_back(ctx);
      end
    end
    env.mem.ar_ready_pct = 70;
    env.finish();
    foreach (raced[i]) begin
      longint unsigned expiry = owner[i].expiry(raced[i].carrier);
      spread = {spread, $sformatf(" %0d", int'(raced[i].fetch_cycle) - int'(expiry))};
      if (raced[i].code != CODE_DEADLINE) begin
        missed++;
        ksc_tb_log::error($sformatf("%s returned at %0d, carrier expired at %0d, retired as %s", raced[i].describe(),
                                    raced[i].fetch_cycle, expiry, code_name(raced[i].code)));
      end
    end
    ksc_tb_log::info($sformatf("deadline race: %0d descriptors, %0d not DEADLINE, returns at these cycles after the expiry:%s",
                               raced.size(), missed, spread));
  endtask

  // ABORT_DONE polled without the interrupt, so that the host leaves APB quiet
  task poll_abort_done(int c);
    bit [31:0]       done;
    longint unsigned limit = env.sys.cycle + 20000;
    do begin
      env.wait_cycles(20);
      env.apb.read(A_ABORT_DONE, done);
    end while (!done[c] && env.sys.cycle < limit);
    ksc_tb_log::check(done[c] == 1, $sformatf("no ABORT_DONE for carrier %0d", c));
    if (done[c]) begin
      env.apb.write(A_ABORT_DONE, 32'(1 << c));
      env.sb.abort_done(c);
    end
  endtask

  // ABORT_DONE must follow once every descriptor below the snapshot has retired
  task wait_abort_done(int c);
    bit [31:0] status;
    bit [31:0] done;
    longint unsigned limit = env.sys.cycle + 20000;
    while (!env.host.abort_done_seen[c] && env.sys.cycle < limit) env.wait_cycles(50);
    if (!env.host.abort_done_seen[c]) begin
      env.host.read_cons(c);
      env.apb.read(A_STATUS, status);
      env.apb.read(A_ABORT_DONE, done);
      ksc_tb_log::error($sformatf("no ABORT_DONE for carrier %0d 20,000 cycles after its last record (STATUS %h, ABORT_DONE %h, RING_CONS %0d of %0d)",
                                  c, status, done, env.host.cons_seen[c], env.host.prod[c]));
    end
  endtask

  // RNTI table rewritten between slots; the open slot keeps its own table
  task t_rnti_rewrite();
    ksc_model_frame frames[$];
    ksc_tb_ctx      first;
    ksc_tb_ctx      second;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     later[$];
    placement_t     placed[$];
    int             carriers[$] = '{0, 3};
    begin_test(600000);
    env.frames("smoke", 19, frames);
    first = env.new_ctx();
    env.alloc(first);
    env.pack_frames(first, frames[0:9], carriers, placed);
    env.make_placed(first, placed, cands);
    env.commit(first);
    env.post_list(cands);

    // second slot: same frames, RNTIs in other entries, and one entry now holds another value
    second = env.new_ctx();
    env.alloc(second);
    for (int c = 0; c < 8; c++) second.llr[c] = first.llr[c];
    for (int r = 0; r < 16; r++) second.rnti[r] = first.rnti[(r + 5) % 16];
    begin
      int changed = (env.rnti_index(first, frames[0].rnti) + 11) % 16;
      second.rnti[changed] = second.rnti[changed] ^ 16'h0101;
    end
    foreach (placed[i]) begin
      ksc_model_frame frame = placed[i].frame;
      later.push_back(env.make_cand(second, placed[i].carrier, placed[i].cce, env.log2(frame.al), frame.a,
                                    cands[i].desc.mask, frame));
    end
    env.commit(second);
    env.post_list(later);
    env.stream_all(first);
    env.stream_all(second);
    env.finish();
    expect_all_found(cands);
  endtask

  // A truncated stream, a packet interrupted by another first beat, then a correct slot
  task t_truncate();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_ctx      next;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     more[$];
    ksc_tb_packet   p;
    int             zero_one[$] = '{0, 1};
    placement_t     placed[$];
    begin_test(800000);
    env.frames("smoke", 38, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 40000;
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:18], zero_one, placed);
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.post_list(cands);
    p = env.packet(ctx, 0);
    p.send_beats = p.send_beats / 2;
    env.demap.send(p);
    p = env.packet(ctx, 1);
    p.send_beats = p.send_beats * 2 / 3;
    p.no_last = 1;
    env.demap.send(p);
    env.stream(ctx, 2);
    env.wait_drained("truncated slot");
    ksc_tb_log::check(env.sb.code_count[CODE_TRUNCATED] > 0, "no TRUNCATED record");
    env.wait_closed();

    next = env.new_ctx();
    env.alloc(next);
    placed.delete();
    env.pack_frames(next, frames[19:37], zero_one, placed);
    env.make_placed(next, placed, more);
    env.commit(next);
    env.post_list(more);
    env.stream_all(next);
    env.finish();
    expect_all_found(more);
  endtask

  // Stream cases of the interface specification, section 4.3, that drop beats without
  // touching the regions
  task t_stream_err();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_packet   p;
    placement_t     placed[$];
    int             carriers[$] = '{2, 5};
    begin_test(400000);
    env.frames("smoke", 19, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    env.pack_frames(ctx, frames, carriers, placed);
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.post_list(cands);

    // no open slot, then the real packets, then a second packet and an overlong one
    p = env.packet(ctx, 2);
    p.slot = ctx.slot + 100;
    env.demap.send(p);
    env.stream(ctx, 2);

    // beats without a first beat after a packet that ended with TLAST
    p = env.packet(ctx, 6);
    p.first_flag = 0;
    p.send_beats = 3;
    env.demap.send(p);
    p = env.packet(ctx, 2);
    foreach (p.beats[i]) p.beats[i] = ~p.beats[i];
    env.demap.send(p);
    p = env.packet(ctx, 5);
    p.beats = new[p.beats.size() + 5](p.beats);
    p.accept_cycle = new[p.beats.size()];
    p.send_beats = p.beats.size();
    env.demap.send(p);
    env.finish();
    expect_all_found(cands);
  endtask

  // BAD_DESCRIPTOR, STALE_SLOT and UNSUPPORTED (or a PBCH noise decode)
  task t_bad_desc();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     bad[$];
    ksc_tb_cand     cand;
    int             carriers[$] = '{1, 2};
    begin_test(400000);
    env.frames("smoke", 19, frames);
    frame_slot(frames[0:5], carriers, ctx, cands);
    env.wait_drained("valid candidates");

    cand = env.make_cand(ctx, 1, 0, 1, 40, 16'h1);
    cand.desc.dtype = 2;
    bad.push_back(cand);
    cand = env.make_cand(ctx, 1, 0, 1, 40, 16'h1);
    cand.desc.carrier = 4;
    bad.push_back(cand);
    bad.push_back(env.make_cand(ctx, 1, 0, 1, 11, 16'h1));
    bad.push_back(env.make_cand(ctx, 1, 0, 4, 141, 16'h1));
    bad.push_back(env.make_cand(ctx, 1, 0, 5, 40, 16'h1));
    bad.push_back(env.make_cand(ctx, 1, 0, 1, 40, 16'h0));
    bad.push_back(env.make_cand(ctx, 1, 0, 0, 85, 16'h1));
    bad.push_back(env.make_cand(ctx, 1, 60, 3, 40, 16'h1));
    cand = env.make_cand(ctx, 2, 0, 1, 40, 16'h1);
    cand.desc.slot = ctx.slot + 77;
    bad.push_back(cand);
    cand = env.make_cand(ctx, 2, 8, 3, 32, 16'h1);
    cand.desc.dtype   = 1;
    cand.desc.cell_id = 123;
    bad.push_back(cand);
    cand = env.make_cand(ctx, 2, 60, 3, 32, 16'h1);
    cand.desc.dtype = 1;
    bad.push_back(cand);
    bad.push_back(env.make_cand(ctx, 1, 2, 1, 12, 16'h1));
    env.post_list(bad);
    env.finish();
    ksc_tb_log::check(env.sb.code_count[CODE_BAD_DESCRIPTOR] >= 8,
                      $sformatf("%0d BAD_DESCRIPTOR records", env.sb.code_count[CODE_BAD_DESCRIPTOR]));
    ksc_tb_log::check(env.sb.code_count[CODE_STALE_SLOT] == 1,
                      $sformatf("%0d STALE_SLOT records", env.sb.code_count[CODE_STALE_SLOT]));
    if (!env.pbch_en) begin
      ksc_tb_log::check(env.sb.code_count[CODE_UNSUPPORTED] >= 1, "no UNSUPPORTED record");
    end
  endtask

  // ==========================================================================
  // Stream and register corners
  // ==========================================================================

  // One-beat packets: one ends with TLAST, one is cut by the next first beat, one is for a
  // slot that is not open and one follows a complete packet; the other regions decode
  task t_one_beat();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     good[$];
    placement_t     placed[$];
    ksc_tb_packet   p;
    int             cut = 0;
    begin_test(400000);
    env.frames("smoke", 38, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 60000;
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:23], all_carriers, placed);
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.post_list(cands);

    p = env.packet(ctx, 0);
    p.send_beats = 1;
    env.demap.send(p);
    p = env.packet(ctx, 1);
    p.send_beats = 1;
    p.no_last    = 1;
    env.demap.send(p);
    p = env.packet(ctx, 2);
    p.slot       = ctx.slot + 50;
    p.send_beats = 1;
    env.demap.send(p);
    for (int c = 2; c < 8; c++) begin
      env.stream(ctx, c);
      if (c == 3) begin
        p = env.packet(ctx, 3);
        p.send_beats = 1;
        env.demap.send(p);
      end
    end
    env.finish();
    foreach (cands[i]) begin
      if (cands[i].carrier < 2) begin
        cut++;
        ksc_tb_log::check(cands[i].code == CODE_TRUNCATED, $sformatf("candidate in a one-beat region retired as %s: %s",
                                                                    code_name(cands[i].code), cands[i].describe()));
      end else begin
        good.push_back(cands[i]);
      end
    end
    ksc_tb_log::check(cut > 0, "no candidate in a one-beat region");
    expect_all_found(good);
  endtask

  // COMMIT of the next slot while the demapper streams the current one
  task t_commit_stream();
    ksc_model_frame  frames[$];
    ksc_tb_ctx       first;
    ksc_tb_ctx       second;
    ksc_tb_cand      cands[$];
    ksc_tb_cand      later[$];
    placement_t      placed[$];
    ksc_tb_packet    streaming;
    int              waited = 0;
    bit              mid_packet = 0;
    begin_test(600000);
    env.frames("smoke", 38, frames);
    first = env.new_ctx();
    env.alloc(first);
    env.pack_frames(first, frames[0:18], all_carriers, placed);
    env.make_placed(first, placed, cands);
    env.commit(first);
    env.post_list(cands);
    env.stream_all(first);

    second = env.new_ctx();
    env.alloc(second);
    placed.delete();
    env.pack_frames(second, frames[19:37], all_carriers, placed);
    env.make_placed(second, placed, later);
    while (!(env.demap.current != null && env.demap.current.carrier == 3) && waited < 100000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(40);
    streaming = env.demap.current;
    env.commit(second);
    env.post_list(later);
    env.stream_all(second);
    env.finish();
    if (streaming != null) begin
      mid_packet = streaming.accept_cycle[0] < second.commit_cycle &&
               streaming.accept_cycle[streaming.send_beats-1] > second.commit_cycle;
    end
    ksc_tb_log::check(mid_packet, "the COMMIT did not fall inside a packet of the first slot");
    expect_all_found(cands);
    expect_all_found(later);
  endtask

  // Finished results wait on a full result ring for longer than the core's 16-bit
  // res_cycles count, then retire
  task t_res_hold();
    ksc_model_frame  frames[$];
    ksc_tb_ctx       ctx;
    ksc_tb_cand      cands[$];
    longint unsigned full_at;
    int              hold = arg_int("HOLD", 70000);
    int              held;
    bit [31:0]       value;
    begin_test(600000, -1, 2);
    env.frames("smoke", 19, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 200000;
    env.host.consume_en = 0;
    frame_slot(frames, all_carriers, ctx, cands);
    while (env.sb.records < 4 && env.sys.cycle < 100000) env.wait_cycles(10);
    full_at = env.sys.cycle;
    env.wait_cycles(hold);
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[1] == 1, $sformatf("STATUS.RES_FULL is 0 with the result ring full (%h)", value));
    ksc_tb_log::check(env.sb.records == 4, $sformatf("%0d records written to a ring of 4 that the host left full",
                                                     env.sb.records));
    held = 0;
    foreach (cands[i]) if (cands[i].writes == 0) held++;
    ksc_tb_log::info($sformatf("%0d descriptors held for %0d cycles behind a full result ring", held,
                               env.sys.cycle - full_at));
    ksc_tb_log::check(held >= 2 * env.num_cores, "too few results waited behind the full ring");
    env.host.consume_en = 1;
    env.finish();
    expect_all_found(cands);
  endtask

  // Channel LLRs of -128, which must clamp to -31 like any value below it
  task t_llr_min();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    placement_t     placed[$];
    begin_test(400000);
    env.frames("smoke", 38, frames);
    foreach (frames[i]) begin
      foreach (frames[i].llr[m]) begin
        if (frames[i].llr[m] < 0) frames[i].llr[m] = -128;
        else if (i % 2 == 1) frames[i].llr[m] = 127;
      end
    end
    ctx = env.new_ctx();
    ctx.et_en = 0;
    env.alloc(ctx);
    for (int c = 0; c < 8; c++) begin
      for (int m = 0; m < ctx.llr[c].size(); m++) if (chance(20)) ctx.llr[c][m] = -128;
    end
    env.pack_frames(ctx, frames[0:29], all_carriers, placed);
    env.make_placed(ctx, placed, cands);

    // every LLR of carrier 7's last 8 CCEs is -128
    for (int m = 56 * LLRS_PER_CCE; m < 64 * LLRS_PER_CCE; m++) ctx.llr[7][m] = -128;
    cands.push_back(env.make_cand(ctx, 7, 56, 3, 40, 16'h00FF));
    cands.push_back(env.make_cand(ctx, 7, 60, 2, 12, 16'hFF00));
    env.commit(ctx);
    env.post_list(cands);
    env.stream_all(ctx);
    env.finish();
    expect_all_found(cands);
  endtask

  // RESULT by COAL_TIMER, once with a short timer and once at its largest value. At the
  // largest value the reduced run checks that no RESULT comes in the first +COAL_WINDOW
  // cycles, and +COAL_FULL=1 waits the 16,777,215 cycles for it.
  task t_coal_timer();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    placement_t     placed[$];
    bit [31:0]      value;
    int             one[$] = '{1};
    int             timers[2];
    begin_test(20000000);
    timers[0] = arg_int("COAL_SHORT", 700);
    timers[1] = 32'h00FF_FFFF;
    env.apb.write(A_COAL_TIMER, 32'hFFFF_FFFF);
    check_reset(A_COAL_TIMER, 32'h00FF_FFFF, "COAL_TIMER after writing all ones");
    env.apb.write(A_COAL_COUNT, 32'h0000_01FF);
    check_reset(A_COAL_COUNT, 32'h0000_00FF, "COAL_COUNT after writing 1FF");
    env.frames("smoke", 19, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 18000000;
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:7], one, placed);
    env.make_placed(ctx, placed, cands);
    env.commit(ctx);
    env.stream(ctx, 1);

    // the host stops, so that only the timer raises RESULT and nothing clears it
    env.host.stop();
    env.host.irq_enable = 32'h1;
    env.apb.write(A_IRQ_ENABLE, 32'h1);
    foreach (timers[t]) begin
      ksc_tb_cand      batch[$];
      int              first_record = env.sb.records;
      longint unsigned first_b;
      longint unsigned rise;
      longint unsigned limit;
      env.apb.write(A_COAL_TIMER, 32'(timers[t]));
      env.apb.write(A_IRQ_STATUS, 32'hF);
      for (int i = 4 * t; i < 4 * t + 4; i++) batch.push_back(cands[i]);
      env.post_list(batch);
      while (env.sb.records == first_record) env.wait_cycles(1);
      first_b = env.sb.b_cycles[first_record];
      limit   = first_b + longint'(timers[t]) + 64;
      if (t == 1 && !arg_int("COAL_FULL", 0)) limit = first_b + longint'(arg_int("COAL_WINDOW", 300000));
      while (env.sys.irq !== 1'b1 && env.sys.cycle < limit) @(posedge env.sys.clk);
      rise = env.sys.cycle;
      if (t == 1 && !arg_int("COAL_FULL", 0)) begin
        ksc_tb_log::info($sformatf("COAL_TIMER %0d: %0d records, no RESULT in the %0d cycles after the first completion (reduced run)",
                                   timers[t], env.sb.records - first_record, rise - first_b));
        ksc_tb_log::check(env.sys.irq !== 1'b1, $sformatf("RESULT %0d cycles after the first completion with COAL_TIMER %0d",
                                                        rise - first_b, timers[t]));
        break;
      end
      ksc_tb_log::info($sformatf("COAL_TIMER %0d: first record completed at %0d, irq at %0d (%0d cycles), %0d records",
                                 timers[t], first_b, rise, rise - first_b, env.sb.records - first_record));
      ksc_tb_log::check(env.sys.irq === 1'b1 && rise >= first_b + longint'(timers[t]) &&
                        rise <= first_b + longint'(timers[t]) + 3,
                        $sformatf("RESULT by COAL_TIMER %0d: irq at %0d cycles after the first completion", timers[t],
                                  rise - first_b));
      env.apb.read(A_IRQ_STATUS, value);
      ksc_tb_log::check(value[IRQ_RESULT] == 1, $sformatf("IRQ_STATUS %h without RESULT", value));

      // the next timer must start from the next batch, not from a late record of this one
      while (env.sb.records < first_record + batch.size()) env.wait_cycles(1);
      if (t == 0) env.wait_cycles(timers[0] + 100);
    end
    env.apb.write(A_IRQ_STATUS, 32'hF);
    env.apb.write(A_COAL_COUNT, 32'h1);
    env.host.enable();
    env.host.start();
    env.finish();
    expect_all_found(cands);
  endtask

  // Records stalled on a full result ring meet aborts, deadlines and truncations. Carrier 1 is
  // aborted while its results wait and then expires. Carrier 2, without soft bits, expires and
  // is then aborted. Carrier 3 is aborted before a short packet truncates it. Carrier 4 expires
  // with its packet half written, is aborted, and is then truncated by the next first beat.
  task t_abort_stalled();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     bad;
    placement_t     placed[$];
    ksc_tb_packet   p;
    int             zero_one[$] = '{0, 1};
    int             later[$] = '{2, 3, 4};
    int             codes[16];
    env.sb.cancel_check = 1;
    begin_test(600000, -1, 2);
    env.frames("smoke", 38, frames);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 30000;
    ctx.deadline[1] = 15000;
    ctx.deadline[2] = 12000;
    ctx.deadline[4] = 12000;
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:13], zero_one, placed);
    env.pack_frames(ctx, frames[14:28], later, placed);
    env.make_placed(ctx, placed, cands);

    for (int i = 0; i < 4; i++) cands.push_back(env.make_cand(ctx, 4, 40 + 4 * i, 2, 20 + i, 16'h0003, null));

    env.commit(ctx);
    env.host.consume_en = 0;
    env.post_list(cands);
    env.stream(ctx, 0);
    env.stream(ctx, 1);
    while (env.sb.records < 4 && env.sys.cycle < 100000) env.wait_cycles(10);

    // descriptor checks decided before the abort of their carrier, whose records wait too
    begin
      ksc_tb_cand checked[$];
      bad = env.make_cand(ctx, 3, 0, 1, 11, 16'h1);
      checked.push_back(bad);
      bad = env.make_cand(ctx, 3, 0, 1, 40, 16'h1);
      bad.desc.slot = ctx.slot + 9;
      checked.push_back(bad);
      bad = env.make_cand(ctx, 3, 8, 3, 32, 16'h1);
      bad.desc.dtype = 1;
      bad.desc.lmax  = 1;
      checked.push_back(bad);
      env.post_list(checked);
      cands = {cands, checked};
    end
    env.wait_cycles(3000);
    env.sb.cg_event.sample(7);
    env.host.abort(1);
    env.host.abort(3);
    env.wait_cycles(200);
    p = env.packet(ctx, 3);
    p.send_beats = p.send_beats / 3;
    env.demap.send(p);
    p = env.packet(ctx, 4);
    p.send_beats = p.send_beats / 2;
    p.no_last    = 1;
    env.demap.send(p);
    env.wait_until_cycle(ctx.expiry(2) + 1000);
    env.host.abort(2);
    env.host.abort(4);
    env.wait_cycles(1000);
    p = env.packet(ctx, 5);
    p.slot       = ctx.slot + 60;
    p.send_beats = 1;
    env.demap.send(p);
    env.wait_until_cycle(ctx.expiry(1) + 1000);
    ksc_tb_log::check(env.sb.records <= 4, $sformatf("%0d records written to a ring of 4 that the host left full",
                                                     env.sb.records));
    env.host.consume_en = 1;
    env.wait_drained("stalled records");
    for (int c = 1; c <= 4; c++) wait_abort_done(c);
    env.finish();
    for (int c = 1; c <= 4; c++) begin
      string text = "";
      foreach (codes[i]) codes[i] = 0;
      foreach (cands[i]) if (cands[i].carrier == c) codes[cands[i].code]++;
      foreach (codes[i]) if (codes[i] != 0) text = {text, $sformatf(" %s %0d", code_name(i), codes[i])};
      ksc_tb_log::info($sformatf("carrier %0d:%s", c, text));
      case (c)
        1: ksc_tb_log::check(codes[CODE_ABORTED] > 0, "no result of carrier 1 that waited on the full ring was aborted");
        2: ksc_tb_log::check(codes[CODE_UNDERRUN] > 0, "no UNDERRUN on carrier 2");
        3: ksc_tb_log::check(codes[CODE_ABORTED] > 0, "no ABORTED on carrier 3");
        default: ksc_tb_log::check(codes[CODE_DEADLINE] > 0 && codes[CODE_UNDERRUN] > 0,
                                   "carrier 4 did not retire both DEADLINE and UNDERRUN");
      endcase
    end
  endtask

  // A demapper that never pauses streams two slots back to back. Candidates whose region is
  // complete must decode while the stream still writes their bank, so every slot must have
  // records written before its own stream ends.
  task t_gapless();
    ksc_model_frame frames[$];
    ksc_tb_ctx      slots[2];
    ksc_tb_cand     cands[2][$];
    placement_t     placed[$];
    ksc_tb_packet   last[2];
    begin_test(600000);
    env.demap.gapless = 1;
    env.frames("smoke", 38, frames);
    foreach (slots[x]) begin
      slots[x] = env.new_ctx();
      env.alloc(slots[x]);
      placed.delete();
      if (x == 0) env.pack_frames(slots[x], frames[0:18], all_carriers, placed);
      else env.pack_frames(slots[x], frames[19:37], all_carriers, placed);
      env.make_placed(slots[x], placed, cands[x]);
      env.commit(slots[x]);
      env.post_list(cands[x]);
    end
    foreach (slots[x]) begin
      env.stream_all(slots[x]);
      last[x] = env.demap.queue[$];
    end
    env.finish();
    foreach (slots[x]) begin
      longint unsigned stream_end = last[x].accept_cycle[last[x].send_beats-1];
      int              early = 0;
      int              ready = 0;
      for (int i = 0; i < cands[x].size(); i++) begin
        ksc_tb_cand      cand = cands[x][i];
        longint unsigned cov = slots[x].covered(cand.carrier, LLRS_PER_CCE * cand.desc.cce,
                                                LLRS_PER_CCE << cand.desc.al_log);
        if (cov + 1000 < stream_end) ready++;
        if (env.sb.aw_cycle_of(cand) < stream_end) early++;
      end
      ksc_tb_log::info($sformatf("slot %0d: stream of its bank ends at %0d, %0d candidates complete 1,000 cycles before that, %0d records written before it",
                                 slots[x].slot, stream_end, ready, early));
      ksc_tb_log::check(ready == 0 || early > 0,
                        $sformatf("slot %0d: no record before the gapless stream of its bank ended", slots[x].slot));
    end
    ksc_tb_log::info($sformatf("gapless stream: %0d beats, TREADY low in %0d cycles with TVALID high",
                               env.demap.beats_sent, env.demap.stalls));
    foreach (slots[x]) expect_all_found(cands[x]);
  endtask

  // ==========================================================================
  // Use cases
  // ==========================================================================

  // Use case 1: 8 carriers, 384 candidates of N = 512 at the 1% BLER point, 4 RNTIs
  // each, early termination off; cycles from the first descriptor fetch to the last record
  task t_uc1();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    placement_t     placed[$];
    int             total = arg_int("CANDS", 384);
    int             per_carrier = (total + 7) / 8;
    int             bound = 150000;
    longint unsigned cycles;
    begin_test(2000000);
    env.frames("uc1", 384, frames);
    if (arg_int("UC1_UCI", 0) != 0) begin
      env.uci = 1;
      env.host.setup_payload(env.pay_base);
    end
    ctx = env.new_ctx();
    ctx.et_en   = 0;
    ctx.gate_en = arg_int("UC1_GATE", 0);
    env.alloc(ctx);

    // per carrier 64 CCEs: one AL16, two AL8 and four AL4 codewords in place, and blind
    // candidates of the other payload sizes over the same positions
    for (int c = 0; c < 8; c++) begin
      int             one[$] = '{c};
      ksc_model_frame chosen[$];
      int             want[7] = '{16, 8, 8, 4, 4, 4, 4};
      foreach (want[w]) begin
        foreach (frames[i]) begin
          if (frames[i].al == want[w] && frames[i].index % 8 == c && !(frames[i] inside {chosen})) begin
            chosen.push_back(frames[i]);
            break;
          end
        end
      end
      env.pack_frames(ctx, chosen, one, placed);
    end
    env.make_placed(ctx, placed, cands);
    begin
      int sizes[7] = '{12, 24, 40, 57, 70, 99, 140};
      int index = 0;
      for (int c = 0; c < 8; c++) begin
        int made = 0;
        foreach (cands[i]) if (cands[i].carrier == c) made++;
        while (made < per_carrier && cands.size() < total) begin
          int al_log = 2 + (index % 3);
          int al = 1 << al_log;
          int cce = (index * al) % 64;
          int a = sizes[index % 7];
          if (a + 24 <= 108 * al) begin
            cands.push_back(env.make_cand(ctx, c, cce, al_log, a, 16'(15 << (4 * (index % 4))), null));
            made++;
          end
          index++;
        end
      end
    end
    // UCIs over the noise of CCEs 48 to 63 of the first carriers, when asked for
    begin
      int           sizes[8] = '{200, 500, 80, 15, 700, 1000, 300, 19};
      ksc_model_rng rng = new(longint'(env.seed) + 101);
      for (int c = 0; c < arg_int("UC1_UCI", 0) && c < 8; c++) begin
        ksc_tb_cand uci = env.make_uci(ctx, c, 324, sizes[c], 1728);
        env.place_uci(ctx, uci, rng, uci_es_n0(6.0, sizes[c], 1728));
        cands.push_back(uci);
      end
    end
    // blind candidates that hit a codeword with its own size are treated as such
    foreach (cands[i]) begin
      if (cands[i].frame != null || cands[i].desc.dtype != 0) continue;
      foreach (placed[j]) begin
        if (placed[j].carrier == cands[i].carrier && placed[j].cce == cands[i].desc.cce &&
            placed[j].frame.al == (1 << cands[i].desc.al_log) && placed[j].frame.a == cands[i].desc.a)
          cands[i].frame = placed[j].frame;
      end
    end
    env.commit(ctx);
    env.stream_all(ctx);
    env.post_list(cands);
    env.finish();
    cycles = env.mem.last_b_cycle - env.mem.first_ar_cycle;
    ksc_tb_log::info($sformatf("use case 1: %0d candidates at L = %0d, %0d cores, %0d cycles from the first descriptor fetch to the last record (bound %0d)",
                               cands.size(), (env.list_default == 1) ? 16 : 8, env.num_cores, cycles, bound));
    ksc_tb_log::info($sformatf("use case 1: %0d codewords, %0d found", env.sb.dci_expected, env.sb.dci_true));
    if (arg_int("UC1_UCI", 0) != 0) begin
      ksc_tb_log::info("use case 1 ran with UCIs added to its load, so the bound is not checked");
    end else if (env.list_default == 1 && env.num_cores == 1) begin
      ksc_tb_log::info("use case 1 at L = 16 on one core is measured, not bounded");
    end else if (cands.size() == 384) begin
      ksc_tb_log::check(cycles <= bound, $sformatf("use case 1 took %0d cycles, above the specification's %0d",
                                                   cycles, bound));
    end else begin
      ksc_tb_log::info("use case 1 ran below the full 384 candidates, so the bound is not checked");
    end
  endtask

  // Reduced use case 3: RTL block errors against py3gpp nrPolarDecode and against the
  // model's floating-point L = 8 decoder on the same frames
  task t_uc3();
    ksc_model_frame frames[$];
    ksc_tb_cand     all[$];
    int             count = arg_int("FRAMES", 192);
    string          set_name = arg_str("UC3_SET", "uc3_mid");
    int             rtl_errors;
    int             float_errors = 0;
    int             py_errors = 0;
    int             py_decoded = 0;
    int             rtl_on_py = 0;
    int             list_size = (env.list_default == 1) ? 16 : 8;
    int             float8_errors = 0;
    int             fixed8_errors = 0;
    ksc_model_scl   float_scl = new;
    begin_test(4000000);
    env.frames(set_name, count, frames);
    frame_slots(frames, 1, arg_int("UC3_GATE", 0), all);
    env.finish();
    rtl_errors = env.sb.block_error_frames.size();

    // floating-point list decoder of the model at the run's list size
    foreach (frames[i]) if (model_error(float_scl, frames[i], 0, list_size)) float_errors++;

    // the same frames at L = 8 beside an L = 16 run
    if (list_size == 16) begin
      foreach (frames[i]) begin
        if (model_error(float_scl, frames[i], 0, 8)) float8_errors++;
        if (model_error(float_scl, frames[i], 1, 8)) fixed8_errors++;
      end
    end

    // py3gpp nrPolarDecode, per frame
    begin
      string path = env.frame_file(set_name, count);
      string out  = {path, ".py3gpp"};
      int    fd;
      string token;
      int    index;
      // written under a temporary name first, because the reduced builds run this test in parallel
      void'($system($sformatf("%s dv/stim/ref_decode.py %s --out %s.$$ && mv %s.$$ %s", arg_str("PYTHON", "python3"), path, out, out, out)));
      fd = $fopen(out, "r");
      if (fd == 0) begin
        ksc_tb_log::error($sformatf("py3gpp results %s missing", out));
      end else begin
        while ($fscanf(fd, "%s", token) == 1) begin
          string status;
          if (token[0] == "#") begin
            void'($fgets(token, fd));
            continue;
          end
          index = token.atoi();
          if ($fscanf(fd, "%s", status) != 1) break;
          if (status == "error") py_errors++;
          if (status != "skip") begin
            py_decoded++;
            foreach (env.sb.block_error_frames[e]) if (env.sb.block_error_frames[e] == index) rtl_on_py++;
          end
        end
        $fclose(fd);
      end
    end
    ksc_tb_log::info($sformatf("use case 3 (%s, %0d frames): block errors RTL %0d, model floating-point L = %0d %0d",
                               set_name, count, rtl_errors, list_size, float_errors));
    if (list_size == 16) begin
      ksc_tb_log::info($sformatf("use case 3 (%s, %0d frames): block errors L = 8 / L = 16: model fixed point %0d / RTL %0d, model floating point %0d / %0d",
                                 set_name, count, fixed8_errors, rtl_errors, float8_errors, float_errors));
    end
    ksc_tb_log::info($sformatf("use case 3 (%s, %0d frames that py3gpp decodes): block errors RTL %0d, py3gpp nrPolarDecode %0d",
                               set_name, py_decoded, rtl_on_py, py_errors));
    ksc_tb_log::check(env.sb.dci_expected == count, $sformatf("%0d frames decoded, expected %0d", env.sb.dci_expected, count));
    ksc_tb_log::check(py_decoded > 0, "py3gpp decoded no frame");

    // use case 3: the floating-point decoder of the same list size is the reference, because
    // nrPolarDecode ignores its list size. The gate's errors have a budget of their own,
    // checked below.
    if (!arg_int("UC3_GATE", 0)) begin
      ksc_tb_log::check(real'(rtl_errors) <= 1.25 * real'(float_errors) + 3.0,
                        $sformatf("RTL block errors %0d above 1.25 x %0d + 3 of the floating-point L = %0d decoder",
                                  rtl_errors, float_errors, list_size));
    end

    // use case 3: a gate reject adds a block error where the ungated decode finds the DCI
    if (arg_int("UC3_GATE", 0)) begin
      int        rejected = 0;
      int        added = 0;
      ksc_tb_scl ungated = new;
      foreach (all[i]) begin
        if (all[i].code == CODE_GATE_REJECT && should_find(all[i])) begin
          ksc_model_code code = new(all[i].frame.a, all[i].frame.e);
          int            llr[];
          real           chan[];
          bit            bits[];
          bit            ok;
          rejected++;
          llr = new[all[i].frame.e];
          foreach (llr[m]) llr[m] = all[i].frame.llr[m];
          code.recover_fixed(llr, chan);
          ungated.list_size     = all[i].desc.list_size();
          ungated.et_en         = 1;
          ungated.gate_on       = 0;
          ungated.group_mask    = 16'h1;
          ungated.rnti_table[0] = all[i].frame.rnti;
          ungated.decode_gated(code, chan);
          ok = ungated.result[0].found;
          if (ok) begin
            ungated.payload(ungated.result[0].path, bits);
            foreach (bits[b]) if (bits[b] != all[i].frame.payload[b]) ok = 0;
          end
          if (ok) added++;
        end
      end
      ksc_tb_log::info($sformatf("use case 3 (%s): the gate rejected %0d transmitted DCIs, %0d of which decode without it",
                                 set_name, rejected, added));
      ksc_tb_log::check(env.gate_en && added <= 5, $sformatf("the gate added %0d block errors, above the specification's 5",
                                                             added));
    end
  endtask

  // Pure-noise candidates: at most one false DCI, every one listed. A candidate counts as ended
  // early only when its decode stopped at a boundary before the walk's last one, which the
  // model's gated walk decides; the scoreboard has already matched every GATE_REJECT and
  // CRC_EARLY_STOP against the model.
  task t_noise();
    ksc_model_frame frames[$];
    ksc_tb_cand     cands[$];
    int             count = arg_int("FRAMES", 48);
    bit             et_en = arg_int("NOISE_ET", 0);
    bit             gate_en = arg_int("NOISE_GATE", 1);
    int             ended[5];
    int             total[5];
    int             ended_all = 0;
    int             ended_metric = 0;
    int             stopped_last = 0;
    ksc_tb_scl      scl = new;
    begin_test(count * 10000 + 2000000);
    env.frames("noise", count, frames);
    frame_slots(frames, et_en, gate_en, cands);
    env.finish();

    foreach (cands[i]) begin
      int al_log = cands[i].desc.al_log;
      total[al_log]++;
      if (cands[i].code == CODE_CRC_EARLY_STOP || cands[i].code == CODE_GATE_REJECT) begin
        ksc_model_code code = new(cands[i].frame.a, cands[i].frame.e);
        ksc_tb_ctx     ctx;
        int            llr[];
        real           chan[];
        foreach (env.sb.ctxs[c]) if (env.sb.ctxs[c].slot == cands[i].desc.slot) ctx = env.sb.ctxs[c];
        llr = new[cands[i].frame.e];
        foreach (llr[m]) llr[m] = cands[i].frame.llr[m];
        code.recover_fixed(llr, chan);
        scl.list_size  = cands[i].desc.list_size();
        scl.et_en      = et_en;
        scl.gate_on    = env.gate_en && gate_en;
        scl.gate_al    = ctx.gate_al;
        scl.al_log     = al_log;
        scl.group_mask = cands[i].desc.mask;
        foreach (scl.rnti_table[r]) scl.rnti_table[r] = ctx.rnti[r];
        scl.decode_gated(code, chan);
        if (scl.before_last) begin
          ended[al_log]++;
          ended_all++;
          if (scl.status == ksc_pkg::DEC_GATE && scl.by_metric) ended_metric++;
        end else begin
          stopped_last++;
        end
      end
    end
    ksc_tb_log::info($sformatf("noise: %0d candidates, %0d ended before the last leaf, %0d stopped at the last boundary, %0d false DCIs",
                               cands.size(), ended_all, stopped_last, env.sb.dci_false));
    ksc_tb_log::info($sformatf("noise: %0d ended by the gate's metric term, the rest by a failed CRC on every path",
                               ended_metric));
    foreach (total[a]) begin
      if (total[a] > 0) begin
        ksc_tb_log::info($sformatf("noise: AL%0d ended %0d of %0d before the last leaf (%0d%%)", 1 << a, ended[a], total[a],
                                   100 * ended[a] / total[a]));
      end
    end
    ksc_tb_log::check(env.sb.dci_false <= 1, $sformatf("%0d false DCIs on noise", env.sb.dci_false));

    // use case 2: the gate alone ends at least 90% of noise candidates before the last leaf
    if (env.gate_en && gate_en && !et_en) begin
      ksc_tb_log::info($sformatf("noise: the gate ended %0d of %0d before the last leaf (%0d%%), target 90%%", ended_all,
                                 cands.size(), 100 * ended_all / cands.size()));
      ksc_tb_log::check(10 * ended_all >= 9 * cands.size(),
                        $sformatf("the gate ended %0d of %0d noise candidates before the last leaf, below the specification's 90%%",
                                  ended_all, cands.size()));
    end
  endtask

  // Reliability gate with low thresholds, so that it ends noise and some codewords at
  // different boundaries; the outcome is checked bit-exactly
  task t_gate();
    ksc_model_frame noise[$];
    ksc_model_frame codewords[$];
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    begin_test(600000);
    env.frames("noise", 24, noise);
    env.frames("uc1", 24, codewords);
    frames = {noise, codewords};
    ctx = env.new_ctx();
    ctx.et_en      = 0;
    ctx.gate_en    = 1;
    // with +GATE_PER_AL=1 the settings differ per aggregation level, so that a decode under
    // another level's settings is found
    foreach (ctx.gate_al[a]) begin
      int step = arg_int("GATE_PER_AL", 0) ? a : 0;
      ctx.gate_al[a].base   = 16'(arg_int("GATE_BASE", 8000) * (4 - step) / 4 + 500 * step);
      ctx.gate_al[a].slope  = 16'(arg_int("GATE_SLOPE", 0) + 512 * step);
      ctx.gate_al[a].curve  = 16'(arg_int("GATE_CURVE", 0) + 1024 * step);
      ctx.gate_al[a].origin = 9'(arg_int("GATE_ORIGIN", 0) + 40 * step);
    end
    frame_slot(frames, all_carriers, ctx, cands);
    env.finish();
    ksc_tb_log::info($sformatf("gate: %0d GATE_REJECT of %0d, %0d checked against the model's gate",
                               env.sb.code_count[CODE_GATE_REJECT], cands.size(), env.sb.gate_checked));
    if (env.gate_en) begin
      ksc_tb_log::check(env.sb.code_count[CODE_GATE_REJECT] > 0, "the gate ended no decode");
    end else begin
      ksc_tb_log::check(env.sb.code_count[CODE_GATE_REJECT] == 0, "GATE_REJECT in a build without the gate");
    end
  endtask

  // ==========================================================================
  // PBCH
  // ==========================================================================

  // Use case 5: nrBCH codewords from py3gpp beside DCI candidates, in pairs of slots. The
  // first slot of a pair has early termination on and a gate threshold near zero, which would
  // end any gated decode whose best metric is not zero. The second has both off.
  task t_pbch();
    ksc_tb_mib_frame mibs[$];
    ksc_model_frame  dci[$];
    ksc_tb_cand      all[$];
    int              count = arg_int("FRAMES", 24);
    int              decodes = 0;
    int              early = 0;
    begin_test(800000);
    env.frames("smoke", 19, dci);
    env.mib_frames("pbch", count, mibs);
    for (int first = 0; first < count; first += 24) begin
      for (int s = 0; s < 2; s++) begin
        ksc_tb_mib_frame chosen[$];
        ksc_model_frame  beside[$];
        ksc_tb_ctx       ctx;
        ksc_tb_cand      cands[$];
        for (int i = first + s; i < first + 24 && i < count; i += 2) chosen.push_back(mibs[i]);
        if (chosen.size() == 0) continue;
        for (int j = 0; j < 5; j++) beside.push_back(dci[(first / 2 + 5 * s + j) % dci.size()]);
        ctx            = env.new_ctx();
        ctx.et_en      = (s == 0);
        ctx.gate_en    = (s == 0);
        ctx.gate_al    = '0;
        for (int c = 0; c < 8; c++) ctx.deadline[c] = arg_int("SLOT_DEADLINE", 60000);
        pbch_slot(ctx, chosen, beside, cands);
        env.wait_free_ctx();
        env.commit(ctx);
        env.post_list(cands);
        env.stream_all(ctx);
        all = {all, cands};
      end
    end
    env.finish();

    // one decode per DCI key (every key here is distinct) and per PBCH descriptor, and the
    // early-terminated ones among them
    foreach (all[i]) begin
      if (is_decode(all[i].code)) decodes++;
      if (all[i].code == CODE_CRC_EARLY_STOP || (all[i].code == CODE_MIB_CRC_FAIL && all[i].early)) early++;
    end
    env.check_counter(1, decodes, "CNT_DECODE");
    env.check_counter(4, early, "CNT_EARLY");
    if (env.pbch_en) begin
      pbch_verdict(all, mibs);
    end else begin
      int valid = 0;
      int unsupported = 0;
      foreach (all[i]) begin
        if (all[i].desc.dtype != 1 || all[i].desc.lmax == 3) continue;
        valid++;
        if (all[i].code == CODE_UNSUPPORTED) unsupported++;
      end
      ksc_tb_log::info($sformatf("PBCH descriptors without the PBCH path: %0d of %0d UNSUPPORTED", unsupported,
                                 valid));
      ksc_tb_log::check(valid > 0 && unsupported == valid,
                        $sformatf("%0d of %0d valid PBCH descriptors retired as UNSUPPORTED", unsupported, valid));
    end
  endtask

  // PBCH frames at random offsets on carriers 0 to 5 after the DCI frames on carriers 0, 2, 4
  // and 6. The first two frames get a second descriptor with the same key, for L_max 4 and 8
  // under the other code, which descrambles alike. Carrier 6 has one PBCH descriptor on filler
  // noise. Carrier 7 holds the first frame again in its last 8 CCEs, one descriptor past that
  // and one with LMAX 3.
  function void pbch_slot(ksc_tb_ctx ctx, ksc_tb_mib_frame frames[$], ksc_model_frame dci[$],
                          ref ksc_tb_cand cands[$]);
    placement_t placed[$];
    int         dci_carriers[$] = '{0, 2, 4, 6};
    int         turn = 0;
    int         last = ctx.region_size[7] - 8;
    env.alloc(ctx);
    env.pack_frames(ctx, dci, dci_carriers, placed);
    env.make_placed(ctx, placed, cands);
    foreach (frames[i]) begin
      ksc_tb_mib_frame frame = frames[i];
      int              c = -1;
      int              offset = 0;
      for (int tries = 0; tries < 6 && c < 0; tries++) begin
        int candidate = (turn + tries) % 6;
        offset = ctx.pack_cce[candidate] + rand_range(0, 3);
        if (offset + 8 <= ctx.region_size[candidate]) c = candidate;
      end
      turn++;
      if (c < 0) begin
        ksc_tb_log::error($sformatf("no room for PBCH frame %0d", frame.index));
        continue;
      end
      env.place(ctx, c, offset, frame);
      ctx.pack_cce[c] = offset + 8;
      cands.push_back(env.make_pbch(ctx, c, offset, frame, frame.lmax));
      if (i < 2) cands.push_back(env.make_pbch(ctx, c, offset, frame, (frame.lmax == 2) ? 2 : 1 - frame.lmax));
    end
    cands.push_back(env.make_pbch(ctx, 6, ctx.pack_cce[6] + 1, null, rand_range(0, 2)));
    env.place(ctx, 7, last, frames[0]);
    cands.push_back(env.make_pbch(ctx, 7, last, frames[0], frames[0].lmax));
    cands.push_back(env.make_pbch(ctx, 7, last + 1, null, 0));
    cands.push_back(env.make_pbch(ctx, 7, last, frames[0], 3));
  endfunction

  // Every MIB_FOUND must carry py3gpp's MIB (the scoreboard compares it), and every
  // MIB_CRC_FAIL needs a reason: py3gpp nrBCHDecode or the model's floating-point L = 8
  // decoder also fails, or Es/N0 is below the L = 8 1% point
  function void pbch_verdict(ksc_tb_cand all[$], ksc_tb_mib_frame mibs[$]);
    ksc_model_scl float_scl = new;
    bit           float_ok[int];
    real          low_snr = arg_str("PBCH_LOW_SNR", "-10.8").atoreal();
    int           posted = 0;
    int           found = 0;
    int           matched = 0;
    int           failed = 0;
    int           explained = 0;
    int           beyond_py3gpp = 0;
    int           ungated = 0;
    int           early = 0;
    int           py3gpp_fails = 0;
    int           float_fails = 0;

    float_scl.fixed_point = 0;
    float_scl.et_en       = 0;
    float_scl.group_mask  = 16'h0001;
    foreach (mibs[i]) begin
      ksc_model_code code = new(ksc_pkg::PBCH_A, ksc_pkg::PBCH_E, 1);
      real           llr[];
      real           chan[];
      bit            bits[];
      bit            ok = 0;
      llr = new[mibs[i].e];
      foreach (llr[m]) llr[m] = real'(mibs[i].llr[m]);
      code.recover_float(llr, chan);
      float_scl.decode(code, chan);
      if (float_scl.result[0].found) begin
        float_scl.payload(float_scl.result[0].path, bits);
        ok = 1;
        foreach (bits[b]) if (bits[b] != mibs[i].payload[b]) ok = 0;
      end
      float_ok[mibs[i].index] = ok;
      if (!ok) float_fails++;
      if (!mibs[i].reference_ok) py3gpp_fails++;
    end

    foreach (all[i]) begin
      ksc_tb_mib_frame frame;
      ksc_tb_cand      cand = all[i];
      string           reasons = "";
      if (cand.desc.dtype == 1 && cand.code == CODE_MIB_CRC_FAIL && cand.early) early++;
      if (cand.desc.dtype != 1 || !$cast(frame, cand.frame) || frame == null) continue;
      if (!frame.same_mib(cand.desc.cell_id, cand.desc.lmax)) continue;
      posted++;
      if (cand.code == CODE_MIB_FOUND) begin
        found++;
        if (cand.gate_exceeded) ungated++;
        if (cand.mib_checked && cand.mib_match) matched++;
        else ksc_tb_log::info($sformatf("MIB differs from py3gpp: %s, %s", frame.describe(), cand.describe()));
        if (!frame.reference_ok) begin
          beyond_py3gpp++;
          ksc_tb_log::info($sformatf("MIB_FOUND where py3gpp nrBCHDecode fails: %s", frame.describe()));
        end
        continue;
      end
      if (cand.code != CODE_MIB_CRC_FAIL) continue;
      failed++;
      if (!frame.reference_ok) reasons = {reasons, " py3gpp fails"};
      if (!float_ok[frame.index]) reasons = {reasons, " float L = 8 fails"};
      if (frame.snr < low_snr) reasons = {reasons, " low Es/N0"};
      if (reasons != "") begin
        explained++;
        ksc_tb_log::info($sformatf("MIB_CRC_FAIL on %s:%s", frame.describe(), reasons));
      end else begin
        ksc_tb_log::error($sformatf("MIB_CRC_FAIL on a frame that py3gpp and the float L = 8 decoder decode: %s, %s",
                                    frame.describe(), cand.describe()));
      end
    end
    ksc_tb_log::info($sformatf("use case 5: %0d PBCH descriptors over %0d frames", posted, mibs.size()));
    ksc_tb_log::info($sformatf("use case 5: MIB_FOUND %0d (%0d equal to py3gpp, %0d where py3gpp fails), MIB_CRC_FAIL %0d (%0d explained)",
                               found, matched, beyond_py3gpp, failed, explained));
    ksc_tb_log::info($sformatf("use case 5: frames that fail py3gpp nrBCHDecode %0d, the model's float L = 8 decoder %0d",
                               py3gpp_fails, float_fails));
    ksc_tb_log::check(posted > 0 && found + failed == posted,
                      $sformatf("%0d of %0d PBCH descriptors retired as MIB_FOUND or MIB_CRC_FAIL", found + failed,
                                posted));
    ksc_tb_log::check(found > 0 && matched == found, $sformatf("%0d of %0d MIBs equal to py3gpp", matched, found));
    ksc_tb_log::check(explained == failed, $sformatf("%0d MIB_CRC_FAIL on decodable frames", failed - explained));

    // a PBCH decode that early termination ends is a CRC failure
    ksc_tb_log::info($sformatf("use case 5: %0d MIB_CRC_FAIL ended by early termination", early));
    ksc_tb_log::check(early > 0, "no PBCH decode ended by early termination");

    // PBCH decodes are never gated, which only a metric above the threshold shows
    if (env.gate_en) begin
      ksc_tb_log::info($sformatf("use case 5: %0d MIB_FOUND in the gated slot whose metric fails the gate's last check",
                                 ungated));
      ksc_tb_log::check(ungated > 0, "no PBCH decode ran under an active gate with a metric above its threshold");
    end
  endfunction

  // ==========================================================================
  // AL16 accuracy
  // ==========================================================================

  // AL16 frames of the gate_all set at their 1% points, the same frames as the per-AL figures of
  // the interface specification, section 4.5 (all 4,200 with +FRAMES=4200, a prefix otherwise).
  // Block errors are compared with the model's floating-point L = 8 decoder under the accuracy
  // bound of that section.
  task t_al16();
    ksc_model_frame frames[$];
    ksc_model_frame chosen[$];
    ksc_tb_cand     all[$];
    int             count = arg_int("FRAMES", 140);
    int             codes_per_round = 0;
    int             set_count;
    int             rtl_errors;
    int             float_errors = 0;
    int             payload_errors[int];
    int             payload_float[int];
    int             limit;
    string          rtl_list = "";
    string          float_list = "";
    ksc_model_scl   float_scl = new;
    begin_test(4000000);

    // gate_all cycles through 33 codes, 7 of them AL16
    env.frames("gate_all", 33, frames);
    foreach (frames[i]) if (frames[i].al == 16) codes_per_round++;
    ksc_tb_log::check(codes_per_round > 0, "gate_all holds no AL16 code");
    if (codes_per_round == 0) return;
    set_count = 33 * ((count + codes_per_round - 1) / codes_per_round);
    env.frames("gate_all", set_count, frames);
    foreach (frames[i]) if (frames[i].al == 16 && chosen.size() < count) chosen.push_back(frames[i]);
    ksc_tb_log::check(chosen.size() == count, $sformatf("%0d AL16 frames chosen, expected %0d", chosen.size(),
                                                        count));
    frame_slots(chosen, 1, 0, all);
    env.finish();

    // the records were matched against the fixed-point model by the scoreboard
    rtl_errors = env.sb.block_error_frames.size();
    foreach (env.sb.block_error_frames[e]) begin
      foreach (chosen[i]) if (chosen[i].index == env.sb.block_error_frames[e]) payload_errors[chosen[i].a]++;
      rtl_list = {rtl_list, $sformatf(" %0d", env.sb.block_error_frames[e])};
    end

    // floating-point list decoder of the model
    float_scl.fixed_point = 0;
    float_scl.et_en       = 0;
    foreach (chosen[i]) begin
      ksc_model_code code = new(chosen[i].a, chosen[i].e);
      real           llr[];
      real           chan[];
      bit            bits[];
      bit            ok = 0;
      llr = new[chosen[i].e];
      foreach (llr[m]) llr[m] = real'(chosen[i].llr[m]);
      code.recover_float(llr, chan);
      float_scl.group_mask    = 16'h1;
      float_scl.rnti_table[0] = chosen[i].rnti;
      float_scl.decode(code, chan);
      if (float_scl.result[0].found) begin
        float_scl.payload(float_scl.result[0].path, bits);
        ok = 1;
        foreach (bits[b]) if (bits[b] != chosen[i].payload[b]) ok = 0;
      end
      if (!ok) begin
        float_errors++;
        payload_float[chosen[i].a]++;
        float_list = {float_list, $sformatf(" %0d", chosen[i].index)};
      end
    end

    foreach (chosen[i]) begin
      if (!payload_errors.exists(chosen[i].a)) payload_errors[chosen[i].a] = 0;
      if (!payload_float.exists(chosen[i].a)) payload_float[chosen[i].a] = 0;
    end
    foreach (payload_errors[a]) begin
      ksc_tb_log::info($sformatf("AL16 A = %0d: block errors RTL %0d, model floating-point L = 8 %0d", a,
                                 payload_errors[a], payload_float[a]));
    end
    ksc_tb_log::info($sformatf("AL16 at the 1%% points (%0d frames, scale %0d): block errors RTL %0d, model floating-point L = 8 %0d",
                               count, arg_int("LLR_SCALE", 8), rtl_errors, float_errors));
    limit = (5 * float_errors + 12) / 4;
    ksc_tb_log::info($sformatf("AL16 limit %0d block errors (1.25 x %0d + 3, rounded down)", limit, float_errors));
    ksc_tb_log::info($sformatf("AL16 frames failed by the RTL:%s", rtl_list));
    ksc_tb_log::info($sformatf("AL16 frames failed by the floating-point decoder:%s", float_list));
    ksc_tb_log::check(env.sb.dci_expected == count, $sformatf("%0d frames decoded, expected %0d", env.sb.dci_expected,
                                                              count));
    ksc_tb_log::check(rtl_errors <= limit,
                      $sformatf("RTL block errors %0d above 1.25 x %0d + 3 of the floating-point L = 8 decoder",
                                rtl_errors, float_errors));
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task run(string name);
    env.test = name;
    ksc_tb_log::strict_reset = (name == "regs" || name == "reset_mid");
    ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                               env.gate_en));
    case (name)
      "regs":            t_regs();
      "al_sweep":        t_frames("smoke", 19);
      "boundary":        t_frames("boundary", 8);
      "repetition":      t_frames("repetition", 8);
      "dedup":           t_dedup();
      "zero_sat":        t_zero_sat();
      "eight_carriers":  t_eight_carriers();
      "axi_interleave":  t_axi_interleave();
      "deadline_decode": t_deadline_decode();
      "deadline_ring":   t_deadline_ring();
      "ring_reuse":      t_ring_reuse();
      "reset_mid":       t_reset_mid();
      "desc_slverr":     t_desc_slverr();
      "rec_write_err":   t_rec_write_err();
      "region_pack":     t_region_pack();
      "late_stream":     t_late_stream();
      "abort_repost":    t_abort_repost();
      "rnti_rewrite":    t_rnti_rewrite();
      "truncate":        t_truncate();
      "stream_err":      t_stream_err();
      "bad_desc":        t_bad_desc();
      "uc1":             t_uc1();
      "uc3":             t_uc3();
      "al16":            t_al16();
      "noise":           t_noise();
      "gate":            t_gate();
      "pbch":            t_pbch();
      "one_beat":        t_one_beat();
      "commit_stream":   t_commit_stream();
      "res_hold":        t_res_hold();
      "llr_min":         t_llr_min();
      "coal_timer":      t_coal_timer();
      "abort_stalled":   t_abort_stalled();
      "gapless":         t_gapless();
      "abort_race":      t_abort_race();
      "deadline_race":   t_deadline_race();
      "reset_handshake": begin
        ksc_tb_reset_tests reset_tests = new(env);
        reset_tests.run();
      end
      "uci_stream_order": begin
        ksc_tb_stream_order_tests order_tests = new(env);
        order_tests.run();
      end
      "abort_sweep": begin
        ksc_tb_abort_sweep_tests sweep_tests = new(env);
        sweep_tests.run();
      end
      "rr_cancel": begin
        ksc_tb_rr_cancel_tests rr_cancel_tests = new(env);
        rr_cancel_tests.run();
      end
      default:           $fatal(1, "ksc_tb: unknown test %s", name);
    endcase
  endtask
endclass
