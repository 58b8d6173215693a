// ----------------------------------------------------------------------------
// ksc_tb_stream_order_tests.svh : UCI records against payload-stream order
// ----------------------------------------------------------------------------

class ksc_tb_stream_order_tests;
  ksc_tb_env    env;
  ksc_model_rng rng;
  int           base;

  // Segment 0 (K = 191 or 244, N = 1,024) decodes in under 1,100 cycles at L = 8 and about 1.5
  // times as long at L = 16, and segment 1's rate recovery of 8,192 LLRs ends about 2,300 cycles
  // after segment 0 starts, so an abort this many cycles after segment 0 is taken falls between
  // the two.
  localparam int ABORT_AFTER = 1600;

  function new(ksc_tb_env env);
    this.env = env;
  endfunction

  // ==========================================================================
  // Shared steps
  // ==========================================================================

  function void expect_code(ksc_tb_cand cand, int code);
    ksc_tb_log::check(cand.code == code, $sformatf("expected %s, seen %s: %s", code_name(code), code_name(cand.code),
                                                   cand.describe()));
  endfunction

  task read_counter(int index, output int count);
    bit [31:0] value;
    env.apb.read(A_CNT + 12'(4 * index), value);
    count = int'(value);
  endtask

  // Polls CNT_DECODE until it reaches count, with reached 0 if it does not within limit cycles
  task wait_decodes(int count, int limit, output bit reached);
    longint unsigned end_cycle = env.sys.cycle + longint'(limit);
    int              value = 0;
    while (value < count && env.sys.cycle < end_cycle) read_counter(1, value);
    reached = value >= count;
  endtask

  task start(int res_log);
    env.uci     = 1;
    env.timeout = longint'(arg_int("TIMEOUT", 50000));
    rng         = new(longint'(env.seed) * 7919 + 17);
    env.start_models();
    env.reset();
    env.setup(-1, res_log);
  endtask

  // Regions in carrier order from CCE 0, each base rounded up to 4 CCEs
  function ksc_tb_ctx make_ctx(int slot, int sizes[8]);
    ksc_tb_ctx ctx = env.new_ctx(slot);
    int        next = 0;
    for (int c = 0; c < 8; c++) begin
      ctx.region_size[c] = sizes[c];
      ctx.region_base[c] = next;
      next += (sizes[c] + 3) / 4;
    end
    env.alloc(ctx);
    return ctx;
  endfunction

  // BAD_DESCRIPTOR candidates (A = 11) on carrier 3
  function void make_fillers(ksc_tb_ctx ctx, int count, ref ksc_tb_cand fillers[$]);
    for (int i = 0; i < count; i++) fillers.push_back(env.make_cand(ctx, 3, 0, 1, 11, 16'h1));
  endfunction

  // Aborts the carrier of a two-segment UCI once segment 0 has decoded, with segment 1 still in
  // rate recovery. taken is CNT_DECODE with segment 0 taken.
  task abort_between(ksc_tb_cand cand, int taken, string what);
    bit reached;
    int count;
    wait_decodes(taken, 40000, reached);
    ksc_tb_log::check(reached, $sformatf("segment 0 of %s was never taken by a core", what));
    env.wait_cycles(ABORT_AFTER);
    read_counter(1, count);
    ksc_tb_log::check(count == taken,
                      $sformatf("CNT_DECODE is %0d before the abort of %s, expected %0d", count, what, taken));
    env.host.abort(cand.carrier);
  endtask

  // Posts one descriptor and waits until the block has fetched it
  task post_fetched(ksc_tb_cand cand);
    env.post(cand);
    env.publish_all();
    while (!cand.fetched) @(posedge env.sys.clk);
  endtask

  // Record of a candidate as the host accepted it
  function ksc_tb_record record_of(ksc_tb_cand cand);
    foreach (env.host.accepted_records[i]) begin
      if (env.host.accepted_records[i].cand_id == cand.desc.cand_id) return env.host.accepted_records[i];
    end
    return null;
  endfunction

  // The record holds a_0 .. a_139 of the payload sent, zero past A, and for A > 140 the payload
  // slot holds a_0 .. a_(A-1) when the record's write returns
  function void expect_sent(ksc_tb_cand cand);
    ksc_tb_record rec = record_of(cand);
    int           a = cand.desc.a;
    bit           record_ok = 1;
    bit           slot_ok = 1;
    expect_code(cand, CODE_UCI_FOUND);
    if (rec == null) begin
      ksc_tb_log::error($sformatf("host accepted no record of %s", cand.describe()));
      return;
    end
    for (int i = 0; i < 140; i++) if (rec.payload[i] != ((i < a) ? cand.uci.payload[i] : 1'b0)) record_ok = 0;
    ksc_tb_log::check(record_ok, $sformatf("record payload is not the payload sent: %s", cand.describe()));
    if (a <= 140) begin
      ksc_tb_log::check(!cand.pay_seen, $sformatf("payload slot written for A = %0d: %s", a, cand.describe()));
      return;
    end
    ksc_tb_log::check(cand.pay_seen, $sformatf("no payload slot written for A = %0d: %s", a, cand.describe()));
    for (int i = 0; i < 128 * ((a + 127) / 128); i++) begin
      if (cand.slot_bytes[i/8][i%8] != ((i < a) ? cand.uci.payload[i] : 1'b0)) slot_ok = 0;
    end
    ksc_tb_log::check(slot_ok, $sformatf("payload slot is not the payload sent: %s", cand.describe()));
  endfunction

  // One record with the cancel code, no payload, metric or slot
  function void expect_cancelled(ksc_tb_cand cand, int code);
    ksc_tb_record rec = record_of(cand);
    bit           clean = 1;
    expect_code(cand, code);
    ksc_tb_log::check(cand.writes == 1, $sformatf("%0d records of %s", cand.writes, cand.describe()));
    ksc_tb_log::check(!cand.pay_seen, $sformatf("payload slot written for %s", cand.describe()));
    if (rec == null) begin
      ksc_tb_log::error($sformatf("host accepted no record of %s", cand.describe()));
      return;
    end
    foreach (rec.payload[i]) if (rec.payload[i]) clean = 0;
    ksc_tb_log::check(clean && rec.metric == 0,
                      $sformatf("%s record carries payload or metric: %s", code_name(code), cand.describe()));
  endfunction

  task run();
    case (arg_str("CASE", "ring"))
      "ring":       run_ring();
      "response":   run_response();
      "two_aborts": run_two_aborts(0);
      "between":    run_two_aborts(1);
      "decoded":    run_decoded();
      default:      $fatal(1, "ksc_tb: unknown case of uci_stream_order");
    endcase
  endtask

  // ==========================================================================
  // Full result ring
  // ==========================================================================

  // The older UCI's descriptor returns first, but its soft bits arrive only after the
  // two-segment UCI has been aborted with segment 0 decoded and segment 1 still in rate
  // recovery. The result ring holds 2 entries and the host does not read it, so the third
  // BAD_DESCRIPTOR record holds the writer, and the aborted UCI's record and the older UCI's
  // result wait together. The scoreboard holds each record to its own UCI's payload.
  task run_ring();
    ksc_tb_ctx  ctx;
    ksc_tb_cand older;
    ksc_tb_cand victim;
    ksc_tb_cand fillers[$];
    int         records;
    bit         reached;
    start(1);

    // regions of 32 CCEs, 152 on carrier 1 for E_UCI = 16,384
    ctx = make_ctx(-1, '{32, 152, 32, 32, 32, 32, 32, 32});

    // slot of two UCIs and three BAD_DESCRIPTOR candidates (A = 11)
    older  = env.make_uci(ctx, 2, 0, 100, 400);
    victim = env.make_uci(ctx, 1, 0, 360, 16384);
    env.place_uci(ctx, older, rng, uci_es_n0(6.0, 100, 400));
    env.place_uci(ctx, victim, rng, uci_es_n0(6.0, 360, 16384));
    make_fillers(ctx, 3, fillers);
    env.host.consume_en = 0;
    read_counter(1, base);
    env.commit(ctx);

    // older entry first, then the ring-filling records and the victim
    post_fetched(older);
    env.post_list(fillers);
    post_fetched(victim);
    env.stream(ctx, 1);
    abort_between(victim, base + 1, "the two-segment UCI");

    // the older UCI decodes on the idle block
    env.wait_cycles(1000);
    env.stream(ctx, 2);
    wait_decodes(base + 3, 40000, reached);
    ksc_tb_log::check(reached, "the older UCI was never taken by a core");
    env.wait_cycles(2000);
    read_counter(2, records);
    ksc_tb_log::check(records == 2,
                      $sformatf("%0d records written before the host read the ring, expected 2", records));

    // host reads the ring again
    env.host.consume_en      = 1;
    env.host.consume_request = 1;
    env.finish();
    expect_cancelled(victim, CODE_ABORTED);
    expect_sent(older);
    foreach (fillers[i]) expect_code(fillers[i], CODE_BAD_DESCRIPTOR);
  endtask

  // ==========================================================================
  // Write responses held
  // ==========================================================================

  // The same order of events with a result ring of 64 entries, the writer held instead by
  // the memory, which keeps BVALID low from the start. Five BAD_DESCRIPTOR records, four of
  // them written and waiting for their responses, leave the writer no free write entry. The
  // responses are let go 2,000 cycles after the older UCI has been taken by a core.
  task run_response();
    ksc_tb_ctx  ctx;
    ksc_tb_cand older;
    ksc_tb_cand victim;
    ksc_tb_cand fillers[$];
    int         records;
    bit         reached;
    start(6);

    // carrier 1 152 CCEs from CCE 0, carrier 2 8 from 152, carrier 3 4 from 160
    ctx = make_ctx(125, '{0, 152, 8, 4, 0, 0, 0, 0});
    for (int c = 0; c < 8; c++) ctx.deadline[c] = 20000;

    older  = env.make_uci(ctx, 2, 0, 75, 568);
    victim = env.make_uci(ctx, 1, 0, 465, 16384);
    env.place_uci(ctx, older, rng, uci_es_n0(6.0, 75, 568));
    env.place_uci(ctx, victim, rng, uci_es_n0(6.0, 465, 16384));
    make_fillers(ctx, 5, fillers);
    env.mem.b_not_before = NEVER;
    read_counter(1, base);
    env.commit(ctx);

    // older entry first, then the five DCIs and the victim
    post_fetched(older);
    env.post_list(fillers);
    post_fetched(victim);
    env.stream(ctx, 1);
    abort_between(victim, base + 1, "the two-segment UCI");

    // the older UCI decodes on the idle block
    env.wait_cycles(1000);
    env.stream(ctx, 2);
    wait_decodes(base + 3, 40000, reached);
    ksc_tb_log::check(reached, "the older UCI was never taken by a core");
    env.wait_cycles(2000);

    // four writes wait for their responses with the ring far from full
    read_counter(2, records);
    ksc_tb_log::check(records == 0, $sformatf("%0d records completed while BVALID was held low", records));
    ksc_tb_log::check(env.mem.wr_outstanding == 4 && env.mem.b_q.size() == 4,
                      $sformatf("%0d writes accepted and %0d complete while BVALID was held low, expected 4 and 4",
                                env.mem.wr_outstanding, env.mem.b_q.size()));
    ksc_tb_log::info($sformatf("write responses let go, %0d writes waiting", env.mem.b_q.size()));
    env.mem.b_not_before = 0;
    env.finish();
    expect_cancelled(victim, CODE_ABORTED);
    expect_sent(older);
    foreach (fillers[i]) expect_code(fillers[i], CODE_BAD_DESCRIPTOR);
  endtask

  // ==========================================================================
  // Two aborted UCIs
  // ==========================================================================

  // Arrival order: the older UCI, then the two-segment UCIs first (carrier 5) and second
  // (carrier 1). The second's soft bits come first and it is aborted between its segments, then
  // the first's, and it is aborted likewise, so that two aborted records owe segment 0 streams
  // in the reverse of their arrival order. A full result ring holds the writer throughout.
  // The older UCI decodes on the idle block after both aborts, or with between set after the
  // second's abort and before the first's soft bits, so that its result waits ahead of the
  // first's segment 0. The aborted records carry no payload, and the specification leaves their
  // order free, so the ports show only that the older UCI's record has its own payload.
  task run_two_aborts(bit between);
    ksc_tb_ctx  ctx;
    ksc_tb_cand older;
    ksc_tb_cand first;
    ksc_tb_cand second;
    ksc_tb_cand fillers[$];
    int         records;
    bit         reached;
    start(1);

    ctx = make_ctx(-1, '{0, 152, 4, 4, 0, 152, 0, 0});
    older  = env.make_uci(ctx, 2, 0, 100, 400);
    first  = env.make_uci(ctx, 5, 0, 360, 16384);
    second = env.make_uci(ctx, 1, 0, 465, 16384);
    env.place_uci(ctx, older, rng, uci_es_n0(6.0, 100, 400));
    env.place_uci(ctx, first, rng, uci_es_n0(6.0, 360, 16384));
    env.place_uci(ctx, second, rng, uci_es_n0(6.0, 465, 16384));
    make_fillers(ctx, 3, fillers);
    env.host.consume_en = 0;
    read_counter(1, base);
    env.commit(ctx);

    // arrival order older, fillers, first, second
    post_fetched(older);
    env.post_list(fillers);
    post_fetched(first);
    post_fetched(second);
    env.stream(ctx, 1);
    abort_between(second, base + 1, "the second two-segment UCI");

    // Each segment 1 dropped in rate recovery counts in CNT_DECODE. The first UCI's soft bits
    // take over 1,000 cycles to arrive, so it becomes ready only after the second UCI's segment
    // 1 has been dropped, and its segment 0 is the third group taken, or the fourth behind the
    // older UCI.
    if (between) begin
      env.wait_cycles(1000);
      env.stream(ctx, 2);
      wait_decodes(base + 3, 40000, reached);
      ksc_tb_log::check(reached, "the older UCI was never taken by a core");
      env.wait_cycles(1000);
      env.stream(ctx, 5);
      abort_between(first, base + 4, "the first two-segment UCI");
    end else begin
      env.stream(ctx, 5);
      abort_between(first, base + 3, "the first two-segment UCI");
      env.wait_cycles(1000);
      env.stream(ctx, 2);
      wait_decodes(base + 5, 40000, reached);
      ksc_tb_log::check(reached, "the older UCI was never taken by a core");
    end
    env.wait_cycles(2000);
    read_counter(2, records);
    ksc_tb_log::check(records == 2,
                      $sformatf("%0d records written before the host read the ring, expected 2", records));

    env.host.consume_en      = 1;
    env.host.consume_request = 1;
    env.finish();
    expect_cancelled(first, CODE_ABORTED);
    expect_cancelled(second, CODE_ABORTED);
    expect_sent(older);
    foreach (fillers[i]) expect_code(fillers[i], CODE_BAD_DESCRIPTOR);
  endtask

  // ==========================================================================
  // Decode order against arrival order
  // ==========================================================================

  // Without an abort. The older UCI (A = 200, one segment) returns first, but the younger
  // two-segment UCI (A = 361, with a filler) gets its soft bits first and decodes alone. The
  // older one's soft bits follow once both segments have decoded, so it decodes after it on
  // the idle block. A full result ring holds the writer until both have finished, and each
  // record and payload slot must hold its own UCI's payload.
  task run_decoded();
    ksc_tb_ctx  ctx;
    ksc_tb_cand older;
    ksc_tb_cand younger;
    ksc_tb_cand fillers[$];
    int         records;
    bit         reached;
    start(1);

    ctx = make_ctx(-1, '{0, 12, 8, 4, 0, 0, 0, 0});
    older   = env.make_uci(ctx, 2, 0, 200, 640);
    younger = env.make_uci(ctx, 1, 0, 361, 1100);
    env.place_uci(ctx, older, rng, uci_es_n0(6.0, 200, 640));
    env.place_uci(ctx, younger, rng, uci_es_n0(6.0, 361, 1100));
    make_fillers(ctx, 3, fillers);
    env.host.consume_en = 0;
    read_counter(1, base);
    env.commit(ctx);

    post_fetched(older);
    env.post_list(fillers);
    post_fetched(younger);

    // Segment 1 (K = 192, E_r = 550) is taken once segment 0 ends and decodes in under 1,000
    // cycles.
    env.stream(ctx, 1);
    wait_decodes(base + 2, 40000, reached);
    ksc_tb_log::check(reached, "segment 1 of the younger UCI was never taken by a core");
    env.wait_cycles(1000);
    env.stream(ctx, 2);
    wait_decodes(base + 3, 40000, reached);
    ksc_tb_log::check(reached, "the older UCI was never taken by a core");
    env.wait_cycles(2000);
    read_counter(2, records);
    ksc_tb_log::check(records == 2,
                      $sformatf("%0d records written before the host read the ring, expected 2", records));

    env.host.consume_en      = 1;
    env.host.consume_request = 1;
    env.finish();
    expect_sent(younger);
    expect_sent(older);
    foreach (fillers[i]) expect_code(fillers[i], CODE_BAD_DESCRIPTOR);
  endtask
endclass
