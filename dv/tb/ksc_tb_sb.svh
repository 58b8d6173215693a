// ----------------------------------------------------------------------------
// ksc_tb_sb.svh : scoreboard and transaction-level model of the block
// ----------------------------------------------------------------------------

typedef class ksc_tb_sb;

class ksc_tb_sb_beats extends ksc_tb_beat_listener;
  ksc_tb_sb sb;
  function new(ksc_tb_sb sb);
    this.sb = sb;
  endfunction
  virtual function void on_beat(ksc_tb_packet packet, int beat, longint unsigned cycle);
    sb.on_beat(packet, beat, cycle);
  endfunction
endclass

class ksc_tb_sb_apb extends ksc_tb_apb_listener;
  ksc_tb_sb sb;
  function new(ksc_tb_sb sb);
    this.sb = sb;
  endfunction
  virtual function void on_access(longint unsigned cycle, bit write, bit [11:0] addr, bit [31:0] wdata,
                                  bit [31:0] rdata);
    sb.on_apb(cycle, write, addr, wdata, rdata);
  endfunction
endclass

typedef struct {
  int              carrier;
  longint unsigned cycle;
  int              snapshot;
  longint unsigned done_cycle;
  longint unsigned write_cycle;
} abort_t;

// A payload burst whose record has not been written yet
typedef struct {
  longint unsigned aw_cycle;
  longint unsigned b_cycle;
  bit [39:0]       addr;
  int              len;
  bit [1:0]        resp;
  bit [127:0]      beats[$];
} payload_write_t;

typedef struct {
  int code;
  int rnti_idx;
  int metric;
  bit payload[140];
  bit gate_exceeded;
  bit early;
  int cycles;
} outcome_t;

