// ----------------------------------------------------------------------------
// ksc_tb_reset_tests.svh : handshake outputs in the first reset cycle
// ----------------------------------------------------------------------------

class ksc_tb_reset_tests;
  ksc_tb_env env;

  function new(ksc_tb_env env);
    this.env = env;
  endfunction

  // ==========================================================================
  // Port checks
  // ==========================================================================

  function void check_low(string name, string port, logic value, string when);
    ksc_tb_log::check(value === 1'b0,
                      $sformatf("%s: %s is %b in cycle %0d, %s", name, port, value, env.sys.cycle, when));
  endfunction

  function void check_quiet(string name, string when);
    check_low(name, "PREADY", env.apb.vif.pready, when);
    check_low(name, "ARVALID", env.mem.vif.arvalid, when);
    check_low(name, "RREADY", env.mem.vif.rready, when);
    check_low(name, "AWVALID", env.mem.vif.awvalid, when);
    check_low(name, "WVALID", env.mem.vif.wvalid, when);
    check_low(name, "BREADY", env.mem.vif.bready, when);
    check_low(name, "TREADY", env.demap.vif.tready, when);
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  // A host access that waits for the bus takes it in the cycle the one before it ends, after
  // host.stop has returned, so the bus must stay free for 8 cycles before rst_n falls
  task quiet_partners();
    int quiet = 0;
    env.demap.stop();
    env.host.stop();
    while (quiet < 8) begin
      @(posedge env.sys.clk);
      quiet = env.apb.busy ? 0 : quiet + 1;
    end
  endtask

  // rst_n falls one time unit after a clock edge, as the output of a flop on the same clock
  // would, and the ports are checked at the falling clock edge of every reset cycle. The
  // output named by waiting must still wait for its ready when rst_n falls.
  task apply_reset(string name, string waiting = "", int cycles = 4);
    @(posedge env.sys.clk);
    #1;
    if (waiting != "") begin
      ksc_tb_log::check(waits(waiting), $sformatf("%s: %s not waiting when rst_n falls", name, waiting));
    end
    env.sys.rst_n = 0;
    ksc_tb_log::info($sformatf("%s: rst_n low from cycle %0d", name, env.sys.cycle));
    @(negedge env.sys.clk);
    check_quiet(name, "the first cycle with rst_n low");
    hold_reset(name, cycles);
  endtask

  // Holds rst_n low for cycles - 1 further cycles and releases it, with an ID read whose
  // access phase is the first cycle after reset
  task hold_reset(string name, int cycles);
    bit [31:0] value;
    bit        slverr;
    for (int i = 1; i < cycles; i++) begin
      @(negedge env.sys.clk);
      check_quiet(name, "rst_n low");
    end
    @(posedge env.sys.clk);
    env.sb.reset();
    env.host.reset();
    env.set_bus_knobs();
    #1;
    env.sys.rst_n = 1;
    env.resets++;
    fork
      begin
        @(negedge env.sys.clk);
        check_quiet(name, "the cycle rst_n rises");
      end
    join_none
    env.apb.access(0, A_ID, 0, value, slverr, 1);
    ksc_tb_log::check(value == ID_VALUE && !slverr,
                      $sformatf("%s: ID read in the first cycle after reset returned %h, PSLVERR %0d", name, value,
                                slverr));
    env.sb.cg_event.sample(3);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Four descriptors on ring 0 for a slot that no context holds, each retired as STALE_SLOT
  task post_stale(ksc_tb_ctx ctx);
    ksc_tb_cand cands[$];
    for (int i = 0; i < 4; i++) begin
      ksc_tb_cand cand = env.make_cand(ctx, 0, 2 * i, 1, 40, 16'h0001);
      cand.desc.slot = (ctx.slot + 100) % 256;
      cands.push_back(cand);
    end
    env.post_list(cands);
  endtask

  function bit waits(string port);
    case (port)
      "ARVALID": return env.mem.vif.arvalid === 1'b1 && env.mem.vif.arready === 1'b0;
      "AWVALID": return env.mem.vif.awvalid === 1'b1 && env.mem.vif.awready === 1'b0;
      "WVALID":  return env.mem.vif.wvalid === 1'b1 && env.mem.vif.wready === 1'b0;
      default:   return 0;
    endcase
  endfunction

  task wait_for(string name, string port);
    longint unsigned limit = env.sys.cycle + 5000;
    while (!waits(port) && env.sys.cycle < limit) @(posedge env.sys.clk);
    ksc_tb_log::check(waits(port), $sformatf("%s: %s did not wait for its ready", name, port));
  endtask

  function ksc_tb_ctx open_slot();
    ksc_tb_ctx ctx = env.new_ctx();
    env.alloc(ctx);
    return ctx;
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  task run();
    string      name;
    ksc_tb_ctx  ctx;
    ksc_tb_cand cands[$];
    string      ports[2] = '{"AWVALID", "WVALID"};
    env.timeout = longint'(arg_int("TIMEOUT", 200000));
    ksc_tb_log::strict_reset = 1;

    // power-up, rst_n low from time 0 and the block in its random start state
    name = "power-up";
    env.start_models();
    #1;
    ksc_tb_log::check(env.sys.cycle == 0 && !env.sys.clk, "power-up check not before the first clock edge");
    check_quiet(name, "the first cycle with rst_n low, before the first clock edge");
    hold_reset(name, 8);

    // idle block, enabled
    name = "idle";
    env.setup();
    env.wait_cycles(100);
    quiet_partners();
    apply_reset(name);

    // descriptor fetch waiting for ARREADY
    name = "fetch waiting";
    env.setup();
    env.mem.ar_ready_pct = 0;
    env.wait_cycles(2);
    post_stale(open_slot());
    wait_for(name, "ARVALID");
    env.wait_cycles(3);
    quiet_partners();
    apply_reset(name, "ARVALID");

    // record write waiting for AWREADY, then for WREADY
    foreach (ports[i]) begin
      string port = ports[i];
      name = (port == "AWVALID") ? "write waiting on AWREADY" : "write waiting on WREADY";
      env.setup();
      if (port == "AWVALID") env.mem.aw_ready_pct = 0;
      else env.mem.w_ready_pct = 0;
      env.wait_cycles(2);
      ctx = open_slot();
      env.commit(ctx);
      post_stale(ctx);
      wait_for(name, port);
      env.wait_cycles(3);
      quiet_partners();
      apply_reset(name, port);
    end

    // a short decode of noise candidates after the last reset
    env.setup();
    ctx = open_slot();
    cands.push_back(env.make_cand(ctx, 0, 0, 2, 40, 16'h0003));
    cands.push_back(env.make_cand(ctx, 0, 8, 3, 60, 16'h0030));
    cands.push_back(env.make_cand(ctx, 1, 4, 1, 24, 16'h0101));
    cands.push_back(env.make_cand(ctx, 1, 16, 0, 12, 16'h8000));
    env.commit(ctx);
    env.post_list(cands);
    env.stream_all(ctx);
    env.finish();
    ksc_tb_log::check(env.resets == 5, $sformatf("%0d resets, expected 5", env.resets));
  endtask
endclass
