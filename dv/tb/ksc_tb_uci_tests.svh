// ----------------------------------------------------------------------------
// ksc_tb_uci_tests.svh : UCI tests of the top level
// ----------------------------------------------------------------------------

typedef struct {
  int  a;
  int  e_uci;
  real eb_n0;
} uci_case_t;

class ksc_tb_uci_tests extends ksc_tb_bounds;

  ksc_model_rng rng;
  ksc_model_scl cost_scl;

  function new(ksc_tb_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "uci_accuracy", "uci_corners", "uci_checks", "uci_cancel", "uci_dr16", "uci_pay_err", "uci_reset", "uci_mix",
          "uci_latency", "uci_sb_check", "uci_pay_base": begin
        env.test = name;
        env.uci  = (name != "uci_sb_check");
        ksc_tb_log::strict_reset = (name == "uci_reset");
        rng      = new(longint'(env.seed) * 7919 + 17);
        ksc_tb_log::info($sformatf("test %s, %0d cores, PBCH %0d, gate %0d", name, env.num_cores, env.pbch_en,
                                   env.gate_en));
        if (name == "uci_accuracy") t_uci_accuracy();
        else if (name == "uci_corners") t_uci_corners();
        else if (name == "uci_checks") t_uci_checks();
        else if (name == "uci_cancel") t_uci_cancel();
        else if (name == "uci_dr16") t_uci_dr16();
        else if (name == "uci_pay_err") t_uci_pay_err();
        else if (name == "uci_reset") t_uci_reset();
        else if (name == "uci_mix") t_uci_mix();
        else if (name == "uci_latency") t_uci_latency();
        else if (name == "uci_pay_base") t_uci_pay_base();
        else t_uci_sb_check();
      end
      default: super.run(name);
    endcase
  endtask

  // ==========================================================================
  // Slots of UCIs
  // ==========================================================================

  function uci_case_t uci_case(int a, int e_uci, real eb_n0 = 6.0);
    uci_case_t item;
    item.a     = a;
    item.e_uci = e_uci;
    item.eb_n0 = eb_n0;
    return item;
  endfunction

  // ==========================================================================
  // Cycle model of a UCI
  // ==========================================================================

  // Decode cycles of one segment by the per-node latencies of the Decoder Algorithm, section 8,
  // at a list size, without the fixed overhead
  function int walk_cycles(ksc_model_code code, int list_size);
    int sum = 0;
    if (cost_scl == null) cost_scl = new;
    cost_scl.list_size = list_size;
    cost_scl.code      = code;
    cost_scl.build_schedule();
    foreach (cost_scl.schedule[i]) sum += cost_scl.op_cycles(cost_scl.schedule[i], list_size);
    return sum;
  endfunction

  // Rate recovery of a segment: the coded-bit deinterleaver writes and reads E_r LLRs at up to
  // 8 per cycle, with groups cut at column and row ends (2 T more), before the N-LLR pass
  static function int recovery_cycles(int e_r, int n);
    int t = 0;
    while (t * (t + 1) / 2 < e_r) t++;
    return 2 * ((e_r + 7) / 8) + 2 * t + n / 8;
  endfunction

  // Most cycles that a UCI can hold a core and the shared rate recovery: every segment's walk
  // with the largest fixed overhead of 40, plus its rate recovery as if it never overlapped
  function int uci_cost_max(ksc_tb_uci uci, int list_size);
    int sum = 0;
    if (!uci.valid()) return 0;
    for (int r = 0; r < uci.segments; r++) begin
      ksc_model_code code = uci.code(r);
      sum += walk_cycles(code, list_size) + 40 + recovery_cycles(uci.e_r, code.n);
    end
    return sum;
  endfunction

  // Fewest cycles that a UCI holds a core: the walks alone
  function int uci_cost_min(ksc_tb_uci uci, int list_size);
    int sum = 0;
    if (!uci.valid()) return 0;
    for (int r = 0; r < uci.segments; r++) sum += walk_cycles(uci.code(r), list_size);
    return sum;
  endfunction

  // ==========================================================================
  // Slots of UCIs
  // ==========================================================================

  // Packs UCIs into the 8 carrier regions of one slot, each UCI from the next free row of its
  // carrier. A carrier holds up to 64 CCEs unless one UCI needs more, and the bank holds 512.
  // Regions start on multiples of 4 CCEs. Returns the number of cases taken from first on.
  // A budget above 0 also stops the slot before the cycle model's bound on its last record,
  // the stream of its rows plus its load over the cores plus two of its largest UCIs, would
  // pass the budget.
  function int pack_ucis(ksc_tb_ctx ctx, const ref uci_case_t cases[$], input int first,
                         ref ksc_tb_cand cands[$], input int budget = 0);
    int rows[8];
    int sizes[8];
    int carrier = 0;
    int taken = 0;
    int used_cces = 0;
    int c_of[$];
    int row_of[$];
    longint load = 0;
    int     largest = 0;
    int     all_rows = 0;
    for (int i = first; i < cases.size(); i++) begin
      int need_rows = (cases[i].e_uci + 15) / 16;
      int limit;
      int cces;
      bit placed = 0;
      if (budget > 0) begin
        ksc_tb_uci probe = new(cases[i].a, cases[i].e_uci);
        int        cost = uci_cost_max(probe, (env.list_default == 1) ? 16 : 8);
        int        top = (cost > largest) ? cost : largest;
        if (taken > 0 && (load + cost) / env.num_cores + 2 * top + (all_rows + need_rows) * 5 / 4 > budget) break;
        load += cost;
        largest = top;
        all_rows += need_rows;
      end
      while (carrier < 8 && !placed) begin
        limit = (need_rows > 432) ? need_rows : 432;
        cces  = ((16 * (rows[carrier] + need_rows) + LLRS_PER_CCE - 1) / LLRS_PER_CCE + 3) / 4 * 4;
        if (rows[carrier] + need_rows <= limit && used_cces - sizes[carrier] + cces <= 512) begin
          c_of.push_back(carrier);
          row_of.push_back(rows[carrier]);
          rows[carrier] += need_rows;
          used_cces += cces - sizes[carrier];
          sizes[carrier] = cces;
          placed = 1;
        end else begin
          carrier++;
        end
      end
      if (!placed) break;
      taken++;
    end

    // regions back to back, sized to their rows, then the soft bits
    begin
      int base = 0;
      for (int c = 0; c < 8; c++) begin
        ctx.region_base[c] = base;
        ctx.region_size[c] = sizes[c];
        base += sizes[c] / 4;
      end
    end
    env.alloc(ctx);
    for (int j = 0; j < taken; j++) begin
      uci_case_t  item = cases[first+j];
      ksc_tb_cand cand = env.make_uci(ctx, c_of[j], row_of[j], item.a, item.e_uci);
      if (cand.uci.valid()) env.place_uci(ctx, cand, rng, uci_es_n0(item.eb_n0, item.a, item.e_uci));
      cands.push_back(cand);
    end
    return taken;
  endfunction

  // Every case in as many slots as it needs, each slot committed once a context is free. With
  // fit set, a slot holds only the load that the cycle model lets it finish within 3/4 of its
  // deadline, and the next slot is committed only once every record of the last one is
  // written, so that two slots never share the cores.
  task uci_slots(const ref uci_case_t cases[$], ref ksc_tb_cand all[$], input int deadline = 100000,
                 input bit fit = 0);
    int first = 0;
    while (first < cases.size()) begin
      ksc_tb_ctx  ctx = env.new_ctx();
      ksc_tb_cand cands[$];
      int         taken;
      for (int c = 0; c < 8; c++) ctx.deadline[c] = arg_int("SLOT_DEADLINE", deadline);
      if (fit) env.wait_drained("UCI slot");
      taken = pack_ucis(ctx, cases, first, cands, fit ? 3 * ctx.deadline[0] / 4 : 0);
      if (taken == 0) begin
        ksc_tb_log::error($sformatf("UCI A %0d E_UCI %0d fits no slot", cases[first].a, cases[first].e_uci));
        return;
      end
      first += taken;
      env.wait_free_ctx();
      env.commit(ctx);
      env.post_list(cands);
      env.stream_all(ctx);
      all = {all, cands};
    end
  endtask

  // At high SNR every valid UCI must be found
  function void expect_uci_found(ksc_tb_cand cands[$]);
    foreach (cands[i]) begin
      if (cands[i].uci == null || !cands[i].uci.valid()) continue;
      if (cands[i].code != CODE_UCI_FOUND) begin
        ksc_tb_log::error($sformatf("high-SNR UCI not found (%s): %s, %s", code_name(cands[i].code), cands[i].describe(),
                                    cands[i].uci.describe()));
      end
    end
  endfunction

  function void expect_code(ksc_tb_cand cand, int code);
    ksc_tb_log::check(cand.code == code, $sformatf("expected %s, seen %s: %s", code_name(code), code_name(cand.code),
                                                   cand.describe()));
  endfunction

  // ==========================================================================
  // Accuracy
  // ==========================================================================

  // Block errors of the block against the model's floating-point L = 8 decoder on the same
  // soft bits, at one Eb/N0 of a class. The scoreboard also holds every record and payload
  // slot to the bit-exact model.
  task t_uci_accuracy();
    string        name   = arg_str("UCI_CLASS", "mid");
    real          eb_n0  = arg_str("EBN0", "2.5").atoreal();
    int           count  = arg_int("FRAMES", 24);
    uci_case_t    cases[$];
    ksc_tb_cand   all[$];
    int           float_errors = 0;
    int           float8_errors = 0;
    int           fixed8_errors = 0;
    int           list_size = (env.list_default == 1) ? 16 : 8;
    ksc_model_scl float_scl = new;
    begin_test(4000000);
    for (int i = 0; i < count; i++) begin
      int a;
      int e_uci;
      uci_class_frame(name, i, a, e_uci);
      cases.push_back(uci_case(a, e_uci, eb_n0));
    end
    uci_slots(cases, all, 60000, 1);
    env.finish();

    foreach (all[i]) begin
      uci_outcome_t outcome = all[i].uci.decode(float_scl, all[i].uci.llr, 0, list_size);
      if (all[i].uci.block_error(outcome)) float_errors++;
      if (list_size == 16) begin
        outcome = all[i].uci.decode(float_scl, all[i].uci.llr, 0, 8);
        if (all[i].uci.block_error(outcome)) float8_errors++;
        outcome = all[i].uci.decode(float_scl, all[i].uci.llr, 1, 8);
        if (all[i].uci.block_error(outcome)) fixed8_errors++;
      end
    end
    ksc_tb_log::info($sformatf("UCI accuracy (class %s, Eb/N0 %.2f dB, %0d frames, L = %0d): block errors RTL %0d, model fixed point %0d, model floating point %0d",
                               name, eb_n0, count, list_size, env.sb.uci_block_errors, env.sb.uci_model_errors,
                               float_errors));
    if (list_size == 16) begin
      ksc_tb_log::info($sformatf("UCI accuracy (class %s, Eb/N0 %.2f dB, %0d frames): block errors L = 8 / L = 16: model fixed point %0d / RTL %0d, model floating point %0d / %0d",
                                 name, eb_n0, count, fixed8_errors, env.sb.uci_block_errors, float8_errors, float_errors));
    end
    ksc_tb_log::check(env.sb.uci_sent == count, $sformatf("%0d UCIs decoded, expected %0d", env.sb.uci_sent, count));
    ksc_tb_log::check(real'(env.sb.uci_block_errors) <= 1.25 * real'(float_errors) + 3.0,
                      $sformatf("RTL block errors %0d above 1.25 x %0d + 3 of the floating-point L = %0d decoder",
                                env.sb.uci_block_errors, float_errors, list_size));
  endtask

  // ==========================================================================
  // Corner cases
  // ==========================================================================

  // A and E_UCI at the limits of segmentation, parity-check bits, code size, the coded-bit
  // interleaver and de-repetition, at high SNR. PAY_BASE is rewritten between the two halves,
  // with the block idle, and the result ring holds 8 entries, so payload slots are reused.
  task t_uci_corners();
    uci_case_t  cases[$];
    uci_case_t  second[$];
    ksc_tb_cand all[$];
    bit [31:0]  value;
    begin_test(6000000, -1, 3);

    // PAY_BASE access rules
    env.apb.read(A_PAY_BASE_LO, value);
    ksc_tb_log::check(value == {env.pay_base[31:8], 8'h0}, $sformatf("PAY_BASE_LO reads %h", value));
    env.apb.read(A_PAY_BASE_HI, value);
    ksc_tb_log::check(value == {24'h0, env.pay_base[39:32]}, $sformatf("PAY_BASE_HI reads %h", value));

    // payload size limits and segmentation
    cases.push_back(uci_case(12, 200));
    cases.push_back(uci_case(19, 200));
    cases.push_back(uci_case(20, 200));
    cases.push_back(uci_case(359, 800));
    cases.push_back(uci_case(360, 1087));
    cases.push_back(uci_case(360, 1088));
    cases.push_back(uci_case(1012, 1087, 12.0));
    cases.push_back(uci_case(1012, 2100));
    cases.push_back(uci_case(1013, 1087, 12.0));
    cases.push_back(uci_case(1013, 2100));
    cases.push_back(uci_case(1706, 3600));

    // n_PC^wm at E - K + 3 = 192 and 193
    cases.push_back(uci_case(12, 207));
    cases.push_back(uci_case(12, 208));
    cases.push_back(uci_case(19, 214));
    cases.push_back(uci_case(19, 215));

    // K + n_PC against E_r: E_UCI = A + 8 retires as BAD_DESCRIPTOR, A + 9 decodes
    for (int a = 12; a <= 19; a++) begin
      cases.push_back(uci_case(a, a + 8));
      cases.push_back(uci_case(a, a + 9));
    end

    // odd A with a filler bit
    cases.push_back(uci_case(361, 1088));
    cases.push_back(uci_case(1705, 3500));

    // E_r at N
    cases.push_back(uci_case(200, 512));
    cases.push_back(uci_case(400, 1024));
    cases.push_back(uci_case(1000, 2048));

    // E_r at T(T + 1) / 2 and at 8,192, and an odd E_UCI whose last LLR no segment uses
    second.push_back(uci_case(300, 4950));
    second.push_back(uci_case(500, 10100));
    second.push_back(uci_case(1706, 16256));
    second.push_back(uci_case(20, 8192));
    second.push_back(uci_case(300, 8192));
    second.push_back(uci_case(1706, 16384));
    second.push_back(uci_case(1706, 16385));

    uci_slots(cases, all, 60000);
    env.wait_drained("first UCI corner slots");
    wait_idle();
    env.pay_base = 40'h45_6800_1200;
    env.host.setup_payload(env.pay_base);
    uci_slots(second, all, 60000);
    env.finish();
    expect_uci_found(all);
    foreach (all[i]) begin
      if (!all[i].uci.valid()) expect_code(all[i], CODE_BAD_DESCRIPTOR);
    end
    ksc_tb_log::check(env.sb.uci_filler >= 3 && env.sb.uci_segmented >= 10,
                      $sformatf("%0d UCIs with a filler and %0d of two segments decoded", env.sb.uci_filler,
                                env.sb.uci_segmented));
  endtask

  task wait_idle();
    bit [31:0] value;
    int        polls = 0;
    do begin
      env.wait_cycles(16);
      env.apb.read(A_STATUS, value);
      polls++;
    end while (!value[0] && polls < 10000);
    ksc_tb_log::check(value[0] == 1, "STATUS.IDLE never read 1");
  endtask

  // ==========================================================================
  // Descriptor checks of TYPE 2
  // ==========================================================================

  // Each BAD_DESCRIPTOR rule of a UCI, a UCI that ends exactly at its region's end beside one
  // that passes it by one LLR, a UCI for a slot that is not open, one whose region is
  // truncated below its last LLR and one whose soft bits never arrive
  task t_uci_checks();
    ksc_tb_ctx  ctx = env.new_ctx();
    ksc_tb_cand cands[$];
    ksc_tb_cand truncated;
    ksc_tb_cand underrun;
    ksc_tb_cand stale;
    ksc_tb_cand fits;
    ksc_tb_cand past;
    ksc_tb_cand covered;
    ksc_tb_packet cut;
    int         bad[$][2];
    begin_test(2000000);
    for (int c = 0; c < 8; c++) begin
      ctx.region_base[c] = 16 * c;
      ctx.region_size[c] = 64;
      ctx.deadline[c]    = 150000;
    end
    ctx.region_size[0] = 5;
    ctx.deadline[3] = 40000;
    env.alloc(ctx);

    // A outside 12 .. 1,706, E_r above 8,192 with one and two segments, K + n_PC above E_r
    bad = '{'{11, 200}, '{1707, 3600}, '{0, 200}, '{2047, 4200}, '{300, 8193}, '{1706, 16386},
            '{12, 20}, '{300, 310}, '{1706, 1700}};
    foreach (bad[i]) cands.push_back(env.make_uci(ctx, 1, 0, bad[i][0], bad[i][1]));

    // region of 5 CCEs (540 LLRs): 16 x 10 + 380 = 540 fits, 381 does not
    fits = env.make_uci(ctx, 0, 10, 100, 380);
    past = env.make_uci(ctx, 0, 10, 100, 381);
    env.place_uci(ctx, fits, rng, uci_es_n0(6.0, 100, 380));
    cands.push_back(fits);
    cands.push_back(past);

    // truncation: carrier 2's packet ends after 100 rows, below the second UCI
    covered   = env.make_uci(ctx, 2, 0, 40, 1200);
    truncated = env.make_uci(ctx, 2, 90, 40, 400);
    env.place_uci(ctx, covered, rng, uci_es_n0(6.0, 40, 1200));
    cands.push_back(covered);
    cands.push_back(truncated);

    // carrier 3 streams nothing, so its UCI retires as UNDERRUN at its deadline
    underrun = env.make_uci(ctx, 3, 0, 200, 600);
    cands.push_back(underrun);

    // a slot number no context holds
    stale = env.make_uci(ctx, 4, 0, 200, 600);
    stale.desc.slot = ctx.slot + 100;
    cands.push_back(stale);

    env.commit(ctx);
    env.post_list(cands);
    for (int c = 0; c < 8; c++) if (c != 2 && c != 3) env.stream(ctx, c);
    cut = env.packet(ctx, 2);
    cut.send_beats = 100;
    env.demap.send(cut);
    env.finish();
    for (int i = 0; i < bad.size(); i++) expect_code(cands[i], CODE_BAD_DESCRIPTOR);
    expect_code(fits, CODE_UCI_FOUND);
    expect_code(past, CODE_BAD_DESCRIPTOR);
    expect_code(covered, CODE_UCI_FOUND);
    expect_code(truncated, CODE_TRUNCATED);
    expect_code(underrun, CODE_UNDERRUN);
    expect_code(stale, CODE_STALE_SLOT);
  endtask

  // ==========================================================================
  // Cancels after segment 0
  // ==========================================================================

  // CNT_DECODE counts each segment that a core takes, so a count of two for a lone UCI shows
  // that its segment 0 has finished. Round 0 aborts the carrier then, and round 1 sets the
  // deadline to the cycle that round 0 measured plus a margin and checks that segment 1 had
  // started before the expiry. Segment 1 (K = 864, N = 1,024) decodes for far longer than the
  // 800-cycle margin. A later UCI with A > 140 must then decode normally.
  task t_uci_cancel();
    int              offset = -1;
    bit [31:0]       value;
    begin_test(2000000);
    env.wait_cycles(10);
    for (int round = 0; round < 2; round++) begin
      ksc_tb_ctx       ctx = env.new_ctx();
      ksc_tb_cand      victim;
      ksc_tb_cand      after;
      int              base_count;
      longint unsigned second_cycle = NEVER;
      longint unsigned limit;
      for (int c = 0; c < 8; c++) ctx.deadline[c] = 100000;
      if (round == 1) ctx.deadline[1] = offset + 800;
      env.alloc(ctx);
      victim = env.make_uci(ctx, 1, 0, 1706, 3412);
      env.place_uci(ctx, victim, rng, uci_es_n0(6.0, 1706, 3412));
      env.wait_free_ctx();
      env.apb.read(A_CNT + 12'(4 * 1), value);
      base_count = int'(value);
      env.commit(ctx);
      env.post(victim);
      env.publish_all();
      env.stream(ctx, 1);

      // second segment taken
      limit = env.sys.cycle + 60000;
      while (env.sys.cycle < limit) begin
        env.apb.read(A_CNT + 12'(4 * 1), value);
        if (int'(value) >= base_count + 2) begin
          second_cycle = env.apb.last_access_cycle;
          break;
        end
      end
      ksc_tb_log::check(second_cycle != NEVER, "segment 1 of the UCI was never taken by a core");
      if (round == 0) begin
        offset = int'(second_cycle - ctx.commit_cycle);
        env.host.abort(1);
        env.wait_drained("UCI aborted after segment 0");
        expect_code(victim, CODE_ABORTED);
        if (second_cycle != NEVER && victim.code == CODE_ABORTED) env.sb.cg_event.sample(19);
        ksc_tb_log::info($sformatf("abort %0d cycles after the commit, segment 1 taken", offset));
      end else begin
        env.wait_drained("UCI expired after segment 0");
        ksc_tb_log::check(second_cycle < ctx.expiry(1),
                          $sformatf("segment 1 was taken in cycle %0d, after the expiry in %0d", second_cycle,
                                    ctx.expiry(1)));
        expect_code(victim, CODE_DEADLINE);
        if (second_cycle < ctx.expiry(1) && victim.code == CODE_DEADLINE) env.sb.cg_event.sample(19);
      end

      // the core and its payload buffer are free again
      after = env.make_uci(ctx, 2, 0, 1200, 2400);
      env.place_uci(ctx, after, rng, uci_es_n0(6.0, 1200, 2400));
      env.post(after);
      env.publish_all();
      env.stream(ctx, 2);
      env.wait_drained("UCI after the cancel");
      expect_code(after, CODE_UCI_FOUND);
    end
    env.finish();
  endtask

  // ==========================================================================
  // DR-16 on one core
  // ==========================================================================

  // A DCI X decodes in full while UCI U, younger than UCI W, has its soft bits first. W's soft
  // bits arrive from 200 to 6,200 cycles later over the rounds, so that W becomes ready around
  // the dispatch and the decode of U's segment 0. Both UCIs carry payloads above 140 bits. A
  // lost reservation of segment 1 hangs the core, which the watchdog reports.
  task t_uci_dr16();
    int         rounds = arg_int("DR16_ROUNDS", 8);
    ksc_tb_cand all[$];
    begin_test(4000000);
    if (env.num_cores != 1) ksc_tb_log::info("DR-16 aims at the one-core build; this build has two cores");
    for (int round = 0; round < rounds; round++) begin
      ksc_tb_ctx  ctx = env.new_ctx();
      ksc_tb_cand x;
      ksc_tb_cand w;
      ksc_tb_cand u;
      ctx.et_en   = 0;
      ctx.gate_en = 0;
      for (int c = 0; c < 8; c++) ctx.deadline[c] = 60000;
      env.alloc(ctx);
      x = env.make_cand(ctx, 0, 0, 3, 140, 16'h000F);
      w = env.make_uci(ctx, 1, 0, 1200, 2400);
      u = env.make_uci(ctx, 2, 0, 1706, 3412);
      env.place_uci(ctx, w, rng, uci_es_n0(6.0, 1200, 2400));
      env.place_uci(ctx, u, rng, uci_es_n0(6.0, 1706, 3412));
      env.wait_free_ctx();
      env.commit(ctx);

      // W's descriptor returns before U's, so W is the older entry
      env.post(x);
      env.post(w);
      env.publish_all();
      while (!w.fetched) @(posedge env.sys.clk);
      env.post(u);
      env.publish_all();
      env.stream(ctx, 0);
      env.stream(ctx, 2);
      env.stream(ctx, 1, 200 + 6000 * round / ((rounds > 1) ? rounds - 1 : 1));
      for (int c = 3; c < 8; c++) env.stream(ctx, c);
      all.push_back(w);
      all.push_back(u);
    end
    env.finish();
    expect_uci_found(all);
  endtask

  // ==========================================================================
  // Payload write errors
  // ==========================================================================

  // The payload writes of two UCI_FOUND records return SLVERR and DECERR. Each record is still
  // written, as PAY_ERROR with the UCI_FOUND fields, ERR_STATUS.REC_WRITE is set and ERR_ADDR
  // holds the last failed payload address. The next slot decodes.
  task t_uci_pay_err();
    uci_case_t  cases[$];
    ksc_tb_cand all[$];
    bit [31:0]  lo;
    bit [31:0]  hi;
    bit [39:0]  slots_end;
    begin_test(2000000);
    slots_end = env.pay_base + 40'(PAY_SLOT_BYTES << env.res_log) - 1;
    env.mem.inject_write_error(env.pay_base, slots_end, 2'b10, 1, 1);
    env.mem.inject_write_error(env.pay_base, slots_end, 2'b11, 1, 3);
    for (int i = 0; i < 8; i++) cases.push_back(uci_case(150 + 200 * i, 3 * (150 + 200 * i)));
    uci_slots(cases, all);
    env.wait_drained("UCI slot with payload write errors");
    ksc_tb_log::check(env.mem.pending_errors() == 0, "payload write errors left unused");
    env.apb.read(A_ERR_ADDR_LO, lo);
    env.apb.read(A_ERR_ADDR_HI, hi);
    ksc_tb_log::check({hi[7:0], lo} == env.sb.last_failed_addr && env.sb.is_payload(env.sb.last_failed_addr),
                      $sformatf("ERR_ADDR %h%h, expected the failed payload write at %h", hi[7:0], lo,
                                env.sb.last_failed_addr));
    cases.delete();
    for (int i = 0; i < 4; i++) cases.push_back(uci_case(300 + 400 * i, 2 * (300 + 400 * i)));
    uci_slots(cases, all);
    env.finish();
    ksc_tb_log::check(env.sb.code_count[CODE_PAY_ERROR] == 2,
                      $sformatf("%0d PAY_ERROR records, expected 2", env.sb.code_count[CODE_PAY_ERROR]));
    ksc_tb_log::check(env.host.lost == 0, $sformatf("host lost %0d records", env.host.lost));
  endtask

  // ==========================================================================
  // Reset in mid-payload
  // ==========================================================================

  // W_READY is held low, so a payload burst is caught between its AW handshake and its last
  // beat. The block and its bus partners are reset there, with an ID read in the first cycle
  // after reset. No record of the old slot may follow, and a new slot of UCIs decodes.
  task t_uci_reset();
    uci_case_t  cases[$];
    ksc_tb_cand all[$];
    bit         caught = 0;
    longint unsigned limit;
    begin_test(2000000);
    env.mem.w_ready_pct = 5;
    for (int i = 0; i < 6; i++) cases.push_back(uci_case(1706 - 100 * i, 3412 - 200 * i));
    uci_slots(cases, all);
    limit = env.sys.cycle + 200000;
    while (!caught && env.sys.cycle < limit) begin
      @(posedge env.sys.clk);
      // W beats follow the AW order, so the beats taken belong to the oldest AW
      if (env.mem.aw_q.size() != 0 && env.sb.is_payload(env.mem.aw_q[0].addr) && env.mem.w_beats.size() > 0)
        caught = 1;
    end
    ksc_tb_log::check(caught, "no payload burst was in flight");
    if (caught) env.sb.cg_event.sample(20);
    ksc_tb_log::info("reset in the middle of a payload burst");
    env.reset(5, 1);
    env.mem.w_ready_pct = arg_int("W_READY", 70);
    env.setup();
    env.wait_cycles(200);
    all.delete();
    uci_slots(cases, all);
    env.finish();
    expect_uci_found(all);
  endtask

  // ==========================================================================
  // Random high-SNR UCIs
  // ==========================================================================

  // UCIs of every class with random sizes and code rates over several slots, run by every
  // build and with backpressure on the write channel
  task t_uci_mix();
    int         count = arg_int("FRAMES", 24);
    uci_case_t  cases[$];
    ksc_tb_cand all[$];
    begin_test(4000000, -1, arg_int("RES_LOG", 4));
    for (int i = 0; i < count; i++) begin
      int a;
      int e_uci;
      case (rng.range(0, 2))
        0:       a = rng.range(12, 19);
        1:       a = rng.range(20, 359);
        default: a = rng.range(360, 1706);
      endcase
      e_uci = a + 9 + rng.range(0, 3 * a);
      if (e_uci < a + 12) e_uci = a + 12;
      begin
        ksc_tb_uci check = new(a, e_uci);
        if (!check.valid()) e_uci = 3 * a;
      end
      cases.push_back(uci_case(a, e_uci));
    end
    uci_slots(cases, all);
    env.finish();
    expect_uci_found(all);
  endtask

  // ==========================================================================
  // PAY_BASE write against a payload burst's AWVALID
  // ==========================================================================

  // Four UCI records of A <= 140 hold every write entry with their responses held, so the
  // payload burst of a later UCI of A = 300 waits. The responses go out in cycle let_go, and
  // the burst's AWVALID rises d cycles later, d as measured in round 0. Each later round writes
  // PAY_BASE_LO or PAY_BASE_HI with its access phase W aimed from 3 cycles before to 1 cycle
  // after that rise X, while AWREADY is held low until X + 3. The burst must use the old base
  // exactly when X <= W + 1 and keep its address until the handshake.
  task t_uci_pay_base();
    int              lead = arg_int("APB_LEAD", 3);
    int              sweeps = arg_int("PAY_BASE_SWEEPS", 1);
    int              size = 1 << 4;
    int              d = -1;
    int              seen[5];
    string           spread = "";
    bit [39:0]       base = env.pay_base;
    longint unsigned limit;
    begin_test(4000000, -1, 4);

    for (int round = 0; round <= 10 * sweeps; round++) begin
      ksc_tb_ctx       ctx = env.new_ctx();
      ksc_tb_cand      holders[$];
      ksc_tb_cand      target;
      int              aim = 3 - (round - 1) % 5;
      bit              high = ((round - 1) / 5) % 2;
      int              p = env.sb.next_seq + 4;
      bit [39:0]       written = base;
      bit [39:0]       expected;
      bit [39:0]       rise_addr;
      bit [39:0]       shake_addr;
      longint unsigned let_go;
      longint unsigned rise = NEVER;
      longint unsigned shake = NEVER;
      longint unsigned w = NEVER;
      int              offset;

      for (int c = 0; c < 8; c++) ctx.deadline[c] = 80000;
      env.alloc(ctx);
      for (int c = 0; c < 4; c++) begin
        holders.push_back(env.make_uci(ctx, c, 0, 100, 300));
        env.place_uci(ctx, holders[c], rng, uci_es_n0(6.0, 100, 300));
      end
      target = env.make_uci(ctx, 4, 0, 300, 900);
      env.place_uci(ctx, target, rng, uci_es_n0(6.0, 300, 900));

      // four records written, their responses held
      env.mem.b_not_before = NEVER;
      env.wait_free_ctx();
      env.commit(ctx);
      env.post_list(holders);
      env.post(target);
      env.publish_all();
      for (int c = 0; c < 4; c++) env.stream(ctx, c);
      limit = env.sys.cycle + 40000;
      while (env.mem.b_q.size() < 4 && env.sys.cycle < limit) env.wait_cycles(1);
      ksc_tb_log::check(env.mem.b_q.size() == 4,
                        $sformatf("round %0d: %0d of 4 record writes complete", round, env.mem.b_q.size()));

      // the UCI decodes and its payload waits for a write entry
      env.stream(ctx, 4);
      env.wait_cycles(20000);
      ksc_tb_log::check(!env.mem.vif.awvalid, $sformatf("round %0d: AWVALID high with 4 writes outstanding", round));

      // responses released, PAY_BASE written at the aimed cycle. The host keeps off APB
      // meanwhile, because an access of its own would delay the write.
      env.host.stop();
      let_go = env.sys.cycle + 40;
      env.mem.aw_ready_pct = 0;
      env.mem.b_not_before = let_go;
      fork
        begin
          while (shake == NEVER && env.sys.cycle < let_go + 2000) begin
            @(posedge env.sys.clk);
            if (env.mem.vif.awvalid && rise == NEVER) begin
              rise      = env.sys.cycle;
              rise_addr = env.mem.vif.awaddr;
            end
            if (rise != NEVER && env.sys.cycle >= rise + 3) env.mem.aw_ready_pct = 100;
            if (env.mem.vif.awvalid && env.mem.vif.awready) begin
              shake      = env.sys.cycle;
              shake_addr = env.mem.vif.awaddr;
            end
          end
        end
        if (round > 0) begin
          written = high ? {~base[39:32], base[31:0]} : {base[39:32], base[31:8] ^ 24'h80_0000, 8'h00};
          env.wait_until_cycle(let_go + longint'(d) - longint'(aim) - longint'(lead));
          if (high) env.apb.write(A_PAY_BASE_HI, {24'h0, written[39:32]});
          else env.apb.write(A_PAY_BASE_LO, {written[31:8], 8'h00});
          w = env.apb.last_access_cycle;
        end
      join
      env.mem.aw_ready_pct = arg_int("AW_READY", 70);
      env.host.start();

      if (rise == NEVER || shake == NEVER) begin
        ksc_tb_log::error($sformatf("round %0d: no payload burst after the responses were released", round));
        break;
      end
      if (round == 0) begin
        d = int'(rise - let_go);
        ksc_tb_log::info($sformatf("payload AWVALID rises %0d cycles after the held responses go out", d));
      end

      // old base through W + 1, new base from W + 2 (interface specification, section 15.7)
      offset   = (w == NEVER) ? 99 : int'(rise) - int'(w);
      expected = (w != NEVER && rise >= w + 2) ? written : base;
      expected = expected + 40'(PAY_SLOT_BYTES * (p % size));
      env.sb.pay_base = (w != NEVER && rise >= w + 2) ? written : base;
      ksc_tb_log::check(rise_addr == expected,
                        $sformatf("round %0d: PAY_BASE %s written in cycle %0d, AWVALID rose in %0d: AWADDR %h, expected %h",
                                  round, high ? "HI" : "LO", w, rise, rise_addr, expected));
      ksc_tb_log::check(shake_addr == rise_addr,
                        $sformatf("round %0d: AWADDR %h at the rise, %h at the handshake in %0d", round, rise_addr,
                                  shake_addr, shake));
      if (offset >= -1 && offset <= 3) seen[offset+1]++;
      if (round > 0) spread = {spread, $sformatf(" %s%0d", high ? "h" : "l", offset)};
      base = written;
      env.wait_drained($sformatf("PAY_BASE round %0d", round));
      expect_code(target, CODE_UCI_FOUND);
    end

    ksc_tb_log::info($sformatf("PAY_BASE writes against AWVALID (register and X - W):%s", spread));
    ksc_tb_log::check(seen[2] != 0 && seen[3] != 0,
                      "no PAY_BASE write landed in the cycle before or two cycles before AWVALID rose");
    env.finish();
  endtask

  // ==========================================================================
  // Latency
  // ==========================================================================

  // A UCI of A = 1,706 and E_UCI = 16,384 on an idle block must retire within 8,000 cycles of
  // its dispatch at L = 8 and within 10,000 at L = 16. Dispatch and retirement are not seen at
  // the ports, so the test measures from the earliest dispatch (soft bits covered and
  // descriptor returned) to the AW handshake of the payload burst, which follows the hand-off.
  task t_uci_latency();
    uci_case_t       cases[$];
    ksc_tb_cand      all[$];
    longint unsigned cycles;
    int              bound = (env.list_default == 1) ? 10000 : 8000;
    begin_test(400000);
    cases.push_back(uci_case(1706, 16384));
    uci_slots(cases, all);
    env.finish();
    expect_uci_found(all);
    if (all[0].pay_seen && all[0].ready_cycle != NEVER) begin
      cycles = all[0].pay_aw_cycle - all[0].ready_cycle;
      ksc_tb_log::info($sformatf("UCI A = 1706, E_UCI = 16384, L = %0d: %0d cycles from ready to the payload AW (bound %0d)",
                                 (env.list_default == 1) ? 16 : 8, cycles, bound));
      ksc_tb_log::check(cycles <= bound, $sformatf("UCI retired %0d cycles after its dispatch, above the specification's %0d",
                                                   cycles, bound));
    end else begin
      ksc_tb_log::error("the UCI latency could not be measured");
    end
  endtask

  // ==========================================================================
  // The scoreboard's UCI checks without the block
  // ==========================================================================

  // The block is reset and idle, and PAY_BASE is not written, so that the test depends on the
  // testbench alone
  // Writes that the block would make for a UCI are fed to a scoreboard of their own, once as
  // the model gives them and then with one fault each. The correct writes must pass and every
  // faulty set must raise at least one error, so that the checks of the UCI tests are known to
  // act before the block decodes UCI. The errors of the faulty sets are expected and taken back.
  task t_uci_sb_check();
    int sizes[3][2] = '{'{1013, 2100}, '{100, 300}, '{1706, 3600}};
    int faults = 10;
    begin_test(100000);
    foreach (sizes[s]) begin
      for (int fault = 0; fault <= faults; fault++) begin
        int errors_before = ksc_tb_log::errors;
        int raised;
        sb_case(sizes[s][0], sizes[s][1], fault);
        raised = ksc_tb_log::errors - errors_before;
        ksc_tb_log::errors = errors_before;
        if (fault == 0) begin
          ksc_tb_log::check(raised == 0, $sformatf("A = %0d: %0d errors on the correct writes", sizes[s][0], raised));
        end else if (fault_applies(sizes[s][0], fault)) begin
          ksc_tb_log::check(raised > 0, $sformatf("A = %0d: fault %0d raised no error", sizes[s][0], fault));
          ksc_tb_log::info($sformatf("A = %0d: fault %0d raised %0d errors, taken back", sizes[s][0], fault, raised));
        end
      end
    end
  endtask

  // Faults 1 to 3, 6 and 8 to 10 need a payload slot, and fault 5 an A of 256 or more
  function bit fault_applies(int a, int fault);
    if (fault == 5) return a >= 256;
    return a > 140 || fault == 4 || fault == 7;
  endfunction

  // 0 none, 1 payload bit flipped, 2 record AWVALID before the payload's response, 3 no payload
  // burst, 4 metric off by one, 5 A_HI cleared, 6 slot in memory not written, 7 UCI_CRC_FAIL in
  // place of UCI_FOUND, 8 payload SLVERR with a UCI_FOUND record, 9 bit past A set in the last
  // beat, 10 burst one beat long
  function void sb_case(int a, int e_uci, int fault);
    ksc_tb_sb       sb = new(env.sys, env.num_cores, env.pbch_en, env.gate_en);
    ksc_tb_mem      mem = new(env.mem.vif, env.sys);
    ksc_tb_ctx      ctx = env.new_ctx();
    ksc_tb_cand     cand;
    uci_outcome_t   expect_;
    bit [127:0]     beats[$];
    bit [127:0]     record[$];
    bit [255:0]     bits = '0;
    bit [39:0]      slot;
    int             count = (a + 127) / 128;
    bit             pay_error = (fault == 8);

    sb.mem      = mem;
    sb.res_base = 40'h34_5678_0000;
    sb.res_log  = 4;
    sb.pay_base = env.pay_base;
    slot        = sb.pay_base;
    env.alloc(ctx);
    ctx.commit_cycle = 1;
    ctx.hw_index     = 0;
    ctx.id           = 0;
    cand = env.make_uci(ctx, 0, 3, a, e_uci);
    env.place_uci(ctx, cand, rng, uci_es_n0(6.0, a, e_uci));
    for (int r = 0; r < ctx.rows(0); r++) ctx.row_cycle[0][r] = 10;
    ctx.fill_rows[0] = ctx.rows(0);
    ctx.complete[0]  = 1;
    sb.ctxs.push_back(ctx);
    cand.ring_idx = 0;
    cand.bits     = cand.desc.pack();
    sb.add_cand(cand);
    cand.fetched     = 1;
    cand.fetch_cycle = 100;
    cand.fetch_resp  = 0;
    expect_ = cand.uci.decode(sb.scl, cand.uci.llr, 1);
    ksc_tb_log::check(expect_.pass, $sformatf("the model fails the high-SNR UCI %s", cand.uci.describe()));

    // payload burst
    if (a > 140 && fault != 3) begin
      int beat_count = (fault == 10) ? count - 1 : count;
      for (int b = 0; b < beat_count; b++) begin
        bit [127:0] beat = '0;
        for (int i = 0; i < 128; i++) if (128 * b + i < a) beat[i] = expect_.payload[128*b+i];
        if (fault == 1 && b == 0) beat[5] = !beat[5];
        if (fault == 9 && b == count - 1) beat[127] = 1;
        beats.push_back(beat);
        if (fault != 6 && !pay_error) mem.write_beat(slot + 40'(16 * b), beat);
      end
      sb.on_write(200, 201, 210, slot, beat_count - 1, beats, pay_error ? 2'b10 : 2'b00);
    end

    // record
    bits[31:0]    = cand.desc.cand_id;
    bits[47:32]   = 16'd0;
    bits[52:48]   = 5'((fault == 7) ? CODE_UCI_CRC_FAIL : CODE_UCI_FOUND);
    bits[55:53]   = 3'd0;
    bits[63]      = 1'b1;
    bits[79:64]   = 16'd0;
    bits[87:80]   = 8'(ctx.slot);
    bits[95:88]   = 8'(a);
    bits[126:124] = (fault == 5) ? 3'd0 : 3'(a >> 8);
    bits[111:96]  = 16'(expect_.metric + ((fault == 4) ? 1 : 0));
    if (fault != 7) begin
      for (int i = 0; i < 128 && i < a; i++) bits[128+i] = expect_.payload[i];
      for (int i = 128; i < 140 && i < a; i++) bits[112+i-128] = expect_.payload[i];
    end
    record.push_back(bits[127:0]);
    record.push_back(bits[255:128]);
    sb.on_write((fault == 2) ? 205 : 220, 221, 230, sb.res_base, 1, record, 2'b00);
  endfunction
endclass
