// ----------------------------------------------------------------------------
// tb_ksc_sched.sv : self-checking unit testbench of the scheduler
// ----------------------------------------------------------------------------

module tb_ksc_sched #(
    parameter bit PBCH_EN   = 1'b1,
    parameter int NUM_CORES = 2
);
  import ksc_pkg::*;
  import ksc_unit_tb_pkg::*;
  import tb_sched_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int TIMEOUT = 40_000;
  localparam longint WATCHDOG_CYCLES = 50_000;
  localparam longint RING_REGION = 64'h10_0000;
  localparam int REGION_CCES = 64;

  // ==========================================================================
  // Clock, reset and design under test
  // ==========================================================================

  logic   clk;
  logic   rst_n;
  longint cycle;
  longint now;

  ksc_unit_clock #(
      .HALF_PERIOD(1),
      .MAX_CYCLES (WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  always @(posedge clk) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  ksc_ring_if ring ();
  ksc_ctx_if ctx ();
  ksc_fill_if fill ();
  ksc_axi_rd_if axi ();
  ksc_job_if job ();
  ksc_dec_if dec[NUM_CORES] ();
  ksc_rec_if rec ();
  ksc_evt_if evt ();

  ksc_sched #(
      .NUM_CORES(NUM_CORES),
      .PBCH_EN  (PBCH_EN)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ring (ring),
      .ctx  (ctx),
      .fill (fill),
      .axi  (axi),
      .job  (job),
      .dec  (dec),
      .rec  (rec),
      .evt  (evt)
  );

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int                              lat_min = 2;
  int                              lat_max = 20;
  int                              p_arready = 70;
  int                              p_rgap = 20;
  int                              p_rec_ready = 80;
  int                              p_job_ready = 60;
  int                              prep_min = 4;
  int                              prep_max = 40;
  int                              dec_min = 20;
  int                              dec_max = 120;
  bit                              rec_block = 1'b0;
  int                              rec_grant = 0;
  bit                              dec_block = 1'b0;
  int                              p_list16 = 0;
  ksc_unit_report                  report = new("tb_ksc_sched");

  // ==========================================================================
  // Shared model state
  // ==========================================================================

  logic           [AXI_DATA_W-1:0] mem                          [longint];
  logic           [           1:0] errmap                       [longint];
  int                              rows                         [NUM_CTX] [NUM_CARRIERS];
  bit                              comp                         [NUM_CTX] [NUM_CARRIERS];
  bit                              trunc                        [NUM_CTX] [NUM_CARRIERS];

  function automatic void fail(input string msg);
    report.check(1'b0, msg, now);
  endfunction

  // ==========================================================================
  // PBCH vectors
  // ==========================================================================

  // Lines "vec CELL_ID LMAX PAYLOAD MIB" from the PBCH vector generator, which takes them from
  // py3gpp. LMAX 3 is a bad descriptor here, so those lines are not used.
  pbch_vec_t pbch_vec[$];

  task automatic load_pbch_vectors();
    string     path;
    string     tag;
    int        fd;
    pbch_vec_t v;
    pbch_vec.delete();
    if (!$value$plusargs("pbch_vectors=%s", path)) begin
      fail("PBCH test without +pbch_vectors");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("PBCH vector file %s not readable", path));
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", tag) != 1) begin
        fail("PBCH vector file ends without end line");
        break;
      end
      if (tag == "end") break;
      if (tag != "vec" || $fscanf(
              fd, "%d %d %h %h", v.cell_id, v.lmax, v.payload, v.mib
          ) != 4) begin
        fail("PBCH vector file: bad line");
        break;
      end
      if (v.lmax <= 2) pbch_vec.push_back(v);
    end
    $fclose(fd);
    $display("%0d PBCH vectors from %s", pbch_vec.size(), path);
    if (pbch_vec.size() < 100) fail("fewer than 100 usable PBCH vectors");
  endtask

  // The key of a PBCH candidate selects its vector, for the fake core and the scoreboard alike
  function automatic int pbch_vec_index(input int unsigned key);
    if (pbch_vec.size() == 0) return 0;
    return int'(mix(key ^ 32'h0BAD_CE11) % pbch_vec.size());
  endfunction

  // PBCH descriptor with the cell ID and L_max of its vector. The DCI fields are random because
  // PBCH does not use them.
  function automatic logic [AXI_DATA_W-1:0] pbch_desc(
      input int cand_id, input int slot, input int carrier, input int x, input int cce,
      input int list = 0);
    pbch_vec_t                  v;
    logic      [AXI_DATA_W-1:0] b;
    int                         a;
    int                         al;
    logic      [  NUM_RNTI-1:0] mask;
    v    = pbch_vec[pbch_vec_index(pbch_key_of(x, carrier, cce, list))];
    a    = $urandom_range(255);
    al   = $urandom_range(7);
    mask = NUM_RNTI'($urandom());
    b    = desc_pack(cand_id, slot, carrier, DESC_PBCH, a, al, cce, mask, list);
    b[DESC_CELL_ID_LSB+:CELL_ID_W] = CELL_ID_W'(v.cell_id);
    b[DESC_LMAX_LSB+:LMAX_W] = LMAX_W'(v.lmax);
    return b;
  endfunction

  // ==========================================================================
  // Host registers
  // ==========================================================================

  int snap_time     [NUM_CARRIERS];
  int abort_done_cnt[NUM_CARRIERS];
  int close_cnt     [     NUM_CTX];

  always @(posedge clk) begin
    if (!rst_n) begin
      ring.ring_reset <= '0;
      ring.abort_req  <= '0;
      ctx.open        <= '0;
      ctx.valid       <= '0;
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ctx.close[x]) begin
          ctx.valid[x] <= 1'b0;
          close_cnt[x]++;
          if (!ctx.valid[x]) fail($sformatf("close of context %0d that is not open", x));
        end
        if (ctx.open[x]) ctx.valid[x] <= 1'b1;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (ring.abort_done[c]) abort_done_cnt[c]++;
      end
    end
  end

  task automatic ring_setup(input int c, input longint base, input int size_log);
    ring.base[c]     = AXI_ADDR_W'(base);
    ring.size_log[c] = RING_LOG_W'(size_log);
    ring.prod[c]     = '0;
    @(posedge clk);
    ring.ring_reset[c] <= 1'b1;
    @(posedge clk);
    ring.ring_reset[c] <= 1'b0;
  endtask

  int deadline_of[NUM_CARRIERS];

  // Commit with DEADLINE[c] from deadline_of
  task automatic commit(input int x, input int slot);
    wait (!ctx.valid[x]);
    @(posedge clk);
    ctx.cfg[x].slot = SLOT_W'(slot);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      ctx.cfg[x].deadline[c]    = DEADLINE_W'(deadline_of[c]);
      ctx.cfg[x].region_size[c] = CCE_CNT_W'(REGION_CCES);
      ctx.cfg[x].region_base[c] = REGION_BASE_W'(c * REGION_CCES / 4);
      rows[x][c]                = 0;
      comp[x][c]                = 1'b0;
      trunc[x][c]               = 1'b0;
    end
    ctx.open[x] <= 1'b1;
    @(posedge clk);
    ctx.open[x] <= 1'b0;
    @(posedge clk);
  endtask

  task automatic abort(input int c);
    ring.abort_req[c] <= 1'b1;
    @(posedge clk);
    ring.abort_req[c] <= 1'b0;
  endtask

  // ==========================================================================
  // Soft-bit fill levels
  // ==========================================================================

  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        fill.rows[x][c]      = ROW_ADDR_W'(rows[x][c]);
        fill.complete[x][c]  = comp[x][c];
        fill.truncated[x][c] = trunc[x][c];
      end
    end
  end

  task automatic fill_region(input int x, input int c);
    rows[x][c] = region_rows(REGION_CCES);
    comp[x][c] = 1'b1;
  endtask

  task automatic truncate_region(input int x, input int c, input int r);
    rows[x][c]  = r;
    trunc[x][c] = 1'b1;
  endtask

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  typedef struct {
    bit                  retired;
    bit                  pbch;
    int                  cand;
    int                  slot;
    int                  a;
    int                  ctx;
    int                  cce;
    int                  al;
    logic [NUM_RNTI-1:0] mask;
    int                  cell_id;
    int                  lmax;
    int                  list;
    code_set_t           allowed;
    longint              retired_at;
    longint              ready_mark;
    result_e             code;
    bit                  uci;
    int                  uci_e;
    int                  uci_row;
    rec_t                rec;
  } exp_t;

  // Cycles with rec.ready high, and their count before each cancel event
  longint ready_total;
  longint abort_ready_base [NUM_CARRIERS];
  longint expire_ready_base[     NUM_CTX] [NUM_CARRIERS];

  exp_t   sb               [int];
  int     posted;
  int     retired;
  int     code_cnt         [          32];
  int     records_of       [NUM_CARRIERS];
  int     next_cand;
  int     rec_order        [           $];

  function automatic int sb_key(input int c, input int idx);
    return (c << 16) | (idx & 16'hFFFF);
  endfunction

  // Post one descriptor at the producer index, waiting while the ring is full
  task automatic post(input int c, input logic [AXI_DATA_W-1:0] beat, input int x,
                      input code_set_t allowed);
    int idx;
    while (((ring.prod[c] - ring.cons[c]) & 16'hFFFF) >= (1 << ring.size_log[c])) @(posedge clk);
    idx = ring.prod[c];
    place(c, idx, beat, x, allowed);
    @(posedge clk);
    ring.prod[c] = RING_IDX_W'(idx + 1);
  endtask

  // Descriptor into ring memory and the scoreboard, RING_PROD left as it is
  function automatic void place(input int c, input int idx, input logic [AXI_DATA_W-1:0] beat,
                                input int x, input code_set_t allowed);
    exp_t   e;
    longint addr;
    desc_t  d;
    d                  = desc_unpack(beat);
    addr               = ring.base[c] + 16 * (idx % (1 << ring.size_log[c]));
    mem[addr>>4]       = beat;
    e.retired          = 1'b0;
    e.pbch             = d.dtype == DESC_PBCH;
    e.uci              = d.dtype == DESC_UCI;
    e.uci_e            = d.uci_e;
    e.uci_row          = d.uci_row;
    e.cell_id          = d.cell_id;
    e.lmax             = d.lmax;
    e.list             = d.list;
    e.cand             = d.cand_id;
    e.slot             = d.slot;
    e.a                = e.uci ? int'(d.uci_a) : int'(d.a);
    e.ctx              = x;
    e.cce              = d.cce;
    e.al               = d.al_log;
    e.mask             = d.rnti_mask;
    e.allowed          = allowed;
    e.retired_at       = 0;
    e.ready_mark       = 0;
    e.code             = RES_NONE;
    e.rec              = '0;
    sb[sb_key(c, idx)] = e;
    if (e.uci) uci_post(x, c, d);
    posted++;
  endfunction

  // Random valid DCI candidate in a region of REGION_CCES
  function automatic logic [AXI_DATA_W-1:0] rand_dci(input int c, input int slot);
    int al;
    int a;
    int cce;
    al  = $urandom_range(4);
    cce = $urandom_range(REGION_CCES / (1 << al) - 1) * (1 << al);
    a   = $urandom_range(12, (108 * (1 << al) - 24 > 140) ? 140 : 108 * (1 << al) - 24);
    next_cand++;
    return desc_pack(next_cand, slot, c, 0, a, al, cce, NUM_RNTI'($urandom_range(1, 16'hFFFF)),
                     pick_list());
  endfunction

  // L = 16 with probability p_list16 percent. No random number is drawn at 0, which keeps the
  // stimulus of the L = 8 tests.
  function automatic int pick_list();
    if (p_list16 == 0) return 0;
    return ($urandom_range(99) < p_list16) ? 1 : 0;
  endfunction

  // Expected outcome of a PBCH member from the fake rule and the py3gpp vector
  function automatic outcome_t pbch_outcome(input int unsigned key);
    outcome_t     o;
    rnti_result_t rr;
    rr         = rule_pbch(key);
    o.code     = rr.found ? RES_MIB_FOUND : RES_MIB_CRC_FAIL;
    o.rnti_idx = '0;
    o.metric   = rr.found ? rr.metric : '0;
    o.payload  = rr.found ? A_MAX'(pbch_vec[pbch_vec_index(key)].mib) : '0;
    return o;
  endfunction

  task automatic check_record(input rec_t r);
    int       k;
    int       exp_a;
    string    code_text;
    string    payload_note;
    exp_t     e;
    outcome_t o;
    code_text = code_name(r.code);
    k = sb_key(r.carrier, r.ring_idx);
    if (!sb.exists(k)) begin
      fail($sformatf(
           "record for a descriptor never posted: ring %0d index %0d", r.carrier, r.ring_idx));
      return;
    end
    e = sb[k];
    if (e.retired) begin
      fail($sformatf("second record for ring %0d index %0d", r.carrier, r.ring_idx));
      return;
    end
    e.retired    = 1'b1;
    e.retired_at = now;
    e.ready_mark = ready_total;
    e.code       = result_e'(r.code);
    e.rec        = r;
    sb[k]        = e;
    rec_order.push_back(k);
    retired++;
    records_of[r.carrier]++;
    code_cnt[r.code]++;
    report.check(e.allowed[r.code], $sformatf(
                 "ring %0d index %0d: code %0h not allowed (set %h)",
                 r.carrier,
                 r.ring_idx,
                 r.code,
                 e.allowed
                 ), now);
    exp_a = (r.code == RES_MIB_FOUND) ? PBCH_A : e.a;
    if (r.list != ((r.code == RES_BUS_ERROR) ? 0 : e.list)) begin
      fail($sformatf(
           "ring %0d index %0d: LIST %0d in a %s record, descriptor LIST %0d",
           r.carrier,
           r.ring_idx,
           r.list,
           code_text,
           e.list
           ));
    end
    if (r.code == RES_BUS_ERROR) begin
      if ((r.cand_id != 0) || (r.slot != 0) || (r.a != 0)) fail("BUS_ERROR record not zeroed");
    end else if ((r.cand_id != e.cand) || (r.slot != e.slot) || (r.a != exp_a)) begin
      fail($sformatf(
           "ring %0d index %0d: fields %0d/%0d/%0d, expected %0d/%0d/%0d",
           r.carrier,
           r.ring_idx,
           r.cand_id,
           r.slot,
           r.a,
           e.cand,
           e.slot,
           exp_a
           ));
    end
    if (e.uci) begin
      check_uci_record(r, e);
    end else if (r.uci || r.two_segments || (r.pay_streams != 0) || r.pay_write) begin
      fail($sformatf(
           "ring %0d index %0d: UCI fields set in a %s record",
           r.carrier,
           r.ring_idx,
           e.pbch ? "PBCH" : "DCI"
           ));
    end
    if (e.uci) begin
      // checked above
    end else if ((e.pbch && DECODED[r.code]) || (!e.pbch && PBCH_DECODED[r.code]) ||
                 UCI_DECODED[r.code]) begin
      fail($sformatf(
           "ring %0d index %0d: code %s for a %s candidate",
           r.carrier,
           r.ring_idx,
           code_text,
           e.pbch ? "PBCH" : "DCI"
           ));
    end else if (DECODED[r.code] || PBCH_DECODED[r.code]) begin
      if (e.pbch) begin
        int unsigned key;
        pbch_vec_t   v;
        key = pbch_key_of(e.ctx, r.carrier, e.cce, e.list);
        o   = pbch_outcome(key);
        v   = pbch_vec[pbch_vec_index(key)];
        if ((v.cell_id != e.cell_id) || (v.lmax != e.lmax)) begin
          fail($sformatf("ring %0d index %0d: PBCH posted without its vector", r.carrier, r.ring_idx
               ));
        end
      end else begin
        o = rule_outcome(key_of(e.ctx, r.carrier, e.cce, e.al, e.a, e.list), e.mask, e.a);
      end
      payload_note = $sformatf(" (payload %h, expected %h)", r.payload, o.payload);
      if ((o.code != r.code) || (o.rnti_idx != r.rnti_idx) || (o.metric != r.metric) ||
          (o.payload != r.payload)) begin
        fail($sformatf(
             "ring %0d index %0d: decoded %s rnti %0d metric %0d, expected %s %0d %0d%s",
             r.carrier,
             r.ring_idx,
             code_text,
             r.rnti_idx,
             r.metric,
             o.code.name(),
             o.rnti_idx,
             o.metric,
             (o.payload != r.payload) ? payload_note : ""
             ));
      end
    end else if ((r.rnti_idx != 0) || (r.metric != 0) || (r.payload != 0)) begin
      fail($sformatf(
           "ring %0d index %0d: code %s carries result fields", r.carrier, r.ring_idx, code_text));
    end
  endtask

  // The count before an abort request includes the cycle after the ABORT write
  always @(posedge clk) begin
    if (!rst_n) begin
      rec.ready <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (ring.abort_req[c] && !ring.abort_pending[c]) abort_ready_base[c] = ready_total;
        for (int x = 0; x < NUM_CTX; x++) begin
          if (dut.cancel.expire_evt[x][c]) expire_ready_base[x][c] = ready_total;
        end
      end
      if (rec.ready) ready_total++;
      if (rec.valid && rec.ready) check_record(rec.rec);
      rec.ready <= (rec_grant > 0) || (!rec_block && ($urandom_range(99) < p_rec_ready));
      if (rec_grant > 0) rec_grant--;
    end
  end

  task automatic wait_retired(input int count, input string what);
    longint start;
    start = now;
    while ((retired < count) && (now - start < TIMEOUT)) @(posedge clk);
    if (retired < count)
      fail($sformatf("%s: %0d of %0d records after %0d cycles", what, retired, count, TIMEOUT));
  endtask

  `include "tb_sched_axi.svh"
  `include "tb_sched_cores.svh"
  `include "tb_sched_tests.svh"
  `include "tb_sched_uci.svh"
  `include "tb_sched_list.svh"

endmodule
