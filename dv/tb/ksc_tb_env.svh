// ----------------------------------------------------------------------------
// ksc_tb_env.svh : test environment, slots, regions and candidates
// ----------------------------------------------------------------------------

typedef struct {
  int             carrier;
  int             cce;
  ksc_model_frame frame;
} placement_t;

class ksc_tb_env;

  // ==========================================================================
  // Components
  // ==========================================================================

  virtual ksc_tb_sys_if sys;
  ksc_tb_apb            apb;
  ksc_tb_mem            mem;
  ksc_tb_demap          demap;
  ksc_tb_sb             sb;
  ksc_tb_host           host;
  ksc_tb_sb_beats       beats;
  ksc_tb_sb_apb         apb_watch;

  int                   num_cores;
  bit                   pbch_en;
  bit                   gate_en;
  string                test;
  int                   seed;
  longint unsigned      timeout;
  int                   next_cand_id = 'h100;
  int                   next_slot = 1;
  int                   ring_log = 6;
  int                   res_log = 8;
  int                   default_deadline;
  int                   noise_level = 6;
  int                   resets;
  bit [39:0]            pay_base = 40'h45_6700_0000;
  bit                   uci;
  int                   list_default;

  function new(virtual ksc_tb_sys_if sys, virtual ksc_tb_apb_if apb_vif, virtual ksc_tb_axi_if axi_vif,
               virtual ksc_tb_axis_if axis_vif, int num_cores, bit pbch_en, bit gate_en);
    this.sys       = sys;
    this.num_cores = num_cores;
    this.pbch_en   = pbch_en;
    this.gate_en   = gate_en;
    apb            = new(apb_vif, sys);
    mem            = new(axi_vif, sys);
    demap          = new(axis_vif, sys);
    sb             = new(sys, num_cores, pbch_en, gate_en);
    host           = new(sys, apb, mem, sb);
    beats          = new(sb);
    apb_watch      = new(sb);
    apb.listener   = apb_watch;
    mem.listener   = sb;
    sb.mem         = mem;
    demap.listener = beats;
    default_deadline = arg_int("DEADLINE", 400000);
    list_default     = arg_int("LIST", 0);
    ksc_tb_log::sys = sys;
  endfunction

  // ==========================================================================
  // Reset and set-up
  // ==========================================================================

  function void set_bus_knobs();
    mem.ar_ready_pct = arg_int("AR_READY", 70);
    mem.aw_ready_pct = arg_int("AW_READY", 70);
    mem.w_ready_pct  = arg_int("W_READY", 70);
    mem.r_gap_pct    = arg_int("R_GAP", 10);
    mem.rd_lat_min   = arg_int("RD_LAT_MIN", 2);
    mem.rd_lat_max   = arg_int("RD_LAT_MAX", 40);
    mem.wr_lat_min   = arg_int("WR_LAT_MIN", 1);
    mem.wr_lat_max   = arg_int("WR_LAT_MAX", 20);
    mem.interleave   = arg_int("AXI_INTERLEAVE", 0);
    demap.gapless    = arg_int("DEMAP_GAPLESS", 0);
    if (arg_int("CANCEL_CHECK", 0)) sb.cancel_check = 1;
  endfunction

  task start_models();
    apb.idle();
    sys.rst_n = 0;
    mem.run();
    demap.run();
    set_bus_knobs();
    fork
      watchdog();
      writer_monitor();
    join_none
  endtask

  // Cycles in which the result writer can accept a record, as far as the ports show it: the
  // ring has room for the next record, fewer than 4 writes are outstanding and neither AW nor
  // W waits for its ready. Cycles that the ports cannot decide are not counted.
  task writer_monitor();
    int aw_count = 0;
    forever begin
      @(posedge sys.clk);

      // irq, for the close cycles of the contexts
      if (sys.rst_n) sb.irq_sample(sys.cycle, sys.irq);

      if (!sys.rst_n) begin
        aw_count = 0;
        if (sb.cancel_check) sb.writer_cycle(sys.cycle, 0);
        continue;
      end
      if (sb.cancel_check) begin
        bit full  = (sb.res_log == 0) || (((aw_count - sb.res_cons_value) & 16'hFFFF) >= (1 << sb.res_log));
        bit stall = (mem.vif.awvalid && !mem.vif.awready) || (mem.vif.wvalid && !mem.vif.wready);
        sb.writer_cycle(sys.cycle, !full && !stall && mem.wr_outstanding < 4);
      end
      if (mem.vif.awvalid && mem.vif.awready && !sb.is_payload(mem.vif.awaddr)) aw_count++;
    end
  endtask

  task watchdog();
    forever begin
      @(posedge sys.clk);
      if (sys.cycle > timeout) begin
        ksc_tb_log::info(sb.summary());
        ksc_tb_log::info($sformatf("unretired descriptors %0d, host consumed %0d of %0d records", sb.unretired(),
                                   host.res_cons, sb.next_seq));
        $fatal(1, "TEST FAILED: %s hung, watchdog at %0d cycles", test, timeout);
      end
    end
  endtask

  // Reset of the block with its bus partners. With apb_now, an APB read of ID is set up
  // in the cycle reset rises so that its access phase is the first cycle after reset.
  task reset(int cycles = 8, bit apb_now = 0);
    bit [31:0] value;
    bit        slverr;
    demap.stop();
    host.stop();
    @(posedge sys.clk);
    sys.rst_n <= 0;
    repeat (cycles) @(posedge sys.clk);
    sb.reset();
    host.reset();
    sys.rst_n <= 1;
    resets++;
    if (apb_now) begin
      apb.access(0, A_ID, 0, value, slverr, 1);
      ksc_tb_log::check(value == ID_VALUE && !slverr,
                        $sformatf("ID read in the first cycle after reset returned %h, PSLVERR %0d", value, slverr));
      sb.cg_event.sample(3);
    end
  endtask

  function bit [39:0] ring_base(int c);
    return 40'h12_3450_0000 + 40'(c) * 40'h1_0000;
  endfunction

  task setup(int ring_log_size = -1, int res_log_size = -1, int coal_count = 1, int coal_timer = 0);
    if (ring_log_size > 0) ring_log = ring_log_size;
    if (res_log_size > 0) res_log = res_log_size;
    for (int c = 0; c < 8; c++) host.setup_ring(c, ring_base(c), ring_log);
    host.setup_results(40'h34_5678_0000, res_log, coal_count, coal_timer);
    if (uci) host.setup_payload(pay_base);
    host.enable();
    host.start();
  endtask

  // ==========================================================================
  // Slots and regions
  // ==========================================================================

  // Regions of 64 CCEs in carrier order, filler noise, early termination on, gate off
  function ksc_tb_ctx new_ctx(int slot = -1);
    ksc_tb_ctx ctx = new;
    ctx.slot    = (slot < 0) ? next_slot : slot;
    next_slot   = ctx.slot + 1;
    ctx.et_en   = arg_int("ET", 1);
    ctx.gate_en = arg_int("GATE", 0);
    for (int c = 0; c < 8; c++) begin
      ctx.region_base[c] = 16 * c;
      ctx.region_size[c] = 64;
      ctx.deadline[c]    = default_deadline;
    end
    foreach (ctx.rnti[r]) ctx.rnti[r] = 0;
    return ctx;
  endfunction

  // Allocates region contents once the sizes are final
  function void alloc(ksc_tb_ctx ctx);
    for (int c = 0; c < 8; c++) begin
      ctx.alloc_region(c);
      fill_noise(ctx, c);
    end
  endfunction

  function void fill_noise(ksc_tb_ctx ctx, int c);
    for (int i = 0; i < ctx.llr[c].size(); i++) ctx.llr[c][i] = rand_range(-noise_level, noise_level);
  endfunction

  function void place(ksc_tb_ctx ctx, int c, int cce, ksc_model_frame frame);
    int first = LLRS_PER_CCE * cce;
    if (first + frame.e > ctx.llr[c].size()) begin
      ksc_tb_log::error($sformatf("frame of AL %0d does not fit carrier %0d at CCE %0d", frame.al, c, cce));
      return;
    end
    foreach (frame.llr[m]) ctx.llr[c][first+m] = frame.llr[m];
  endfunction

  // RNTI table index of a value, taking a free entry for a new one
  function int rnti_index(ksc_tb_ctx ctx, bit [15:0] rnti);
    for (int r = 0; r < 16; r++) if (ctx.rnti[r] == rnti && rnti != 0) return r;
    for (int r = 0; r < 16; r++) begin
      if (ctx.rnti[r] == 0) begin
        ctx.rnti[r] = rnti;
        return r;
      end
    end
    ksc_tb_log::error("RNTI table full");
    return 0;
  endfunction

  // Fills empty RNTI entries with distinct values
  function void fill_rnti(ksc_tb_ctx ctx);
    for (int r = 0; r < 16; r++) begin
      while (ctx.rnti[r] == 0) begin
        bit [15:0] value = 16'(rand_range(1, 16'hFFEF));
        bit        used = 0;
        foreach (ctx.rnti[q]) if (ctx.rnti[q] == value) used = 1;
        if (!used) ctx.rnti[r] = value;
      end
    end
  endfunction

  // Packs frames into the regions of the given carriers, each at a CCE that is a
  // multiple of its aggregation level
  function void pack_frames(ksc_tb_ctx ctx, ksc_model_frame frames[$], int carriers[$], ref placement_t placed[$]);
    int turn = 0;
    foreach (frames[i]) begin
      bit done = 0;
      for (int tries = 0; tries < carriers.size() && !done; tries++) begin
        int c   = carriers[(turn + tries) % carriers.size()];
        int al  = frames[i].al;
        int cce = ((ctx.pack_cce[c] + al - 1) / al) * al;
        if (cce + al <= ctx.region_size[c]) begin
          placement_t p;
          p.carrier = c;
          p.cce     = cce;
          p.frame   = frames[i];
          place(ctx, c, cce, frames[i]);
          placed.push_back(p);
          ctx.pack_cce[c] = cce + al;
          done = 1;
          turn = (turn + tries + 1) % carriers.size();
        end
      end
      if (!done) ksc_tb_log::error($sformatf("no room for frame %0d of AL %0d", frames[i].index, frames[i].al));
    end
  endfunction

  task commit(ksc_tb_ctx ctx, bit expect_reject = 0);
    fill_rnti(ctx);
    host.commit(ctx, expect_reject);
    ksc_tb_log::info($sformatf("slot %0d committed to context %0d", ctx.slot, ctx.hw_index));
  endtask

  function ksc_tb_packet packet(ksc_tb_ctx ctx, int c, int start_delay = 0);
    int           rows = ctx.rows(c);
    ksc_tb_packet p    = new(c, ctx.slot, rows);
    for (int r = 0; r < rows; r++) begin
      for (int lane = 0; lane < 16; lane++) begin
        int index = 16 * r + lane;
        int value = (index < ctx.llr[c].size()) ? ctx.llr[c][index] : rand_range(-31, 31);
        p.beats[r][8*lane+:8] = 8'(value);
      end
    end
    p.start_cycle = sys.cycle + longint'(start_delay);
    p.gap_pct     = arg_int("STREAM_GAP", 10);
    return p;
  endfunction

  function void stream(ksc_tb_ctx ctx, int c, int start_delay = 0);
    if (ctx.region_size[c] != 0) demap.send(packet(ctx, c, start_delay));
  endfunction

  function void stream_all(ksc_tb_ctx ctx, int start_delay = 0);
    for (int c = 0; c < 8; c++) stream(ctx, c, start_delay);
  endfunction

  // ==========================================================================
  // Candidates
  // ==========================================================================

  function ksc_tb_cand make_cand(ksc_tb_ctx ctx, int c, int cce, int al_log, int a, bit [15:0] mask,
                                 ksc_model_frame frame = null);
    ksc_tb_cand cand = new;
    ksc_tb_desc d    = new;
    d.cand_id    = 32'(next_cand_id++);
    d.slot       = ctx.slot;
    d.carrier    = c;
    d.dtype      = 0;
    d.a          = a;
    d.al_log     = al_log;
    d.cce        = cce;
    d.mask       = mask;
    d.list       = list_default;
    cand.desc    = d;
    cand.carrier = c;
    cand.frame   = frame;
    return cand;
  endfunction

  // PBCH descriptor at an offset in units of 108 LLRs. A, AL and RNTI_MASK have no meaning for
  // PBCH, so they are often random.
  function ksc_tb_cand make_pbch(ksc_tb_ctx ctx, int c, int offset, ksc_tb_mib_frame frame, int lmax);
    ksc_tb_cand cand = make_cand(ctx, c, offset, 3, 32, 16'h0001, frame);
    cand.desc.dtype   = 1;
    cand.desc.cell_id = (frame == null) ? rand_range(0, 1007) : frame.cell_id;
    cand.desc.lmax    = lmax;
    if (chance(40)) cand.desc.a = rand_range(0, 255);
    if (chance(40)) cand.desc.al_log = rand_range(0, 7);
    if (chance(40)) cand.desc.mask = 16'(rand_range(0, 65535));
    return cand;
  endfunction

  // UCI descriptor at a row offset of the carrier region
  function ksc_tb_cand make_uci(ksc_tb_ctx ctx, int c, int row, int a, int e_uci);
    ksc_tb_cand cand = make_cand(ctx, c, 0, 0, a, 16'h0000);
    cand.desc.dtype = 2;
    cand.desc.row   = row;
    cand.desc.e_uci = e_uci;
    cand.uci        = new(a, e_uci);
    return cand;
  endfunction

  // Draws a UCI's payload and soft bits and places them at its row offset
  function void place_uci(ksc_tb_ctx ctx, ksc_tb_cand cand, ksc_model_rng rng, real es_n0_db);
    real unquantized[];
    int  first = 16 * cand.desc.row;
    cand.uci.draw(rng, es_n0_db, unquantized);
    cand.uci_sent = 1;
    if (first + cand.desc.e_uci > ctx.llr[cand.carrier].size()) begin
      ksc_tb_log::error($sformatf("UCI does not fit its region: %s", cand.describe()));
      return;
    end
    foreach (cand.uci.llr[m]) ctx.llr[cand.carrier][first+m] = cand.uci.llr[m];
  endfunction

  // Mask with the frame's RNTI and extra other entries
  function bit [15:0] mask_for(ksc_tb_ctx ctx, bit [15:0] rnti, int extra = 3);
    bit [15:0] mask = 0;
    mask[rnti_index(ctx, rnti)] = 1;
    while ($countones(mask) < extra + 1) mask[$urandom_range(15, 0)] = 1;
    return mask;
  endfunction

  static function int log2(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  task post(ksc_tb_cand cand);
    host.post(cand);
  endtask

  // One matching candidate per placed frame, made before the commit so that the
  // RNTI table holds the frames' RNTIs
  function void make_placed(ksc_tb_ctx ctx, placement_t placed[$], ref ksc_tb_cand cands[$], input int extra = 3);
    foreach (placed[i]) begin
      ksc_model_frame frame = placed[i].frame;
      bit [15:0] mask = 0;
      if (frame.kind == "dci") mask = mask_for(ctx, frame.rnti, extra);
      else while ($countones(mask) < extra + 1) mask[$urandom_range(15, 0)] = 1;
      cands.push_back(make_cand(ctx, placed[i].carrier, placed[i].cce, log2(frame.al), frame.a, mask, frame));
    end
  endfunction

  task post_list(ksc_tb_cand cands[$], bit publish = 1);
    foreach (cands[i]) post(cands[i]);
    if (publish) publish_all();
  endtask

  task publish_all();
    for (int c = 0; c < 8; c++) if (host.published[c] != host.prod[c]) host.publish(c);
  endtask

  // ==========================================================================
  // Frames
  // ==========================================================================

  // Reads a generated frame set, generating it into the build folder first if needed
  function void frames(string set_name, int count, ref ksc_model_frame result[$]);
    string path = frame_file(set_name, count);
    result.delete();
    ksc_model_frame_file::read(path, result);
    if (result.size() != count) $fatal(1, "ksc_tb: %s holds %0d frames, expected %0d", path, result.size(), count);
  endfunction

  function void mib_frames(string set_name, int count, ref ksc_tb_mib_frame result[$]);
    string path = frame_file(set_name, count);
    result.delete();
    ksc_tb_mib_file::read(path, result);
    if (result.size() != count) $fatal(1, "ksc_tb: %s holds %0d frames, expected %0d", path, result.size(), count);
  endfunction

  // The demapper model's scale (LLR units per unit of received amplitude) is that of the frame
  // sets, 8 unless +LLR_SCALE names another.
  function string frame_file(string set_name, int count);
    string dir   = arg_str("STIM_DIR", "build/tb/stim");
    int    scale = arg_int("LLR_SCALE", 8);
    string tag   = (scale == 8) ? "" : $sformatf("_s%0d", scale);
    string path  = $sformatf("%s/%s_%0d%s.txt", dir, set_name, count, tag);
    int    fd    = $fopen(path, "r");
    if (fd == 0) begin
      // written under a temporary name first, because tests running in parallel may
      // generate the same set
      string command = $sformatf("%s dv/stim/gen_frames.py --set %s --count %0d --scale %0d --out %s.$$ && mv %s.$$ %s",
                                 arg_str("PYTHON", "python3"), set_name, count, scale, path, path, path);
      ksc_tb_log::info(command);
      void'($system({"mkdir -p ", dir}));
      void'($system(command));
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "ksc_tb: cannot generate %s", path);
    end
    $fclose(fd);
    return path;
  endfunction

  // ==========================================================================
  // Completion
  // ==========================================================================

  function bit drained();
    for (int c = 0; c < 8; c++) if (host.published[c] != host.prod[c]) return 0;
    return sb.unretired() == 0 && host.res_cons == sb.next_seq && mem.idle();
  endfunction

  task wait_drained(string what = "all records");
    while (!drained()) begin
      publish_all();
      repeat (64) @(posedge sys.clk);
      host.consume_request = 1;
    end
    ksc_tb_log::info($sformatf("%s written: %s", what, sb.summary()));
  endtask

  task wait_cycles(int count);
    repeat (count) @(posedge sys.clk);
  endtask

  task wait_until_cycle(longint unsigned cycle);
    while (sys.cycle < cycle) @(posedge sys.clk);
  endtask

  // Waits for a free slot context
  task wait_free_ctx();
    while (sb.free_hw_index() < 0) begin
      repeat (256) @(posedge sys.clk);
      host.consume_request = 1;
    end
  endtask

  // Waits for every open context to close, which takes all deadlines
  task wait_closed();
    bit open;
    do begin
      open = 0;
      foreach (sb.ctxs[i]) if (!sb.ctxs[i].closed) open = 1;
      if (open) begin
        repeat (256) @(posedge sys.clk);
        host.consume_request = 1;
      end
    end while (open);
  endtask

  // End checks shared by every test
  task finish(bit check_counters = 1);
    bit [31:0]       value;
    longint unsigned limit;
    ksc_tb_log::info($sformatf("test %s end checks", test));
    wait_drained();
    repeat (32) @(posedge sys.clk);

    // records held for a close that the host has not seen yet
    limit = sys.cycle + 200000;
    while (sb.held_records.size() != 0 && sys.cycle < limit) begin
      repeat (64) @(posedge sys.clk);
      apb.read(A_SLOT_DONE, value);
    end
    sb.final_checks();
    sb.cancel_report();
    for (int c = 0; c < 8; c++) begin
      host.read_cons(c);
      ksc_tb_log::check(host.cons_seen[c] == host.prod[c],
                        $sformatf("RING_CONS of ring %0d is %0d, expected %0d", c, host.cons_seen[c], host.prod[c]));
    end
    apb.read(A_STATUS, value);
    ksc_tb_log::check(value[0] == 1, $sformatf("STATUS.IDLE is 0 after every record was written (%h)", value));
    apb.read(A_ERR_STATUS, value);
    host.err_seen |= value[ERR_BITS-1:0];
    if ((host.err_seen & ~sb.err_optional) != (sb.err_expected & ~sb.err_optional)) begin
      ksc_tb_log::error($sformatf("ERR_STATUS bits seen %b, expected %b", host.err_seen, sb.err_expected));
    end
    ksc_tb_log::check(host.lost == sb.next_seq - sb.cnt_record_ok,
                      $sformatf("host detected %0d lost records, %0d writes failed", host.lost,
                                sb.next_seq - sb.cnt_record_ok));
    if (check_counters) begin
      check_counter(0, sb.cnt_desc, "CNT_DESC");
      check_counter(2, sb.cnt_record_ok, "CNT_RECORD");
      check_counter(3, sb.cnt_dci, "CNT_DCI");
      check_counter(6, sb.cnt_errcode, "CNT_ERRCODE");
      check_counter(7, sb.cnt_dropped, "CNT_DROPPED");
    end
    if (sb.records == 0) ksc_tb_log::error("the test checked no record");
    ksc_tb_log::info(sb.summary());
    ksc_tb_log::info($sformatf("bus: %0d read bursts (%0d error beats, up to %0d outstanding), %0d record writes (%0d errors), %0d host ring waits",
                               mem.rd_bursts, mem.rd_errors, mem.max_rd_outstanding, mem.wr_bursts, mem.wr_errors,
                               host.reuse_waits));
  endtask

  task check_counter(int index, int expected, string name);
    bit [31:0] value;
    apb.read(A_CNT + 12'(4 * index), value);
    ksc_tb_log::check(value == 32'(expected), $sformatf("%s is %0d, expected %0d", name, value, expected));
  endtask
endclass
