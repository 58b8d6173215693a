// ----------------------------------------------------------------------------
// ksc_tb_rr_cancel_tests.svh : late UCI cancel in rate recovery, then DCIs
// ----------------------------------------------------------------------------

class ksc_tb_rr_cancel_tests;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int VICTIM      = 5;
  localparam int UCI_A       = 400;
  localparam int UCI_E       = 2400;
  localparam int CCE_AL8     = 24;
  localparam int CCE_AL16    = 32;
  localparam int CCE_AL1     = 48;
  localparam int KIND_AL1    = 0;
  localparam int KIND_AL8    = 1;
  localparam int KIND_AL16   = 2;
  localparam int KIND_UCI    = 3;

  // The ABORT write is started this many cycles ahead of its access phase
  localparam int ABORT_LEAD  = 3;

  // Watchdog of one round, from its post to its last record and ABORT_DONE
  localparam int ROUND_LIMIT = 20000;

  ksc_tb_env      env;
  ksc_tb_ctx      ctx;
  ksc_model_rng   rng;
  ksc_tb_uci      ucis[8];
  ksc_model_frame placed[8][3];
  ksc_tb_cand     victims[$];
  ksc_tb_cand     followers[$];
  bit             follower_aborted[$];
  int             kind_count[4];
  int             abort_count;

  function new(ksc_tb_env env);
    this.env = env;
  endfunction

  // ==========================================================================
  // Slot
  // ==========================================================================

  // Every carrier holds a UCI from row 0 and DCI frames at AL8, AL16 and AL1 behind it. The
  // whole slot is streamed and stored before the first descriptor.
  task store_slot();
    ksc_model_frame smoke[$];
    ksc_model_frame by_al[3][$];
    int             levels[3] = '{1, 8, 16};
    int             cces[3] = '{CCE_AL1, CCE_AL8, CCE_AL16};

    env.frames("smoke", 38, smoke);
    foreach (smoke[i]) begin
      foreach (levels[k]) if (smoke[i].al == levels[k]) by_al[k].push_back(smoke[i]);
    end

    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = arg_int("SLOT_DEADLINE", 4000000);
    env.alloc(ctx);
    for (int c = 0; c < 8; c++) begin
      ksc_tb_cand probe = env.make_uci(ctx, c, 0, UCI_A, UCI_E);
      env.place_uci(ctx, probe, rng, uci_es_n0(6.0, UCI_A, UCI_E));
      ucis[c] = probe.uci;
      foreach (levels[k]) begin
        placed[c][k] = by_al[k][c % by_al[k].size()];
        env.place(ctx, c, cces[k], placed[c][k]);
        void'(env.rnti_index(ctx, placed[c][k].rnti));
      end
    end
    env.commit(ctx);
    env.stream_all(ctx);

    while (!env.demap.idle()) env.wait_cycles(16);
    env.wait_cycles(8);
    for (int c = 0; c < 8; c++) begin
      ksc_tb_log::check(ctx.covered(c, 0, LLRS_PER_CCE * ctx.region_size[c]) != NEVER,
                        $sformatf("region of carrier %0d not stored before the first descriptor", c));
    end
  endtask

  // ==========================================================================
  // Descriptors
  // ==========================================================================

  function ksc_tb_cand uci_cand(int c, int list);
    ksc_tb_cand cand = env.make_uci(ctx, c, 0, UCI_A, UCI_E);
    cand.uci        = ucis[c];
    cand.uci_sent   = 1;
    cand.desc.list  = list;
    return cand;
  endfunction

  function ksc_tb_cand dci_cand(int c, int kind, int list);
    int             cces[3] = '{CCE_AL1, CCE_AL8, CCE_AL16};
    ksc_model_frame frame = placed[c][kind];
    ksc_tb_cand     cand;
    cand = env.make_cand(ctx, c, cces[kind], ksc_tb_env::log2(frame.al), frame.a, env.mask_for(ctx, frame.rnti),
                         frame);
    cand.desc.list = list;
    return cand;
  endfunction

  // Records written and ABORT_DONE taken, with the host's APB quiet afterwards
  task settle(int c, bit aborted);
    bit [31:0]       done;
    longint unsigned limit;
    env.wait_drained("records of the round");
    if (!aborted) return;
    limit = env.sys.cycle + 2000;
    do begin
      env.apb.read(A_ABORT_DONE, done);
      if (!done[c]) env.wait_cycles(20);
    end while (!done[c] && env.sys.cycle < limit);
    ksc_tb_log::check(done[c] == 1, $sformatf("no ABORT_DONE for carrier %0d", c));
    if (done[c]) begin
      env.apb.write(A_ABORT_DONE, 32'(1 << c));
      env.sb.abort_done(c);
    end
  endtask

  // Posts one descriptor and writes the ABORT of its carrier delay cycles after the access
  // phase of its RING_PROD write, or no ABORT for a negative delay
  task post_abort(ksc_tb_cand cand, int delay);
    longint unsigned prod_cycle;
    env.timeout = env.sys.cycle + longint'(ROUND_LIMIT);
    env.post(cand);
    env.host.publish(cand.carrier);
    prod_cycle = env.apb.last_access_cycle;
    if (delay < 0) return;
    env.wait_until_cycle(prod_cycle + longint'(delay - ABORT_LEAD));
    env.host.abort(cand.carrier);
    abort_count++;
    ksc_tb_log::check(env.sb.aborts[$].write_cycle == prod_cycle + longint'(delay),
                      $sformatf("ABORT of carrier %0d written %0d cycles after RING_PROD, aimed at %0d",
                                cand.carrier, int'(env.sb.aborts[$].write_cycle - prod_cycle), delay));
  endtask

  // ==========================================================================
  // Rounds
  // ==========================================================================

  task victim_round(int delay);
    ksc_tb_cand cand = uci_cand(VICTIM, 1);
    post_abort(cand, delay);
    settle(VICTIM, 1);
    victims.push_back(cand);
    ksc_tb_log::check(cand.code == CODE_ABORTED,
                      $sformatf("UCI aborted %0d cycles after RING_PROD retired as %s: %s", delay,
                                code_name(cand.code), cand.describe()));
  endtask

  // One descriptor of a kind on a carrier other than the victim's, aborted at a random point
  // of its stay in the block or not at all
  task follower_round(int kind);
    int         c = rand_range(0, 6);
    int         span = (kind == KIND_UCI) ? 3500 : 900;
    int         delay = chance(50) ? rand_range(ABORT_LEAD, span) : -1;
    ksc_tb_cand cand;
    if (c >= VICTIM) c++;
    if (kind == KIND_UCI) cand = uci_cand(c, rand_range(0, 1));
    else cand = dci_cand(c, kind, rand_range(0, 1));
    post_abort(cand, delay);
    settle(c, delay >= 0);
    followers.push_back(cand);
    follower_aborted.push_back(delay >= 0);
    kind_count[kind]++;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // The ABORT of the UCI is swept over every cycle of a window around the deinterleaver's last
  // group of segment 1, and a DCI of another carrier follows each round. Descriptor reads take
  // a fixed latency and the host keeps APB quiet, so every round meets an idle block in the
  // same state. With a read latency of 20 cycles the ABORT meets that group at a delay of 875
  // cycles on both builds. The window reaches 20 cycles to either side, so that a shift of the
  // fetch or dispatch timing still leaves that cycle inside it.
  task run();
    int first = arg_int("RR_FIRST", 855);
    int last  = arg_int("RR_LAST", 895);
    int tail  = arg_int("RR_TAIL", 12);
    env.uci     = 1;
    env.timeout = longint'(arg_int("TIMEOUT", 40000));
    rng         = new(longint'(env.seed) * 7919 + 43);
    env.sb.cancel_check = 1;
    env.start_models();
    env.reset();
    env.setup(8);

    env.mem.rd_lat_min   = arg_int("RR_READ_LATENCY", 20);
    env.mem.rd_lat_max   = env.mem.rd_lat_min;
    env.mem.r_gap_pct    = 0;
    env.mem.ar_ready_pct = 100;
    env.host.poll_period = 1000000000;
    env.host.irq_enable  = 0;
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    store_slot();

    // sweep, then every kind in turn
    for (int delay = first; delay <= last; delay++) begin
      victim_round(delay);
      follower_round((delay - first) % 3);
    end
    for (int i = 0; i < tail; i++) follower_round(i % 4);

    env.timeout = env.sys.cycle + longint'(ROUND_LIMIT);
    env.finish();

    // every descriptor that no abort met decodes its transmitted payload
    foreach (followers[i]) begin
      ksc_tb_cand cand = followers[i];
      int         found = (cand.desc.dtype == 2) ? CODE_UCI_FOUND : CODE_DCI_FOUND;
      if (cand.code == CODE_ABORTED && follower_aborted[i]) continue;
      ksc_tb_log::check(cand.code == found, $sformatf("descriptor after the cancelled UCI retired as %s: %s",
                                                      code_name(cand.code), cand.describe()));
    end
    ksc_tb_log::info($sformatf("rate-recovery cancel: %0d UCIs aborted %0d to %0d cycles after RING_PROD, %0d descriptors after them (AL1 %0d, AL8 %0d, AL16 %0d, UCI %0d), %0d aborts",
                               victims.size(), first, last, followers.size(), kind_count[KIND_AL1],
                               kind_count[KIND_AL8], kind_count[KIND_AL16], kind_count[KIND_UCI], abort_count));
  endtask
endclass
