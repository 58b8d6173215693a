// ----------------------------------------------------------------------------
// ksc_tb_stream_order_tests.svh : UCI records against payload-stream order
// ----------------------------------------------------------------------------

class ksc_tb_stream_order_tests;
  ksc_tb_env    env;
  ksc_model_rng rng;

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

  // ==========================================================================
  // Test
  // ==========================================================================

  // The older UCI's descriptor returns first, but its soft bits arrive only after the
  // two-segment UCI has been aborted with segment 0 decoded and segment 1 still in rate
  // recovery. The result ring holds 2 entries and the host does not read it, so the third
  // BAD_DESCRIPTOR record holds the writer, and the aborted UCI's record and the older UCI's
  // result wait together. The scoreboard holds each record to its own UCI's payload.
  task run();
    ksc_tb_ctx  ctx;
    ksc_tb_cand older;
    ksc_tb_cand victim;
    ksc_tb_cand fillers[$];
    int         base;
    int         count;
    int         records;
    bit         reached;
    env.uci     = 1;
    env.timeout = longint'(arg_int("TIMEOUT", 50000));
    rng         = new(longint'(env.seed) * 7919 + 17);
    env.start_models();
    env.reset();
    env.setup(-1, 1);

    // regions of 32 CCEs, 152 on carrier 1 for E_UCI = 16,384
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) begin
      ctx.region_size[c] = (c == 1) ? 152 : 32;
      ctx.region_base[c] = (c == 0) ? 0 : ctx.region_base[c-1] + ctx.region_size[c-1] / 4;
    end
    env.alloc(ctx);

    // slot of two UCIs and three BAD_DESCRIPTOR candidates (A = 11)
    older  = env.make_uci(ctx, 2, 0, 100, 400);
    victim = env.make_uci(ctx, 1, 0, 360, 16384);
    env.place_uci(ctx, older, rng, uci_es_n0(6.0, 100, 400));
    env.place_uci(ctx, victim, rng, uci_es_n0(6.0, 360, 16384));
    for (int i = 0; i < 3; i++) fillers.push_back(env.make_cand(ctx, 3, 0, 1, 11, 16'h1));
    env.host.consume_en = 0;
    read_counter(1, base);
    env.commit(ctx);

    // older entry first, then the ring-filling records and the victim
    env.post(older);
    env.publish_all();
    while (!older.fetched) @(posedge env.sys.clk);
    env.post_list(fillers);
    env.post(victim);
    env.publish_all();
    while (!victim.fetched) @(posedge env.sys.clk);
    env.stream(ctx, 1);

    // Segment 0 (K = 191, N = 1,024) decodes in under 1,200 cycles at either list size, and
    // segment 1's rate recovery of 8,192 LLRs ends about 2,300 cycles after segment 0 starts,
    // so the abort is aimed between the two.
    wait_decodes(base + 1, 40000, reached);
    ksc_tb_log::check(reached, "segment 0 of the two-segment UCI was never taken by a core");
    env.wait_cycles(1600);
    read_counter(1, count);
    ksc_tb_log::check(count == base + 1,
                      $sformatf("CNT_DECODE rose by %0d before the abort, expected 1", count - base));
    env.host.abort(1);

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
    expect_code(victim, CODE_ABORTED);
    expect_code(older, CODE_UCI_FOUND);
    foreach (fillers[i]) expect_code(fillers[i], CODE_BAD_DESCRIPTOR);
  endtask
endclass