class ksc_tb_sb extends ksc_tb_mem_listener;

  // ==========================================================================
  // State
  // ==========================================================================

  virtual ksc_tb_sys_if sys;
  ksc_tb_mem            mem;
  int                   num_cores;
  bit                   pbch_en;
  bit                   gate_en;

  int                   epoch;
  ksc_tb_cand           cands[int];
  ksc_tb_ctx            ctxs[$];
  abort_t               aborts[$];

  // rings as programmed
  bit [39:0]            ring_base[8];
  int                   ring_log[8];
  int                   posted[8];
  int                   published[8];
  int                   issued[8];
  int                   returned[8];
  int                   burst_ids[$];
  int                   burst_beats[$];

  // result ring
  bit [39:0]            res_base;
  int                   res_log;
  int                   next_seq;
  int                   res_cons_value;
  int                   res_cons_history[$];
  longint unsigned      res_cons_cycle[$];
  bit [1:0]             write_resp[int];
  bit [39:0]            pay_base;
  payload_write_t       payloads[int];
  int                   pay_writes;
  int                   pay_errors;
  bit [39:0]            last_failed_addr;
  int                   host_accepted;
  int                   host_lost;

  // close cycles from SLOT_DONE reads and irq
  ksc_tb_ctx            done_unseen[2];
  longint unsigned      done_read;
  bit                   irq_low_valid;
  bit                   irq_low_frozen;
  longint unsigned      irq_low;
  longint unsigned      status_write;
  longint unsigned      status_read;
  bit [31:0]            status_value;
  bit                   status_clean;
  longint unsigned      status_low;
  bit [31:0]            enable_now;
  bit [31:0]            enable_before;
  longint unsigned      enable_cycle;
  ksc_tb_record         held_records[$];
  int                   closes_pinned;
  int                   closes_ranged;
  int                   close_range_max;
  int                   slot_either;

  // open stream packet
  ksc_tb_ctx            open_ctx;
  int                   open_carrier;
  bit                   packet_drop;
  bit                   after_tlast;

  // expected ERR_STATUS bits and counters
  bit [ERR_BITS-1:0]    err_expected;
  bit [ERR_BITS-1:0]    err_optional;
  int                   cnt_desc;
  int                   cnt_record_ok;
  int                   cnt_dci;
  int                   cnt_errcode;
  int                   cnt_dropped;

  // results
  int                   code_count[32];
  int                   records;
  int                   gate_checked;
  int                   dci_expected;
  int                   dci_true;
  int                   dci_false;
  int                   dci_crc_checked;
  string                false_list[$];
  int                   block_error_frames[$];
  int                   decoded_frames[$];
  longint unsigned      last_record_cycle;
  int                   list_records[4];
  longint unsigned      b_cycles[$];

  // UCI results
  int                   uci_records;
  int                   uci_sent;
  int                   uci_block_errors;
  int                   uci_model_errors;
  int                   uci_segmented;
  int                   uci_filler;
  int                   uci_slots_checked;
  longint unsigned      uci_latency_worst;
  string                uci_latency_text;

  // model
  ksc_model_scl         scl;
  outcome_t             cache[string];
  bit                   mib_cache[string][];

  // cancel-to-record latency in cycles in which the writer can accept
  bit                   cancel_check;
  int                   cancel_bound = 300;
  int                   arrival_bound = 68;
  int                   ready_count[$];
  longint unsigned      ready_base;
  int                   cancel_measured;
  int                   cancel_worst = -1;
  int                   arrival_worst = -1;
  string                cancel_worst_text;

  ksc_tb_cg_record      cg_record;
  ksc_tb_cg_event       cg_event;
  ksc_tb_cg_list        cg_list;

  function new(virtual ksc_tb_sys_if sys, int num_cores, bit pbch_en, bit gate_en);
    this.sys       = sys;
    this.num_cores = num_cores;
    this.pbch_en   = pbch_en;
    this.gate_en   = gate_en;
    scl            = new;
    scl.fixed_point = 1;
    cg_record      = new;
    cg_event       = new;
    cg_list        = stable_list_cover();
  endfunction

  // Made with the thread's random state put back, because a new object takes a seed from it
  // and every later draw of a test would move
  static function ksc_tb_cg_list stable_list_cover();
    std::process    self = std::process::self();
    string          state = self.get_randstate();
    ksc_tb_cg_list  group = new;
    self.set_randstate(state);
    return group;
  endfunction

  // A block reset starts a new epoch: rings, records and contexts start over
  function void reset();
    epoch++;
    cands.delete();
    ctxs.delete();
    aborts.delete();
    burst_ids.delete();
    burst_beats.delete();
    foreach (posted[c]) begin
      posted[c]   = 0;
      published[c] = 0;
      issued[c]   = 0;
      returned[c] = 0;
    end
    next_seq       = 0;
    res_cons_value = 0;
    res_cons_history.delete();
    res_cons_cycle.delete();
    write_resp.delete();
    payloads.delete();
    done_unseen    = '{null, null};
    done_read      = 0;
    irq_low_valid  = 0;
    irq_low_frozen = 0;
    irq_low        = 0;
    status_write   = 0;
    status_read    = 0;
    status_value   = 0;
    status_clean   = 0;
    status_low     = 0;
    enable_now     = 0;
    enable_before  = 0;
    enable_cycle   = 0;
    held_records.delete();
    open_ctx       = null;
    packet_drop    = 1;
    after_tlast    = 0;
    err_expected   = 0;
    err_optional   = 0;
    cnt_desc       = 0;
    cnt_record_ok  = 0;
    cnt_dci        = 0;
    cnt_errcode    = 0;
    cnt_dropped    = 0;
  endfunction

  static function int key(int carrier, int ring_idx);
    return carrier * 65536 + (ring_idx & 16'hFFFF);
  endfunction

  function void add_cand(ksc_tb_cand cand);
    cand.epoch = epoch;
    cands[key(cand.carrier, cand.ring_idx)] = cand;
    posted[cand.carrier] = cand.ring_idx + 1;
  endfunction

  // ==========================================================================
  // Contexts
  // ==========================================================================

  function ksc_tb_ctx ctx_by_hw(int index);
    foreach (ctxs[i]) if (!ctxs[i].closed && ctxs[i].hw_index == index) return ctxs[i];
    return null;
  endfunction

  function int free_hw_index();
    for (int x = 0; x < 2; x++) if (ctx_by_hw(x) == null) return x;
    return -1;
  endfunction

  // Called by the host or a test after a SLOT_DONE read that showed the context closed. The
  // read itself closed it in the scoreboard, through the APB monitor.
  function void ctx_closed(int index);
    ksc_tb_ctx ctx = ctx_by_hw(index);
    if (done_unseen[index] != null) begin
      done_unseen[index] = null;
      return;
    end
    if (ctx == null) begin
      ksc_tb_log::error($sformatf("SLOT_DONE for context %0d, which the testbench has not seen open", index));
      return;
    end
    close_ctx(ctx, close_floor(ctx), sys.cycle);
  endfunction

  // Earliest close k of a context not yet seen closed. Every carrier expires first, so k is at
  // least C + 5 + max DEADLINE. A SLOT_DONE read of 0 shows the register of its setup phase, so
  // k is at least that cycle. Low irq with SLOT_DONE enabled means the bit was 0, unless a
  // clear took the event first, and the low cycles are not taken after a clear until the next
  // SLOT_DONE read, which would have seen the close.
  function longint unsigned close_floor(ksc_tb_ctx ctx);
    longint unsigned floor = 0;
    for (int c = 0; c < 8; c++) if (ctx.expiry(c) + 5 > floor) floor = ctx.expiry(c) + 5;
    if (done_read >= 1 && done_read - 1 > floor) floor = done_read - 1;
    if (irq_low_valid && irq_low > floor) floor = irq_low;
    return floor;
  endfunction

  function void close_ctx(ksc_tb_ctx ctx, longint unsigned low, longint unsigned high);
    if (low == high) closes_pinned++;
    else closes_ranged++;
    if (int'(high - low) > close_range_max) close_range_max = int'(high - low);
    ctx.closed      = 1;
    ctx.close_low   = low;
    ctx.close_cycle = high;
    cg_event.sample(10);
    ksc_tb_log::debug($sformatf("context %0d (slot %0d) closed in cycle %0d..%0d", ctx.hw_index, ctx.slot, low, high));
    recheck_held();
  endfunction

  // ==========================================================================
  // SLOT_DONE and irq as seen at the ports
  // ==========================================================================

  function bit [31:0] enable_at(longint unsigned cycle);
    return (cycle > enable_cycle) ? enable_now : enable_before;
  endfunction

  // Called once per cycle with irq as sampled at the edge that ends the cycle
  function void irq_sample(longint unsigned cycle, logic irq);
    bit [31:0] enable = enable_at(cycle);
    if (irq !== 1'b1 && enable[IRQ_SLOT_DONE] && !irq_low_frozen) begin
      irq_low       = cycle;
      irq_low_valid = 1;
    end
  endfunction

  function void on_apb(longint unsigned cycle, bit write, bit [11:0] addr, bit [31:0] wdata, bit [31:0] rdata);
    if (write && addr == A_IRQ_ENABLE) begin
      enable_before = enable_at(cycle);
      enable_now    = wdata;
      enable_cycle  = cycle;
    end
    if (write && addr == A_IRQ_STATUS && wdata[3:0] != 0) begin
      status_write = cycle;
      if (wdata[IRQ_SLOT_DONE]) irq_low_frozen = 1;
    end
    if (!write && addr == A_IRQ_STATUS && !irq_low_frozen && status_read <= irq_low + 1) begin
      status_read  = cycle;
      status_value = rdata;
      status_low   = irq_low;
      status_clean = irq_low_valid && status_write <= irq_low && enable_cycle < irq_low;
    end
    if (!write && addr == A_SLOT_DONE) slot_done_read(cycle, rdata);
  endfunction

  // A read in cycle P shows the register of cycle P - 1, so a context it shows closed closed in
  // cycle P - 2 or earlier. The close is pinned to one cycle when irq rose in cycle L + 1 from
  // low with SLOT_DONE enabled, the first IRQ_STATUS read after the rise showed SLOT_DONE as the
  // only enabled bit with no IRQ_STATUS write since L, and this is the first SLOT_DONE read
  // after the rise and shows one new close. The event that raised irq was then that close.
  function void slot_done_read(longint unsigned cycle, bit [31:0] value);
    int        fresh = 0;
    bit        exact;
    bit [31:0] enable = enable_at(status_read - 1);
    for (int x = 0; x < 2; x++) if (value[x] && ctx_by_hw(x) != null) fresh++;
    exact = status_clean && status_low == irq_low && fresh == 1 && status_read >= irq_low + 2 &&
            status_read < cycle && done_read <= irq_low + 1 &&
            (status_value[3:0] & enable[3:0]) == 4'(1 << IRQ_SLOT_DONE);
    for (int x = 0; x < 2; x++) begin
      ksc_tb_ctx       ctx = ctx_by_hw(x);
      longint unsigned low;
      longint unsigned high = cycle - 2;
      if (!value[x] || ctx == null) continue;
      low = close_floor(ctx);
      if (exact) begin
        if (irq_low < low || irq_low > high) begin
          ksc_tb_log::error($sformatf("context %0d (slot %0d) closed in cycle %0d by irq, outside %0d..%0d from its deadlines and reads",
                                      x, ctx.slot, irq_low, low, high));
        end
        low  = irq_low;
        high = irq_low;
      end else if (high < low) begin
        ksc_tb_log::error($sformatf("context %0d (slot %0d) seen closed by a read in cycle %0d, before its earliest close %0d",
                                    x, ctx.slot, cycle, low));
        low = high;
      end
      done_unseen[x] = ctx;
      close_ctx(ctx, low, high);
    end
    done_read      = cycle;
    irq_low_frozen = 0;
  endfunction

  // Window of the slot check and of a first beat: context x takes a descriptor returned or a
  // first beat accepted in cycle t when C + 1 <= t <= k - 2. Returns 0 when a context surely
  // takes it, 1 when none does, and 2 when the close is known only to a range that t + 2 falls
  // in, or is not yet seen.
  function int find_ctx(int slot, longint unsigned cycle, output ksc_tb_ctx found);
    int state = 1;
    found = null;
    foreach (ctxs[i]) begin
      ksc_tb_ctx       ctx = ctxs[i];
      longint unsigned low;
      if (ctx.slot != slot || cycle <= ctx.commit_cycle) continue;
      low = ctx.closed ? ctx.close_low : close_floor(ctx);
      if (cycle + 2 <= low) begin
        found = ctx;
        return 0;
      end
      if (ctx.closed && cycle + 2 > ctx.close_cycle) continue;
      found = ctx;
      state = 2;
    end
    return state;
  endfunction

  function void abort(int carrier, int snapshot);
    abort_t event_;
    event_.carrier    = carrier;
    event_.cycle      = sys.cycle;
    event_.snapshot   = snapshot;
    event_.done_cycle = NEVER;
    event_.write_cycle = NEVER;
    aborts.push_back(event_);
  endfunction

  function void abort_done(int carrier);
    foreach (aborts[i]) begin
      if (aborts[i].carrier == carrier && aborts[i].done_cycle == NEVER) begin
        aborts[i].done_cycle = sys.cycle;
        cg_event.sample(9);
        return;
      end
    end
    ksc_tb_log::error($sformatf("ABORT_DONE for carrier %0d without an abort", carrier));
  endfunction

  // ==========================================================================
  // Stream rules of section 4.3
  // ==========================================================================

  function void on_beat(ksc_tb_packet packet, int beat, longint unsigned cycle);
    int  c    = packet.carrier;
    bit  last = (beat == packet.send_beats - 1) && !packet.no_last;
    if (beat == 0 && packet.first_flag) begin
      ksc_tb_ctx ctx;
      int        state;
      if (open_ctx != null && !(open_ctx.closed && cycle + 2 > open_ctx.close_cycle))
        truncate(open_ctx, open_carrier, cycle);
      open_ctx    = null;
      packet_drop = 0;
      after_tlast = 0;
      state = find_ctx(packet.slot, cycle, ctx);
      if (state == 1 || ctx == null || ctx.region_size[c] == 0 ||
          ROWS_PER_BASE * ctx.region_base[c] + ctx.rows(c) > BANK_ROWS) begin
        packet_drop = 1;
        err_expected[ERRB_STREAM_DROP] = 1;
        cg_event.sample(11);
      end else if (ctx.started[c]) begin
        packet_drop = 1;
        err_expected[ERRB_STREAM_OVERRUN] = 1;
        cg_event.sample(12);
      end else begin
        ctx.started[c] = 1;
        open_ctx       = ctx;
        open_carrier   = c;
      end
    end
    if (packet_drop || open_ctx == null) begin
      if (after_tlast && !(beat == 0 && packet.first_flag)) begin
        err_expected[ERRB_STREAM_DROP] = 1;
        cg_event.sample(11);
      end
      after_tlast = 0;
      cnt_dropped++;
      return;
    end
    if (open_ctx.closed) begin
      packet_drop = 1;
      open_ctx    = null;
      cnt_dropped++;
      return;
    end
    if (open_ctx.fill_rows[c] >= open_ctx.rows(c)) begin
      err_expected[ERRB_STREAM_OVERRUN] = 1;
      cg_event.sample(12);
      packet_drop = 1;
      open_ctx    = null;
      cnt_dropped++;
      return;
    end
    open_ctx.row_cycle[c][open_ctx.fill_rows[c]] = cycle;
    open_ctx.fill_rows[c]++;
    if (open_ctx.fill_rows[c] == open_ctx.rows(c)) open_ctx.complete[c] = 1;
    if (last) begin
      if (!open_ctx.complete[c]) truncate(open_ctx, c, cycle);
      open_ctx    = null;
      after_tlast = 1;
    end
  endfunction

  function void truncate(ksc_tb_ctx ctx, int c, longint unsigned cycle);
    if (ctx.complete[c]) return;
    ctx.truncated[c]   = 1;
    ctx.trunc_cycle[c] = cycle;
    err_expected[ERRB_STREAM_TRUNC] = 1;
    cg_event.sample(13);
  endfunction

  // ==========================================================================
  // Descriptor reads
  // ==========================================================================

  virtual function void on_ar(longint unsigned cycle, int id, bit [39:0] addr, int len);
    int        size;
    bit [39:0] expect_addr;
    if (id >= 8) return;
    size        = 1 << ring_log[id];
    expect_addr = ring_base[id] + 40'(16 * (issued[id] % size));
    ksc_tb_log::check(ring_log[id] != 0, $sformatf("AR on ring %0d, which is disabled", id));
    ksc_tb_log::check(addr == expect_addr, $sformatf("AR ring %0d at %h, expected entry %0d at %h", id, addr,
                                                     issued[id], expect_addr));
    ksc_tb_log::check((issued[id] % size) + len + 1 <= size,
                      $sformatf("AR ring %0d burst of %0d from entry %0d crosses the ring end", id, len + 1,
                                issued[id] % size));
    ksc_tb_log::check(issued[id] + len + 1 <= published[id],
                      $sformatf("AR ring %0d reads entries %0d..%0d beyond RING_PROD %0d", id, issued[id],
                                issued[id] + len, published[id]));
    issued[id] += len + 1;
    burst_ids.push_back(id);
    burst_beats.push_back(len + 1);
  endfunction

  virtual function void on_read_beat(longint unsigned cycle, int id, bit [39:0] addr, bit [127:0] data,
                                     bit [1:0] resp);
    int         index;
    ksc_tb_cand cand;
    if (id >= 8) return;
    index = returned[id];
    returned[id]++;
    cnt_desc++;

    // a beat of a burst other than the oldest outstanding one
    foreach (burst_ids[b]) begin
      if (burst_ids[b] != id) continue;
      if (b != 0) cg_event.sample(14);
      burst_beats[b]--;
      if (burst_beats[b] == 0) begin
        burst_ids.delete(b);
        burst_beats.delete(b);
      end
      break;
    end
    if (!cands.exists(key(id, index))) begin
      ksc_tb_log::error($sformatf("descriptor read of ring %0d entry %0d, which was never posted", id, index));
      return;
    end
    cand             = cands[key(id, index)];
    ksc_tb_log::debug($sformatf("descriptor returned: %s, response %0d", cand.describe(), resp));
    cand.fetched     = 1;
    cand.fetch_cycle = cycle;
    cand.fetch_resp  = resp;
    cand.fetch_data  = data;
    if (resp != 0) begin
      err_expected[ERRB_DESC_BUS] = 1;
      cg_event.sample(6);
    end
    if (data != cand.bits) begin
      ksc_tb_log::error($sformatf("ring %0d entry %0d read back %h, posted %h: the host reused the entry before its read returned",
                                  id, index, data, cand.bits));
    end
  endfunction

  // ==========================================================================
  // Record writes
  // ==========================================================================

  function bit is_payload(bit [39:0] addr);
    return res_log != 0 && addr >= pay_base && addr < pay_base + 40'(PAY_SLOT_BYTES << res_log);
  endfunction

  virtual function void on_write(longint unsigned aw_rise, longint unsigned aw_cycle, longint unsigned b_cycle,
                                 bit [39:0] addr, int len, const ref bit [127:0] beats[$], input bit [1:0] resp);
    if (resp != 0) last_failed_addr = addr;
    if (is_payload(addr)) begin
      on_payload(aw_cycle, b_cycle, addr, len, beats, resp);
      return;
    end
    ksc_tb_log::check(len == 1, $sformatf("record write at %h of %0d beats, expected 2", addr, len + 1));
    if (beats.size() == 2) on_record(aw_rise, aw_cycle, b_cycle, addr, {beats[1], beats[0]}, resp);
  endfunction

  // A payload belongs to the first record from the next producer index on whose slot it
  // fills, and that record is at most 4 writes ahead
  function void on_payload(longint unsigned aw_cycle, longint unsigned b_cycle, bit [39:0] addr, int len,
                           const ref bit [127:0] beats[$], input bit [1:0] resp);
    payload_write_t entry;
    int             size = 1 << res_log;
    int             slot = int'((addr - pay_base) / PAY_SLOT_BYTES);
    int             p    = next_seq + ((slot - next_seq % size + size) % size);
    pay_writes++;
    ksc_tb_log::check(addr[7:0] == 0, $sformatf("payload write at %h, not at the start of a slot", addr));
    if (p >= next_seq + 4) begin
      ksc_tb_log::error($sformatf("payload write at %h for slot %0d, whose record %0d is more than 4 writes ahead of %0d",
                                  addr, slot, p, next_seq));
      return;
    end
    if (payloads.exists(p)) ksc_tb_log::error($sformatf("second payload write for record %0d at %h", p, addr));
    ksc_tb_log::check(((p - res_cons_at(aw_cycle)) & 16'hFFFF) < size,
                      $sformatf("payload of record %0d written with RES_CONS %0d: the result ring was full", p,
                                res_cons_at(aw_cycle)));
    if (resp != 0) begin
      pay_errors++;
      err_expected[ERRB_REC_WRITE] = 1;
      cg_event.sample(18);
    end
    entry.aw_cycle = aw_cycle;
    entry.b_cycle  = b_cycle;
    entry.addr     = addr;
    entry.len      = len;
    entry.resp     = resp;
    entry.beats    = beats;
    payloads[p]    = entry;
    ksc_tb_log::debug($sformatf("payload write for record %0d at %h, %0d beats, response %0d", p, addr, len + 1, resp));
  endfunction

  function void on_record(longint unsigned aw_rise, longint unsigned aw_cycle, longint unsigned b_cycle,
                          bit [39:0] addr, bit [255:0] data, bit [1:0] resp);
    ksc_tb_record rec = new(data);
    int           p   = next_seq;
    int           size = 1 << res_log;
    next_seq++;
    records++;
    last_record_cycle = b_cycle;
    b_cycles.push_back(b_cycle);
    write_resp[p]     = resp;
    if (resp != 0) begin
      err_expected[ERRB_REC_WRITE] = 1;
      cg_event.sample(4);
    end else begin
      cnt_record_ok++;
    end
    ksc_tb_log::check(res_log != 0, "record written while the result ring is disabled");
    ksc_tb_log::check(rec.seq == (p & 16'hFFFF), $sformatf("record SEQ %0d, expected %0d", rec.seq, p & 16'hFFFF));
    ksc_tb_log::check(data[62] == 0 && data[127] == 0,
                      $sformatf("record %0d has unnamed bits set (62 %b, 127 %b)", p, data[62], data[127]));
    ksc_tb_log::check(rec.phase == !((p >> res_log) & 1), $sformatf("record %0d PHASE %0d", p, rec.phase));
    ksc_tb_log::check(addr == res_base + 40'(32 * (p % size)),
                      $sformatf("record %0d written at %h, expected %h", p, addr, res_base + 40'(32 * (p % size))));
    ksc_tb_log::check(((p - res_cons_at(aw_cycle)) & 16'hFFFF) < size,
                      $sformatf("record %0d written with RES_CONS %0d: the result ring was full", p,
                                res_cons_at(aw_cycle)));
    ksc_tb_log::debug($sformatf("record %s", rec.describe()));
    if (rec.code < 32) code_count[rec.code]++;
    if (rec.code == CODE_DCI_FOUND) cnt_dci++;
    // The writer sets PAY_ERROR after the hand-off, which CNT_ERRCODE counts
    if (is_error_code(rec.code) && rec.code != CODE_PAY_ERROR) cnt_errcode++;
    if (rec.code == CODE_BAD_DESCRIPTOR || rec.code == CODE_STALE_SLOT || rec.code == CODE_UNSUPPORTED)
      err_expected[ERRB_DESC_INVALID] = 1;
    take_payload(rec, p, aw_rise);
    check_record(rec, aw_cycle);
    if (cancel_check) measure_cancel(rec, aw_cycle);
  endfunction

  // The payload burst of record p, if any, goes with the record's descriptor, together with the
  // slot's bytes as memory holds them now, because a later lap of the ring can overwrite them
  function void take_payload(ksc_tb_record rec, int p, longint unsigned aw_rise);
    ksc_tb_cand     cand;
    payload_write_t entry;
    bit [39:0]      slot = pay_base + 40'(PAY_SLOT_BYTES * (p % (1 << res_log)));
    if (!cands.exists(key(rec.carrier, rec.ring_idx))) begin
      if (payloads.exists(p)) payloads.delete(p);
      return;
    end
    cand = cands[key(rec.carrier, rec.ring_idx)];
    cand.rec_aw_rise = aw_rise;
    if (!payloads.exists(p)) return;
    entry = payloads[p];
    payloads.delete(p);
    cand.pay_seen     = 1;
    cand.pay_aw_cycle = entry.aw_cycle;
    cand.pay_b_cycle  = entry.b_cycle;
    cand.pay_addr     = entry.addr;
    cand.pay_len      = entry.len;
    cand.pay_resp     = entry.resp;
    cand.pay_beats    = entry.beats;
    ksc_tb_log::check(entry.addr == slot, $sformatf("payload of record %0d written at %h, expected %h", p, entry.addr, slot));
    if (mem != null) foreach (cand.slot_bytes[i]) cand.slot_bytes[i] = mem.bytes.exists(slot + i) ? mem.bytes[slot+i] : 8'h00;
  endfunction

  // RES_CONS as the block saw it at a cycle; a write counts from the next cycle
  function void set_res_cons(int value, longint unsigned cycle);
    res_cons_value = value;
    res_cons_history.push_back(value);
    res_cons_cycle.push_back(cycle);
  endfunction

  function int res_cons_at(longint unsigned cycle);
    int value = 0;
    foreach (res_cons_cycle[i]) if (res_cons_cycle[i] < cycle) value = res_cons_history[i];
    return value;
  endfunction

  function void host_record(int p, bit accepted);
    if (!write_resp.exists(p)) begin
      ksc_tb_log::error($sformatf("host read result entry %0d before its write response", p));
      return;
    end
    if (accepted) host_accepted++;
    else host_lost++;
    if (accepted != (write_resp[p] == 0)) begin
      ksc_tb_log::error($sformatf("host %s record %0d, whose write returned %0d", accepted ? "accepted" : "rejected",
                                  p, write_resp[p]));
    end
  endfunction

  // ==========================================================================
  // Cancel-to-record latency (interface specification, section 8.5)
  // ==========================================================================

  // Called once per cycle by the environment with the writer's readiness as seen at the ports
  function void writer_cycle(longint unsigned cycle, bit ready);
    if (ready_count.size() == 0) begin
      ready_base = cycle;
      ready_count.push_back(ready);
      return;
    end
    while (ready_base + longint'(ready_count.size()) <= cycle) ready_count.push_back(ready_count[$] + ready);
  endfunction

  function int ready_between(longint unsigned from, longint unsigned to);
    int last = ready_count.size() - 1;
    int lo   = (from < ready_base) ? 0 : int'(from - ready_base);
    int hi   = (to < ready_base) ? 0 : int'(to - ready_base);
    if (lo > last) lo = last;
    if (hi > last) hi = last;
    return (hi > lo) ? ready_count[hi] - ready_count[lo] : 0;
  endfunction

  // A record of a descriptor that an abort or a deadline cancelled is measured from the later
  // of the cancel and the return of its descriptor to its AW handshake
  function void measure_cancel(ksc_tb_record rec, longint unsigned aw);
    ksc_tb_cand      cand;
    longint unsigned start = NEVER;
    string           cause;
    string           text;
    int              latency;
    int              bound;
    if (!cands.exists(key(rec.carrier, rec.ring_idx))) return;
    cand = cands[key(rec.carrier, rec.ring_idx)];
    if (!cand.fetched || cand.fetch_resp != 0) return;
    foreach (aborts[i]) begin
      int below = ((aborts[i].snapshot - cand.ring_idx) & 16'hFFFF);
      if (aborts[i].carrier != cand.carrier || aborts[i].write_cycle == NEVER || aborts[i].write_cycle >= aw) continue;
      if (below < 1 || below > 32768) continue;
      if (start == NEVER || aborts[i].write_cycle > start) begin
        start = aborts[i].write_cycle;
        cause = "abort";
      end
    end
    if (rec.code == CODE_DEADLINE || rec.code == CODE_UNDERRUN) begin
      foreach (ctxs[i]) begin
        if (ctxs[i].slot == (cand.desc.slot & 255) && ctxs[i].commit_cycle <= cand.fetch_cycle &&
            ctxs[i].expiry(cand.carrier) < aw) begin
          // counted from the cycle after T, the cycle in which the timer reaches DEADLINE
          start = ctxs[i].expiry(cand.carrier) + EXPIRY_EVENT_DELAY - 1;
          cause = "deadline";
        end
      end
    end
    if (start == NEVER) return;
    bound = cancel_bound;
    if (cand.fetch_cycle > start) begin
      start = cand.fetch_cycle;
      bound = arrival_bound;
      cause = {cause, ", descriptor returned after it"};
    end
    latency = ready_between(start, aw);

    text    = $sformatf("%s at %0d, record AW at %0d (%0d cycles, %0d with the writer ready): %s", cause, start, aw,
                        aw - start, latency, rec.describe());
    cancel_measured++;
    if (latency > cancel_worst) begin
      cancel_worst      = latency;
      cancel_worst_text = text;
    end
    if (bound == arrival_bound && latency > arrival_worst) arrival_worst = latency;
    ksc_tb_log::check(latency <= bound, $sformatf("cancelled record above the bound of %0d: %s", bound, text));
  endfunction

  function void cancel_report();
    if (!cancel_check) return;
    ksc_tb_log::info($sformatf("cancel latency: %0d records measured, worst %0d of %0d cycles with the writer ready%s",
                               cancel_measured, cancel_worst, cancel_bound,
                               (cancel_worst >= 0) ? {", ", cancel_worst_text} : ""));
    if (arrival_worst >= 0) begin
      ksc_tb_log::info($sformatf("cancel latency of descriptors returned after their cancel: worst %0d of %0d",
                                 arrival_worst, arrival_bound));
    end
    ksc_tb_log::check(cancel_measured > 0, "no cancelled record was measured");
  endfunction

  // ==========================================================================
  // Expected outcome of one record
  // ==========================================================================

  function longint unsigned aw_cycle_of(ksc_tb_cand cand);
    return (cand.writes == 0) ? NEVER : cand.aw_cycle;
  endfunction

  // A record whose slot check depends on a close not seen yet is held until the close
  function void recheck_held();
    ksc_tb_record waiting[$] = held_records;
    held_records.delete();
    foreach (waiting[i]) judge_record(waiting[i], cands[key(waiting[i].carrier, waiting[i].ring_idx)]);
  endfunction

  function void check_record(ksc_tb_record rec, longint unsigned aw);
    ksc_tb_cand cand;

    if (!cands.exists(key(rec.carrier, rec.ring_idx))) begin
      ksc_tb_log::error($sformatf("record for carrier %0d ring entry %0d, which was never posted: %s", rec.carrier,
                                  rec.ring_idx, rec.describe()));
      return;
    end
    cand = cands[key(rec.carrier, rec.ring_idx)];
    cand.writes++;
    cand.aw_cycle = aw;
    cand.seq    = rec.seq;
    cand.code   = rec.code;
    cand.metric = rec.metric;
    if (cand.writes > 1) begin
      ksc_tb_log::error($sformatf("second record for %s: %s", cand.describe(), rec.describe()));
      return;
    end
    if (!cand.fetched) begin
      ksc_tb_log::error($sformatf("record before the descriptor was read: %s", cand.describe()));
      return;
    end

    // LIST of a decoded record is the list size that decoded it, which is the descriptor's
    // own because the list size is part of the merge key
    list_records[rec.list & 3]++;
    if (cand.fetch_resp == 0) begin
      ksc_tb_log::check(rec.list == (cand.desc.list & 3),
                        $sformatf("record LIST %0d, descriptor LIST %0d: %s", rec.list, cand.desc.list, rec.describe()));
    end
    judge_record(rec, cand);
  endfunction

  function void judge_record(ksc_tb_record rec, ksc_tb_cand cand);
    ksc_tb_desc      d = cand.desc;
    ksc_tb_ctx       ctx;
    bit [15:0]       allowed = 0;
    bit              decode_ok = 0;
    bit              abort_must = 0;
    longint unsigned events[$];
    bit [15:0]       event_codes[$];
    bit              event_abort[$];
    longint unsigned trunc_event = NEVER;
    longint unsigned first_event = NEVER;
    longint unsigned cov;
    longint unsigned f = cand.fetch_cycle;
    longint unsigned aw = cand.aw_cycle;
    int              state;
    int              first_llr;
    int              count;
    int              cancel_kind = 0;

    // bus error
    if (cand.fetch_resp != 0) begin
      if (rec.code != CODE_BUS_ERROR || rec.cand_id != 0 || rec.slot != 0 || (rec.a >> 8) != 0 || rec.list != 0) begin
        ksc_tb_log::error($sformatf("descriptor read error: expected BUS_ERROR with CAND_ID 0, SLOT 0 and LIST 0, seen %s",
                                    rec.describe()));
      end
      sample(cand, rec.code, 0, 0);
      return;
    end

    if (rec.cand_id != d.cand_id || rec.slot != (d.slot & 255) ||
        rec.a != ((d.dtype == 1 && rec.code == CODE_MIB_FOUND) ? 32 : (d.a & ((d.dtype == 2) ? 2047 : 255)))) begin
      ksc_tb_log::error($sformatf("record fields differ from %s: %s", cand.describe(), rec.describe()));
    end

    // host aborts of this carrier; one that precedes the return is applied by check 2
    foreach (aborts[i]) begin
      abort_t          ab = aborts[i];
      longint unsigned event_cycle;
      int              below;
      if (ab.carrier != cand.carrier || ab.write_cycle == NEVER) continue;
      event_cycle = ab.write_cycle + ABORT_EVENT_DELAY;
      below = ((ab.snapshot - cand.ring_idx) & 16'hFFFF);
      if (event_cycle >= aw || below < 1 || below > 32768) continue;
      if (event_cycle <= f + 1) begin
        if (f < ab.done_cycle) abort_must = 1;
      end else begin
        events.push_back(event_cycle);
        event_codes.push_back(16'(1 << CODE_ABORTED));
        event_abort.push_back(1);
        cancel_kind |= 2;
      end
    end
    if (abort_must) begin
      expect_codes(cand, rec, 16'(1 << CODE_ABORTED), 0);
      sample(cand, rec.code, 0, 2);
      return;
    end

    // descriptor checks 3 and 4
    if (d.dtype > 2 || d.carrier != cand.carrier || d.list > 1 || (d.dtype == 1 && d.lmax == 3) ||
        (d.dtype == 2 && !uci_of(cand).valid()) ||
        (d.dtype == 0 && (d.a < 12 || d.a > 140 || d.al_log > 4 || d.mask == 0 ||
                          d.a + 24 > (LLRS_PER_CCE << d.al_log)))) begin
      expect_codes(cand, rec, 16'(1 << CODE_BAD_DESCRIPTOR), 0);
      sample(cand, rec.code, 0, cancel_kind);
      return;
    end
    if (d.dtype == 1 && !pbch_en) begin
      expect_codes(cand, rec, 16'(1 << CODE_UNSUPPORTED), 0);
      sample(cand, rec.code, 0, cancel_kind);
      return;
    end

    // check 5, slot
    state = find_ctx(d.slot, f, ctx);
    if (state == 2 && !ctx.closed) begin
      held_records.push_back(rec);
      return;
    end
    if (state == 1) begin
      expect_codes(cand, rec, 16'(1 << CODE_STALE_SLOT), 0);
      sample(cand, rec.code, 0, cancel_kind);
      return;
    end
    if (state == 2) begin
      allowed |= 16'(1 << CODE_STALE_SLOT);
      slot_either++;
    end

    // check 6, region
    count     = (d.dtype == 1) ? 8 : (1 << d.al_log);
    if ((d.dtype != 2 && d.cce + count > ctx.region_size[cand.carrier]) ||
        (d.dtype == 2 && 16 * d.row + d.e_uci > LLRS_PER_CCE * ctx.region_size[cand.carrier])) begin
      expect_codes(cand, rec, allowed | 16'(1 << CODE_BAD_DESCRIPTOR), 0);
      sample(cand, rec.code, 0, cancel_kind);
      return;
    end
    first_llr = LLRS_PER_CCE * d.cce;
    count     = LLRS_PER_CCE * count;
    if (d.dtype == 2) begin
      first_llr = 16 * d.row;
      count     = d.e_uci;
    end
    cov       = ctx.covered(cand.carrier, first_llr, count);
    if (cov != NEVER) cand.ready_cycle = ((cov + FILL_DELAY > f + 2) ? cov + FILL_DELAY : f + 2);

    // deadline, at arrival or while in the table. An expiry that precedes the return is
    // applied by check 7, whose code is final, so it counts as the cycle after the return.
    begin
      longint unsigned event_cycle = ctx.expiry(cand.carrier) + EXPIRY_EVENT_DELAY;
      longint unsigned judged = (event_cycle - 1 > f + 2) ? event_cycle - 1 : f + 2;
      bit [15:0]       codes;
      if (cov != NEVER && cov + FILL_DELAY <= judged) codes = 16'(1 << CODE_DEADLINE);
      else codes = 16'(1 << CODE_UNDERRUN);
      if (event_cycle < aw) begin
        events.push_back((event_cycle <= f + 1) ? f + 1 : event_cycle);
        event_codes.push_back(codes);
        event_abort.push_back(0);
        cancel_kind |= 1;
      end
    end

    // truncation by a beat in cycle t. A descriptor returned in t + 1 or later takes it in
    // check 8, after the events up to R + 1. A waiting one takes it at the end of t + 4, after
    // the events up to t + 4. Either way it counts as an event one cycle later.
    if (ctx.truncated[cand.carrier] && cov == NEVER && ctx.trunc_cycle[cand.carrier] < aw) begin
      longint unsigned t = ctx.trunc_cycle[cand.carrier];
      trunc_event = (f >= t + 1) ? f + 2 : t + 5;
      cancel_kind = 4;
    end

    allowed |= first_codes(events, event_codes, event_abort, trunc_event, first_event);
    decode_ok = (cov != NEVER) && (first_event == NEVER || (cov + FILL_DELAY < first_event && f + 2 <= first_event));
    if (!decode_ok && allowed == 0) begin
      ksc_tb_log::error($sformatf("record for a candidate that can neither decode nor be cancelled: %s, seen %s",
                                  cand.describe(), rec.describe()));
      return;
    end
    expect_codes(cand, rec, allowed, decode_ok, ctx);
    sample(cand, rec.code, 1, (rec.code == CODE_STALE_SLOT) ? 0 : cancel_kind);
  endfunction

  // Codes of the first cancel. Between an abort and an expiry the first wins and the abort
  // wins a tie. A truncation loses to an event before its own cycle.
  function bit [15:0] first_codes(const ref longint unsigned events[$], const ref bit [15:0] codes[$],
                                  const ref bit is_abort[$], input longint unsigned trunc_event,
                                  output longint unsigned first);
    bit [15:0] result = 0;
    bit        abort_first = 0;
    first = NEVER;
    foreach (events[i]) begin
      if (events[i] < first || (events[i] == first && is_abort[i] && !abort_first)) begin
        first       = events[i];
        result      = codes[i];
        abort_first = is_abort[i];
      end
    end
    if (trunc_event == NEVER || first < trunc_event) return result;
    first = trunc_event;
    return 16'(1 << CODE_TRUNCATED);
  endfunction

  function void expect_codes(ksc_tb_cand cand, ksc_tb_record rec, bit [15:0] allowed, bit decode_ok,
                             ksc_tb_ctx ctx = null);
    allowed |= cand.allowed_extra;
    if (rec.code < 16 && allowed[rec.code]) begin
      check_empty_payload(rec);
      if (cand.pay_seen) ksc_tb_log::error($sformatf("payload slot written for a %s record: %s", code_name(rec.code),
                                                     cand.describe()));
      return;
    end
    if (!decode_ok) begin
      ksc_tb_log::error($sformatf("expected %s for %s, seen %s", mask_names(allowed), cand.describe(),
                                  rec.describe()));
      return;
    end
    if (cand.desc.dtype != 2 && cand.pay_seen) ksc_tb_log::error($sformatf("payload slot written for %s", cand.describe()));
    if (cand.desc.dtype == 2) check_uci(cand, rec, ctx);
    else if (cand.desc.dtype == 1) check_mib(cand, rec, ctx, allowed);
    else check_decode(cand, rec, ctx, allowed);
  endfunction

  function void check_empty_payload(ksc_tb_record rec);
    bit clean = (rec.metric == 0) && (rec.rnti_idx == 0);
    foreach (rec.payload[i]) if (rec.payload[i]) clean = 0;
    if (!clean) ksc_tb_log::error($sformatf("%s record carries payload, metric or RNTI index", code_name(rec.code)));
  endfunction

  // ==========================================================================
  // Decoded outcome against the model
  // ==========================================================================

  function int group_size(ksc_tb_cand cand);
    int size = 0;
    if (cand.desc.dtype == 2) return 1;
    foreach (cands[k]) begin
      ksc_tb_desc other = cands[k].desc;
      if (cands[k].carrier == cand.carrier && other.slot == cand.desc.slot && other.cce == cand.desc.cce &&
          other.al_log == cand.desc.al_log && other.a == cand.desc.a && other.dtype == cand.desc.dtype &&
          other.list == cand.desc.list)
        size++;
    end
    return size;
  endfunction

  // Gate settings of the context for an aggregation level. A PBCH decode takes those of AL8,
  // which only the check that it was not gated reads.
  function void gate_settings(ksc_tb_ctx ctx, int al_log);
    scl.gate_on     = ctx.gate_en && gate_en;
    scl.gate_base   = int'(ctx.gate_al[al_log].base);
    scl.gate_slope  = int'(ctx.gate_al[al_log].slope);
    scl.gate_curve  = int'(ctx.gate_al[al_log].curve);
    scl.gate_origin = int'(ctx.gate_al[al_log].origin);
  endfunction

  // Aggregation levels whose gate settings give the seen gate decision, for the message of a
  // gate mismatch
  function string gate_levels(ksc_tb_ctx ctx, ksc_tb_cand cand, bit gated);
    ksc_model_code code = new(cand.desc.a, LLRS_PER_CCE << cand.desc.al_log);
    int            llr[];
    real           chan[];
    string         text = "";
    llr = new[code.e];
    foreach (llr[m]) llr[m] = ctx.llr[cand.carrier][LLRS_PER_CCE*cand.desc.cce+m];
    code.recover_fixed(llr, chan);
    for (int a = 0; a < 5; a++) begin
      scl.list_size  = cand.desc.list_size();
      scl.et_en      = ctx.et_en;
      scl.group_mask = cand.desc.mask;
      gate_settings(ctx, a);
      foreach (scl.rnti_table[r]) scl.rnti_table[r] = ctx.rnti[r];
      scl.decode(code, chan);
      if ((scl.status == ksc_pkg::DEC_GATE) == gated) text = {text, $sformatf(" %0d", 1 << a)};
    end
    return (text == "") ? " (no level's settings give it)" : {" (as under the settings of AL", text, ")"};
  endfunction

  function outcome_t predict(ksc_tb_ctx ctx, ksc_tb_cand cand, bit [15:0] group_mask);
    outcome_t       result;
    ksc_model_code  code;
    int             llr[];
    real            chan[];
    int             e = LLRS_PER_CCE << cand.desc.al_log;
    int             first = LLRS_PER_CCE * cand.desc.cce;
    int             choice;
    bit             bits[];
    string          name = $sformatf("%0d.%0d.%0d.%0d.%0d.%0d.%h.%h.%0d", epoch, ctx.id, cand.carrier, cand.desc.cce,
                                     cand.desc.al_log, cand.desc.a, group_mask, cand.desc.mask, cand.desc.list);
    if (cache.exists(name)) return cache[name];
    code = new(cand.desc.a, e);
    llr  = new[e];
    foreach (llr[m]) llr[m] = ctx.llr[cand.carrier][first+m];
    code.recover_fixed(llr, chan);
    scl.list_size  = cand.desc.list_size();
    scl.et_en      = ctx.et_en;
    scl.group_mask = group_mask;
    gate_settings(ctx, cand.desc.al_log);
    foreach (scl.rnti_table[r]) scl.rnti_table[r] = ctx.rnti[r];
    scl.decode(code, chan);
    foreach (result.payload[i]) result.payload[i] = 0;
    result.rnti_idx      = 0;
    result.metric        = 0;
    result.gate_exceeded = scl.status == ksc_pkg::DEC_GATE;
    result.early         = scl.status == ksc_pkg::DEC_EARLY;
    result.cycles        = scl.cycles;
    if (scl.status == ksc_pkg::DEC_EARLY) begin
      result.code = CODE_CRC_EARLY_STOP;
    end else if (scl.status == ksc_pkg::DEC_GATE) begin
      result.code = CODE_GATE_REJECT;
    end else begin
      choice = scl.member_choice(cand.desc.mask);
      if (choice < 0) begin
        result.code = CODE_NO_DCI;
      end else begin
        result.code     = CODE_DCI_FOUND;
        result.rnti_idx = choice;
        result.metric   = int'(scl.result[choice].metric);
        scl.payload(scl.result[choice].path, bits);
        foreach (bits[i]) result.payload[i] = bits[i];
        scl.c_bits(scl.result[choice].path, bits);
        check_path_crc(cand, bits, ctx.rnti[choice]);
      end
    end
    cache[name] = result;
    return result;
  endfunction

  // The CRC bits of the model's chosen path against the CRC recomputed here from its payload
  // and the RNTI of its index, so that no reported DCI can fail its demasked CRC
  function void check_path_crc(ksc_tb_cand cand, const ref bit c_bits[], input bit [15:0] rnti);
    bit        payload[];
    bit [23:0] expected;
    bit [23:0] decoded;
    payload = new[cand.desc.a];
    foreach (payload[i]) payload[i] = c_bits[i];
    expected = tb_dci_crc(payload, cand.desc.a, rnti);
    for (int i = 0; i < 24; i++) decoded[23-i] = c_bits[cand.desc.a+i];
    dci_crc_checked++;
    ksc_tb_log::check(decoded == expected, $sformatf("model's DCI for %s fails its CRC under RNTI %04h: CRC bits %h, expected %h",
                                                     cand.describe(), rnti, decoded, expected));
  endfunction

  function bit same_outcome(ksc_tb_record rec, outcome_t expect_);
    if (rec.code != expect_.code || rec.rnti_idx != expect_.rnti_idx || rec.metric != expect_.metric) return 0;
    foreach (expect_.payload[i]) if (rec.payload[i] != expect_.payload[i]) return 0;
    return 1;
  endfunction

  function string outcome_text(outcome_t o, int a);
    string bits = "";
    for (int i = 0; i < a; i += 4) begin
      int nibble = 0;
      for (int j = 0; j < 4; j++) nibble = (nibble << 1) | ((i + j < a) ? o.payload[i+j] : 0);
      bits = {bits, $sformatf("%h", 4'(nibble))};
    end
    return $sformatf("%s rnti %0d metric %0d payload %s", code_name(o.code), o.rnti_idx, o.metric,
                     (o.code == CODE_DCI_FOUND) ? bits : "-");
  endfunction

  // Decode masks that the member's group can have had. Membership closes at dispatch, which
  // the ports do not show, so every run of descriptors with the member's key that holds it,
  // consecutive in the order their reads returned, gives one possible group.
  function void group_masks(ksc_tb_cand cand, ref bit [15:0] masks[$]);
    ksc_tb_cand same[$];
    int         at = 0;
    foreach (cands[k]) begin
      ksc_tb_desc other = cands[k].desc;
      if (cands[k].fetched && cands[k].fetch_resp == 0 && cands[k].carrier == cand.carrier &&
          other.slot == cand.desc.slot && other.cce == cand.desc.cce && other.al_log == cand.desc.al_log &&
          other.a == cand.desc.a && other.dtype == 0 && other.list == cand.desc.list) begin
        int place = same.size();
        while (place > 0 && same[place-1].fetch_cycle > cands[k].fetch_cycle) place--;
        same.insert(place, cands[k]);
      end
    end
    foreach (same[i]) if (same[i] == cand) at = i;
    masks.delete();
    for (int i = 0; i <= at; i++) begin
      bit [15:0] mask = 0;
      for (int j = i; j < same.size(); j++) begin
        bit known = 0;
        mask |= same[j].desc.mask;
        if (j < at) continue;
        foreach (masks[m]) if (masks[m] == mask) known = 1;
        if (!known) masks.push_back(mask);
      end
    end
    if (masks.size() == 0) masks.push_back(cand.desc.mask);
  endfunction

  // The group's decode mask changes the result only through early termination and the gate's
  // CRC term; without them the member's own mask decides
  function void check_decode(ksc_tb_cand cand, ksc_tb_record rec, ksc_tb_ctx ctx, bit [15:0] allowed);
    outcome_t  options[$];
    bit [15:0] masks[$];
    bit        match = 0;
    bit        any_gate = 0;
    bit        all_gate = 1;
    string     expected = "";
    if (ctx.et_en || (ctx.gate_en && gate_en)) group_masks(cand, masks);
    else masks.push_back(cand.desc.mask);
    foreach (masks[i]) begin
      outcome_t option = predict(ctx, cand, masks[i]);
      bit       known = 0;
      if (same_outcome(rec, option)) match = 1;
      if (option.cycles > cand.model_cycles) cand.model_cycles = option.cycles;
      if (option.gate_exceeded) any_gate = 1;
      else all_gate = 0;
      foreach (options[j]) if (same_outcome_o(options[j], option)) known = 1;
      if (!known) begin
        options.push_back(option);
        expected = {expected, (expected == "") ? "" : " or ", outcome_text(option, cand.desc.a)};
      end
    end
    if (rec.code == CODE_GATE_REJECT || rec.code == CODE_CRC_EARLY_STOP || rec.code == CODE_NO_DCI) begin
      match = match && rec.rnti_idx == 0 && rec.metric == 0;
    end

    // gate decisions against the model's gate
    if (rec.code == CODE_GATE_REJECT && !any_gate) begin
      ksc_tb_log::error($sformatf("GATE_REJECT where the model's gate does not end the decode of %s%s", cand.describe(),
                                  gate_levels(ctx, cand, 1)));
    end
    if (all_gate && rec.code != CODE_GATE_REJECT) begin
      ksc_tb_log::error($sformatf("the model's gate ends the decode of %s, seen %s%s", cand.describe(), rec.describe(),
                                  gate_levels(ctx, cand, 0)));
    end
    if (rec.code == CODE_GATE_REJECT) gate_checked++;

    if (match && rec.code == CODE_GATE_REJECT) check_empty_payload(rec);
    if (!match) begin
      ksc_tb_log::error($sformatf("decode of %s: expected %s (decode masks %p), seen %s", cand.describe(), expected,
                                  masks, rec.describe()));
    end
    for (int i = cand.desc.a; i < 140; i++) begin
      if (rec.payload[i]) begin
        ksc_tb_log::error($sformatf("record payload bit %0d set past A = %0d", i, cand.desc.a));
        break;
      end
    end
    classify_dci(cand, rec, ctx);
  endfunction

  function bit same_outcome_o(outcome_t x, outcome_t y);
    if (x.code != y.code || x.rnti_idx != y.rnti_idx || x.metric != y.metric) return 0;
    foreach (x.payload[i]) if (x.payload[i] != y.payload[i]) return 0;
    return 1;
  endfunction

  // A DCI_FOUND is true when its payload and CRC, recomputed here with the RNTI of its
  // index, equal the transmitted ones. Every other DCI_FOUND is listed as false.
  function void classify_dci(ksc_tb_cand cand, ksc_tb_record rec, ksc_tb_ctx ctx);
    ksc_model_frame frame = cand.frame;
    bit             expected;
    int             tx_index = -1;
    if (frame != null && frame.kind == "dci" && frame.a == cand.desc.a && frame.al == (1 << cand.desc.al_log)) begin
      for (int r = 0; r < 16; r++) begin
        if (cand.desc.mask[r] && ctx.rnti[r] == frame.rnti) begin
          tx_index = r;
          break;
        end
      end
    end
    expected = (tx_index >= 0);
    if (expected) begin
      dci_expected++;
      decoded_frames.push_back(frame.index);
    end
    if (rec.code == CODE_DCI_FOUND) begin
      bit true_dci = expected;
      bit payload[];
      payload = new[cand.desc.a];
      foreach (payload[i]) payload[i] = rec.payload[i];
      if (true_dci) begin
        bit tx_payload[];
        tx_payload = frame.payload;
        foreach (payload[i]) if (payload[i] != tx_payload[i]) true_dci = 0;
        if (tb_dci_crc(payload, cand.desc.a, ctx.rnti[rec.rnti_idx]) !=
            tb_dci_crc(tx_payload, cand.desc.a, frame.rnti))
          true_dci = 0;
      end
      if (true_dci) begin
        dci_true++;
      end else begin
        dci_false++;
        false_list.push_back($sformatf("%s rnti %04h: %s", cand.describe(), ctx.rnti[rec.rnti_idx],
                                       rec.describe()));
        if (expected) block_error_frames.push_back(frame.index);
      end
    end else if (expected) begin
      block_error_frames.push_back(frame.index);
    end
  endfunction

  // ==========================================================================
  // UCI outcome against the model (interface specification, section 15)
  // ==========================================================================

  function ksc_tb_uci uci_of(ksc_tb_cand cand);
    if (cand.uci == null) cand.uci = new(cand.desc.a, cand.desc.e_uci);
    return cand.uci;
  endfunction

  function uci_outcome_t predict_uci(ksc_tb_ctx ctx, ksc_tb_cand cand);
    ksc_tb_uci    uci = uci_of(cand);
    int           llr[];
    uci_outcome_t result;
    llr = new[cand.desc.e_uci];
    foreach (llr[m]) llr[m] = ctx.llr[cand.carrier][16*cand.desc.row+m];
    result = uci.decode(scl, llr, 1, cand.desc.list_size());
    scl.fixed_point = 1;
    return result;
  endfunction

  // Record and payload slot of a decoded UCI. A UCI_FOUND with A > 140 writes its slot before
  // its record, and a failed payload write turns the record into PAY_ERROR.
  function void check_uci(ksc_tb_cand cand, ksc_tb_record rec, ksc_tb_ctx ctx);
    ksc_tb_uci    uci = uci_of(cand);
    int           a = cand.desc.a;
    uci_outcome_t expect_;
    int           code;
    bit           slot_due;
    bit           fields_ok;
    bit           sent_ok;
    string        bits_text = "";

    expect_  = predict_uci(ctx, cand);
    code     = expect_.pass ? CODE_UCI_FOUND : CODE_UCI_CRC_FAIL;
    slot_due = expect_.pass && a > 140;
    uci_records++;
    if (uci.segments == 2) begin
      uci_segmented++;
      cg_event.sample(15);
    end
    if (uci.filler) begin
      uci_filler++;
      cg_event.sample(16);
    end
    if (slot_due && cand.pay_seen && cand.pay_resp != 0) code = CODE_PAY_ERROR;

    // record fields
    fields_ok = rec.code == code && rec.rnti_idx == 0 && rec.metric == expect_.metric;
    for (int i = 0; i < 140; i++) begin
      bit want = (code != CODE_UCI_CRC_FAIL && i < a) ? expect_.payload[i] : 1'b0;
      if (rec.payload[i] != want) fields_ok = 0;
    end
    for (int i = 0; i < a && i < 140; i += 4) begin
      int nibble = 0;
      for (int j = 0; j < 4; j++) nibble = (nibble << 1) | ((i + j < a) ? expect_.payload[i+j] : 0);
      bits_text = {bits_text, $sformatf("%h", 4'(nibble))};
    end
    if (!fields_ok) begin
      ksc_tb_log::error($sformatf("UCI decode of %s (%s): expected %s metric %0d payload %s, seen %s", cand.describe(),
                                  uci.describe(), code_name(code), expect_.metric, bits_text, rec.describe()));
    end

    // payload slot
    if (slot_due && !cand.pay_seen) begin
      ksc_tb_log::error($sformatf("UCI_FOUND with A = %0d and no payload write before its record: %s", a, cand.describe()));
    end
    if (!slot_due && cand.pay_seen) begin
      ksc_tb_log::error($sformatf("payload slot written for a UCI with A = %0d and code %s: %s", a, code_name(code),
                                  cand.describe()));
    end
    if (slot_due && cand.pay_seen) check_slot(cand, expect_.payload);

    // against the payload sent
    if (cand.uci_sent) begin
      uci_sent++;
      sent_ok = rec.code == CODE_UCI_FOUND;
      for (int i = 0; i < a && sent_ok; i++) begin
        bit seen = (i < 140) ? rec.payload[i] : cand.slot_bytes[i/8][i%8];
        if (seen != uci.payload[i]) sent_ok = 0;
      end
      if (!sent_ok) uci_block_errors++;
      if (uci.block_error(expect_)) uci_model_errors++;
    end

    // retirement after the earliest dispatch
    if (cand.ready_cycle != NEVER && cand.aw_cycle > cand.ready_cycle &&
        cand.aw_cycle - cand.ready_cycle > uci_latency_worst) begin
      uci_latency_worst = cand.aw_cycle - cand.ready_cycle;
      uci_latency_text  = $sformatf("%s, ready %0d, record AW %0d", cand.describe(), cand.ready_cycle, cand.aw_cycle);
    end
  endfunction

  // The burst holds ceil(A / 128) beats from the slot's start, a_i in bit i, zero above a_(A-1).
  // The record's AWVALID rises only after the burst's B handshake, and the slot holds the
  // payload when the record's write returns.
  function void check_slot(ksc_tb_cand cand, const ref bit payload[]);
    int a     = cand.desc.a;
    int beats = (a + 127) / 128;
    bit burst_ok = 1;
    bit slot_ok  = 1;
    ksc_tb_log::check(cand.pay_len == beats - 1, $sformatf("payload burst of %0d beats for A = %0d, expected %0d: %s",
                                                           cand.pay_len + 1, a, beats, cand.describe()));
    ksc_tb_log::check(cand.rec_aw_rise != NEVER && cand.rec_aw_rise > cand.pay_b_cycle,
                      $sformatf("record AWVALID rose in cycle %0d, payload B handshake in cycle %0d: %s", cand.rec_aw_rise,
                                cand.pay_b_cycle, cand.describe()));
    foreach (cand.pay_beats[b]) begin
      for (int i = 0; i < 128; i++) begin
        int index = 128 * b + i;
        bit want  = (index < a) ? payload[index] : 1'b0;
        if (cand.pay_beats[b][i] != want) burst_ok = 0;
      end
    end
    ksc_tb_log::check(burst_ok, $sformatf("payload burst differs from the model's payload: %s", cand.describe()));
    if (cand.pay_resp != 0) return;
    for (int i = 0; i < 16 * beats; i++) begin
      for (int j = 0; j < 8; j++) begin
        int index = 8 * i + j;
        bit want  = (index < a) ? payload[index] : 1'b0;
        if (cand.slot_bytes[i][j] != want) slot_ok = 0;
      end
    end
    ksc_tb_log::check(slot_ok, $sformatf("payload slot in memory differs from the model's payload: %s", cand.describe()));
    uci_slots_checked++;
    cg_event.sample(17);
  endfunction

  // ==========================================================================
  // PBCH outcome against the model, MIB against py3gpp
  // ==========================================================================

  // The model decodes a' and checks the CRC. It has no MIB post-processing, so the payload of a
  // MIB_FOUND is compared with the record bits that the frame file holds from nrBCH's inputs.
  function outcome_t predict_mib(ksc_tb_ctx ctx, ksc_tb_cand cand, ref bit decoded[]);
    outcome_t      result;
    ksc_model_code code;
    int            llr[];
    real           chan[];
    int            first = LLRS_PER_CCE * cand.desc.cce;
    string         name = $sformatf("pbch.%0d.%0d.%0d.%0d.%0d", epoch, ctx.id, cand.carrier, cand.desc.cce, cand.desc.list);
    if (cache.exists(name) && mib_cache.exists(name)) begin
      decoded = mib_cache[name];
      return cache[name];
    end
    code = new(ksc_pkg::PBCH_A, ksc_pkg::PBCH_E, 1);
    llr  = new[ksc_pkg::PBCH_E];
    foreach (llr[m]) llr[m] = ctx.llr[cand.carrier][first+m];
    code.recover_fixed(llr, chan);
    scl.list_size  = cand.desc.list_size();
    scl.et_en      = ctx.et_en;
    scl.group_mask = 16'h0001;
    gate_settings(ctx, 3);
    scl.decode(code, chan);
    foreach (result.payload[i]) result.payload[i] = 0;
    result.rnti_idx = 0;
    result.metric   = 0;
    result.code     = CODE_MIB_CRC_FAIL;
    result.early    = scl.status == ksc_pkg::DEC_EARLY;
    result.cycles   = scl.cycles;
    decoded         = new[0];

    // the last boundary's gate check, which a PBCH decode must not make
    result.gate_exceeded = scl.gate_on && scl.gate_would_fail();
    if (scl.status == ksc_pkg::DEC_DONE && scl.result[0].found) begin
      result.code   = CODE_MIB_FOUND;
      result.metric = int'(scl.result[0].metric);
      scl.payload(scl.result[0].path, decoded);
    end
    cache[name]     = result;
    mib_cache[name] = decoded;
    return result;
  endfunction

  function void check_mib(ksc_tb_cand cand, ksc_tb_record rec, ksc_tb_ctx ctx, bit [15:0] allowed);
    outcome_t        expect_;
    bit              decoded[];
    ksc_tb_mib_frame frame;
    bit              known;
    bit              sent;
    bit              seen[32];
    expect_ = predict_mib(ctx, cand, decoded);
    cand.model_cycles  = expect_.cycles;
    cand.gate_exceeded = expect_.gate_exceeded;
    cand.early         = expect_.early;
    known   = $cast(frame, cand.frame) && frame != null && frame.same_mib(cand.desc.cell_id, cand.desc.lmax);
    if (rec.code != expect_.code || rec.metric != expect_.metric || rec.rnti_idx != 0) begin
      ksc_tb_log::error($sformatf("PBCH decode of %s: expected %s metric %0d (model)%s, seen %s", cand.describe(),
                                  code_name(expect_.code), expect_.metric,
                                  (allowed != 0) ? {" or ", mask_names(allowed)} : "", rec.describe()));
    end
    if (rec.code == CODE_MIB_CRC_FAIL) begin
      check_empty_payload(rec);
      return;
    end
    if (rec.code != CODE_MIB_FOUND) return;
    for (int i = 32; i < 140; i++) begin
      if (rec.payload[i]) begin
        ksc_tb_log::error($sformatf("MIB_FOUND payload bit %0d set: %s", i, rec.describe()));
        break;
      end
    end

    // the model's a' must be the transmitted one before py3gpp's MIB applies
    sent = known && decoded.size() == 32;
    if (sent) foreach (decoded[i]) if (decoded[i] != frame.payload[i]) sent = 0;
    if (!sent) begin
      ksc_tb_log::error($sformatf("MIB_FOUND without a transmitted MIB for %s: %s", cand.describe(), rec.describe()));
      return;
    end
    cand.mib_checked = 1;
    cand.mib_match   = 1;
    foreach (seen[i]) seen[i] = rec.payload[i];
    foreach (frame.record[i]) if (seen[i] != frame.record[i]) cand.mib_match = 0;
    ksc_tb_log::check(cand.mib_match, $sformatf("MIB of %s: expected %s (py3gpp), seen %s", cand.describe(),
                                                mib_text(frame.record), mib_text(seen)));
  endfunction

  static function string mib_text(bit bits[32]);
    string text = "";
    for (int i = 0; i < 32; i += 4) text = {text, $sformatf("%h", {bits[i], bits[i+1], bits[i+2], bits[i+3]})};
    return text;
  endfunction

  // ==========================================================================
  // Coverage
  // ==========================================================================

  function void sample(ksc_tb_cand cand, int code, bit decode, int cancel);
    int n_log = 0;
    int mode  = 3;
    int e     = LLRS_PER_CCE << cand.desc.al_log;
    int k     = cand.desc.a + 24;
    if (cand.desc.dtype == 0 && cand.desc.al_log <= 4 && k <= e && k <= 164) begin
      n_log = tb_n_log(k, e);
      if (e >= (1 << n_log)) mode = 0;
      else if (16 * k <= 7 * e) mode = 1;
      else mode = 2;
    end
    cg_record.sample(code, cand.desc.al_log, n_log, mode, group_size(cand), cancel);
    if (cand.fetch_resp == 0) cg_list.sample(cand.desc.list, cand.desc.dtype, cand.desc.al_log, code, cancel);
  endfunction

  // N selection of 3GPP TS 38.212 section 5.3.1 with n_max = 9
  static function int tb_n_log(int k, int e);
    int n1 = 0;
    int n2 = 0;
    int n;
    while ((1 << n1) < e) n1++;
    while ((1 << n2) < 8 * k) n2++;
    if (8 * e <= 9 * (1 << (n1 - 1)) && 16 * k < 9 * e) n1--;
    n = (n1 < n2) ? n1 : n2;
    if (n > 9) n = 9;
    if (n < 5) n = 5;
    return n;
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================

  function int unretired();
    int count = 0;
    foreach (cands[k]) if (cands[k].writes == 0) count++;
    return count;
  endfunction

  function void final_checks();
    ksc_tb_log::info($sformatf("context closes: %0d pinned to one cycle, %0d to a range (widest %0d cycles); %0d slot checks allowed either outcome",
                               closes_pinned, closes_ranged, close_range_max, slot_either));
    foreach (held_records[i]) begin
      ksc_tb_log::error($sformatf("record not checked, because the close of its context was never seen: %s",
                                  held_records[i].describe()));
    end
    foreach (cands[k]) begin
      ksc_tb_cand cand = cands[k];
      if (cand.writes == 0) ksc_tb_log::error($sformatf("never retired: %s", cand.describe()));
    end
    foreach (payloads[p]) ksc_tb_log::error($sformatf("payload write at %h without its record %0d", payloads[p].addr, p));
    if (uci_records != 0) begin
      ksc_tb_log::info($sformatf("UCI: %0d decoded records (%0d of two segments, %0d with a filler), %0d payload writes (%0d failed), %0d slots checked",
                                 uci_records, uci_segmented, uci_filler, pay_writes, pay_errors, uci_slots_checked));
      if (uci_latency_text != "")
        ksc_tb_log::info($sformatf("UCI: longest from ready to record AW %0d cycles, %s", uci_latency_worst, uci_latency_text));
    end
    foreach (false_list[i]) ksc_tb_log::info($sformatf("false DCI: %s", false_list[i]));
  endfunction

  function string summary();
    string text = "";
    for (int code = 0; code < 32; code++) begin
      if (code_count[code] != 0) text = {text, $sformatf(" %s=%0d", code_name(code), code_count[code])};
    end
    return $sformatf("records %0d:%s; LIST 0/1/2/3 %0d/%0d/%0d/%0d; DCI expected %0d, true %0d, false %0d, block errors %0d",
                     records, text, list_records[0], list_records[1], list_records[2], list_records[3], dci_expected,
                     dci_true, dci_false, block_error_frames.size());
  endfunction
endclass
