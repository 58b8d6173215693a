// ----------------------------------------------------------------------------
// ksc_tb_random.svh : random system test and abort while disabled
// ----------------------------------------------------------------------------

class ksc_tb_random extends ksc_tb_tests;

  ksc_model_frame frames[$];
  bit             stall_stop;
  int             aborts_made;
  int             read_errors_made;
  int             short_deadlines;
  int             bad_made;
  int             dups_made;
  int             noise_made;
  int             stalls_made;
  int             truncations;

  // List sizes come from a generator of their own, so that the draws of every other choice
  // stay those of a run at L = 8
  ksc_model_rng   list_rng;
  int             list16_pct;
  int             list_bad_pct;
  int             list_made[4];

  function new(ksc_tb_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "random": begin
        env.test = name;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        t_random();
      end
      "abort_disabled": begin
        env.test = name;
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        t_abort_disabled();
      end
      default: super.run(name);
    endcase
  endtask

  // ==========================================================================
  // Random knobs
  // ==========================================================================

  // Bus and stream timing, drawn again for every slot
  function void draw_bus();
    env.mem.interleave   = chance(50);
    env.mem.ar_ready_pct = rand_range(20, 100);
    env.mem.aw_ready_pct = rand_range(20, 100);
    env.mem.w_ready_pct  = rand_range(20, 100);
    env.mem.r_gap_pct    = rand_range(0, 40);
    env.mem.rd_lat_min   = rand_range(1, 30);
    env.mem.rd_lat_max   = env.mem.rd_lat_min + rand_range(0, chance(25) ? 400 : 60);

    // bursts issued close together must also become ready together to be interleaved
    if (env.mem.interleave) env.mem.rd_lat_max = env.mem.rd_lat_min + rand_range(0, 6);

    env.mem.wr_lat_min   = rand_range(1, 10);
    env.mem.wr_lat_max   = env.mem.wr_lat_min + rand_range(0, 80);
    ksc_tb_log::info($sformatf("bus: AR %0d%% AW %0d%% W %0d%% ready, R gaps %0d%%, read latency %0d..%0d, write %0d..%0d, reads %s",
                               env.mem.ar_ready_pct, env.mem.aw_ready_pct, env.mem.w_ready_pct, env.mem.r_gap_pct,
                               env.mem.rd_lat_min, env.mem.rd_lat_max, env.mem.wr_lat_min, env.mem.wr_lat_max,
                               env.mem.interleave ? "interleaved across IDs" : "in bursts"));
  endfunction

  // Result ring stalls: the host stops consuming for a while, now and then
  task record_stalls();
    while (!stall_stop) begin
      env.wait_cycles(rand_range(1500, 9000));
      if (stall_stop) break;
      env.host.consume_en = 0;
      stalls_made++;
      env.wait_cycles(rand_range(300, 5000));
      env.host.consume_en = 1;
    end
    env.host.consume_en = 1;
  endtask

  function bit abort_pending(int c);
    foreach (env.sb.aborts[i]) begin
      if (env.sb.aborts[i].carrier == c && env.sb.aborts[i].done_cycle == NEVER) return 1;
    end
    return 0;
  endfunction

  function int unretired_on(int c);
    int count = 0;
    foreach (env.sb.cands[k]) if (env.sb.cands[k].carrier == c && env.sb.cands[k].writes == 0) count++;
    return count;
  endfunction

  // Aborts a carrier that has descriptors still to retire and no abort pending. An ABORT write
  // for a pending carrier is ignored by the block, so the host never makes one.
  task abort_some(int carriers[$]);
    int choices[$];
    foreach (carriers[i]) begin
      if (!abort_pending(carriers[i]) && unretired_on(carriers[i]) > 0) choices.push_back(carriers[i]);
    end
    if (choices.size() == 0) return;
    env.host.abort(choices[$urandom_range(choices.size() - 1, 0)]);
    aborts_made++;
  endtask

  // ==========================================================================
  // One random slot
  // ==========================================================================

  // Frame at a random CCE of a random carrier that has room for it, else nowhere
  function bit place_random(ksc_tb_ctx ctx, ksc_model_frame frame, int carriers[$], ref bit used[8][64],
                            ref placement_t placed[$]);
    for (int tries = 0; tries < 16; tries++) begin
      int  c     = carriers[$urandom_range(carriers.size() - 1, 0)];
      int  slots = ctx.region_size[c] / frame.al;
      int  cce;
      bit  free  = 1;
      if (slots == 0) continue;
      cce = frame.al * rand_range(0, slots - 1);
      for (int i = cce; i < cce + frame.al; i++) if (used[c][i]) free = 0;
      if (!free) continue;
      for (int i = cce; i < cce + frame.al; i++) used[c][i] = 1;
      env.place(ctx, c, cce, frame);
      begin
        placement_t p;
        p.carrier = c;
        p.cce     = cce;
        p.frame   = frame;
        placed.push_back(p);
      end
      return 1;
    end
    return 0;
  endfunction

  function bit [15:0] random_mask(int ones);
    bit [15:0] mask = 0;
    while ($countones(mask) < ones) mask[$urandom_range(15, 0)] = 1;
    return mask;
  endfunction

  // Candidate over noise (or over part of a frame) at a random valid position
  function ksc_tb_cand noise_cand(ksc_tb_ctx ctx, int carriers[$]);
    int c = carriers[$urandom_range(carriers.size() - 1, 0)];
    int al_log;
    int a_max;
    do al_log = rand_range(0, 4); while ((1 << al_log) > ctx.region_size[c]);
    a_max = (LLRS_PER_CCE << al_log) - 24;
    if (a_max > 140) a_max = 140;
    return env.make_cand(ctx, c, (1 << al_log) * rand_range(0, ctx.region_size[c] / (1 << al_log) - 1), al_log,
                         rand_range(12, a_max), random_mask(rand_range(1, 4)));
  endfunction

  // A descriptor that fails a check of the interface specification, section 7.3
  function ksc_tb_cand bad_cand(ksc_tb_ctx ctx, int carriers[$]);
    ksc_tb_cand cand = noise_cand(ctx, carriers);
    case (rand_range(0, 4))
      0: cand.desc.mask = 0;
      1: cand.desc.a = rand_range(141, 255);
      2: cand.desc.cce = ctx.region_size[cand.carrier] - (1 << cand.desc.al_log) + rand_range(1, 8);
      3: cand.desc.slot = (ctx.slot + 100) & 255;
      default: cand.desc.carrier = (cand.carrier + rand_range(1, 7)) % 8;
    endcase
    bad_made++;
    return cand;
  endfunction

  task random_slot(int index, ref ksc_tb_cand all[$], ref ksc_tb_cand frame_cands[$]);
    ksc_tb_ctx    ctx = env.new_ctx();
    int           carriers[$];
    int           order[$];
    bit           used[8][64];
    placement_t   placed[$];
    ksc_model_frame chosen[$];
    ksc_tb_cand   cands[$];
    ksc_tb_cand   run[$];
    int           run_at;
    int           base;
    int           short_carrier = -1;
    int           abort_chunk = -1;
    int           error_at = -1;
    int           used_count;
    bit           aborted = 0;

    draw_bus();
    ctx.et_en   = chance(70);
    ctx.gate_en = chance(25);

    // carriers and regions, each region in its own 64-CCE place
    for (int c = 0; c < 8; c++) order.push_back(c);
    order.shuffle();
    used_count = rand_range(2, 8);
    for (int i = 0; i < used_count; i++) carriers.push_back(order[i]);
    base = rand_range(12000, 20000);
    for (int c = 0; c < 8; c++) begin
      int sizes[$] = '{16, 24, 32, 40, 48, 64};
      ctx.region_size[c] = 0;
      foreach (carriers[i]) if (carriers[i] == c) ctx.region_size[c] = sizes[$urandom_range(sizes.size() - 1, 0)];
      ctx.deadline[c] = base + rand_range(0, 4000);
    end
    if (chance(40)) begin
      short_carrier = carriers[$urandom_range(carriers.size() - 1, 0)];
      ctx.deadline[short_carrier] = rand_range(1500, 6000);
      short_deadlines++;
    end
    env.alloc(ctx);

    // RNTI table: some entries taken at random first, so that each slot puts the frames' RNTIs
    // at other indices
    repeat (rand_range(0, 8)) begin
      bit [15:0] value = 16'(rand_range(1, 16'hFFEF));
      bit        taken = 0;
      foreach (ctx.rnti[r]) if (ctx.rnti[r] == value) taken = 1;
      if (!taken) ctx.rnti[$urandom_range(15, 0)] = value;
    end

    // frames, duplicates under other RNTIs, noise and invalid descriptors
    repeat (rand_range(3, 12)) chosen.push_back(frames[$urandom_range(frames.size() - 1, 0)]);
    foreach (chosen[i]) void'(place_random(ctx, chosen[i], carriers, used, placed));
    env.make_placed(ctx, placed, cands, rand_range(0, 3));
    frame_cands = {frame_cands, cands};
    foreach (placed[i]) begin
      if (!chance(30)) continue;
      repeat (rand_range(1, 2)) begin
        ksc_tb_cand original = cands[i];
        bit [15:0]  mask;
        if (chance(50)) begin
          mask = random_mask(rand_range(1, 3));
          mask[env.rnti_index(ctx, placed[i].frame.rnti)] = 0;
          if (mask == 0) mask = 16'(1) << ((env.rnti_index(ctx, placed[i].frame.rnti) + 1) % 16);
        end else begin
          mask = env.mask_for(ctx, placed[i].frame.rnti, rand_range(0, 2));
        end
        cands.push_back(env.make_cand(ctx, original.carrier, original.desc.cce, original.desc.al_log,
                                      original.desc.a, mask, original.frame));
        dups_made++;
      end
    end
    // a run of copies of one candidate, posted in one go, fills its ring, so that the host
    // waits for RING_CONS
    if (placed.size() != 0 && chance(35)) begin
      ksc_tb_cand original = cands[$urandom_range(placed.size() - 1, 0)];
      repeat (rand_range(10, 24)) begin
        run.push_back(env.make_cand(ctx, original.carrier, original.desc.cce, original.desc.al_log,
                                    original.desc.a, original.desc.mask, original.frame));
        dups_made++;
      end
    end
    repeat (rand_range(1, 6)) begin
      cands.push_back(noise_cand(ctx, carriers));
      noise_made++;
    end
    if (chance(30)) cands.push_back(bad_cand(ctx, carriers));
    cands.shuffle();
    run_at = rand_range(0, cands.size());
    foreach (run[i]) cands.insert(run_at + i, run[i]);
    if (list_rng != null) begin
      foreach (cands[i]) begin
        int draw = list_rng.range(0, 99);
        if (draw < list_bad_pct) cands[i].desc.list = list_rng.range(2, 3);
        else if (draw < list_bad_pct + list16_pct) cands[i].desc.list = 1;
        list_made[cands[i].desc.list]++;
      end
    end

    env.wait_free_ctx();
    env.commit(ctx);
    ksc_tb_log::info($sformatf("random slot %0d (slot %0d): carriers %p, %0d descriptors, ET %0d, gate %0d%s", index,
                               ctx.slot, carriers, cands.size(), ctx.et_en, ctx.gate_en,
                               (short_carrier >= 0) ? $sformatf(", carrier %0d expires at %0d", short_carrier,
                                                                ctx.deadline[short_carrier]) : ""));

    // streams in random order, each with its own delay and gaps
    carriers.shuffle();
    foreach (carriers[i]) begin
      ksc_tb_packet p;
      p = env.packet(ctx, carriers[i], rand_range(0, 2500));
      p.gap_pct = rand_range(0, 40);
      if (i == 0 && chance(15)) begin
        p.send_beats = rand_range(1, p.send_beats - 1);
        truncations++;
      end
      env.demap.send(p);
    end

    // descriptors in chunks, with an abort between chunks or after them, and at most one
    // SLVERR beat on a ring read
    if (chance(45) || index == 1) abort_chunk = rand_range(0, 5);
    if (chance(40)) error_at = rand_range(0, cands.size() - 1);
    for (int i = 0, chunk = 0; i < cands.size(); chunk++) begin
      int count = rand_range(1, 6);
      if (run.size() != 0 && i <= run_at && run_at < i + count) count = run_at - i + run.size();
      for (int j = 0; j < count && i < cands.size(); j++, i++) begin
        if (i == error_at) begin
          int        c    = cands[i].carrier;
          bit [39:0] addr = env.ring_base(c) + 40'(16 * (env.host.prod[c] % (1 << env.host.ring_log[c])));
          env.mem.inject_read_error(addr, addr, chance(50) ? 2'b10 : 2'b11);
          read_errors_made++;
        end
        env.post(cands[i]);
      end
      env.publish_all();
      if (chunk == abort_chunk) begin
        abort_some(carriers);
        aborted = 1;
      end
      env.wait_cycles(rand_range(0, 600));
    end
    if (abort_chunk >= 0 && (!aborted || chance(30))) begin
      env.wait_cycles(rand_range(0, 3000));
      abort_some(carriers);
    end
    all = {all, cands};
    env.wait_cycles(rand_range(0, 4000));
  endtask

  // ==========================================================================
  // Random system test
  // ==========================================================================

  task t_random();
    ksc_tb_cand all[$];
    ksc_tb_cand frame_cands[$];
    int         slots = arg_int("SLOTS", 10);
    bit [31:0]  value;
    int         found = 0;
    int         cap;
    env.sb.cancel_check = 1;
    list16_pct   = arg_int("LIST16_PCT", 0);
    list_bad_pct = arg_int("LIST_BAD_PCT", 0);
    if (list16_pct + list_bad_pct > 0) list_rng = new(longint'(env.seed) * 104729 + 3);
    env.timeout = longint'(arg_int("TIMEOUT", 60000 * slots + 200000));
    env.start_models();
    env.reset();
    env.demap.gapless = chance(20);
    env.setup(rand_range(2, 4), rand_range(2, 6), rand_range(1, 6), chance(50) ? rand_range(100, 3000) : 0);
    cap = rand_range(2, 8);
    env.apb.write(A_CARRIER_CAP, 32'(cap));
    ksc_tb_log::info($sformatf("rings of %0d entries, result ring of %0d, CARRIER_CAP %0d, demapper %s",
                               1 << env.ring_log, 1 << env.res_log, cap, env.demap.gapless ? "gapless" : "with gaps"));
    env.frames("smoke", 38, frames);
    fork
      record_stalls();
    join_none
    for (int s = 0; s < slots; s++) random_slot(s, all, frame_cands);
    stall_stop = 1;
    env.host.consume_en = 1;
    env.finish();

    // every abort completed, every context closed, the block idle
    foreach (env.sb.aborts[i]) begin
      if (env.sb.aborts[i].done_cycle == NEVER) env.wait_cycles(2000);
      ksc_tb_log::check(env.sb.aborts[i].done_cycle != NEVER,
                        $sformatf("abort %0d of carrier %0d never reported ABORT_DONE", i, env.sb.aborts[i].carrier));
    end
    env.wait_closed();
    env.apb.read(A_CTX_STATUS, value);
    ksc_tb_log::check(value[1:0] == 0, $sformatf("CTX_STATUS %h after every deadline passed", value));
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[0] == 1 && value[15:8] == 0 && value[3:2] == 0,
                      $sformatf("STATUS %h at the end, expected idle with no context open and no abort pending",
                                value));

    // high-SNR frames that decoded under their own RNTI must be found
    foreach (frame_cands[i]) begin
      if (frame_cands[i].code == CODE_DCI_FOUND) found++;
      if (is_decode(frame_cands[i].code) && frame_cands[i].code != CODE_GATE_REJECT) expect_all_found(frame_cands[i:i]);
    end
    ksc_tb_log::info($sformatf("random: %0d slots, %0d descriptors (%0d frames, %0d found, %0d duplicates, %0d noise, %0d invalid), %0d aborts, %0d short deadlines, %0d read errors, %0d truncated packets, %0d record stalls, %0d host ring waits",
                               slots, all.size(), frame_cands.size(), found, dups_made, noise_made, bad_made,
                               aborts_made, short_deadlines, read_errors_made, truncations, stalls_made,
                               env.host.reuse_waits));
    ksc_tb_log::info($sformatf("random: model decodes with the demasked CRC recomputed %0d, read beats inside another ID's burst %0d",
                               env.sb.dci_crc_checked, env.mem.interleaved_beats));
    if (list_rng != null) begin
      ksc_tb_log::info($sformatf("random: LIST 0/1/2/3 on %0d/%0d/%0d/%0d descriptors", list_made[0], list_made[1],
                                 list_made[2], list_made[3]));
      ksc_tb_log::check(list_made[1] > 0, "the random test made no L = 16 descriptor");
    end
    ksc_tb_log::check(env.mem.pending_errors() == 0, "an injected read error was never used");
    ksc_tb_log::check(aborts_made > 0, "the random test made no abort");
  endtask

  function string outcome(ksc_tb_cand cand);
    return (cand.writes == 0) ? "no record" : {"retired as ", code_name(cand.code)};
  endfunction

  // ==========================================================================
  // Abort while disabled
  // ==========================================================================

  // Carrier 0 is aborted while CTRL.ENABLE is 0, with six of its descriptors waiting in the
  // table for a stream that has not come and twenty more unfetched below the snapshot. Ring 1
  // holds unfetched descriptors too and must not be read until ENABLE is set again.
  task t_abort_disabled();
    ksc_tb_ctx       ctx;
    ksc_tb_cand      first[$];
    ksc_tb_cand      held[$];
    ksc_tb_cand      done_one[$];
    ksc_tb_cand      below[$];
    ksc_tb_cand      above[$];
    ksc_tb_cand      later_one[$];
    placement_t      placed[$];
    int              zero[$] = '{0};
    int              one[$] = '{1};
    longint unsigned disable_cycle;
    longint unsigned abort_cycle;
    longint unsigned done_cycle;
    longint unsigned enable_cycle;
    longint unsigned last_pending = 0;
    longint unsigned limit;
    bit [31:0]       value;
    bit [31:0]       decodes;
    int              snapshot;
    int              issued_zero;
    int              issued_one;
    begin_test(600000);
    env.sb.cancel_check = 1;
    env.frames("smoke", 38, frames);
    ctx = env.new_ctx();
    env.alloc(ctx);
    env.pack_frames(ctx, frames[0:5], zero, placed);
    env.pack_frames(ctx, frames[6:9], one, placed);
    env.make_placed(ctx, placed, first);
    foreach (first[i]) if (first[i].carrier == 0) held.push_back(first[i]); else done_one.push_back(first[i]);
    env.commit(ctx);
    env.post_list(first);
    env.stream(ctx, 1);

    // ring 1 decodes, ring 0 waits in the table for its stream
    limit = env.sys.cycle + 100000;
    while (env.sys.cycle < limit) begin
      bit ready = 1;
      foreach (done_one[i]) if (done_one[i].writes == 0) ready = 0;
      foreach (held[i]) if (!held[i].fetched) ready = 0;
      if (ready) break;
      env.wait_cycles(50);
    end
    foreach (done_one[i]) ksc_tb_log::check(is_decode(done_one[i].code), $sformatf("before the abort: %s retired as %s",
                                                                            done_one[i].describe(), code_name(done_one[i].code)));
    foreach (held[i]) ksc_tb_log::check(held[i].fetched && held[i].writes == 0,
                                        $sformatf("ring 0 descriptor not waiting in the table: %s", held[i].describe()));

    // ENABLE cleared with nothing in flight, then more descriptors on both rings
    env.apb.write(A_CTRL, 32'h0);
    disable_cycle = env.apb.last_access_cycle;
    env.apb.read(A_CNT + 12'(4 * 1), decodes);
    for (int i = 0; i < 20; i++) begin
      ksc_tb_cand copy = held[i % held.size()];
      below.push_back(env.make_cand(ctx, 0, copy.desc.cce, copy.desc.al_log, copy.desc.a, copy.desc.mask, copy.frame));
    end
    foreach (done_one[i]) begin
      ksc_tb_cand copy = done_one[i];
      later_one.push_back(env.make_cand(ctx, 1, copy.desc.cce, copy.desc.al_log, copy.desc.a, copy.desc.mask,
                                        copy.frame));
    end
    later_one.push_back(env.make_cand(ctx, 1, done_one[0].desc.cce, done_one[0].desc.al_log, done_one[0].desc.a,
                                      done_one[0].desc.mask, done_one[0].frame));
    env.post_list(below);
    env.post_list(later_one);
    issued_zero = env.sb.issued[0];
    issued_one  = env.sb.issued[1];
    env.wait_cycles(1000);
    ksc_tb_log::check(env.sb.issued[0] == issued_zero && env.sb.issued[1] == issued_one,
                      $sformatf("descriptors read while ENABLE is 0 without an abort (ring 0 %0d to %0d, ring 1 %0d to %0d)",
                                issued_zero, env.sb.issued[0], issued_one, env.sb.issued[1]));

    // the abort, with read latency long enough to see it pending
    env.mem.rd_lat_min = 150;
    env.mem.rd_lat_max = 300;
    env.host.abort(0);
    abort_cycle = env.sb.aborts[$].write_cycle;
    snapshot    = env.sb.aborts[$].snapshot;
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[0] == 0 && value[8] == 1,
                      $sformatf("STATUS %h read just after the ABORT write (access phases end at %0d and %0d), expected IDLE 0 and carrier 0's abort pending",
                                value, abort_cycle, env.apb.last_access_cycle));
    for (int i = 0; i < 3; i++) begin
      ksc_tb_cand copy = held[i];
      above.push_back(env.make_cand(ctx, 0, copy.desc.cce, copy.desc.al_log, copy.desc.a, copy.desc.mask, copy.frame));
    end
    env.post_list(above);

    // STATUS polled back to back until the pending flag reads 0
    limit = env.sys.cycle + 20000;
    do begin
      env.apb.read(A_STATUS, value);
      if (value[8]) last_pending = env.apb.last_access_cycle - 1;
    end while (value[8] && env.sys.cycle < limit);
    ksc_tb_log::check(value[8] == 0, "carrier 0's abort still pending 20,000 cycles after the ABORT write");
    limit = env.sys.cycle + 2000;
    while (!env.host.abort_done_seen[0] && env.sys.cycle < limit) env.wait_cycles(10);
    done_cycle = env.sb.aborts[$].done_cycle;
    ksc_tb_log::check(env.host.abort_done_seen[0], "no ABORT_DONE for carrier 0 within 20,000 cycles with ENABLE 0");
    ksc_tb_log::check(env.host.irq_seen[IRQ_ABORT_DONE], "IRQ_STATUS.ABORT_DONE never seen");
    if (env.host.abort_done_seen[0]) begin
      ksc_tb_log::info($sformatf("abort with ENABLE 0: ABORT_DONE seen %0d cycles after the ABORT write",
                                 done_cycle - abort_cycle));
    end
    // completion time with ENABLE 0 (section 8.4): the ring's last read beat below the
    // snapshot, then 5 cycles and 68 writer-ready cycles give the latest Q, and the pending flag
    // clears by max(Q + 2, A + 6)
    begin
      longint unsigned last_beat = 0;
      longint unsigned latest_q;
      longint unsigned latest_clear;
      env.wait_cycles(300);
      foreach (held[i]) if (held[i].fetch_cycle > last_beat) last_beat = held[i].fetch_cycle;
      foreach (below[i]) if (below[i].fetch_cycle > last_beat) last_beat = below[i].fetch_cycle;
      latest_q = last_beat;
      while (env.sb.ready_between(last_beat, latest_q) < 68 && latest_q < env.sys.cycle) latest_q++;
      ksc_tb_log::check(env.sb.ready_between(last_beat, latest_q) >= 68, "fewer than 68 writer-ready cycles seen after the last read beat");
      latest_q += 5;
      latest_clear = (latest_q + 2 > abort_cycle + 6) ? latest_q + 2 : abort_cycle + 6;
      ksc_tb_log::info($sformatf("abort with ENABLE 0: ABORT write at %0d, last read beat at %0d, pending read last at %0d, latest clear %0d",
                                 abort_cycle, last_beat, last_pending, latest_clear));
      ksc_tb_log::check(last_pending <= latest_clear,
                        $sformatf("carrier 0's abort read pending at %0d, after the latest clear at %0d (ABORT at %0d, last read beat at %0d)",
                                  last_pending, latest_clear, abort_cycle, last_beat));
    end
    env.host.read_cons(0);
    ksc_tb_log::check(env.host.cons_seen[0] == snapshot,
                      $sformatf("RING_CONS of ring 0 is %0d after the abort, expected the snapshot %0d",
                                env.host.cons_seen[0], snapshot));

    // every ring 0 descriptor below the snapshot retires as ABORTED, nothing else moves
    limit = env.sys.cycle + 20000;
    while (env.sys.cycle < limit) begin
      bit written = 1;
      foreach (held[i]) if (held[i].writes == 0) written = 0;
      foreach (below[i]) if (below[i].writes == 0) written = 0;
      if (written && env.host.res_cons == env.sb.next_seq && env.mem.idle()) break;
      env.host.consume_request = 1;
      env.wait_cycles(50);
    end
    foreach (held[i]) ksc_tb_log::check(held[i].code == CODE_ABORTED,
                                        $sformatf("%s: %s, expected ABORTED", held[i].describe(), outcome(held[i])));
    foreach (below[i]) ksc_tb_log::check(below[i].code == CODE_ABORTED,
                                         $sformatf("%s: %s, expected ABORTED", below[i].describe(), outcome(below[i])));
    ksc_tb_log::check(env.sb.issued[0] == snapshot,
                      $sformatf("ring 0 read up to entry %0d with ENABLE 0, snapshot %0d", env.sb.issued[0], snapshot));
    ksc_tb_log::check(env.sb.issued[1] == issued_one,
                      $sformatf("ring 1 read with ENABLE 0 (%0d entries issued, %0d before)", env.sb.issued[1], issued_one));
    foreach (above[i]) ksc_tb_log::check(!above[i].fetched, $sformatf("read with ENABLE 0 above the snapshot: %s",
                                                                      above[i].describe()));
    foreach (later_one[i]) ksc_tb_log::check(!later_one[i].fetched, $sformatf("read with ENABLE 0: %s",
                                                                              later_one[i].describe()));
    env.apb.read(A_CNT + 12'(4 * 1), value);
    ksc_tb_log::check(value == decodes, $sformatf("CNT_DECODE went from %0d to %0d with ENABLE 0", decodes, value));
    foreach (env.sb.cands[k]) begin
      ksc_tb_cand cand = env.sb.cands[k];
      if (cand.writes != 0 && cand.aw_cycle > disable_cycle && is_decode(cand.code)) begin
        ksc_tb_log::error($sformatf("decoded record written with ENABLE 0: %s as %s", cand.describe(), code_name(cand.code)));
      end
    end
    env.wait_cycles(50);
    env.apb.read(A_STATUS, value);
    ksc_tb_log::check(value[0] == 1 && value[15:8] == 0,
                      $sformatf("STATUS %h once the abort's records were awaited, expected IDLE and no abort pending", value));

    // ENABLE again: ring 1 and ring 0 above the snapshot decode
    env.host.enable();
    enable_cycle = env.apb.last_access_cycle;
    env.stream(ctx, 0);
    env.wait_drained("records after ENABLE");
    foreach (above[i]) begin
      ksc_tb_log::check(above[i].fetch_cycle > enable_cycle && is_decode(above[i].code),
                        $sformatf("after ENABLE: %s read at %0d retired as %s", above[i].describe(), above[i].fetch_cycle,
                                  code_name(above[i].code)));
    end
    foreach (later_one[i]) begin
      ksc_tb_log::check(later_one[i].fetch_cycle > enable_cycle && is_decode(later_one[i].code),
                        $sformatf("after ENABLE: %s read at %0d retired as %s", later_one[i].describe(),
                                  later_one[i].fetch_cycle, code_name(later_one[i].code)));
    end
    expect_all_found(above);
    expect_all_found(later_one);
    next_slot_decodes(frames[0:18]);
    env.finish();
  endtask
endclass
