// ----------------------------------------------------------------------------
// tb_sched_list.svh : list-size tests of the scheduler
// ----------------------------------------------------------------------------

// ==========================================================================
// LIST field checks
// ==========================================================================

// LIST 2 and 3 fail the descriptor checks for every type, and every record carries LIST as
// read, except a bus error, which carries 0
task automatic t_list_checks();
  int bad;
  int expected_list16;
  if (PBCH_EN) load_pbch_vectors();
  setup_rings(6, 0);
  commit(0, 40);
  fill_all(0);
  wide_region(0, 5, 512);
  errmap[(ring.base[2]>>4)+1] = AXI_RESP_SLVERR;
  wait_cycles(4);
  bad             = 0;
  expected_list16 = 0;

  // Invalid list sizes
  for (int list = 2; list <= 3; list++) begin
    next_cand++;
    post(0, desc_pack(next_cand, 40, 0, DESC_DCI, 40, 2, 8, 16'h0003, list), 0,
         code_bit(RES_BAD_DESCRIPTOR));
    next_cand++;
    if (PBCH_EN) begin
      post(1, pbch_desc(next_cand, 40, 1, 0, 16, list), 0, code_bit(RES_BAD_DESCRIPTOR));
    end else begin
      post(1, desc_pack(next_cand, 40, 1, DESC_PBCH, 0, 0, 16, '0, list), 0,
           code_bit(RES_BAD_DESCRIPTOR));
    end
    next_cand++;
    post(5, uci_desc(next_cand, 40, 5, 100, 10 * list, 400, list), 0,
         code_bit(RES_BAD_DESCRIPTOR));
    next_cand++;
    post(5, uci_desc(next_cand, 40, 5, 1013, 100 * list, 2001, list), 0,
         code_bit(RES_BAD_DESCRIPTOR));
    bad += 4;
  end

  // Both list sizes of every type
  for (int list = 0; list <= 1; list++) begin
    next_cand++;
    post(0, desc_pack(next_cand, 40, 0, DESC_DCI, 40, 2, 16 + 4 * list, 16'h0005, list), 0,
         DECODED);
    next_cand++;
    if (PBCH_EN) begin
      post(1, pbch_desc(next_cand, 40, 1, 0, 32 + 8 * list, list), 0, PBCH_DECODED);
    end else begin
      post(1, desc_pack(next_cand, 40, 1, DESC_PBCH, 0, 0, 16, '0, list), 0,
           code_bit(RES_UNSUPPORTED));
    end
    next_cand++;
    post(5, uci_desc(next_cand, 40, 5, 100, 600 + 10 * list, 400, list), 0, UCI_DECODED);
    next_cand++;
    post(5, uci_desc(next_cand, 40, 5, 1013, 1000 + 300 * list, 2001, list), 0, UCI_DECODED);
    expected_list16 += list * (PBCH_EN ? 5 : 4);
  end

  // Codes decided before any decode keep the field
  next_cand++;
  post(3, desc_pack(next_cand, 99, 3, DESC_DCI, 40, 2, 0, 16'h0001, 1), 0,
       code_bit(RES_STALE_SLOT));
  next_cand++;
  post(2, desc_pack(next_cand, 40, 2, DESC_DCI, 40, 2, 0, 16'h0001, 1), 0, DECODED);
  next_cand++;
  post(2, desc_pack(next_cand, 40, 2, DESC_DCI, 40, 2, 8, 16'h0001, 1), 0,
       code_bit(RES_BUS_ERROR));
  expected_list16++;

  wait_retired(posted, "LIST checks");
  errmap.delete();
  if (code_cnt[RES_BAD_DESCRIPTOR] != bad)
    fail($sformatf("%0d BAD_DESCRIPTOR records, expected %0d", code_cnt[RES_BAD_DESCRIPTOR], bad));
  if (code_cnt[RES_BUS_ERROR] != 1) fail("the errored beat gave no BUS_ERROR record");
  if (list16_jobs != expected_list16)
    fail($sformatf("%0d jobs with list16 set, expected %0d", list16_jobs, expected_list16));
  $display("jobs %0d, of which L = 16 %0d", jobs, list16_jobs);
endtask

// ==========================================================================
// Merge key
// ==========================================================================

// Candidates that differ only in LIST form two groups and two jobs, each with its own list size.
// Candidates with the same LIST still share one decode. Groups form while the regions are
// empty, so every candidate is in the table before the first dispatch.
task automatic t_list_groups();
  int          first[int unsigned];
  int unsigned order[$];
  int          members[int unsigned];
  setup_rings(6, 0);
  commit(0, 42);
  for (int c = 0; c < 4; c++) begin
    int cce;
    int al;
    int a;
    al  = $urandom_range(3);
    cce = 16 * $urandom_range(3);
    a   = $urandom_range(12, 60);
    for (int i = 0; i < 6; i++) begin
      int list;
      list = (i < 2) ? i : $urandom_range(1);
      next_cand++;
      post(c, desc_pack(next_cand, 42, c, DESC_DCI, a, al, cce, NUM_RNTI'(1 << $urandom_range(15)),
                        list), 0, DECODED);
    end
  end
  while (ev_cnt[CNT_DESC] < posted) @(posedge clk);
  wait_cycles(20);
  if (jobs != 0) fail("dispatch before any region was filled");
  fill_all(0);
  wait_retired(posted, "list groups");

  foreach (arrival_key[i]) begin
    exp_t        e;
    int unsigned key;
    e   = sb[arrival_key[i]];
    key = key_of(0, arrival_key[i] >> 16, e.cce, e.al, e.a, e.list);
    if (!first.exists(key)) begin
      first[key]   = i;
      members[key] = 0;
      order.push_back(key);
    end
    members[key]++;
  end
  $display("descriptors %0d, groups %0d, jobs %0d, L = 16 jobs %0d", posted, order.size(), jobs,
           list16_jobs);
  if (order.size() != 8) fail($sformatf("%0d list groups posted, expected 8", order.size()));
  if (jobs != order.size()) fail($sformatf("%0d decodes for %0d groups", jobs, order.size()));
  if (list16_jobs != 4) fail($sformatf("%0d L = 16 decodes, expected 4", list16_jobs));
  for (int i = 0; i < order.size() && i < job_keys.size(); i++) begin
    if (job_keys[i] != order[i]) fail($sformatf("dispatch %0d out of arrival order", i));
  end
  foreach (members[k]) begin
    if (members[k] < 1) fail($sformatf("group %h without members", k));
  end
endtask

// ==========================================================================
// Random mixes of both list sizes
// ==========================================================================

task automatic t_list_random();
  p_list16 = 50;
  t_random();
  check_list_mix();
endtask

task automatic t_list_stream();
  p_list16 = 50;
  t_dedup_stream();
  check_list_mix();
endtask

task automatic t_list_uci();
  p_list16 = 50;
  t_uci_segments();
  check_list_mix();
endtask

function automatic void check_list_mix();
  $display("jobs %0d, of which L = 16 %0d", jobs, list16_jobs);
  if ((list16_jobs == 0) || (list16_jobs == jobs)) fail("the jobs did not mix both list sizes");
endfunction
