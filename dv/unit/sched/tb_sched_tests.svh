// ----------------------------------------------------------------------------
// tb_sched_tests.svh : scheduler unit test sequences
// ----------------------------------------------------------------------------

// ==========================================================================
// Events and reset monitors
// ==========================================================================

int ev_cnt[NUM_CNT];
int ev_err[ERR_W];
int reset_edges;
bit released_q;

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (ev_cnt[i]) ev_cnt[i] = 0;
    foreach (ev_err[i]) ev_err[i] = 0;
    reset_edges++;
    if (axi.arvalid || axi.rready) fail("ARVALID or RREADY high in reset");
    if (reset_edges > 1 && (rec.valid || job.valid)) fail("a hand-off offered during reset");
    released_q <= 1'b1;
  end else begin
    reset_edges = 0;
    released_q <= 1'b0;
    if (released_q && axi.rready) fail("RREADY high in the cycle reset rises");
    for (int i = 0; i < NUM_CNT; i++) if (evt.cnt[i]) ev_cnt[i]++;
    for (int i = 0; i < ERR_W; i++) if (evt.err[i]) ev_err[i]++;
  end
end

// Nothing is outstanding after a reset until a producer index moves, so the scheduler reports
// idle in every cycle until then.
bit quiet_q;

always @(posedge clk) begin
  if (!rst_n) begin
    quiet_q <= 1'b1;
  end else begin
    if (quiet_q && !ring.idle) fail("not idle after reset with no descriptor posted");
    if (ring.prod != '0) quiet_q <= 1'b0;
  end
end

// ==========================================================================
// Set-up
// ==========================================================================

task automatic clear_model();
  sb.delete();
  arrival_key.delete();
  job_keys.delete();
  rec_order.delete();
  posted    = 0;
  retired   = 0;
  jobs      = 0;
  list16_jobs = 0;
  pbch_jobs = 0;
  starts    = 0;
  drops     = 0;
  busy_drops = 0;
  pair_drops = 0;
  pop_drops = 0;
  push_after_drops = 0;
  err_beats = 0;
  next_cand = 0;
  foreach (code_cnt[i]) code_cnt[i] = 0;
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    records_of[c]     = 0;
    fetched[c]        = 0;
    returned[c]       = 0;
    abort_done_cnt[c] = 0;
    deadline_of[c]    = 24'hFF_FFFF;
  end
  for (int x = 0; x < NUM_CTX; x++) close_cnt[x] = 0;
  uci_clear();
endtask

task automatic reset_dut();
  rst_n <= 1'b0;
  @(posedge clk);
  ring.enable      = 1'b0;
  ring.carrier_cap = CAP_W'(8);
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    ring.prod[c]     = '0;
    ring.size_log[c] = '0;
    ring.base[c]     = '0;
  end
  repeat (6) @(posedge clk);
  clear_model();
  rst_n <= 1'b1;
  @(posedge clk);
endtask

// Rings of 2^size_log entries, each base page_offset bytes into its own megabyte
task automatic setup_rings(input int size_log, input int page_offset);
  ring.enable = 1'b0;
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    ring_setup(c, RING_REGION * (c + 1) + page_offset, size_log);
    fetched[c]  = 0;
    returned[c] = 0;
  end
  ring.enable = 1'b1;
endtask

task automatic fill_all(input int x);
  for (int c = 0; c < NUM_CARRIERS; c++) fill_region(x, c);
endtask

task automatic post_random(input int count, input int x, input int slot);
  for (int i = 0; i < count; i++) begin
    int c;
    c = $urandom_range(NUM_CARRIERS - 1);
    post(c, rand_dci(c, slot), x, DECODED);
  end
endtask

task automatic wait_cycles(input int n);
  repeat (n) @(posedge clk);
endtask

// ==========================================================================
// Final checks
// ==========================================================================

task automatic final_checks();
  int errcodes;
  int invalid;
  int waited;
  wait_cycles(20);
  report.check(retired == posted, $sformatf("%0d records for %0d descriptors", retired, posted),
               now);
  foreach (sb[k])
    if (!sb[k].retired) fail($sformatf("ring %0d index %0d never retired", k >> 16, k & 16'hFFFF));
  errcodes = 0;
  for (int i = int'(RES_DEADLINE); i <= int'(RES_UNSUPPORTED); i++) errcodes += code_cnt[i];
  invalid = code_cnt[RES_BAD_DESCRIPTOR] + code_cnt[RES_STALE_SLOT] + code_cnt[RES_UNSUPPORTED];
  if (ev_cnt[CNT_DESC] != posted)
    fail($sformatf("CNT_DESC %0d, expected %0d", ev_cnt[CNT_DESC], posted));
  if (ev_cnt[CNT_DECODE] != starts + drops)
    fail($sformatf("CNT_DECODE %0d, %0d starts and %0d drops", ev_cnt[CNT_DECODE], starts, drops));
  if (ev_cnt[CNT_DCI] != code_cnt[RES_DCI_FOUND]) fail("CNT_DCI differs from DCI_FOUND records");
  if (ev_cnt[CNT_ERRCODE] != errcodes)
    fail($sformatf("CNT_ERRCODE %0d, expected %0d", ev_cnt[CNT_ERRCODE], errcodes));
  if (ev_err[ERR_DESC_BUS] != err_beats)
    fail($sformatf("ERR_DESC_BUS %0d pulses, %0d beats", ev_err[ERR_DESC_BUS], err_beats));
  if (ev_err[ERR_DESC_INVALID] != invalid)
    fail($sformatf("ERR_DESC_INVALID %0d, expected %0d", ev_err[ERR_DESC_INVALID], invalid));
  waited = 0;
  while (!ring.idle && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (!ring.idle) fail("not idle at the end");
  $display("records %0d, jobs %0d, starts %0d, drops %0d (%0d behind a decode), DCI %0d, error codes %0d",
           retired, jobs, starts, drops, busy_drops, code_cnt[RES_DCI_FOUND], errcodes);
  $display("drops on both cores at once %0d, at a result release %0d, followed by a load within 3 cycles %0d",
           pair_drops, pop_drops, push_after_drops);
endtask

// ==========================================================================
// Tests
// ==========================================================================

task automatic t_basic();
  setup_rings(6, 'hF80);
  commit(0, 10);
  fill_all(0);
  post_random(300, 0, 10);
  wait_retired(posted, "basic");
  if (split_page == 0) fail("no burst was split at a 4 KB page");
endtask

task automatic t_split();
  setup_rings(3, 'hFC0);
  commit(0, 11);
  fill_all(0);
  post_random(200, 0, 11);
  wait_retired(posted, "split");
  $display("page splits %0d, ring-end splits %0d", split_page, split_end);
  if (split_page == 0 || split_end == 0) fail("page or ring-end split not seen");
endtask

// Long read latency: RING_CONS must follow the returned data, not the issued reads
task automatic t_latency();
  lat_min = 150;
  lat_max = 300;
  p_rgap  = 50;
  setup_rings(5, 0);
  commit(0, 12);
  fill_all(0);
  post_random(200, 0, 12);
  wait_retired(posted, "latency");
  if (lag_seen == 0) fail("reads never ran ahead of the consumer index");
endtask

// Groups form while the regions are empty, then dispatch oldest first
task automatic t_dedup();
  int          first[int unsigned];
  int unsigned order[$];
  setup_rings(6, 0);
  commit(0, 13);
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    int cce[2];
    int al [2];
    int a  [2];
    for (int k = 0; k < 2; k++) begin
      al[k]  = $urandom_range(3);
      cce[k] = k * 16;
      a[k]   = $urandom_range(12, 60);
    end
    for (int i = 0; i < 8; i++) begin
      int k;
      k = $urandom_range(1);
      next_cand++;
      post(c, desc_pack(next_cand, 13, c, 0, a[k], al[k], cce[k], NUM_RNTI'(1 << $urandom_range(15))
           ), 0, DECODED);
    end
  end
  while (ev_cnt[CNT_DESC] < posted) @(posedge clk);
  wait_cycles(20);
  if (jobs != 0) fail("dispatch before any region was filled");
  fill_all(0);
  wait_retired(posted, "dedup");
  foreach (arrival_key[i]) begin
    exp_t        e;
    int unsigned key;
    e   = sb[arrival_key[i]];
    key = key_of(0, arrival_key[i] >> 16, e.cce, e.al, e.a);
    if (!first.exists(key)) begin
      first[key] = i;
      order.push_back(key);
    end
  end
  $display("descriptors %0d, groups %0d, jobs %0d", posted, order.size(), jobs);
  if (jobs != order.size()) fail($sformatf("%0d decodes for %0d groups", jobs, order.size()));
  for (int i = 0; i < order.size() && i < job_keys.size(); i++) begin
    if (job_keys[i] != order[i]) fail($sformatf("dispatch %0d out of arrival order", i));
  end
  next_cand++;
  post(0, desc_pack(
       next_cand, 13, 0, 0, sb[sb_key(0, 0)].a, sb[sb_key(0, 0)].al, sb[sb_key(0, 0)].cce, 16'h0001
       ), 0, DECODED);
  wait_retired(posted, "dedup repost");
  if (jobs != order.size() + 1) fail("a candidate joined a group that was already decoded");
endtask

// Port-to-port latencies of one candidate with every other path idle
longint t_rbeat;
longint t_job;
longint t_res;
longint t_rec;

always @(posedge clk) begin
  if (axi.rvalid && axi.rready) t_rbeat <= now;
  if (job.valid && t_job < 0) t_job <= now;
  if (core_res_valid != '0 && t_res < 0) t_res <= now;
  if (rec.valid && t_rec < 0) t_rec <= now;
end

task automatic t_probe();
  longint t_fill;
  lat_min     = 1;
  lat_max     = 1;
  p_arready   = 100;
  p_rgap      = 0;
  p_rec_ready = 100;
  p_job_ready = 100;
  setup_rings(6, 0);
  commit(0, 15);
  fill_region(0, 1);
  t_job = -1;
  post(1, rand_dci(1, 15), 0, DECODED);
  wait (t_job >= 0);
  $display("latency descriptor beat to job.valid: %0d cycles", t_job - t_rbeat);
  if (t_job - t_rbeat > 7) fail("descriptor beat to dispatch slower than 7 cycles");
  wait_retired(posted, "probe 1");
  wait_cycles(20);
  t_job = -1;
  t_res = -1;
  t_rec = -1;
  post(0, rand_dci(0, 15), 0, DECODED);
  wait_cycles(40);
  @(posedge clk);
  t_fill = now;
  fill_region(0, 0);
  wait (t_rec >= 0);
  $display("latency fill level to job.valid: %0d cycles", t_job - t_fill);
  $display("latency core result to rec.valid: %0d cycles", t_rec - t_res);
  if (t_job - t_fill > 5) fail("fill level to dispatch slower than 5 cycles");
  if (t_rec - t_res > 5) fail("result to first record slower than 5 cycles");
  wait_retired(posted, "probe 2");
endtask

// Identical candidates stream in while their groups dispatch, so joins meet commits
task automatic t_dedup_stream();
  lat_min   = 1;
  lat_max   = 4;
  p_arready = 100;
  p_rgap    = 0;
  dec_min   = 5;
  dec_max   = 15;
  prep_min  = 1;
  prep_max  = 3;
  p_job_ready = 100;
  setup_rings(6, 0);
  commit(0, 14);
  fill_all(0);
  for (int i = 0; i < 400; i++) begin
    int c;
    int k;
    c = $urandom_range(1);
    k = $urandom_range(1);
    next_cand++;
    post(c, desc_pack(next_cand, 14, c, 0, 30 + k, 1, 8 * k, NUM_RNTI'(1 << $urandom_range(15)),
                      pick_list()), 0, DECODED);
  end
  wait_retired(posted, "dedup stream");
  $display("descriptors %0d, decodes %0d", posted, jobs);
  if (jobs >= posted) fail("no candidates shared a decode");
endtask

// Carriers 0-3 hold undispatchable slot n+1 candidates at their cap; 4-7 must still decode
task automatic t_cap();
  setup_rings(6, 0);
  commit(0, 20);
  commit(1, 21);
  for (int c = 4; c < NUM_CARRIERS; c++) fill_region(0, c);
  for (int c = 0; c < 4; c++) begin
    for (int i = 0; i < 12; i++) post(c, rand_dci(c, 21), 1, DECODED);
  end
  for (int c = 4; c < NUM_CARRIERS; c++) begin
    for (int i = 0; i < 30; i++) post(c, rand_dci(c, 20), 0, DECODED);
  end
  wait_retired(120, "carriers 4-7 beside four late carriers");
  for (int c = 0; c < 4; c++) begin
    if (records_of[c] != 0) fail($sformatf("late carrier %0d retired early", c));
    if (fetched[c] != 8) fail($sformatf("late carrier %0d fetched %0d, cap 8", c, fetched[c]));
  end
  for (int c = 0; c < 4; c++) fill_region(1, c);
  wait_retired(posted, "late carriers");
endtask

// Two descriptors of each ring wait in the table, and three more fit under a cap of 8 but not
// of 4. CARRIER_CAP falls to 4 at a later cycle for each ring, so that the fall meets the decision
// of their burst, and then rises to 8 again.
task automatic t_cap_write();
  longint moved      [NUM_CARRIERS];
  longint changed    [NUM_CARRIERS];
  longint natural;
  bit     taken_last;
  bit     refused_first;
  lat_min   = 1;
  lat_max   = 3;
  p_arready = 100;
  p_rgap    = 0;
  setup_rings(6, 0);
  commit(0, 30);
  natural = -1;
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    int idx;
    idx = ring.prod[c];
    for (int i = 0; i < 2; i++) place(c, idx + i, rand_dci(c, 30), 0, DECODED);
    @(posedge clk);
    ring.prod[c] <= RING_IDX_W'(idx + 2);
    cap_settled(c, "two held");

    idx = ring.prod[c];
    for (int i = 0; i < 3; i++) place(c, idx + i, rand_dci(c, 30), 0, DECODED);
    cap_first_at[c] = -1;
    @(posedge clk);
    ring.prod[c] <= RING_IDX_W'(idx + 3);
    moved[c] = now + 1;
    repeat (c) @(posedge clk);
    ring.carrier_cap <= CAP_W'(4);
    changed[c] = now + 1;
    cap_settled(c, "cap lowered");
    @(posedge clk);
    ring.carrier_cap <= CAP_W'(8);
    cap_settled(c, "cap raised");

    $display("ring %0d: RING_PROD moved in cycle %0d, cap 4 from %0d, first burst of %0d decided in %0d",
             c, moved[c], changed[c], cap_first_len[c], cap_first_at[c]);
    if (cap_first_at[c] < changed[c]) begin
      if (natural < 0) natural = cap_first_at[c] - moved[c];
      if ((cap_first_at[c] == changed[c] - 1) && (cap_first_len[c] == 3)) taken_last = 1'b1;
    end
  end

  // The fall must have met the decision in its first cycle, and the old cap must have served
  // in its last
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    if ((natural >= 0) && (changed[c] - moved[c] == natural) && (cap_first_len[c] <= 2))
      refused_first = 1'b1;
  end
  if (!taken_last) fail("no burst was decided in the last cycle of the old cap");
  if (!refused_first) fail("the cap never fell in the cycle of a burst decision");
  fill_all(0);
  wait_retired(posted, "cap write");
endtask

// Three descriptors of a ring at a cap of 4 wait for their records, and two more arrive, one for
// the last free entry and one that waits for a hand-off. One record is handed off at a later
// cycle on each pass, so that the hand-off meets the decision of a burst of the same ring.
task automatic t_cap_free();
  lat_min   = 1;
  lat_max   = 3;
  p_arready = 100;
  p_rgap    = 0;
  setup_rings(6, 0);
  commit(0, 31);
  @(posedge clk);
  ring.carrier_cap <= CAP_W'(4);
  rec_block = 1'b1;
  for (int pass = 0; pass < 2 * NUM_CARRIERS; pass++) begin
    int c;
    int idx;
    c   = pass % NUM_CARRIERS;
    idx = ring.prod[c];
    for (int i = 0; i < 3; i++) place(c, idx + i, rand_dci(c, 99), 0, code_bit(RES_STALE_SLOT));
    @(posedge clk);
    ring.prod[c] <= RING_IDX_W'(idx + 3);
    cap_settled(c, "three held");

    idx = ring.prod[c];
    for (int i = 0; i < 2; i++) place(c, idx + i, rand_dci(c, 99), 0, code_bit(RES_STALE_SLOT));
    @(posedge clk);
    ring.prod[c] <= RING_IDX_W'(idx + 2);
    repeat (pass / 2) @(posedge clk);
    rec_grant <= 1;
    cap_settled(c, "one handed off");
    if (cap_issued[c] - cap_handed[c] != 4) begin
      fail($sformatf("ring %0d holds %0d after one hand-off, expected the cap of 4", c,
                     cap_issued[c] - cap_handed[c]));
    end

    rec_block = 1'b0;
    wait_retired(posted, "cap free pass");
    rec_block = 1'b1;
  end
  rec_block = 1'b0;
  $display("bursts %0d, at the cap %0d, decided in a cycle with a hand-off of their ring %0d",
           cap_bursts, cap_full_bursts, cap_free_bursts);
  if (cap_free_bursts == 0) fail("no hand-off met a burst decision of its ring");
endtask

// Carrier 3 expires with descriptors still in its ring, then the context closes
task automatic t_deadline_ring();
  setup_rings(6, 0);
  for (int c = 0; c < NUM_CARRIERS; c++) deadline_of[c] = 6000;
  deadline_of[3] = 3000;
  commit(0, 30);
  for (int c = 0; c < NUM_CARRIERS; c++) if (c != 3) fill_region(0, c);
  for (int i = 0; i < 40; i++) post(3, rand_dci(3, 30), 0, code_bit(RES_UNDERRUN));
  for (int i = 0; i < 10; i++) post(1, rand_dci(1, 30), 0, DECODED);
  for (int i = 0; i < 10; i++) post(2, rand_dci(2, 30), 0, DECODED);
  wait_retired(posted, "deadline with descriptors in the ring");
  while (close_cnt[0] == 0 && now < 20000) @(posedge clk);
  if (close_cnt[0] != 1) fail("context 0 did not close after its deadlines");
  for (int c = 0; c < NUM_CARRIERS; c++) deadline_of[c] = 24'hFF_FFFF;
  commit(0, 31);
  fill_all(0);
  post_random(30, 0, 31);
  wait_retired(posted, "slot after the deadline");
endtask

// Results wait on a blocked record port while carrier 2 expires
task automatic t_deadline_rec();
  int waiting;
  setup_rings(6, 0);
  deadline_of[2] = 1500;
  commit(0, 32);
  fill_all(0);
  rec_block = 1'b1;
  next_cand++;
  for (int i = 0; i < 6; i++) begin
    post(2, desc_pack(next_cand + i, 32, 2, 0, 40, 2, 8, NUM_RNTI'(1 << i)), 0, code_bit(
         RES_DEADLINE));
  end
  next_cand += 6;
  for (int i = 0; i < 6; i++) post(2, rand_dci(2, 32), 0, code_bit(RES_DEADLINE));
  for (int i = 0; i < 5; i++) post(1, rand_dci(1, 32), 0, DECODED);
  wait_cycles(1400);
  waiting = 0;
  for (int c = 0; c < NUM_CORES; c++) waiting += core_res_valid[c];
  if (waiting == 0) fail("no result was waiting when the deadline passed");
  wait_cycles(400);
  rec_block = 1'b0;
  wait_retired(posted, "deadline with blocked records");
endtask

// Abort in mid-slot, then an identical candidate posted after the abort decodes
task automatic t_abort();
  longint                  t_abort_at;
  int                      snap;
  logic   [AXI_DATA_W-1:0] again;
  dec_min = 150;
  dec_max = 250;
  lat_min = 40;
  lat_max = 90;
  setup_rings(6, 0);
  commit(0, 40);
  fill_all(0);
  for (int i = 0; i < 30; i++) post(5, rand_dci(5, 40), 0, DECODED | code_bit(RES_ABORTED));
  for (int i = 0; i < 10; i++) post(6, rand_dci(6, 40), 0, DECODED);
  while (records_of[5] < 2) @(posedge clk);
  snap       = ring.prod[5];
  t_abort_at = now;
  abort(5);
  wait_cycles(1);
  abort(5);
  while (abort_done_cnt[5] == 0 && now - t_abort_at < TIMEOUT) @(posedge clk);
  if (abort_done_cnt[5] == 0) fail("abort did not complete");
  if (ring.cons[5] != RING_IDX_W'(snap))
    fail("abort completed before RING_CONS reached the snapshot");
  for (int i = 0; i < snap; i++) begin
    if (!sb[sb_key(5, i)].retired) fail($sformatf("abort done with index %0d not retired", i));
    else if (sb[sb_key(
            5, i
        )].retired_at > t_abort_at + 4 && sb[sb_key(
            5, i
        )].code != RES_ABORTED) begin
      fail($sformatf("index %0d retired after the abort as %s", i, sb[sb_key(5, i)].code.name()));
    end
  end
  again = desc_pack(
      sb[sb_key(
          5, snap-1
      )].cand,
      40,
      5,
      0,
      sb[sb_key(
          5, snap-1
      )].a,
      sb[sb_key(
          5, snap-1
      )].al,
      sb[sb_key(
          5, snap-1
      )].cce,
      sb[sb_key(
          5, snap-1)].mask
  );
  post(5, again, 0, DECODED);
  wait_retired(posted, "abort");
  wait_cycles(50);
  if (abort_done_cnt[5] != 1) fail("a repeated ABORT write while pending was not ignored");
endtask

// Abort while ENABLE is low. Ring 2 is fetched up to its snapshot and retires as ABORTED with
// no dispatch, ring 4 is not fetched, and both go on once ENABLE is set again.
task automatic t_abort_disabled();
  int     fetched_off [NUM_CARRIERS];
  int     jobs_off;
  int     snap;
  int     busy_cycles;
  longint t_abort_at;
  lat_min = 20;
  lat_max = 60;
  setup_rings(6, 'hFA0);
  commit(0, 42);
  for (int c = 0; c < NUM_CARRIERS; c++) if (c != 2) fill_region(0, c);

  // ring 2 waits in the table for its region, ring 4 decodes
  for (int i = 0; i < 6; i++) post(2, rand_dci(2, 42), 0, code_bit(RES_ABORTED));
  for (int i = 0; i < 6; i++) post(4, rand_dci(4, 42), 0, DECODED);
  while ((returned[2] < 6 || records_of[4] < 6) && now < TIMEOUT) @(posedge clk);
  if (returned[2] < 6 || records_of[4] < 6) fail("set-up descriptors not fetched");

  ring.enable = 1'b0;
  wait_cycles(4);
  foreach (fetched[c]) fetched_off[c] = fetched[c];
  jobs_off = jobs;

  // no fetch without an abort
  for (int i = 0; i < 20; i++) post(2, rand_dci(2, 42), 0, code_bit(RES_ABORTED));
  for (int i = 0; i < 5; i++) post(4, rand_dci(4, 42), 0, DECODED);
  wait_cycles(300);
  foreach (fetched[c])
    if (fetched[c] != fetched_off[c]) fail($sformatf("ring %0d fetched with ENABLE low", c));

  snap       = ring.prod[2];
  t_abort_at = now;
  abort(2);
  for (int i = 0; i < 3; i++) post(2, rand_dci(2, 42), 0, DECODED);

  // the abort completes with ENABLE still low
  busy_cycles = 0;
  while (abort_done_cnt[2] == 0 && now - t_abort_at < 3000) begin
    @(posedge clk);
    if (now - t_abort_at > 3 && ring.abort_pending[2] && ring.idle) begin
      fail("idle while an abort is pending");
    end
    if (ring.abort_pending[2]) busy_cycles++;
    if (fetched[2] > snap) fail("ring 2 fetched past its snapshot with ENABLE low");
    for (int c = 0; c < NUM_CARRIERS; c++)
    if (c != 2 && fetched[c] != fetched_off[c])
      fail($sformatf("ring %0d fetched with ENABLE low", c));
  end
  if (abort_done_cnt[2] == 0) fail("abort with ENABLE low did not complete in 3000 cycles");
  if (ring.cons[2] != RING_IDX_W'(snap))
    fail("abort completed before RING_CONS reached the snapshot");
  for (int i = 0; i < snap; i++)
    if (!sb[sb_key(2, i)].retired) fail($sformatf("abort done with index %0d not retired", i));
  if (jobs != jobs_off) fail("a group was dispatched with ENABLE low");
  $display("abort with ENABLE low done after %0d cycles", busy_cycles);

  // nothing moves after the abort until ENABLE is set
  wait_cycles(200);
  if (ring.cons[2] != RING_IDX_W'(snap)) fail("ring 2 fetched above its snapshot with ENABLE low");
  if (fetched[4] != fetched_off[4]) fail("ring 4 fetched with ENABLE low");
  if (!ring.idle) fail("not idle after the abort with ENABLE low");

  fill_region(0, 2);
  ring.enable = 1'b1;
  wait_retired(posted, "abort with ENABLE low");
endtask

// SLVERR and DECERR on ring beats
task automatic t_slverr();
  setup_rings(6, 0);
  commit(0, 50);
  fill_all(0);
  for (int i = 3; i < 10; i++) errmap[(ring.base[2]>>4)+i] = AXI_RESP_SLVERR;
  errmap[ring.base[6]>>4] = AXI_RESP_DECERR;
  for (int c = 0; c < NUM_CARRIERS; c += 2) begin
    for (int i = 0; i < 20; i++) begin
      bit bad;
      bad = errmap.exists((ring.base[c] >> 4) + i);
      post(c, rand_dci(c, 50), 0, bad ? code_bit(RES_BUS_ERROR) : DECODED);
    end
  end
  wait_retired(posted, "bus errors");
  errmap.delete();
  if (code_cnt[RES_BUS_ERROR] != 8) fail("BUS_ERROR records differ from errored beats");
endtask

// Every immediate retire code
task automatic t_codes();
  setup_rings(6, 0);
  deadline_of[6] = 0;
  deadline_of[7] = 0;
  commit(0, 60);
  for (int c = 0; c < NUM_CARRIERS; c++) if (c != 3 && c != 4 && c != 6) fill_region(0, c);
  truncate_region(0, 4, 20);
  wait_cycles(10);
  next_cand = 1000;
  post(0, desc_pack(1, 60, 0, 3, 40, 2, 0, 16'h1), 0, code_bit(RES_BAD_DESCRIPTOR));
  post(0, desc_pack(2, 60, 1, 0, 40, 2, 0, 16'h1), 0, code_bit(RES_BAD_DESCRIPTOR));
  post(0, desc_pack(3, 60, 0, 0, 11, 2, 0, 16'h1), 0, code_bit(RES_BAD_DESCRIPTOR));
  post(0, desc_pack(4, 60, 0, 0, 141, 4, 0, 16'h1), 0, code_bit(RES_BAD_DESCRIPTOR));
  post(0, desc_pack(5, 60, 0, 0, 40, 5, 0, 16'h1), 0, code_bit(RES_BAD_DESCRIPTOR));
  post(0, desc_pack(6, 60, 0, 0, 40, 2, 0, 16'h0), 0, code_bit(RES_BAD_DESCRIPTOR));
  post(0, desc_pack(7, 60, 0, 0, 85, 0, 0, 16'h1), 0, code_bit(RES_BAD_DESCRIPTOR));
  post(0, desc_pack(8, 60, 0, 0, 40, 2, 62, 16'h1), 0, code_bit(RES_BAD_DESCRIPTOR));
  if (PBCH_EN) begin
    logic [AXI_DATA_W-1:0] beat;
    beat                        = desc_pack(9, 60, 0, 1, 32, 0, 8, 16'h0);
    beat[DESC_LMAX_LSB+:LMAX_W] = 2'd3;
    post(0, beat, 0, code_bit(RES_BAD_DESCRIPTOR));
  end else begin
    post(0, desc_pack(9, 60, 0, 1, 32, 0, 8, 16'h0), 0, code_bit(RES_UNSUPPORTED));
  end
  post(0, desc_pack(10, 99, 0, 0, 40, 2, 0, 16'h1), 0, code_bit(RES_STALE_SLOT));
  post(0, desc_pack(11, 60, 0, 0, 84, 0, 0, 16'h1), 0, DECODED);
  for (int i = 0; i < 5; i++) post(7, rand_dci(7, 60), 0, code_bit(RES_DEADLINE));
  for (int i = 0; i < 5; i++) post(6, rand_dci(6, 60), 0, code_bit(RES_UNDERRUN));
  post(4, desc_pack(12, 60, 4, 0, 40, 0, 0, 16'h3), 0, DECODED);
  post(4, desc_pack(13, 60, 4, 0, 40, 2, 32, 16'h3), 0, code_bit(RES_TRUNCATED));
  post(3, desc_pack(14, 60, 3, 0, 40, 0, 0, 16'h5), 0, DECODED);
  post(3, desc_pack(15, 60, 3, 0, 40, 3, 40, 16'h5), 0, code_bit(RES_TRUNCATED));
  post(3, desc_pack(16, 60, 3, 0, 40, 3, 40, 16'h6), 0, code_bit(RES_TRUNCATED));
  while (ev_cnt[CNT_DESC] < posted) @(posedge clk);
  wait_cycles(30);
  if (records_of[3] != 0) fail("waiting carrier 3 retired before its truncation");
  truncate_region(0, 3, 10);
  wait_retired(posted, "immediate codes");
  for (int i = int'(RES_DEADLINE); i <= int'(RES_UNSUPPORTED); i++) begin
    if (PBCH_EN && (i == int'(RES_UNSUPPORTED))) continue;
    if (i != int'(RES_ABORTED) && i != int'(RES_BUS_ERROR) && code_cnt[i] == 0) begin
      fail($sformatf("code %s not produced", code_name(i)));
    end
  end
endtask

// Random mix with regions filling over time
task automatic t_random();
  p_rec_ready = 50;
  p_arready   = 50;
  lat_max     = 60;
  setup_rings(4, 'hF00);
  commit(0, 70);
  commit(1, 71);
  fork
    begin
      while (retired < 600) begin
        int x;
        int c;
        x = $urandom_range(1);
        c = $urandom_range(NUM_CARRIERS - 1);
        if (rows[x][c] < region_rows(REGION_CCES)) rows[x][c] += $urandom_range(0, 6);
        if (rows[x][c] >= region_rows(REGION_CCES)) fill_region(x, c);
        wait_cycles($urandom_range(1, 8));
      end
    end
    begin
      for (int i = 0; i < 600; i++) begin
        int c;
        int x;
        c = $urandom_range(NUM_CARRIERS - 1);
        x = $urandom_range(1);
        if ($urandom_range(19) == 0) begin
          post(c, desc_pack(5000 + i, 99, c, 0, 40, 1, 0, 16'h1), x, code_bit(RES_STALE_SLOT));
        end else if ($urandom_range(19) == 0) begin
          post(c, desc_pack(5000 + i, 70 + x, c, 0, 10, 1, 0, 16'h1), x, code_bit(RES_BAD_DESCRIPTOR
               ));
        end else begin
          post(c, rand_dci(c, 70 + x), x, DECODED);
        end
        if ($urandom_range(3) == 0) wait_cycles($urandom_range(1, 30));
      end
      wait_retired(posted, "random");
    end
  join
endtask

// Reset in mid-traffic, then a clean run
task automatic t_reset();
  int arready_pct;
  setup_rings(6, 0);
  commit(0, 80);
  fill_all(0);
  post_random(100, 0, 80);
  wait_cycles(300);
  reset_dut();
  setup_rings(6, 0);
  commit(0, 81);
  fill_all(0);
  post_random(100, 0, 81);
  wait_retired(posted, "after reset");

  // reset while a read waits for ARREADY
  arready_pct = p_arready;
  p_arready   = 0;
  post_random(4, 0, 81);
  wait (axi.arvalid);
  wait_cycles(3);
  reset_dut();
  p_arready = arready_pct;
  setup_rings(6, 0);
  commit(0, 82);
  fill_all(0);
  post_random(100, 0, 82);
  wait_retired(posted, "after a reset in a waiting read");
endtask

// ==========================================================================
// PBCH
// ==========================================================================

// PBCH beside DCI in two contexts: MIB_FOUND and MIB_CRC_FAIL with py3gpp MIB values
task automatic t_pbch();
  int pbch_posted;
  load_pbch_vectors();
  setup_rings(6, 'hF80);
  commit(0, 90);
  commit(1, 91);
  fill_all(0);
  fill_all(1);
  pbch_posted = 0;
  for (int i = 0; i < 300; i++) begin
    int c;
    int x;
    c = $urandom_range(NUM_CARRIERS - 1);
    x = $urandom_range(1);
    if ($urandom_range(2) == 0) begin
      post(c, rand_dci(c, 90 + x), x, DECODED);
    end else begin
      next_cand++;
      post(c, pbch_desc(next_cand, 90 + x, c, x, $urandom_range(REGION_CCES - 8)), x, PBCH_DECODED);
      pbch_posted++;
    end
  end
  wait_retired(posted, "pbch");
  $display("PBCH %0d, MIB_FOUND %0d, MIB_CRC_FAIL %0d, PBCH decodes %0d", pbch_posted,
           code_cnt[RES_MIB_FOUND], code_cnt[RES_MIB_CRC_FAIL], pbch_jobs);
  if (pbch_jobs != pbch_posted) fail("PBCH decodes differ from PBCH descriptors");
  if (code_cnt[RES_MIB_FOUND] < 50 || code_cnt[RES_MIB_CRC_FAIL] < 10)
    fail("too few PBCH outcomes");
endtask

// PBCH descriptor checks, readiness on the last of its 864 LLRs and truncation
task automatic t_pbch_checks();
  logic   [AXI_DATA_W-1:0] beat;
  int                      need;
  longint                  t_fill;
  load_pbch_vectors();
  setup_rings(6, 0);
  commit(0, 92);
  fill_region(0, 0);
  truncate_region(0, 2, 30);

  // Region end, L_max, slot and carrier
  post(0, pbch_desc(1, 92, 0, 0, REGION_CCES - 8), 0, PBCH_DECODED);
  post(0, pbch_desc(2, 92, 0, 0, REGION_CCES - 7), 0, code_bit(RES_BAD_DESCRIPTOR));
  beat                        = pbch_desc(3, 92, 0, 0, 0);
  beat[DESC_LMAX_LSB+:LMAX_W] = 2'd3;
  post(0, beat, 0, code_bit(RES_BAD_DESCRIPTOR));
  beat                        = pbch_desc(4, 99, 0, 0, 0);
  beat[DESC_LMAX_LSB+:LMAX_W] = 2'd3;
  post(0, beat, 0, code_bit(RES_BAD_DESCRIPTOR));
  post(0, pbch_desc(5, 99, 0, 0, 0), 0, code_bit(RES_STALE_SLOT));
  post(0, pbch_desc(6, 92, 1, 0, 0), 0, code_bit(RES_BAD_DESCRIPTOR));
  beat = pbch_desc(7, 92, 0, 0, 16);
  beat[DESC_A_LSB+:A_W] = '0;
  beat[DESC_AL_LSB+:AL_LOG_W] = 3'd7;
  beat[DESC_RNTI_MASK_LSB+:NUM_RNTI] = '0;
  post(0, beat, 0, PBCH_DECODED);

  // Truncated before the candidate's rows
  post(2, pbch_desc(8, 92, 2, 0, 0), 0, code_bit(RES_TRUNCATED));
  post(2, pbch_desc(9, 92, 2, 0, 1), 0, code_bit(RES_TRUNCATED));

  // Carrier 1 stops one row short of the PBCH candidate at CCE 5
  need       = need_rows(5, 3);
  rows[0][1] = need - 1;
  post(1, pbch_desc(10, 92, 1, 0, 5), 0, PBCH_DECODED);
  post(1, desc_pack(11, 92, 1, 0, 40, 0, 5, 16'h3), 0, DECODED);
  while (ev_cnt[CNT_DESC] < posted) @(posedge clk);
  wait_retired(posted - 1, "PBCH checks");
  wait_cycles(40);
  if (records_of[1] != 1) fail("PBCH retired before its last LLR arrived");
  if (pbch_jobs != 2) fail($sformatf("%0d PBCH decodes before the fill, expected 2", pbch_jobs));
  @(posedge clk);
  t_fill     = now;
  rows[0][1] = need;
  while (pbch_jobs < 3 && now - t_fill < 100) @(posedge clk);
  if (pbch_jobs != 3) fail("PBCH not dispatched once its last LLR arrived");
  wait_retired(posted, "PBCH ready");
endtask

// PBCH and DCI candidates with the same key fields while the regions are empty
task automatic t_pbch_mixed();
  int                    dci_idx[NUM_CARRIERS][$];
  logic [AXI_DATA_W-1:0] beat;
  load_pbch_vectors();
  setup_rings(6, 0);
  commit(0, 93);
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    int cce;
    cce = 8 * $urandom_range(REGION_CCES / 8 - 1);
    for (int i = 0; i < 6; i++) begin
      next_cand++;
      if (i == 0 || i == 3) begin
        beat                        = pbch_desc(next_cand, 93, c, 0, cce);
        beat[DESC_A_LSB+:A_W]       = A_W'(PBCH_A);
        beat[DESC_AL_LSB+:AL_LOG_W] = 3'd3;
        post(c, beat, 0, PBCH_DECODED);
      end else begin
        dci_idx[c].push_back(int'(ring.prod[c]));
        post(c, desc_pack(
             next_cand, 93, c, 0, PBCH_A, 3, cce, NUM_RNTI'($urandom_range(1, 16'hFFFF))), 0,
             DECODED);
      end
    end
  end
  while (ev_cnt[CNT_DESC] < posted) @(posedge clk);
  wait_cycles(20);
  if (jobs != 0) fail("dispatch before any region was filled");
  fill_all(0);
  wait_retired(posted, "PBCH beside DCI");
  $display("descriptors %0d, decodes %0d, PBCH decodes %0d", posted, jobs, pbch_jobs);
  if (pbch_jobs != 2 * NUM_CARRIERS) fail("a PBCH candidate shared a decode");
  if (jobs != 3 * NUM_CARRIERS)
    fail($sformatf("%0d decodes, expected %0d", jobs, 3 * NUM_CARRIERS));

  // The DCI members of one group are handed off in arrival order
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    int seen[$];
    foreach (rec_order[i]) begin
      if ((rec_order[i] >> 16) == c && !sb[rec_order[i]].pbch)
        seen.push_back(rec_order[i] & 16'hFFFF);
    end
    if (seen.size() != dci_idx[c].size()) fail($sformatf("carrier %0d: DCI records missing", c));
    foreach (seen[i]) begin
      if (seen[i] != dci_idx[c][i]) fail($sformatf("carrier %0d: records out of arrival order", c));
    end
  end
endtask

// A MIB_FOUND record waits on a blocked port while its carrier expires
task automatic t_pbch_cancel();
  int                        cce;
  logic     [AXI_DATA_W-1:0] beat;
  outcome_t                  o;
  longint                    t_commit;
  load_pbch_vectors();
  setup_rings(6, 0);
  deadline_of[2] = 1500;
  commit(0, 94);
  t_commit = now;
  fill_all(0);
  rec_block = 1'b1;
  cce       = 40;
  while (!rule_pbch(pbch_key_of(0, 2, cce)).found && cce < REGION_CCES - 8) cce++;
  next_cand++;
  beat                  = pbch_desc(next_cand, 94, 2, 0, cce);
  beat[DESC_A_LSB+:A_W] = 8'd7;
  post(2, beat, 0, code_bit(RES_DEADLINE));
  while (!rec.valid && now - t_commit < 1000) @(posedge clk);
  o = pbch_outcome(pbch_key_of(0, 2, cce));
  if (!rec.valid) begin
    fail("no record waiting");
  end else if ((rec.rec.code != RES_MIB_FOUND) || (rec.rec.a != PBCH_A) ||
               (rec.rec.metric != o.metric) || (rec.rec.payload != o.payload)) begin
    fail($sformatf(
         "waiting record %s A %0d metric %0d payload %h, expected MIB_FOUND 32 %0d %h",
         code_name(
             rec.rec.code
         ),
         rec.rec.a,
         rec.rec.metric,
         rec.rec.payload,
         o.metric,
         o.payload
         ));
  end
  for (int i = 0; i < 3; i++) begin
    next_cand++;
    post(2, pbch_desc(next_cand, 94, 2, 0, 8 * (i + 1) + 1), 0, code_bit(RES_DEADLINE));
  end
  for (int i = 0; i < 3; i++) post(2, rand_dci(2, 94), 0, code_bit(RES_DEADLINE));
  for (int i = 0; i < 4; i++) begin
    next_cand++;
    post(1, pbch_desc(next_cand, 94, 1, 0, 8 * i), 0, PBCH_DECODED);
  end
  while (now - t_commit < 1600) @(posedge clk);
  if (rec.rec.code != RES_DEADLINE || rec.rec.a != 7)
    fail("waiting MIB_FOUND not replaced by DEADLINE");
  wait_cycles(100);
  rec_block = 1'b0;
  wait_retired(posted, "PBCH cancel");
endtask

// PBCH and DCI under record back-pressure, an abort and a deadline
task automatic t_pbch_random();
  load_pbch_vectors();
  p_rec_ready = 30;
  dec_min     = 10;
  dec_max     = 60;
  setup_rings(5, 'hF00);
  deadline_of[5] = 6000;
  commit(0, 95);
  commit(1, 96);
  fork
    begin
      while (retired < 500) begin
        int x;
        int c;
        x = $urandom_range(1);
        c = $urandom_range(NUM_CARRIERS - 1);
        if (rows[x][c] < region_rows(REGION_CCES)) rows[x][c] += $urandom_range(0, 6);
        if (rows[x][c] >= region_rows(REGION_CCES)) fill_region(x, c);
        wait_cycles($urandom_range(1, 8));
      end
    end
    begin
      for (int i = 0; i < 500; i++) begin
        int        c;
        int        x;
        code_set_t allowed;
        c       = $urandom_range(NUM_CARRIERS - 1);
        x       = $urandom_range(1);
        allowed = DECODED | PBCH_DECODED;
        if (c == 3) allowed |= code_bit(RES_ABORTED);
        if (c == 5) allowed |= code_bit(RES_DEADLINE) | code_bit(RES_UNDERRUN);
        next_cand++;
        if ($urandom_range(4) < 2) begin
          post(c, pbch_desc(next_cand, 95 + x, c, x, $urandom_range(REGION_CCES - 8)), x,
               allowed & ~DECODED);
        end else begin
          post(c, rand_dci(c, 95 + x), x, allowed & ~PBCH_DECODED);
        end
        if (i == 250) abort(3);
        if ($urandom_range(3) == 0) wait_cycles($urandom_range(1, 30));
      end
      wait_retired(posted, "PBCH random");
    end
  join
  $display("MIB_FOUND %0d, MIB_CRC_FAIL %0d, ABORTED %0d, DEADLINE %0d, UNDERRUN %0d",
           code_cnt[RES_MIB_FOUND], code_cnt[RES_MIB_CRC_FAIL], code_cnt[RES_ABORTED],
           code_cnt[RES_DEADLINE], code_cnt[RES_UNDERRUN]);
  if (code_cnt[RES_MIB_FOUND] < 50) fail("too few MIB_FOUND records");
endtask

// Repeated aborts while records stream out, so cancels meet every retire stage
task automatic t_cancel_race();
  load_pbch_vectors();
  p_rec_ready = 70;
  p_job_ready = 100;
  dec_min     = 4;
  dec_max     = 12;
  prep_min    = 1;
  prep_max    = 4;
  setup_rings(6, 0);
  commit(0, 98);
  fill_all(0);
  fork
    begin
      for (int i = 0; i < 900; i++) begin
        int c;
        c = $urandom_range(NUM_CARRIERS - 1);
        next_cand++;
        if ($urandom_range(3) == 0) begin
          post(c, pbch_desc(next_cand, 98, c, 0, $urandom_range(REGION_CCES - 8)), 0,
               PBCH_DECODED | code_bit(RES_ABORTED));
        end else begin
          post(c, rand_dci(c, 98), 0, DECODED | code_bit(RES_ABORTED));
        end
      end
    end
    begin
      while (posted < 880) begin
        wait_cycles($urandom_range(5, 40));
        abort($urandom_range(NUM_CARRIERS - 1));
      end
    end
  join
  wait_retired(posted, "cancel race");
  $display("ABORTED %0d of %0d", code_cnt[RES_ABORTED], posted);
  if (code_cnt[RES_ABORTED] < 20) fail("too few aborted records");
endtask

// An abort lands at each retire stage while the members of one group stream out
task automatic t_cancel_group();
  p_rec_ready = 100;
  p_job_ready = 100;
  setup_rings(6, 0);
  commit(0, 99);
  for (int delay = 0; delay < 8; delay++) begin
    int     first;
    longint t_abort;
    first = posted;
    for (int i = 0; i < 8; i++) begin
      next_cand++;
      post(2, desc_pack(next_cand, 99, 2, 0, 40, 1, 2 * delay, NUM_RNTI'(1 << i)), 0,
           DECODED | code_bit(RES_ABORTED));
    end
    while (ev_cnt[CNT_DESC] < posted) @(posedge clk);
    wait_cycles(10);
    rows[0][2] = region_rows(REGION_CCES);
    while (!(rec.valid && rec.ready)) @(posedge clk);
    wait_cycles(delay);
    t_abort = now;
    abort(2);
    wait_retired(posted, "group under abort");
    while (abort_done_cnt[2] <= delay) @(posedge clk);
    for (int i = first; i < posted; i++) begin
      exp_t e;
      e = sb[sb_key(2, i)];
      if (e.retired_at > t_abort + 2 && e.code != RES_ABORTED) begin
        fail($sformatf(
             "delay %0d: index %0d handed off %0d cycles after the abort as %s",
             delay,
             i,
             e.retired_at - t_abort,
             e.code.name()
             ));
      end
    end
    rows[0][2] = 0;
  end
endtask

// ==========================================================================
// Cancel behind a running decode
// ==========================================================================

// Both cores run decodes as long as one at N = 512 for carrier 3 while groups of carrier 5 wait
// in their input buffers, complete or still filling. An abort, or in every third round an expiry
// of context 1, cancels carrier 5. Each buffered group must be dropped at once, and every
// cancelled record handed off within 300 cycles with rec.ready high (Interface Specification,
// section 8.5), while the long decodes still finish with their own results.
task automatic t_cancel_buffered();
  localparam int LONG = 3;
  localparam int SHORT = 5;
  localparam int BOUND = 300;
  localparam int DECODE = 650;
  int worst;
  int cancelled;
  int slot;
  load_pbch_vectors();
  p_rec_ready = 60;
  p_job_ready = 100;
  prep_min    = 4;
  prep_max    = 60;
  dec_min     = DECODE;
  dec_max     = DECODE + 50;
  setup_rings(6, 0);
  commit(0, 80);
  fill_all(0);
  worst     = 0;
  cancelled = 0;
  slot      = 81;
  for (int round = 0; round < 9; round++) begin
    int     first_short;
    int     x;
    int     delay;
    int     aborts;
    int     busy_before;
    bit     expiry;
    longint base;
    expiry = (round % 3) == 2;
    x      = expiry ? 1 : 0;
    delay  = (round * 23) % 90;
    while ((retired < posted) || (core_busy != '0) || (prepared(0) != 0) ||
           (prepared(1) != 0)) begin
      @(posedge clk);
    end
    if (expiry) begin
      for (int c = 0; c < NUM_CARRIERS; c++) deadline_of[c] = 3000;
      deadline_of[SHORT] = 350 + delay;
      commit(1, slot);
      fill_all(1);
      slot++;
    end

    // Two long decodes, one per core
    for (int i = 0; i < 2; i++) begin
      next_cand++;
      post(LONG, desc_pack(next_cand, expiry ? slot - 1 : 80, LONG, 0, 40, 0, 2 * round + i,
                           NUM_RNTI'(16'h0003)), x, DECODED);
    end
    while (core_busy != '1) @(posedge clk);

    // Groups of carrier 5, two DCI groups of three members and a PBCH group, of which the two
    // oldest take the input buffers
    first_short = ring.prod[SHORT];
    if (round % 2 == 1) begin
      next_cand++;
      post(SHORT, pbch_desc(next_cand, expiry ? slot - 1 : 80, SHORT, x, 40), x,
           code_bit(expiry ? RES_DEADLINE : RES_ABORTED));
    end
    for (int g = 0; g < 2; g++) begin
      int cce;
      cce = 8 * g + 2 * (round % 4);
      for (int m = 0; m < 3; m++) begin
        next_cand++;
        post(SHORT, desc_pack(next_cand, expiry ? slot - 1 : 80, SHORT, 0, 24 + g, 1, cce,
                              NUM_RNTI'(1 << m)), x, code_bit(expiry ? RES_DEADLINE : RES_ABORTED));
      end
    end
    if (round % 2 == 0) begin
      next_cand++;
      post(SHORT, pbch_desc(next_cand, expiry ? slot - 1 : 80, SHORT, x, 40), x,
           code_bit(expiry ? RES_DEADLINE : RES_ABORTED));
    end
    busy_before = busy_drops;

    // The cancel, with the buffers complete or still filling
    if (expiry) begin
      while (!dut.cancel.expire_evt[x][SHORT]) @(posedge clk);
      wait_cycles(1);
      base = expire_ready_base[x][SHORT];
    end else begin
      while (!((prepared(0) != 0) && (prepared(1) != 0))) @(posedge clk);
      wait_cycles(delay);
      aborts = abort_done_cnt[SHORT];
      abort(SHORT);
      wait_cycles(1);
      base = abort_ready_base[SHORT];
    end

    // Every cancelled record within the bound, counted in cycles with rec.ready high
    while (retired < posted) @(posedge clk);
    for (int i = first_short; i < ring.prod[SHORT]; i++) begin
      exp_t e;
      int   waited;
      e      = sb[sb_key(SHORT, i)];
      waited = int'(e.ready_mark - base);
      if (waited > worst) worst = waited;
      cancelled++;
      if (waited > BOUND) begin
        fail($sformatf("round %0d: ring %0d index %0d handed off after %0d ready cycles, bound %0d",
                       round, SHORT, i, waited, BOUND));
      end
    end
    if (!expiry) begin
      while (abort_done_cnt[SHORT] == aborts) @(posedge clk);
    end
    $display("round %0d: %s, %0d drops behind a decode, worst %0d ready cycles", round,
             expiry ? "expiry" : "abort", busy_drops - busy_before, worst);
    if (expiry) begin
      while (ctx.valid[1]) @(posedge clk);
    end
  end
  $display("cancelled records %0d, worst cancel to hand-off %0d ready cycles, drops %0d, %0d behind a decode",
           cancelled, worst, drops, busy_drops);
  if (busy_drops < 12) fail($sformatf("only %0d drops behind a running decode", busy_drops));
  for (int c = 0; c < NUM_CARRIERS; c++) deadline_of[c] = 24'hFF_FFFF;
endtask

// Abort of carrier 2 with ENABLE low and its ring already fetched. Its groups wait for soft bits
// in context 1 and in the cores' input buffers in context 0, behind long decodes of carrier 3.
// The abort must complete, and every record of carrier 2 must be handed off within 300 cycles
// with rec.ready high, while the long decodes go on.
task automatic t_abort_disabled_quiet();
  localparam int RING = 2;
  localparam int LONG = 3;
  localparam int BOUND = 300;
  int     first;
  int     aborts;
  int     worst;
  longint base;
  load_pbch_vectors();
  p_rec_ready = 70;
  p_job_ready = 100;
  prep_min    = 4;
  prep_max    = 30;
  dec_min     = 650;
  dec_max     = 700;
  setup_rings(6, 0);
  commit(0, 43);
  commit(1, 44);
  fill_all(0);
  for (int c = 0; c < NUM_CARRIERS; c++) if (c != RING) fill_region(1, c);
  for (int i = 0; i < 2; i++) begin
    next_cand++;
    post(LONG, desc_pack(next_cand, 43, LONG, 0, 40, 0, i, NUM_RNTI'(16'h0003)), 0, DECODED);
  end
  while (core_busy != '1) @(posedge clk);

  // Two groups for the input buffers, a PBCH group and three waiting candidates
  first = ring.prod[RING];
  next_cand++;
  post(RING, pbch_desc(next_cand, 43, RING, 0, 40), 0, code_bit(RES_ABORTED));
  for (int m = 0; m < 2; m++) begin
    next_cand++;
    post(RING, desc_pack(next_cand, 43, RING, 0, 30, 1, 4, NUM_RNTI'(1 << m)), 0,
         code_bit(RES_ABORTED));
  end
  for (int i = 0; i < 3; i++) post(RING, rand_dci(RING, 44), 1, code_bit(RES_ABORTED));
  while (!((prepared(0) != 0) && (prepared(1) != 0))) @(posedge clk);
  while (ev_cnt[CNT_DESC] < posted) @(posedge clk);
  wait_cycles(40);

  ring.enable = 1'b0;
  wait_cycles(3);
  aborts = abort_done_cnt[RING];
  abort(RING);
  wait_cycles(1);
  base = abort_ready_base[RING];
  while ((abort_done_cnt[RING] == aborts) && (now < TIMEOUT)) @(posedge clk);
  if (abort_done_cnt[RING] == aborts) fail("abort with ENABLE low did not complete");
  worst = 0;
  for (int i = first; i < ring.prod[RING]; i++) begin
    exp_t e;
    int   waited;
    e = sb[sb_key(RING, i)];
    if (!e.retired) begin
      fail($sformatf("abort done with index %0d not retired", i));
    end else begin
      waited = int'(e.ready_mark - base);
      if (waited > worst) worst = waited;
      if (waited > BOUND) begin
        fail($sformatf("index %0d handed off after %0d ready cycles, bound %0d", i, waited, BOUND));
      end
    end
  end
  $display("abort with ENABLE low: worst %0d ready cycles, %0d drops behind a decode", worst,
           busy_drops);
  if (busy_drops < 2) fail("the buffered groups were not dropped behind the decodes");
  ring.enable = 1'b1;
  wait_retired(posted, "abort with ENABLE low and buffered groups");
endtask

// ==========================================================================
// Event order
// ==========================================================================

// Cycles of the events seen at the scheduler, for the stated event timing
longint open_seen[NUM_CTX];
longint abort_req_seen[NUM_CARRIERS];
longint abort_evt_seen[NUM_CARRIERS];
longint expire_seen[NUM_CTX][NUM_CARRIERS];
longint covered_seen[NUM_CTX][NUM_CARRIERS];

always @(posedge clk) begin
  for (int x = 0; x < NUM_CTX; x++) begin
    if (ctx.open[x]) open_seen[x] = now;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (dut.cancel.expire_evt[x][c]) expire_seen[x][c] = now;
      if (fill.complete[x][c] && (covered_seen[x][c] < 0)) covered_seen[x][c] = now;
      if (!fill.complete[x][c]) covered_seen[x][c] = -1;
    end
  end
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    if (ring.abort_req[c]) abort_req_seen[c] = now;
    if (dut.cancel.abort_evt[c]) abort_evt_seen[c] = now;
  end
end

// Four candidates of carrier 2 meet an expiry and a second request placed near it: an abort
// while they wait for soft bits (kind 0) or hold decoded results (kind 1), or the region's last
// row while they wait (kind 2). Every offset from -2 to 2 cycles is reached, and each record
// must carry the code that section 8.6 of the specification gives for the offset seen.
task automatic t_cancel_order();
  localparam int RING = 2;
  localparam int X = 0;
  bit     reached[3][5];
  int     deadline;
  int     slot;
  slot = 60;
  p_rec_ready = 100;
  dec_min = 20;
  dec_max = 40;
  setup_rings(6, 0);
  for (int kind = 0; kind < 3; kind++) begin
    for (int aim = -4; aim <= 5; aim++) begin
      int     first;
      int     offset;
      int     aborts;
      longint expiry;
      result_e expect_code;
      deadline = (kind == 1) ? 1200 : 300;
      for (int c = 0; c < NUM_CARRIERS; c++) deadline_of[c] = deadline;
      commit(X, slot);
      if (kind == 1) fill_region(X, RING);
      rec_block = 1'b1;
      first = posted;
      for (int i = 0; i < 4; i++) post(RING, rand_dci(RING, slot), X, DECODED);
      expiry = open_seen[X] + 2 + deadline;

      // Second request aimed at the expiry plus aim, either side of the scheduler's own delay
      while ((ev_cnt[CNT_DESC] < posted) && (now < expiry - 20)) @(posedge clk);
      if (ev_cnt[CNT_DESC] < posted) fail("descriptors not returned well before the expiry");
      while (now < expiry + aim - 3) @(posedge clk);
      aborts = abort_done_cnt[RING];
      if (kind == 2) fill_region(X, RING);
      else abort(RING);
      wait_cycles(8);
      if (expire_seen[X][RING] != expiry)
        fail($sformatf("expiry in cycle %0d, stated %0d", expire_seen[X][RING], expiry));
      if ((kind != 2) && (abort_evt_seen[RING] != abort_req_seen[RING] + 1))
        fail($sformatf("abort event %0d cycles after the request",
                       abort_evt_seen[RING] - abort_req_seen[RING]));

      // Expected codes from the offsets seen
      if (kind == 2) begin
        offset = int'(covered_seen[X][RING] - expire_seen[X][RING]);
        expect_code = (offset <= -1) ? RES_DEADLINE : RES_UNDERRUN;
      end else begin
        offset = int'(abort_evt_seen[RING] - expire_seen[X][RING]);
        if (offset <= 0) expect_code = RES_ABORTED;
        else expect_code = (kind == 1) ? RES_DEADLINE : RES_UNDERRUN;
      end
      if ((offset >= -2) && (offset <= 2)) reached[kind][offset+2] = 1'b1;
      for (int i = first; i < posted; i++) sb[sb_key(RING, i)].allowed = code_bit(expect_code);
      rec_block = 1'b0;
      wait_retired(posted, "event order");
      while ((kind != 2) && (abort_done_cnt[RING] == aborts) && (now < expiry + 2000)) begin
        @(posedge clk);
      end
      if ((kind != 2) && (abort_done_cnt[RING] == aborts)) fail("abort did not complete");
      while (ctx.valid[X] && (now < expiry + 4000)) @(posedge clk);
      if (ctx.valid[X]) fail("context did not close");
      slot++;
    end
  end
  for (int kind = 0; kind < 3; kind++) begin
    for (int i = 0; i < 5; i++) begin
      if (!reached[kind][i]) fail($sformatf("kind %0d: offset %0d not reached", kind, i - 2));
    end
  end
  for (int c = 0; c < NUM_CARRIERS; c++) deadline_of[c] = 24'hFF_FFFF;
endtask

// Descriptors of carrier 2 return in the cycles around an expiry and an abort 0 to 2 cycles
// later, so that the two events reach candidates in the check stages, the insert stage and the
// table. The soft bits never arrive. Each record must carry the code that section 8.6 of the
// specification gives for its return cycle R and the two event cycles.
longint ret_seen[int];
int     snap_seen[NUM_CARRIERS];

always @(posedge clk) begin
  if (axi.rvalid && axi.rready) ret_seen[sb_key(int'(axi.rid), int'(ring.cons[axi.rid]))] = now;
  for (int c = 0; c < NUM_CARRIERS; c++) begin
    if (ring.abort_req[c] && !ring.abort_pending[c]) snap_seen[c] = int'(ring.prod[c]);
  end
end

task automatic t_cancel_arrival();
  localparam int RING = 2;
  localparam int X = 0;
  localparam int DEADLINE = 200;
  bit insert_race;
  int slot;
  slot        = 70;
  p_rec_ready = 100;
  p_arready   = 100;
  p_rgap      = 0;
  lat_min     = 3;
  lat_max     = 3;
  setup_rings(6, 0);
  insert_race = 1'b0;
  for (int iter = 0; iter < 36; iter++) begin
    int     first;
    int     gap;
    int     start;
    int     aborts;
    longint expiry;
    for (int c = 0; c < NUM_CARRIERS; c++) deadline_of[c] = DEADLINE;
    commit(X, slot);
    expiry = open_seen[X] + 2 + DEADLINE;
    gap    = iter % 3;
    start  = 14 + (iter / 3) % 12;
    rec_block = 1'b1;
    first = posted;

    // One descriptor a cycle from the start, the abort gap cycles after the expiry
    while (now < expiry - start) @(posedge clk);
    fork
      for (int i = 0; i < 10; i++) post(RING, rand_dci(RING, slot), X, DECODED);
      begin
        while (now < expiry + gap - 2) @(posedge clk);
        aborts = abort_done_cnt[RING];
        abort(RING);
      end
    join
    wait_cycles(20);
    if (expire_seen[X][RING] != expiry) fail("expiry not in the stated cycle");
    if (abort_evt_seen[RING] != abort_req_seen[RING] + 1) fail("abort event not in the stated cycle");

    for (int i = first; i < posted; i++) begin
      longint  r;
      longint  va;
      longint  ve;
      bit      below;
      result_e code;
      r     = ret_seen.exists(sb_key(RING, i)) ? ret_seen[sb_key(RING, i)] : 1 << 40;
      va    = abort_evt_seen[RING];
      ve    = expire_seen[X][RING];
      below = (((snap_seen[RING] - i) & 16'hFFFF) != 0) &&
          (((snap_seen[RING] - i) & 16'hFFFF) <= (1 << RING_LOG_MAX));
      if ((va <= r + 1) && below) code = RES_ABORTED;
      else if (ve <= r + 1) code = RES_UNDERRUN;
      else if (va >= r + 2) code = (va <= ve) ? RES_ABORTED : RES_UNDERRUN;
      else code = RES_UNDERRUN;
      if ((ve == r + 2) && (va == r + 3)) insert_race = 1'b1;
      sb[sb_key(RING, i)].allowed = code_bit(code);
    end
    rec_block = 1'b0;
    wait_retired(posted, "arrival near the events");
    while ((abort_done_cnt[RING] == aborts) && (now < expiry + 3000)) @(posedge clk);
    if (abort_done_cnt[RING] == aborts) fail("abort did not complete");
    while (ctx.valid[X] && (now < expiry + 4000)) @(posedge clk);
    if (ctx.valid[X]) fail("context did not close");
    slot++;
  end
  if (!insert_race) fail("no candidate met an expiry at R + 2 and an abort at R + 3");
  for (int c = 0; c < NUM_CARRIERS; c++) deadline_of[c] = 24'hFF_FFFF;
endtask

// A build without the PBCH path retires PBCH descriptors as UNSUPPORTED, after the field checks
task automatic t_pbch_off();
  int unsupported;
  if (PBCH_EN) begin
    fail("test pbch_off needs a build with PBCH_EN = 0");
    return;
  end
  setup_rings(6, 0);
  commit(0, 97);
  fill_all(0);
  unsupported = 0;
  for (int i = 0; i < 120; i++) begin
    int                    c;
    int                    kind;
    logic [AXI_DATA_W-1:0] beat;
    c    = $urandom_range(NUM_CARRIERS - 1);
    kind = $urandom_range(4);
    next_cand++;
    beat = desc_pack(next_cand, (kind == 3) ? 99 : 97, c, DESC_PBCH, 0, 0, 0, '0);
    beat[DESC_A_LSB+:A_W] = A_W'($urandom());
    beat[DESC_AL_LSB+:AL_LOG_W] = AL_LOG_W'($urandom());
    beat[DESC_CCE_LSB+:CCE_W] = CCE_W'($urandom_range(REGION_CCES - 8));
    beat[DESC_RNTI_MASK_LSB+:NUM_RNTI] = NUM_RNTI'($urandom());
    beat[DESC_CELL_ID_LSB+:CELL_ID_W] = CELL_ID_W'($urandom());
    beat[DESC_LMAX_LSB+:LMAX_W] = LMAX_W'($urandom_range(2));
    case (kind)
      0: begin
        post(c, rand_dci(c, 97), 0, DECODED);
      end
      1: begin
        beat[DESC_LMAX_LSB+:LMAX_W] = 2'd3;
        post(c, beat, 0, code_bit(RES_BAD_DESCRIPTOR));
      end
      default: begin
        post(c, beat, 0, code_bit(RES_UNSUPPORTED));
        unsupported++;
      end
    endcase
  end
  wait_retired(posted, "pbch off");
  if (code_cnt[RES_UNSUPPORTED] != unsupported) fail("UNSUPPORTED records differ from posts");
endtask

// ==========================================================================
// Main
// ==========================================================================

initial begin
  string name;
  if (!$value$plusargs("test=%s", name)) name = "basic";
  rst_n = 1'b0;
  reset_dut();
  case (name)
    "basic":          t_basic();
    "split":          t_split();
    "latency":        t_latency();
    "dedup":          t_dedup();
    "dedup_stream":   t_dedup_stream();
    "probe":          t_probe();
    "cap":            t_cap();
    "cap_write":      t_cap_write();
    "cap_free":       t_cap_free();
    "deadline_ring":  t_deadline_ring();
    "deadline_rec":   t_deadline_rec();
    "abort":          t_abort();
    "abort_disabled": t_abort_disabled();
    "slverr":         t_slverr();
    "codes":          t_codes();
    "random":         t_random();
    "reset":          t_reset();
    "pbch":           t_pbch();
    "pbch_checks":    t_pbch_checks();
    "pbch_mixed":     t_pbch_mixed();
    "pbch_cancel":    t_pbch_cancel();
    "pbch_random":    t_pbch_random();
    "pbch_off":       t_pbch_off();
    "cancel_race":    t_cancel_race();
    "cancel_group":   t_cancel_group();
    "cancel_order":   t_cancel_order();
    "cancel_arrival": t_cancel_arrival();
    "cancel_buffered": t_cancel_buffered();
    "abort_disabled_quiet": t_abort_disabled_quiet();
    "uci_checks":     t_uci_checks();
    "uci_segments":   t_uci_segments();
    "uci_reserve":    t_uci_reserve();
    "uci_cancel":     t_uci_cancel();
    "uci_mixed":      t_uci_mixed();
    "list_checks":    t_list_checks();
    "list_groups":    t_list_groups();
    "list_random":    t_list_random();
    "list_stream":    t_list_stream();
    "list_uci":       t_list_uci();
    default:          fail($sformatf("unknown test %s", name));
  endcase
  final_checks();
  $display("%s: %0d cycles", name, cycle);
  report.finish();
end
