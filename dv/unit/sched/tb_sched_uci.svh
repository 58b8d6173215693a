// ----------------------------------------------------------------------------
// tb_sched_uci.svh : UCI jobs, segment results and tests
// ----------------------------------------------------------------------------

// ==========================================================================
// UCI model state
// ==========================================================================

typedef struct {
  int           ctx;
  int           carrier;
  int           a;
  int           e;
  int           row;
  int           segs;
  int           jobs;
  int           starts;
  int           streams;
  int           core;
  int           group;
  int           list;
  bit           forced;
  rnti_result_t chosen[2];
} uci_info_t;

uci_info_t uci_info[int unsigned];
longint uci_job_log[NUM_CORES][$];
bit owe_valid[NUM_CORES];
int unsigned owe_key[NUM_CORES];
int owe_group[NUM_CORES];
int uci_jobs;
int uci_records;
int uci_two_records;

task automatic uci_clear();
  uci_info.delete();
  for (int c = 0; c < NUM_CORES; c++) begin
    uci_job_log[c].delete();
    owe_valid[c] = 1'b0;
  end
  uci_jobs        = 0;
  uci_records     = 0;
  uci_two_records = 0;
endtask

function automatic void uci_post(input int x, input int c, input desc_t d);
  uci_info_t   i;
  int unsigned key;
  key = uci_key(x, c, int'(d.uci_row));
  if (uci_info.exists(key)) fail($sformatf("test posted UCI key %h twice in flight", key));
  i.ctx         = x;
  i.carrier     = c;
  i.a           = d.uci_a;
  i.e           = d.uci_e;
  i.row         = d.uci_row;
  i.segs        = uci_segments(i.a, i.e);
  i.jobs        = 0;
  i.starts      = 0;
  i.streams     = 0;
  i.core        = -1;
  i.group       = -1;
  i.list        = d.list;
  i.forced      = 1'b0;
  i.chosen      = '{default: '0};
  uci_info[key] = i;
endfunction

// Segment results chosen by a test
function automatic void uci_choose(input int unsigned key, input bit found0, input int metric0,
                                   input bit found1, input int metric1);
  uci_info_t i;
  i                  = uci_info[key];
  i.forced           = 1'b1;
  i.chosen[0].found  = found0;
  i.chosen[0].metric = METRIC_ABS_W'(metric0);
  i.chosen[0].path   = '0;
  i.chosen[1].found  = found1;
  i.chosen[1].metric = METRIC_ABS_W'(metric1);
  i.chosen[1].path   = '0;
  uci_info[key]      = i;
endfunction

function automatic rnti_result_t uci_result(input int unsigned key, input int seg);
  if (uci_info.exists(key) && uci_info[key].forced) return uci_info[key].chosen[seg];
  return rule_uci(key, seg);
endfunction

// ==========================================================================
// Job and core checks
// ==========================================================================

// A core owes segment 1 from the job of segment 0 until segment 1 arrives or the UCI is
// cancelled, and takes no other job meanwhile.
function automatic bit owed(input int core);
  if (!owe_valid[core]) return 1'b0;
  if (job.cancel[owe_group[core]]) return 1'b0;
  return 1'b1;
endfunction

