// ----------------------------------------------------------------------------
// ksc_tb_abort_sweep_tests.svh : carrier aborts swept over one job's span
// ----------------------------------------------------------------------------

// One job kind of the sweep, posted again for every abort delay
class ksc_tb_sweep_job;
  string          name;
  ksc_tb_cand     model;
  int             found_code;
  int             e;
  int             n;
  int             t;

  // span of the reference run, cycles after the RING_PROD write
  int             fetch;
  int             first_write;
  string          stages;

  // abort delays planned and swept, and their outcomes
  int             delays[$];
  bit             swept[int];
  int             aborted;
  int             completed;
  int             last_aborted = -1;
  int             first_completed = -1;
  int             failed;
  string          failed_at;
endclass

class ksc_tb_abort_sweep_tests;
  ksc_tb_env       env;
  ksc_tb_ctx       ctx;
  ksc_model_rng    rng;
  ksc_tb_sweep_job jobs[$];
  ksc_tb_cand      followers[$];
  int              write_lead;
  int              read_latency;
  int              retire_limit;
  int              failure_stop;
  int              failures;
  int              aborts;
  int              timing_slips;
  int              follower_found;

  function new(ksc_tb_env env);
    this.env = env;
  endfunction

  // ==========================================================================
  // Bench set-up
  // ==========================================================================

  // The host takes no interrupt and polls nothing, so that only the sweep uses APB and each
  // ABORT write lands in the cycle planned for it. Descriptor reads return after a fixed
  // latency, so every post of a job follows the same cycles up to its abort.
  task quiet_host();
    bit [31:0]       value;
    longint unsigned start;
    env.host.irq_enable  = 0;
    env.mem.rd_lat_min   = read_latency;
    env.mem.rd_lat_max   = read_latency;
    env.mem.r_gap_pct    = 0;
    env.mem.ar_ready_pct = 100;
    start = env.sys.cycle;
    env.apb.write(A_IRQ_ENABLE, 32'h0);
    write_lead = int'(env.apb.last_access_cycle - start);
    env.apb.read(A_IRQ_STATUS, value);
    if (value != 0) env.apb.write(A_IRQ_STATUS, value);
  endtask

  task start_block();
    env.reset();
    env.setup();
    quiet_host();
  endtask

  // Copy of a job or follower descriptor for the open slot, with its own candidate ID
  function ksc_tb_cand clone(ksc_tb_cand model);
    ksc_tb_cand cand = new;
    cand.desc         = model.desc.copy_desc();
    cand.desc.cand_id = 32'(env.next_cand_id++);
    cand.desc.slot    = ctx.slot;
    cand.carrier      = model.carrier;
    cand.frame        = model.frame;
    cand.uci          = model.uci;
    cand.uci_sent     = model.uci_sent;
    return cand;
  endfunction

  // ==========================================================================
  // Slot
  // ==========================================================================

  function ksc_model_frame pick(const ref ksc_model_frame frames[$], input int al, input int a);
    foreach (frames[i]) if (frames[i].al == al && frames[i].a == a) return frames[i];
    $fatal(1, "ksc_tb: no smoke frame of AL %0d and A = %0d", al, a);
    return null;
  endfunction

  // Job kinds named by SWEEP_JOBS
  function bit chosen(string key);
    string list = {",", arg_str("SWEEP_JOBS", "uci2,uci1,al1,al8,al16,pbch"), ","};
    string item = {",", key, ","};
    for (int i = 0; i + item.len() <= list.len(); i++) if (list.substr(i, i + item.len() - 1) == item) return 1;
    return 0;
  endfunction

  function void add_dci(string name, int c, ksc_model_frame frame);
    ksc_tb_sweep_job job = new;
    ksc_model_code   code = new(frame.a, frame.e);
    job.name       = name;
    job.model      = env.make_cand(ctx, c, 0, ksc_tb_env::log2(frame.al), frame.a, env.mask_for(ctx, frame.rnti),
                                   frame);
    job.found_code = CODE_DCI_FOUND;
    job.e          = frame.e;
    job.n          = code.n;
    env.place(ctx, c, 0, frame);
    jobs.push_back(job);
  endfunction

  function void add_uci(string name, int c, int a, int e_uci);
    ksc_tb_sweep_job job = new;
    job.name       = name;
    job.model      = env.make_uci(ctx, c, 0, a, e_uci);
    job.found_code = CODE_UCI_FOUND;
    job.e          = job.model.uci.e_r;
    job.n          = job.model.uci.code(0).n;
    while (job.t * (job.t + 1) / 2 < job.e) job.t++;
    env.place_uci(ctx, job.model, rng, uci_es_n0(6.0, a, e_uci));
    jobs.push_back(job);
  endfunction

  function void add_pbch(string name, int c, ksc_tb_mib_frame frame);
    ksc_tb_sweep_job job = new;
    ksc_model_code   code = new(ksc_pkg::PBCH_A, ksc_pkg::PBCH_E, 1);
    job.name       = name;
    job.model      = env.make_pbch(ctx, c, 0, frame, frame.lmax);
    job.found_code = CODE_MIB_FOUND;
    job.e          = ksc_pkg::PBCH_E;
    job.n          = code.n;
    env.place(ctx, c, 0, frame);
    jobs.push_back(job);
  endfunction

  // Every job on a carrier of its own from CCE or row 0, and the two followers on carriers 0
  // and 1, all soft bits clean codewords
  function void build_slot();
    ksc_model_frame  frames[$];
    ksc_tb_mib_frame mibs[$];
    ksc_model_frame  frame;
    ctx = env.new_ctx();
    for (int c = 0; c < 8; c++) ctx.deadline[c] = arg_int("SLOT_DEADLINE", 40000000);
    env.alloc(ctx);
    env.frames("smoke", 19, frames);

    if (chosen("uci2")) add_uci("UCI of two segments", 5, 360, 1088);
    if (chosen("uci1")) add_uci("UCI of one segment", 4, 100, 500);
    if (chosen("al1")) add_dci("DCI AL1", 2, pick(frames, 1, 40));
    if (chosen("al8")) add_dci("DCI AL8", 3, pick(frames, 8, 40));
    if (chosen("al16")) add_dci("DCI AL16", 6, pick(frames, 16, 12));
    if (chosen("pbch") && env.pbch_en) begin
      env.mib_frames("pbch", 24, mibs);
      add_pbch("PBCH", 7, mibs[0]);
    end

    // followers of AL1 and A = 12, the shortest decode
    frame = pick(frames, 1, 12);
    for (int c = 0; c < 2; c++) begin
      followers.push_back(env.make_cand(ctx, c, 0, 0, frame.a, env.mask_for(ctx, frame.rnti), frame));
      env.place(ctx, c, 0, frame);
    end
  endfunction

  // Commits the slot and waits until every region is stored, so that a job is ready as soon as
  // its descriptor returns. After a reset the slot opens again in a new context with the same
  // soft bits and RNTI table.
  task open_slot(bit again = 0);
    longint unsigned limit;
    bit              stored;
    if (again) begin
      ksc_tb_ctx fresh = env.new_ctx();
      for (int c = 0; c < 8; c++) begin
        fresh.deadline[c] = ctx.deadline[c];
        fresh.alloc_region(c);
        fresh.llr[c] = ctx.llr[c];
      end
      fresh.rnti = ctx.rnti;
      ctx = fresh;
    end
    env.commit(ctx);
    env.stream_all(ctx);
    limit = env.sys.cycle + 100000;
    do begin
      env.wait_cycles(64);
      stored = 1;
      for (int c = 0; c < 8; c++) if (!ctx.complete[c]) stored = 0;
    end while (!stored && env.sys.cycle < limit);
    ksc_tb_log::check(stored, "the slot's regions were not stored within 100,000 cycles");
    env.wait_cycles(8);
  endtask

  // ==========================================================================
  // One post of a job
  // ==========================================================================

  function bit retired(const ref ksc_tb_cand cands[$]);
    foreach (cands[i]) if (cands[i].writes == 0) return 0;
    return 1;
  endfunction

  // Waits for the records and takes them from the ring. A descriptor that has not retired
  // within the limit is an error.
  task settle(const ref ksc_tb_cand cands[$], input string what);
    longint unsigned limit = env.sys.cycle + longint'(retire_limit);
    while (!retired(cands) && env.sys.cycle < limit) env.wait_cycles(4);
    foreach (cands[i]) begin
      if (cands[i].writes == 0) ksc_tb_log::error($sformatf("%s: not retired within %0d cycles: %s", what, retire_limit,
                                                            cands[i].describe()));
    end
    while (env.host.res_cons != env.sb.next_seq && env.sys.cycle < limit) begin
      env.host.consume_request = 1;
      env.wait_cycles(8);
    end
  endtask

  task clear_abort_done(int c, string what);
    bit [31:0]       done;
    longint unsigned limit = env.sys.cycle + 2000;
    do env.apb.read(A_ABORT_DONE, done); while (!done[c] && env.sys.cycle < limit);
    ksc_tb_log::check(done[c], $sformatf("%s: no ABORT_DONE for carrier %0d 2,000 cycles after the records", what, c));
    if (!done[c]) return;
    env.apb.write(A_ABORT_DONE, 32'(1 << c));
    env.sb.abort_done(c);
  endtask

  // Posts the job alone. With delay 0 or above, the ABORT write of its carrier follows with its
  // access phase delay cycles after that of the RING_PROD write, and the followers are posted
  // right after it. Each follower must decode its codeword, and the block must be idle again.
  task post_job(ksc_tb_sweep_job job, int delay, output ksc_tb_cand victim, output int actual);
    ksc_tb_cand      cands[$];
    longint unsigned prod;
    bit [31:0]       status;
    string           what;
    int              c = job.model.carrier;
    victim = clone(job.model);
    actual = -1;
    cands.push_back(victim);
    env.post(victim);
    env.host.publish(c);
    prod = env.apb.last_access_cycle;

    if (delay >= 0) begin
      env.wait_until_cycle(prod + longint'(delay) - longint'(write_lead));
      env.host.abort(c);
      actual = int'(env.sb.aborts[$].write_cycle - prod);
      aborts++;
      foreach (followers[i]) begin
        ksc_tb_cand cand = clone(followers[i]);
        env.post(cand);
        env.host.publish(cand.carrier);
        cands.push_back(cand);
      end
    end
    what = (delay < 0) ? $sformatf("%s without an abort", job.name) :
                         $sformatf("%s aborted %0d cycles after RING_PROD", job.name, actual);
    settle(cands, what);
    if (delay >= 0 && retired(cands)) clear_abort_done(c, what);
    env.apb.read(A_STATUS, status);
    ksc_tb_log::check(status[0], $sformatf("%s: STATUS.IDLE is 0 after the records (%h)", what, status));

    // followers
    for (int i = 1; i < cands.size(); i++) begin
      if (cands[i].code == CODE_DCI_FOUND) follower_found++;
      ksc_tb_log::check(cands[i].code == CODE_DCI_FOUND,
                        $sformatf("%s: follower %s retired as %s, expected DCI_FOUND", what, cands[i].describe(),
                                  code_name(cands[i].code)));
    end

    // the same cycles up to the abort as in the reference run
    if (delay < 0) begin
      job.fetch       = int'(victim.fetch_cycle - prod);
      job.first_write = int'(write_start(victim) - prod);
    end else if (actual > job.fetch && int'(victim.fetch_cycle - prod) != job.fetch) begin
      timing_slips++;
    end
  endtask

  // AW of the payload burst or AWVALID of the record, whichever comes first
  function longint unsigned write_start(ksc_tb_cand cand);
    if (cand.pay_seen && cand.pay_aw_cycle < cand.rec_aw_rise) return cand.pay_aw_cycle;
    return cand.rec_aw_rise;
  endfunction

  // ==========================================================================
  // Abort delays
  // ==========================================================================

  // Marks every delay whose abort event (Interface Specification, section 8.6, two cycles after
  // the ABORT write) falls from ahead cycles before a stage end to behind cycles after it
  function void window(ksc_tb_sweep_job job, ref bit marked[int], input string stage, input int at, input int ahead,
                       input int behind, input int lowest, input int highest);
    for (int x = at - ahead; x <= at + behind; x++) begin
      int delay = x - ABORT_EVENT_DELAY;
      if (delay >= lowest && delay <= highest) marked[delay] = 1;
    end
    job.stages = {job.stages, (job.stages == "") ? "" : ", ", $sformatf("%s %0d", stage, at)};
  endfunction

  // Every step-th delay from the earliest ABORT write to past the first write, and every delay
  // around the stage ends that the timing of the interface specification gives, in cycles
  // after the RING_PROD write: the first event that finds the job in the table (section 8.6),
  // and the reads' end and the last channel row of rate recovery from a take two cycles after
  // a dispatch in that cycle (section 8.2). Rate recovery takes up to 16 cycles to act on a
  // cancel (section 8.3), so an event that far ahead of a last row can still meet it. The
  // reader feeds a UCI segment's coded-bit deinterleaver at its own rate, the deinterleaver
  // gives out 8 LLRs per cycle with groups cut at row ends (T cycles more), and segment 1 is
  // taken once segment 0's last row is written, because rate recovery holds one job per core.
  // These estimates leave out the stages between the reader and the deinterleaver's output,
  // so the UCI windows reach further past them.
  function void plan(ksc_tb_sweep_job job, int lowest);
    bit marked[int];
    int highest = job.first_write + 8;
    int step    = arg_int("SWEEP_STEP", (job.first_write + 7) / 8);
    int take    = job.fetch + 4;
    if (step < 1) step = 1;
    for (int delay = lowest; delay <= highest; delay += step) marked[delay] = 1;
    marked[highest] = 1;

    window(job, marked, "table entry", job.fetch + 2, 1, 2, lowest, highest);
    for (int s = 0; s < ((job.model.uci == null) ? 1 : job.model.uci.segments); s++) begin
      int lane      = (job.model.uci == null) ? (LLRS_PER_CCE * job.model.desc.cce) % 16 : (s * job.e) % 16;
      int reads_end = take + 2 * ((job.e + lane + 15) / 16);
      int last_row  = take + (job.e + lane + 7) / 8 + job.n / 8 + 10;
      window(job, marked, "reads end", reads_end, 3, 3, lowest, highest);
      if (job.model.uci == null) begin
        window(job, marked, "last row", last_row, 16, 4, lowest, highest);
      end else begin
        int last_group = reads_end + (job.e + 7) / 8 + job.t;
        last_row = last_group + job.n / 8 + 10;
        window(job, marked, "last group", last_group, 4, 20, lowest, highest);
        window(job, marked, "last row", last_row, 4, 16, lowest, highest);
      end
      take = last_row + 2;
    end
    foreach (marked[delay]) job.delays.push_back(delay);
  endfunction

  // ==========================================================================
  // Sweep
  // ==========================================================================

  // One abort of the job. A failed post resets the block and opens the slot again, so that
  // the sweep goes on from a known state.
  task abort_at(ksc_tb_sweep_job job, int delay);
    ksc_tb_cand victim;
    int         actual;
    int         errors = ksc_tb_log::errors;
    if (job.swept.exists(delay) || failures >= failure_stop) return;
    job.swept[delay] = 1;
    post_job(job, delay, victim, actual);
    ksc_tb_log::check(actual == delay, $sformatf("%s: ABORT write %0d cycles after RING_PROD, planned %0d", job.name,
                                                 actual, delay));
    if (victim.code == CODE_ABORTED) begin
      job.aborted++;
      if (delay > job.last_aborted) job.last_aborted = delay;
    end else if (victim.code == job.found_code) begin
      job.completed++;
      if (job.first_completed < 0 || delay < job.first_completed) job.first_completed = delay;
    end
    if (ksc_tb_log::errors != errors) begin
      failures++;
      job.failed++;
      job.failed_at = {job.failed_at, $sformatf(" %0d", delay)};
      ksc_tb_log::info($sformatf("%s: abort %0d cycles after RING_PROD failed, block reset", job.name, delay));
      start_block();
      open_slot(1);
    end
  endtask

  task sweep(ksc_tb_sweep_job job);
    ksc_tb_cand victim;
    int         actual;
    int         low;
    int         high;

    // reference run; the earliest ABORT write follows the RING_PROD write on the bus
    post_job(job, -1, victim, actual);
    ksc_tb_log::check(victim.code == job.found_code,
                      $sformatf("%s without an abort retired as %s, expected %s: %s", job.name, code_name(victim.code),
                                code_name(job.found_code), victim.describe()));
    plan(job, write_lead);
    ksc_tb_log::info($sformatf("%s: data return %0d and first write %0d cycles after RING_PROD, %0d abort delays from %0d; event cycles of the stage ends: %s",
                               job.name, job.fetch, job.first_write, job.delays.size(), write_lead, job.stages));
    foreach (job.delays[i]) abort_at(job, job.delays[i]);

    // the hand-off, halving the step between the last ABORTED and the first record that keeps
    // its code, and the delays on either side of it
    low  = job.last_aborted;
    high = job.first_completed;
    while (low >= 0 && high > low + 1 && failures < failure_stop) begin
      int middle = (low + high) / 2;
      abort_at(job, middle);
      if (job.last_aborted >= middle) low = middle;
      else if (job.first_completed >= 0 && job.first_completed <= middle) high = middle;
      else break;
    end
    abort_at(job, job.last_aborted - 1);
    abort_at(job, job.first_completed + 1);

    ksc_tb_log::info($sformatf("%s: %0d aborts, %0d ABORTED up to delay %0d, %0d %s from delay %0d, %0d failed%s",
                               job.name, job.swept.size(), job.aborted, job.last_aborted, job.completed,
                               code_name(job.found_code), job.first_completed, job.failed,
                               (job.failed == 0) ? "" : {" at", job.failed_at}));

    // the job keeps its code exactly from the first event after its hand-off (section 8.6)
    if (job.failed == 0) begin
      ksc_tb_log::check(job.aborted > 0 && job.completed > 0 && job.first_completed == job.last_aborted + 1,
                        $sformatf("%s: ABORTED up to delay %0d and %s from delay %0d, expected one change between two consecutive delays",
                                  job.name, job.last_aborted, code_name(job.found_code), job.first_completed));
    end
  endtask

  task run();
    env.timeout          = longint'(arg_int("TIMEOUT", 4000000));
    env.uci              = 1;
    env.host.poll_period = 1 << 30;
    env.sb.cancel_check  = 1;
    read_latency         = arg_int("READ_LATENCY", 4);
    retire_limit         = arg_int("RETIRE_LIMIT", 6000);
    failure_stop         = arg_int("FAILURE_STOP", 8);

    // the sweep goes on after a failed post, so the errors of several posts are printed
    ksc_tb_log::error_stop = 400;
    rng                  = new(longint'(env.seed) * 7919 + 43);
    env.start_models();
    start_block();
    build_slot();
    open_slot();

    foreach (jobs[i]) sweep(jobs[i]);

    env.apb.write(A_IRQ_STATUS, 32'hF);
    env.host.enable();
    env.finish();
    ksc_tb_log::info($sformatf("abort sweep: %0d aborts over %0d jobs, %0d failed, %0d followers DCI_FOUND, %0d returns off the reference cycle",
                               aborts, jobs.size(), failures, follower_found, timing_slips));
    ksc_tb_log::check(timing_slips == 0, $sformatf("%0d descriptor returns came at another cycle than in the reference run",
                                                  timing_slips));
  endtask
endclass
