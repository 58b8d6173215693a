// ----------------------------------------------------------------------------
// ksc_tb_list_tests.svh : list-size tests of the top level
// ----------------------------------------------------------------------------

class ksc_tb_list_tests extends ksc_tb_uci_tests;

  function new(ksc_tb_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "list_mix", "list_pair", "list_bad", "list_cancel", "list_reset", "uci_overload": begin
        env.test = name;
        env.uci  = (name == "list_bad" || name == "uci_overload");
        ksc_tb_log::strict_reset = (name == "list_reset");
        rng      = new(longint'(env.seed) * 7919 + 29);
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d, LIST %0d", name, env.num_cores,
                                   env.pbch_en, env.gate_en, env.list_default));
        if (name == "list_mix") t_list_mix();
        else if (name == "list_pair") t_list_pair();
        else if (name == "list_bad") t_list_bad();
        else if (name == "list_cancel") t_list_cancel();
        else if (name == "list_reset") t_list_reset();
        else t_uci_overload();
      end
      default: super.run(name);
    endcase
  endtask

  // ==========================================================================
  // Shared steps
  // ==========================================================================

  function int count_list(ksc_tb_cand cands[$], int list);
    int count = 0;
    foreach (cands[i]) if (cands[i].desc.list == list && cands[i].writes != 0) count++;
    return count;
  endfunction

  // Cycle in which a candidate could first be dispatched, NEVER while its descriptor has not
  // returned or its soft bits are not covered
  function longint unsigned ready_at(ksc_tb_ctx ctx, ksc_tb_cand cand);
    longint unsigned cov;
    int              first = LLRS_PER_CCE * cand.desc.cce;
    int              count = LLRS_PER_CCE << cand.desc.al_log;
    if (cand.desc.dtype == 2) begin
      first = 16 * cand.desc.row;
      count = cand.desc.e_uci;
    end
    if (!cand.fetched) return NEVER;
    cov = ctx.covered(cand.carrier, first, count);
    if (cov == NEVER) return NEVER;
    return (cov + FILL_DELAY > cand.fetch_cycle + 2) ? cov + FILL_DELAY : cand.fetch_cycle + 2;
  endfunction

  // Section-8 cycles of a DCI decode at a list size, without the fixed overhead
  function int dci_walk(int a, int al_log, int list_size);
    ksc_model_code code = new(a, LLRS_PER_CCE << al_log);
    return walk_cycles(code, list_size);
  endfunction

  // ==========================================================================
  // LIST 0 and 1 in one slot
  // ==========================================================================

  // Codewords at the 1% point on every carrier, each with a candidate at LIST 0 or 1 in turn,
  // and every third one with a second candidate of the other LIST on the same key. Noise
  // candidates of both sizes fill the rest, so that each core decodes L = 8 and L = 16 groups
  // back to back in both orders.
  task t_list_mix();
    ksc_model_frame frames[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    ksc_tb_cand     extra[$];
    placement_t     placed[$];
    int             per_carrier[8][2];
    begin_test(2000000);
    env.frames("uc1", 48, frames);
    ctx = env.new_ctx();
    ctx.et_en = 0;
    env.alloc(ctx);
    env.pack_frames(ctx, frames, all_carriers, placed);
    env.make_placed(ctx, placed, cands);
    foreach (cands[i]) begin
      cands[i].desc.list = i % 2;
      if (i % 3 == 0) begin
        ksc_tb_cand twin = env.make_cand(ctx, cands[i].carrier, cands[i].desc.cce, cands[i].desc.al_log,
                                         cands[i].desc.a, cands[i].desc.mask, cands[i].frame);
        twin.desc.list = 1 - cands[i].desc.list;
        extra.push_back(twin);
      end
    end
    for (int c = 0; c < 8; c++) begin
      for (int k = 0; k < 4; k++) begin
        ksc_tb_cand noise = env.make_cand(ctx, c, 60, 2, 24 + 10 * k, 16'h00F0);
        noise.desc.list = k % 2;
        extra.push_back(noise);
      end
    end
    cands = {cands, extra};
    cands.shuffle();
    env.commit(ctx);
    env.post_list(cands);
    env.stream_all(ctx);
    env.finish();
    foreach (cands[i]) if (cands[i].desc.list < 2) per_carrier[cands[i].carrier][cands[i].desc.list]++;
    for (int c = 0; c < 8; c++) begin
      ksc_tb_log::check(per_carrier[c][0] > 0 && per_carrier[c][1] > 0,
                        $sformatf("carrier %0d holds %0d candidates at L = 8 and %0d at L = 16", c, per_carrier[c][0],
                                  per_carrier[c][1]));
    end
    ksc_tb_log::info($sformatf("list mix: %0d records at L = 8 and %0d at L = 16 over 8 carriers", count_list(cands, 0),
                               count_list(cands, 1)));
  endtask

  // ==========================================================================
  // Two candidates that differ only in LIST
  // ==========================================================================

  // Pairs of candidates with the same key and mask, one at LIST 0 and one at LIST 1, on frames
  // below the 1% point. The frames are chosen first where the model's L = 8 and L = 16
  // decodes differ, so that a merged decode gives one of the pair a record that differs from
  // the model at its own size. Every pair needs two decodes, which CNT_DECODE counts.
  task t_list_pair();
    ksc_model_frame pool[$];
    ksc_model_frame chosen[$];
    ksc_model_frame same[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    placement_t     placed[$];
    int             pairs = arg_int("PAIRS", 16);
    int             differ = 0;
    int             decodes = 0;
    bit [31:0]      base;
    bit [31:0]      value;
    begin_test(2000000);
    env.frames(arg_str("PAIR_SET", "uc3_lo"), arg_int("POOL", 96), pool);
    foreach (pool[i]) begin
      outcome_t at8;
      outcome_t at16;
      if (pool[i].al > 8) continue;
      at8  = frame_outcome(pool[i], 8);
      at16 = frame_outcome(pool[i], 16);
      if (at8.code != at16.code || at8.metric != at16.metric) begin
        if (chosen.size() < pairs / 2) chosen.push_back(pool[i]);
      end else begin
        same.push_back(pool[i]);
      end
    end
    differ = chosen.size();
    while (chosen.size() < pairs && same.size() != 0) chosen.push_back(same.pop_front());
    ksc_tb_log::info($sformatf("list pair: %0d of %0d frames decode differently at L = 8 and L = 16 in the model",
                               differ, chosen.size()));
    ksc_tb_log::check(differ > 0, "no frame of the pool decodes differently at the two list sizes");

    ctx = env.new_ctx();
    ctx.et_en = 0;
    env.alloc(ctx);
    env.pack_frames(ctx, chosen, all_carriers, placed);
    env.make_placed(ctx, placed, cands, 0);
    foreach (placed[i]) begin
      ksc_tb_cand twin = env.make_cand(ctx, cands[i].carrier, cands[i].desc.cce, cands[i].desc.al_log, cands[i].desc.a,
                                       cands[i].desc.mask, cands[i].frame);
      cands[i].desc.list = i % 2;
      twin.desc.list     = 1 - cands[i].desc.list;
      cands.push_back(twin);
    end
    env.apb.read(A_CNT + 12'(4 * 1), base);
    env.commit(ctx);
    env.post_list(cands);
    env.stream_all(ctx);
    env.finish();

    foreach (cands[i]) if (is_decode(cands[i].code)) decodes++;
    env.apb.read(A_CNT + 12'(4 * 1), value);
    ksc_tb_log::check(value - base == 32'(decodes),
                      $sformatf("CNT_DECODE grew by %0d for %0d decoded candidates, one decode each", value - base,
                                decodes));
    ksc_tb_log::check(decodes == cands.size(), $sformatf("%0d of %0d candidates decoded", decodes, cands.size()));
    foreach (cands[i]) if (i < placed.size() && cands[i].writes != 0) env.sb.cg_event.sample(24);
  endtask

  // Model outcome of a frame alone, under RNTI index 0, early termination and gate off
  function outcome_t frame_outcome(ksc_model_frame frame, int list_size);
    outcome_t      result;
    ksc_model_code code = new(frame.a, frame.e);
    ksc_model_scl  scl = env.sb.scl;
    int            llr[];
    real           chan[];
    llr = frame.llr;
    code.recover_fixed(llr, chan);
    scl.list_size     = list_size;
    scl.fixed_point   = 1;
    scl.et_en         = 0;
    scl.gate_on       = 0;
    scl.group_mask    = 16'h1;
    scl.rnti_table[0] = frame.rnti;
    scl.decode(code, chan);
    result.code   = scl.result[0].found ? CODE_DCI_FOUND : CODE_NO_DCI;
    result.metric = scl.result[0].found ? int'(scl.result[0].metric) : 0;
    return result;
  endfunction

  // ==========================================================================
  // LIST 2 and 3
  // ==========================================================================

  // Every type with LIST 2 and 3 beside the same descriptors at LIST 0 and 1. The invalid ones
  // retire as BAD_DESCRIPTOR with their LIST in the record, also in a build without the PBCH
  // path, because check 3 comes before check 4.
  task t_list_bad();
    ksc_model_frame  dci[$];
    ksc_tb_mib_frame mibs[$];
    ksc_tb_ctx       ctx;
    ksc_tb_cand      cands[$];
    placement_t      placed[$];
    int              bad = 0;
    begin_test(2000000);
    env.frames("smoke", 19, dci);
    env.mib_frames("pbch", 2, mibs);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 100000;
    env.alloc(ctx);
    begin
      ksc_model_frame some[$];
      int             carriers[$] = '{0, 1, 2};
      for (int i = 0; i < 6; i++) some.push_back(dci[3 * i]);
      env.pack_frames(ctx, some, carriers, placed);
    end
    env.make_placed(ctx, placed, cands);

    // PBCH frames on carrier 4, UCIs on carrier 6
    for (int i = 0; i < 2; i++) begin
      int offset = 8 * i;
      foreach (mibs[i].llr[m]) ctx.llr[4][LLRS_PER_CCE*offset+m] = mibs[i].llr[m];
      cands.push_back(env.make_pbch(ctx, 4, offset, mibs[i], mibs[i].lmax));
    end
    begin
      ksc_tb_cand u0 = env.make_uci(ctx, 6, 0, 40, 200);
      ksc_tb_cand u1 = env.make_uci(ctx, 6, 20, 300, 900);
      env.place_uci(ctx, u0, rng, uci_es_n0(6.0, 40, 200));
      env.place_uci(ctx, u1, rng, uci_es_n0(6.0, 300, 900));
      cands.push_back(u0);
      cands.push_back(u1);
    end

    // each valid descriptor again at LIST 1, 2 and 3
    begin
      int count = cands.size();
      for (int i = 0; i < count; i++) begin
        for (int list = 1; list < 4; list++) begin
          ksc_tb_cand copy = new;
          ksc_tb_desc d = cands[i].desc.copy_desc();
          d.cand_id     = 32'(env.next_cand_id++);
          d.list        = list;
          copy.desc     = d;
          copy.carrier  = cands[i].carrier;
          copy.frame    = cands[i].frame;
          copy.uci      = cands[i].uci;
          copy.uci_sent = cands[i].uci_sent;
          cands.push_back(copy);
          if (list >= 2) bad++;
        end
      end
    end
    cands.shuffle();
    env.commit(ctx);
    env.post_list(cands);
    env.stream_all(ctx);
    env.finish();
    foreach (cands[i]) begin
      if (cands[i].desc.list >= 2) begin
        ksc_tb_log::check(cands[i].code == CODE_BAD_DESCRIPTOR,
                          $sformatf("LIST %0d retired as %s: %s", cands[i].desc.list, code_name(cands[i].code),
                                    cands[i].describe()));
      end
    end
    ksc_tb_log::check(env.sb.code_count[CODE_BAD_DESCRIPTOR] == bad,
                      $sformatf("%0d BAD_DESCRIPTOR records, expected %0d", env.sb.code_count[CODE_BAD_DESCRIPTOR], bad));
    ksc_tb_log::info($sformatf("list bad: %0d descriptors at LIST 2 or 3 over DCI, PBCH and UCI", bad));
  endtask

  // ==========================================================================
  // Deadline and abort during an L = 16 decode
  // ==========================================================================

  // A victim DCI of K = 164 at AL16 and L = 16 is alone on carrier 0, ahead of four followers
  // on carrier 1 (two at each list size), so that the victim's core holds a prepared follower
  // when the victim stops. Round 0 measures when the victim becomes ready and when its record
  // is written. Each later round ends it by carrier 0's deadline or by an abort of carrier 0,
  // at an offset that sweeps the decode in steps of an odd number of cycles, so that the cancel
  // meets beats of both passes. The stream has no gaps, so every round repeats round 0's timing
  // up to the descriptor read latency.
  task t_list_cancel();
    ksc_model_frame  frames[$];
    ksc_model_frame  victim_frame;
    ksc_model_frame  follow[$];
    int              rounds = arg_int("CANCEL_ROUNDS", 6);
    int              ready_offset = -1;
    int              write_offset = -1;
    int              decode_start;
    int              span;
    int              mid_deadline = 0;
    int              mid_abort = 0;
    begin_test(4000000);
    env.demap.gapless = 1;
    env.frames("uc1", 384, frames);
    foreach (frames[i]) begin
      if (victim_frame == null && frames[i].al == 16 && frames[i].a == 140) victim_frame = frames[i];
      if (frames[i].al == 8 && follow.size() < 4) follow.push_back(frames[i]);
    end
    ksc_tb_log::check(victim_frame != null && follow.size() == 4, "the uc1 set holds no AL16 frame of A = 140");
    if (victim_frame == null) return;

    for (int round = 0; round <= 2 * rounds; round++) begin
      ksc_tb_ctx       ctx = env.new_ctx();
      ksc_tb_cand      victim;
      ksc_tb_cand      cands[$];
      placement_t      placed[$];
      bit              by_abort = (round > rounds);
      int              step = (round > rounds) ? round - rounds : round;
      int              offset = 0;
      longint unsigned cancel_cycle;
      ctx.et_en = 0;
      for (int c = 0; c < 8; c++) begin
        ctx.region_size[c] = (c < 2) ? 32 : 4;
        ctx.deadline[c]    = 16000;
      end
      if (round > 0) begin
        offset = decode_start + (span * step) / (rounds + 1) + 2 * step + 1;
        if (!by_abort) ctx.deadline[0] = offset;
      end
      env.alloc(ctx);
      begin
        ksc_model_frame first[$] = '{victim_frame};
        int             zero[$] = '{0};
        int             one[$] = '{1};
        env.pack_frames(ctx, first, zero, placed);
        env.pack_frames(ctx, follow, one, placed);
      end
      env.make_placed(ctx, placed, cands);
      victim = cands[0];
      victim.desc.list = 1;
      foreach (cands[i]) if (i > 0) cands[i].desc.list = (i > 2);
      env.wait_free_ctx();
      env.commit(ctx);
      env.post_list(cands);
      env.stream(ctx, 0);
      env.stream(ctx, 1);
      if (by_abort) begin
        env.wait_until_cycle(ctx.commit_cycle + longint'(offset) - ABORT_EVENT_DELAY);
        env.host.abort(0);
      end
      env.wait_drained($sformatf("cancel round %0d", round));

      // round 0: the victim decodes in full
      if (round == 0) begin
        ready_offset = int'(victim.ready_cycle - ctx.commit_cycle);
        write_offset = int'(victim.aw_cycle - ctx.commit_cycle);
        decode_start = ready_offset + LLRS_PER_CCE * 16 / 8;
        span         = write_offset - decode_start;
        ksc_tb_log::info($sformatf("cancel: the victim is ready %0d cycles after the commit and its record is written after %0d; model walk %0d cycles at L = 16",
                                   ready_offset, write_offset, dci_walk(140, 4, 16)));
        ksc_tb_log::check(victim.code == CODE_DCI_FOUND, $sformatf("the victim retired as %s in round 0",
                                                                 code_name(victim.code)));
        ksc_tb_log::check(span > 100, $sformatf("the victim's decode spans %0d cycles", span));
        continue;
      end

      // later rounds: a cancel inside the decode window must win
      cancel_cycle = ctx.commit_cycle + longint'(offset);
      ksc_tb_log::info($sformatf("cancel round %0d: %s %0d cycles after the commit (ready %0d, record %0d in round 0), victim %s",
                                 round, by_abort ? "abort" : "deadline", offset, ready_offset, write_offset,
                                 code_name(victim.code)));
      if (victim.ready_cycle != NEVER && cancel_cycle > victim.ready_cycle + LLRS_PER_CCE * 16 / 8 &&
          offset < write_offset - 64) begin
        expect_code(victim, by_abort ? CODE_ABORTED : CODE_DEADLINE);
        if (by_abort) begin
          mid_abort++;
          env.sb.cg_event.sample(22);
        end else begin
          mid_deadline++;
          env.sb.cg_event.sample(21);
        end
        env.sb.cg_event.sample(26);
      end
      if (by_abort) wait_abort_done(0);
    end
    env.finish();
    ksc_tb_log::info($sformatf("cancel: %0d deadlines and %0d aborts met the L = 16 decode", mid_deadline, mid_abort));
    ksc_tb_log::check(mid_deadline >= rounds - 1 && mid_abort >= rounds - 1,
                      $sformatf("only %0d deadlines and %0d aborts of %0d each met the decode", mid_deadline, mid_abort,
                                rounds));
  endtask

  // ==========================================================================
  // Reset during an L = 16 decode
  // ==========================================================================

  // The eight high-SNR AL16 codewords of the smoke set at L = 16, two of them of K = 164. Once
  // the first has been ready for longer than its rate recovery, and before any record, the
  // block and its bus partners are reset, with an ID read in the first cycle after reset. The
  // next slot must decode as the model does.
  task t_list_reset();
    ksc_model_frame frames[$];
    ksc_model_frame big[$];
    ksc_tb_ctx      ctx;
    ksc_tb_cand     cands[$];
    longint unsigned ready = NEVER;
    longint unsigned limit;
    begin_test(2000000);
    env.frames("smoke", 38, frames);
    foreach (frames[i]) if (frames[i].al == 16) big.push_back(frames[i]);
    ctx = env.new_ctx();
    ctx.et_en = 0;
    env.list_default = 1;
    frame_slot(big, all_carriers, ctx, cands);
    limit = env.sys.cycle + 100000;
    while (env.sys.cycle < limit) begin
      @(posedge env.sys.clk);
      if (ready == NEVER) begin
        foreach (cands[i]) begin
          longint unsigned at = ready_at(ctx, cands[i]);
          if (at < ready) ready = at;
        end
      end
      if (ready != NEVER && env.sys.cycle >= ready + LLRS_PER_CCE * 16 / 8 + 300) break;
    end
    ksc_tb_log::check(ready != NEVER, "no candidate became ready");
    ksc_tb_log::check(env.sb.records == 0 && env.mem.wr_bursts == 0,
                      $sformatf("%0d records written before the reset; the reset missed the decode", env.sb.records));
    if (env.sb.records == 0) env.sb.cg_event.sample(23);
    ksc_tb_log::info($sformatf("reset %0d cycles after the first candidate became ready",
                               (ready == NEVER) ? 0 : env.sys.cycle - ready));
    env.reset(5, 1);
    env.setup();
    env.wait_cycles(200);
    cands.delete();
    env.next_slot = ctx.slot;
    ctx = env.new_ctx();
    ctx.et_en = 0;
    frame_slot(big, all_carriers, ctx, cands);
    env.finish();
    expect_all_found(cands);
  endtask

  // ==========================================================================
  // UCI load above the slot
  // ==========================================================================

  // UCIs of the mid class in one slot whose deadline the cycle model shows too short for all
  // of them. The Decoder Algorithm's per-node latencies give each UCI a least and a largest
  // cost (walk alone, or walk plus the largest overhead and its rate recovery as if it never
  // overlapped). Groups are dispatched oldest first, so only candidates that were ready no
  // later than U, or whose descriptors returned before U's and that became ready before U's
  // dispatch, can be dispatched ahead of U. While U waits, both input buffers of every core are
  // full, so the cores decode those candidates, and U starts at the latest one decode after its
  // dispatch. Its record is therefore written at the latest after its ready cycle plus those
  // candidates' largest costs over the cores, the largest cost of one of them and its own. A
  // UCI whose bound ends before its carrier's expiry must decode, any other may expire. The
  // descriptors are posted one at a time after the soft bits, so that each UCI is younger and
  // later ready than the one before. Because the least costs of all UCIs exceed what the cores
  // can do between the first ready cycle and the expiry, at least one must expire.
  task t_uci_overload();
    uci_case_t  cases[$];
    ksc_tb_cand all[$];
    ksc_tb_ctx  ctx;
    int         count = arg_int("FRAMES", 32);
    int         list_size = (env.list_default == 1) ? 16 : 8;
    int         cost_min[$];
    int         cost_max[$];
    longint     total_min = 0;
    int         deadline;
    int         must = 0;
    int         expired = 0;
    int         must_expired = 0;
    longint unsigned first_ready = NEVER;
    longint unsigned expiry;
    begin_test(4000000);
    for (int i = 0; i < count; i++) begin
      int        a;
      int        e_uci;
      ksc_tb_uci probe;
      uci_class_frame("mid", i, a, e_uci);
      cases.push_back(uci_case(a, e_uci, 6.0));
      probe = new(a, e_uci);
      cost_min.push_back(uci_cost_min(probe, list_size));
      cost_max.push_back(uci_cost_max(probe, list_size));
      total_min += cost_min[i];
    end

    // about nine tenths of the least load fits between the first ready cycle and the deadline
    deadline = arg_int("OVERLOAD_DEADLINE", int'(9 * total_min / (10 * env.num_cores)) + 1500);
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = deadline;
    if (pack_ucis(ctx, cases, 0, all) != count) ksc_tb_log::error("the overload UCIs do not fit one slot");
    env.commit(ctx);
    env.stream_all(ctx);

    // descriptors one at a time once every soft bit is in, so that age and ready order agree
    for (int c = 0; c < 8; c++) begin
      while (ctx.region_size[c] != 0 && !ctx.complete[c]) @(posedge env.sys.clk);
    end
    foreach (all[i]) begin
      env.post(all[i]);
      env.publish_all();
      while (!all[i].fetched) @(posedge env.sys.clk);
    end
    env.finish();

    // the bound of each UCI against its expiry
    foreach (all[i]) begin
      if (i > 0 && all[i].ready_cycle <= all[i-1].ready_cycle) begin
        ksc_tb_log::error($sformatf("UCI %0d was ready in cycle %0d, not after UCI %0d", i, all[i].ready_cycle, i - 1));
      end
    end
    foreach (all[i]) if (all[i].ready_cycle < first_ready) first_ready = all[i].ready_cycle;
    foreach (all[i]) begin
      longint          ahead = 0;
      int              largest = cost_max[i];
      longint unsigned bound;
      bit              must_decode;
      expiry = ctx.expiry(all[i].carrier) + EXPIRY_EVENT_DELAY;
      if (all[i].ready_cycle == NEVER) begin
        ksc_tb_log::error($sformatf("UCI never ready: %s", all[i].describe()));
        continue;
      end
      // an older UCI counts only if it is ready before the bound, which grows with it, so the
      // bound is iterated to its fixed point
      bound = all[i].ready_cycle;
      for (int pass = 0, grew = 1; grew && pass < count; pass++) begin
        longint unsigned next;
        ahead   = 0;
        largest = cost_max[i];
        foreach (all[j]) begin
          if (j == i) continue;
          if (all[j].ready_cycle <= all[i].ready_cycle ||
              (all[j].fetch_cycle < all[i].fetch_cycle && all[j].ready_cycle < bound)) begin
            ahead += cost_max[j];
            if (cost_max[j] > largest) largest = cost_max[j];
          end
        end
        next  = all[i].ready_cycle + longint'(ahead / env.num_cores) + longint'(largest + cost_max[i]);
        grew  = next > bound;
        bound = next;
      end
      must_decode = bound < expiry;
      ksc_tb_log::info($sformatf("overload: %s, costs %0d..%0d, ready %0d, returned %0d, bound %0d, %s", all[i].uci.describe(),
                                 cost_min[i], cost_max[i], all[i].ready_cycle, all[i].fetch_cycle, bound,
                                 code_name(all[i].code)));
      if (must_decode) must++;
      if (all[i].code == CODE_DEADLINE) expired++;
      if (must_decode && all[i].code == CODE_DEADLINE) must_expired++;
      if (must_decode) begin
        ksc_tb_log::check(all[i].code == CODE_UCI_FOUND,
                          $sformatf("UCI bound to finish by cycle %0d before the expiry in %0d retired as %s: %s", bound,
                                    expiry, code_name(all[i].code), all[i].describe()));
      end else begin
        ksc_tb_log::check(all[i].code == CODE_UCI_FOUND || all[i].code == CODE_DEADLINE,
                          $sformatf("UCI that may expire retired as %s: %s", code_name(all[i].code), all[i].describe()));
      end
    end
    expiry = ctx.expiry(0) + EXPIRY_EVENT_DELAY;
    ksc_tb_log::info($sformatf("UCI overload at L = %0d: %0d UCIs, least load %0d cycles on %0d cores from the first ready cycle %0d to the expiry %0d; %0d must decode, %0d expired",
                               list_size, count, total_min, env.num_cores, first_ready, expiry, must, expired));
    ksc_tb_log::check(total_min > longint'(env.num_cores) * longint'(expiry - first_ready),
                      "the overload load fits its deadline, so the test does not overload the slot");
    ksc_tb_log::check(expired >= 1, "no UCI expired although the least load exceeds the slot");
    ksc_tb_log::check(must >= count / 4, $sformatf("only %0d of %0d UCIs are bound to decode", must, count));
    if (expired > 0) env.sb.cg_event.sample(27);
  endtask
endclass