function automatic int unsigned uci_job(input int core, input int group, input int x, input int c,
                                        input int seg, input int a, input int e, input int offset,
                                        input logic [NUM_RNTI-1:0] mask, input bit list16);
  int          base;
  int unsigned key;
  uci_info_t   i;
  base = offset - seg * e;
  key  = uci_key(x, c, base / 16);
  uci_jobs++;
  uci_job_log[core].push_back((longint'(key) << 1) | seg);
  if ((base < 0) || (base % 16 != 0) || !uci_info.exists(key)) begin
    fail($sformatf(
         "UCI job of no posted descriptor: carrier %0d segment %0d offset %0d E_r %0d",
         c,
         seg,
         offset,
         e
         ));
    return key;
  end
  i = uci_info[key];
  if (seg != i.jobs)
    fail($sformatf("UCI %h: job for segment %0d after %0d jobs", key, seg, i.jobs));
  if (seg >= i.segs) fail($sformatf("UCI %h: segment %0d of %0d", key, seg, i.segs));
  if (list16 != (i.list == 1))
    fail($sformatf("UCI %h segment %0d: job list16 %0d for LIST %0d", key, seg, list16, i.list));
  if ((a != uci_seg_bits(i.a, i.e)) || (e != uci_seg_llrs(i.a, i.e)) || (mask != '0)) begin
    fail($sformatf(
         "UCI %h segment %0d: a %0d E_r %0d mask %h, expected %0d %0d 0",
         key,
         seg,
         a,
         e,
         mask,
         uci_seg_bits(
             i.a, i.e
         ),
         uci_seg_llrs(
             i.a, i.e
         )
         ));
  end
  if (seg == 0) begin
    if (owed(core))
      fail($sformatf(
           "UCI %h segment 0 on core %0d, which owes segment 1 of %h", key, core, owe_key[core]));
    i.core  = core;
    i.group = group;
    if (i.segs == 2) begin
      owe_valid[core] = 1'b1;
      owe_key[core]   = key;
      owe_group[core] = group;
    end
  end else begin
    if ((core != i.core) || (group != i.group))
      fail($sformatf(
           "UCI %h: segment 1 on core %0d group %0d, segment 0 on core %0d group %0d",
           key,
           core,
           group,
           i.core,
           i.group
           ));
    if (!owe_valid[core] || (owe_key[core] != key))
      fail($sformatf("UCI %h: segment 1 on core %0d, which does not owe it", key, core));
    owe_valid[core] = 1'b0;
  end
  i.jobs++;
  uci_info[key] = i;
  return key;
endfunction

function automatic void uci_other_job(input int core);
  uci_job_log[core].push_back(-1);
  if (owed(core)) begin
    fail($sformatf("group loaded on core %0d between the segments of UCI %h", core, owe_key[core]));
  end
endfunction

function automatic void uci_seg_done(input int unsigned key, input int core);
  uci_info_t i;
  if (!uci_info.exists(key)) return;
  i = uci_info[key];
  if (core != i.core) fail($sformatf("UCI %h decoded on core %0d and %0d", key, i.core, core));
  i.streams++;
  uci_info[key] = i;
endfunction

function automatic void uci_started(input int unsigned key);
  if (uci_info.exists(key)) uci_info[key].starts++;
endfunction

// ==========================================================================
// Record
// ==========================================================================

task automatic check_uci_record(input rec_t r, input exp_t e);
  int unsigned  key;
  uci_info_t    i;
  bit           two;
  bit           found;
  int           metric;
  int           streams;
  rnti_result_t seg_res;
  key = uci_key(e.ctx, r.carrier, e.uci_row);
  if (r.code == RES_BUS_ERROR) begin
    if (r.uci) fail("BUS_ERROR record marked as UCI");
    uci_info.delete(key);
    return;
  end
  if (!uci_info.exists(key)) begin
    fail($sformatf("UCI record of key %h not in the model", key));
    return;
  end
  i = uci_info[key];
  uci_info.delete(key);
  for (int c = 0; c < NUM_CORES; c++) if (owe_valid[c] && (owe_key[c] == key)) owe_valid[c] = 1'b0;
  uci_records++;
  two     = i.segs == 2;
  streams = i.streams;
  if (two) uci_two_records++;
  if (!r.uci || (r.two_segments != two) || (r.rnti_idx != 0) || (r.payload != 0)) begin
    fail($sformatf(
         "UCI %h: uci %0d two %0d rnti %0d payload %h, expected 1 %0d 0 0",
         key,
         r.uci,
         r.two_segments,
         r.rnti_idx,
         r.payload,
         two
         ));
  end
  if (r.pay_streams != streams) begin
    fail($sformatf(
         "UCI %h code %s: %0d payload streams, the core sent %0d",
         key,
         code_name(
             r.code
         ),
         r.pay_streams,
         streams
         ));
  end
  if ((streams != 0) && (r.pay_core != i.core)) begin
    fail($sformatf("UCI %h: payload core %0d, decoded on %0d", key, r.pay_core, i.core));
  end
  if (UCI_DECODED[r.code]) begin
    found  = 1'b1;
    metric = 0;
    for (int s = 0; s < i.segs; s++) begin
      seg_res = uci_result(key, s);
      found   = found && seg_res.found;
      if (seg_res.metric > metric) metric = seg_res.metric;
    end
    if ((i.jobs != i.segs) || (streams != i.segs))
      fail($sformatf(
           "UCI %h decoded with %0d jobs and %0d streams for %0d segments",
           key,
           i.jobs,
           streams,
           i.segs
           ));
    if ((r.code != (found ? RES_UCI_FOUND : RES_UCI_CRC_FAIL)) || (r.metric != metric)) begin
      fail($sformatf(
           "UCI %h: %s metric %0d, expected %s %0d",
           key,
           code_name(
               r.code
           ),
           r.metric,
           found ? "UCI_FOUND" : "UCI_CRC_FAIL",
           metric
           ));
    end
    if (r.pay_write != ((r.code == RES_UCI_FOUND) && (i.a > A_MAX)))
      fail($sformatf("UCI %h: pay_write %0d with A %0d", key, r.pay_write, i.a));
  end else begin
    if ((r.metric != 0) || r.pay_write)
      fail($sformatf(
           "UCI %h: code %s with metric %0d pay_write %0d",
           key,
           code_name(
               r.code
           ),
           r.metric,
           r.pay_write
           ));
    if (r.code >= RES_TRUNCATED && (i.jobs != 0))
      fail($sformatf("UCI %h: code %s after %0d jobs", key, code_name(r.code), i.jobs));
  end
endtask

// ==========================================================================
// Helpers
// ==========================================================================

task automatic wide_region(input int x, input int c, input int cces);
  ctx.cfg[x].region_size[c] = CCE_CNT_W'(cces);
  rows[x][c]                = region_rows(cces);
  comp[x][c]                = 1'b1;
endtask

task automatic post_uci(input int c, input int x, input int slot, input int a, input int row,
                        input int e, input code_set_t allowed);
  next_cand++;
  post(c, uci_desc(next_cand, slot, c, a, row, e, pick_list()), x, allowed);
endtask

// Expected set of a UCI under the test's region of cces
function automatic code_set_t uci_expect(input int a, input int e, input int row, input int cces);
  return uci_bad(a, e, row, cces) ? code_bit(RES_BAD_DESCRIPTOR) : UCI_DECODED;
endfunction

task automatic wait_uci(input int unsigned key, input string what, input int jobs, input int starts,
                        input int streams);
  longint start;
  start = now;
  while (uci_info.exists(
      key
  ) && (uci_info[key].jobs < jobs || uci_info[key].starts < starts ||
        uci_info[key].streams < streams) && (now - start < TIMEOUT))
    @(posedge clk);
  if (!uci_info.exists(key) || (now - start >= TIMEOUT))
    fail(
        $sformatf(
        "%s: UCI %h did not reach %0d jobs %0d starts %0d streams", what, key, jobs, starts, streams
        ));
endtask

function automatic rec_t record_of(input int c, input int idx);
  return sb[sb_key(c, idx)].rec;
endfunction

// ==========================================================================
// Tests
// ==========================================================================

// Every TYPE 2 check at its boundary, and the valid neighbours decoded
task automatic t_uci_checks();
  int row;
  setup_rings(7, 0);
  commit(0, 60);
  fill_all(0);
  wide_region(0, 5, 512);
  wide_region(0, 2, 63);
  wait_cycles(4);
  row = 0;

  // A range
  post_uci(0, 0, 60, 11, row++, 400, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(0, 0, 60, 1707, row++, 4000, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(0, 0, 60, 0, row++, 4000, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(0, 0, 60, 2047, row++, 4000, code_bit(RES_BAD_DESCRIPTOR));

  // K + n_PC against E_r with parity-check bits, and A = 20 without
  for (int a = 12; a <= 19; a++) begin
    post_uci(0, 0, 60, a, row++, a + 8, code_bit(RES_BAD_DESCRIPTOR));
    post_uci(0, 0, 60, a, row++, a + 9, UCI_DECODED);
  end
  post_uci(0, 0, 60, 20, row++, 30, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(0, 0, 60, 20, row++, 31, UCI_DECODED);
  post_uci(0, 0, 60, 12, row++, 20, code_bit(RES_BAD_DESCRIPTOR));

  // Two segments, K against floor(E_UCI / 2)
  post_uci(5, 0, 60, 1013, 0, 1035, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(5, 0, 60, 1013, 100, 1036, UCI_DECODED);
  post_uci(5, 0, 60, 1706, 200, 1727, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(5, 0, 60, 1706, 300, 1728, UCI_DECODED);
  post_uci(5, 0, 60, 360, 400, 1087, UCI_DECODED);
  post_uci(5, 0, 60, 360, 500, 1088, UCI_DECODED);
  post_uci(5, 0, 60, 1012, 600, 2000, UCI_DECODED);

  // E_r limit, one and two segments
  post_uci(5, 0, 60, 359, 700, 8192, UCI_DECODED);
  post_uci(5, 0, 60, 359, 800, 8193, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(5, 0, 60, 1013, 900, 16384, UCI_DECODED);
  post_uci(5, 0, 60, 1013, 1000, 16385, UCI_DECODED);
  post_uci(5, 0, 60, 1013, 1100, 16386, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(5, 0, 60, 400, 1200, 32767, code_bit(RES_BAD_DESCRIPTOR));

  // Region end of 64 CCEs (6,912 LLRs) and of 63 CCEs (6,804 LLRs), which ends inside a row
  post_uci(1, 0, 60, 100, 0, 6912, UCI_DECODED);
  post_uci(1, 0, 60, 100, 1, 6897, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(2, 0, 60, 100, 400, 404, UCI_DECODED);
  post_uci(2, 0, 60, 100, 401, 389, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(2, 0, 60, 100, 402, 372, UCI_DECODED);
  post_uci(2, 0, 60, 100, 403, 357, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(2, 0, 60, 100, 4095, 200, code_bit(RES_BAD_DESCRIPTOR));
  post_uci(5, 0, 60, 1706, 4095, 16384, code_bit(RES_BAD_DESCRIPTOR));

  // Slot and carrier checks as for DCI
  post_uci(3, 0, 99, 100, 0, 400, code_bit(RES_STALE_SLOT));
  next_cand++;
  post(3, uci_desc(next_cand, 60, 4, 100, 1, 400), 0, code_bit(RES_BAD_DESCRIPTOR));

  wait_retired(posted, "UCI checks");
  if (code_cnt[RES_UCI_FOUND] + code_cnt[RES_UCI_CRC_FAIL] != 20)
    fail(
        $sformatf(
        "%0d UCI records decoded, expected 20", code_cnt[RES_UCI_FOUND] + code_cnt[RES_UCI_CRC_FAIL]
        ));
endtask

// Segment fields of the jobs: C, a, E_r and offsets, with odd A and odd E_UCI
task automatic t_uci_segments();
  int a;
  int e;
  int row;
  setup_rings(6, 0);
  commit(0, 61);
  commit(1, 62);
  fill_all(0);
  fill_all(1);
  wide_region(0, 6, 512);
  wide_region(1, 6, 512);
  wait_cycles(4);

  post_uci(6, 0, 61, 1013, 3, 2001, UCI_DECODED);
  post_uci(6, 0, 61, 361, 200, 1089, UCI_DECODED);
  post_uci(6, 0, 61, 1706, 400, 16385, UCI_DECODED);
  post_uci(6, 1, 62, 1013, 3, 2002, UCI_DECODED);
  post_uci(6, 1, 62, 500, 200, 1000, UCI_DECODED);
  post_uci(6, 1, 62, 19, 400, 28, UCI_DECODED);

  // Random sizes on the 64-CCE regions, rows kept apart per carrier
  for (int n = 0; n < 120; n++) begin
    int c;
    int x;
    c = $urandom_range(5);
    x = $urandom_range(1);
    a = $urandom_range(12, 1706);
    e = $urandom_range(a + 12, 6000);
    if ($urandom_range(3) == 0) a = $urandom_range(12, 19);
    if ($urandom_range(3) == 0) e = $urandom_range(a + 8, a + 40);
    row = n;
    if (16 * row + e > 108 * REGION_CCES) e = 108 * REGION_CCES - 16 * row;
    post_uci(c, x, 61 + x, a, row, e, uci_expect(a, e, row, REGION_CCES));
  end
  wait_retired(posted, "UCI segments");
  $display("UCI jobs %0d, records %0d of which two segments %0d", uci_jobs, uci_records,
           uci_two_records);
  if (uci_two_records < 20) fail("too few two-segment UCI records");
endtask

// DR-16: an older group W becomes ready between the two segments on one core
task automatic t_uci_reserve();
  int unsigned key;
  int          w_idx;
  int          u_idx;
  int          log_u0;
  int          log_u1;
  int          log_w;
  dec_min  = 200;
  dec_max  = 200;
  prep_min = 4;
  prep_max = 4;
  setup_rings(6, 0);
  commit(0, 63);
  fill_region(0, 0);
  wait_cycles(4);

  // W waits on carrier 1, then one blocking decode per core on carrier 0
  w_idx = ring.prod[1];
  post(1, desc_pack(9001, 63, 1, 0, 40, 1, 0, 16'h1), 0, DECODED);
  wait_cycles(60);
  for (int c = 0; c < NUM_CORES; c++) begin
    post(0, desc_pack(9100 + c, 63, 0, 0, 40 + c, 1, 2 * c, 16'h1), 0, DECODED);
  end
  wait_cycles(60);
  u_idx = ring.prod[0];
  post_uci(0, 0, 63, 1500, 100, 4000, UCI_DECODED);
  key = uci_key(0, 0, 100);
  wait_uci(key, "segment 0 dispatched", 1, 0, 0);

  // With two cores Y fills the other next buffer, so the buffer that segment 0 frees is the
  // first one that W can take
  post(0, desc_pack(9200, 63, 0, 0, 50, 1, 8, 16'h1), 0, DECODED);
  wait_cycles(40);
  if (uci_info[key].jobs != 1) fail("segment 1 dispatched before segment 0 started");

  // W becomes ready while segment 0 waits in the next buffer
  fill_region(0, 1);
  wait_retired(posted, "reservation");

  // Order on the core of U: segment 0, segment 1, and W after them if it went there
  log_u0 = -1;
  log_u1 = -1;
  log_w  = -1;
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int j = 0; j < uci_job_log[c].size(); j++) begin
      if (uci_job_log[c][j] == (longint'(key) << 1)) log_u0 = j;
      if (uci_job_log[c][j] == ((longint'(key) << 1) | 1)) log_u1 = j;
    end
  end
  if ((log_u0 < 0) || (log_u1 != log_u0 + 1))
    fail($sformatf("segments of U at %0d and %0d in its core's job order", log_u0, log_u1));
  if (NUM_CORES == 1) begin
    for (int j = uci_job_log[0].size() - 1; j > log_u0; j--) if (uci_job_log[0][j] == -1) log_w = j;
    if (log_w != log_u1 + 1) fail($sformatf("Y at %0d in the job order, U at %0d", log_w, log_u0));
  end
  if (!DECODED[sb[sb_key(1, w_idx)].code]) fail("W not decoded");
  if (!UCI_DECODED[sb[sb_key(0, u_idx)].code]) fail("U not decoded");
endtask

// Cancels before, between and after the segments, with the expected payload streams
task automatic t_uci_cancel();
  int unsigned key;
  int          idx;
  rec_t        r;
  dec_min  = 60;
  dec_max  = 60;
  prep_min = 4;
  prep_max = 4;
  setup_rings(6, 0);
  deadline_of[7] = 24'hFF_FFFF;
  commit(0, 64);
  for (int c = 0; c < NUM_CARRIERS; c++) if (c != 1) fill_region(0, c);
  wait_cycles(4);

  // Before dispatch: the region is not filled
  idx = ring.prod[1];
  post_uci(1, 0, 64, 1500, 10, 3000, code_bit(RES_ABORTED));
  wait_cycles(80);
  abort(1);
  wait_retired(posted, "cancel before dispatch");
  r = record_of(1, idx);
  if (r.pay_streams != 0) fail("cancel before dispatch: payload streams");

  // Segment 0 in the next buffer: dropped, and segment 1 never dispatched
  prep_min = 150;
  prep_max = 150;
  idx = ring.prod[2];
  post_uci(2, 0, 64, 1500, 10, 3000, code_bit(RES_ABORTED));
  key = uci_key(0, 2, 10);
  wait_uci(key, "segment 0 buffered", 1, 0, 0);
  wait_cycles(30);
  abort(2);
  wait_retired(posted, "cancel of a buffered segment 0");
  r = record_of(2, idx);
  if (r.pay_streams != 0) fail("buffered segment 0: payload streams");
  prep_min = 4;
  prep_max = 4;
  wait_cycles(500);

  // Segment 0 decoding: stopped, and segment 1 dropped from the next buffer
  dec_block = 1'b1;
  idx = ring.prod[3];
  post_uci(3, 0, 64, 1500, 10, 3000, code_bit(RES_ABORTED));
  key = uci_key(0, 3, 10);
  wait_uci(key, "segment 1 buffered", 2, 1, 0);
  wait_cycles(20);
  abort(3);
  wait_retired(posted, "cancel during segment 0");
  dec_block = 1'b0;
  r = record_of(3, idx);
  if (r.pay_streams != 0) fail("cancel during segment 0: payload streams");

  // Between: segment 0 decoded, segment 1 in the next buffer
  idx = ring.prod[4];
  post_uci(4, 0, 64, 1500, 10, 3000, code_bit(RES_ABORTED));
  key = uci_key(0, 4, 10);
  wait_uci(key, "segment 0 started", 1, 1, 0);
  prep_min = 150;
  prep_max = 150;
  wait_uci(key, "segment 0 decoded", 2, 1, 1);
  wait_cycles(20);
  abort(4);
  wait_retired(posted, "cancel between the segments");
  r = record_of(4, idx);
  if (r.pay_streams != 1) fail($sformatf("cancel between: %0d payload streams", r.pay_streams));
  prep_min = 4;
  prep_max = 4;
  wait_cycles(500);

  // Segment 1 decoding
  idx = ring.prod[5];
  post_uci(5, 0, 64, 1500, 10, 3000, code_bit(RES_ABORTED));
  key = uci_key(0, 5, 10);
  wait_uci(key, "segment 0 decoded", 1, 1, 1);
  dec_block = 1'b1;
  wait_uci(key, "segment 1 started", 2, 2, 1);
  wait_cycles(20);
  abort(5);
  wait_retired(posted, "cancel during segment 1");
  dec_block = 1'b0;
  r = record_of(5, idx);
  if (r.pay_streams != 1)
    fail($sformatf("cancel in segment 1: %0d payload streams", r.pay_streams));

  // After both segments, with the record held by the writer
  rec_block = 1'b1;
  idx = ring.prod[6];
  post_uci(6, 0, 64, 1500, 10, 3000, code_bit(RES_ABORTED));
  key = uci_key(0, 6, 10);
  wait_uci(key, "both decoded", 2, 2, 2);
  wait_cycles(40);
  abort(6);
  wait_cycles(4);
  rec_block = 1'b0;
  wait_retired(posted, "cancel after the segments");
  r = record_of(6, idx);
  if (r.pay_streams != 2) fail($sformatf("cancel after: %0d payload streams", r.pay_streams));

  // Deadline between the segments
  commit(1, 65);
  fill_region(1, 7);
  wait_cycles(4);
  idx = ring.prod[7];
  post_uci(7, 1, 65, 1500, 20, 3000, code_bit(RES_DEADLINE));
  key = uci_key(1, 7, 20);
  wait_uci(key, "segment 0 started", 1, 1, 0);
  prep_min = 150;
  prep_max = 150;
  wait_uci(key, "segment 0 decoded", 2, 1, 1);
  ctx.cfg[1].deadline[7] = DEADLINE_W'(1);
  wait_retired(posted, "deadline between the segments");
  r = record_of(7, idx);
  if (r.pay_streams != 1) fail($sformatf("deadline between: %0d payload streams", r.pay_streams));
  prep_min = 4;
  prep_max = 4;
endtask

// UCI among DCI and PBCH in two contexts, with aborts and a deadline
task automatic t_uci_mixed();
  int row_next[NUM_CTX][NUM_CARRIERS];
  if (PBCH_EN) load_pbch_vectors();
  p_rec_ready = 40;
  dec_min     = 10;
  dec_max     = 80;
  setup_rings(5, 'hF00);
  deadline_of[5] = 9000;
  commit(0, 66);
  commit(1, 67);
  foreach (row_next[x]) foreach (row_next[x][c]) row_next[x][c] = 0;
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
        int        c;
        int        x;
        int        kind;
        code_set_t allowed;
        c       = $urandom_range(NUM_CARRIERS - 1);
        x       = $urandom_range(1);
        kind    = $urandom_range(5);
        allowed = '0;
        if (c == 3) allowed |= code_bit(RES_ABORTED);
        if (c == 5) allowed |= code_bit(RES_DEADLINE) | code_bit(RES_UNDERRUN);
        next_cand++;
        if (kind < 3) begin
          int a;
          int e;
          int row;
          a = ($urandom_range(2) == 0) ? $urandom_range(12, 19) : $urandom_range(20, 1706);
          e = $urandom_range(a + 8, (a < 300) ? a + 400 : 3400);
          do begin
            row = row_next[x][c];
            row_next[x][c] = (row_next[x][c] + 1) % 200;
          end while (uci_info.exists(
              uci_key(x, c, row)
          ));
          allowed |= uci_expect(a, e, row, REGION_CCES);
          if (allowed & code_bit(RES_BAD_DESCRIPTOR)) allowed = code_bit(RES_BAD_DESCRIPTOR);
          post(c, uci_desc(next_cand, 66 + x, c, a, row, e), x, allowed);
        end else if ((kind == 3) && PBCH_EN) begin
          post(c, pbch_desc(next_cand, 66 + x, c, x, $urandom_range(REGION_CCES - 8)), x,
               allowed | PBCH_DECODED);
        end else begin
          post(c, rand_dci(c, 66 + x), x, allowed | DECODED);
        end
        if (i == 300) abort(3);
        if ($urandom_range(3) == 0) wait_cycles($urandom_range(1, 30));
      end
      wait_retired(posted, "UCI mixed");
    end
  join
  $display("UCI_FOUND %0d, UCI_CRC_FAIL %0d, two segments %0d, ABORTED %0d, DEADLINE %0d",
           code_cnt[RES_UCI_FOUND], code_cnt[RES_UCI_CRC_FAIL], uci_two_records,
           code_cnt[RES_ABORTED], code_cnt[RES_DEADLINE]);
  if (code_cnt[RES_UCI_FOUND] < 50) fail("too few UCI_FOUND records");
  if (uci_two_records < 20) fail("too few two-segment UCI records");
endtask
