// ----------------------------------------------------------------------------
// ksc_core_unit_tb.sv : frame-file testbench of one decoder core
// ----------------------------------------------------------------------------

module ksc_core_unit_tb;
  import ksc_pkg::*;

  localparam int MAX_FRAMES = 512;
  localparam int OVERHEAD_BASE = 10;
  localparam int OVERHEAD_MAX = 40;
  // The longest wait for one result: frame load, a decode of up to 650 cycles, a result held for
  // up to 300 cycles and the previous frame's hand-off
  localparam int RESULT_WAIT_MAX = 2000;
  // A complete buffer of a cancelled group leaves within one cycle in the core, seen here up to
  // three cycles after the later of the cancel and the frame's last write
  localparam int DROP_LATENCY_MAX = 3;

  // ==========================================================================
  // Clock, reset and design under test
  // ==========================================================================

  logic   clk;
  logic   rst_n = 1'b0;
  longint clock_cycle;

  ksc_unit_clock #(
      .HALF_PERIOD(1),
      .MAX_CYCLES (1_000_000)
  ) u_clock (
      .clk  (clk),
      .cycle(clock_cycle)
  );

  ksc_chan_if chan ();
  ksc_code_if code ();
  ksc_ctx_if ctx ();
  ksc_dec_if dec ();
  ksc_pay_if pay ();

  assign pay.ready = 1'b1;

  ksc_core #(
      .CORE_ID(0),
      .GATE_EN(1'b1)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .chan (chan),
      .code (code),
      .ctx  (ctx),
      .dec  (dec),
      .pay  (pay)
  );

  // ==========================================================================
  // Frames
  // ==========================================================================

  typedef struct {
    int                     n_log;
    int                     a;
    int                     k;
    int                     dtype;
    logic [NUM_RNTI-1:0]    rnti_mask;
    logic [CRC_W-1:0]       crc_seed;
    logic [GROUP_W-1:0]     group;
    int                     et_en;
    int                     rnti_idx;
    int                     info_words;
    int                     gate_en;
    int                     gate_al_log;
    int                     gate_base;
    int                     gate_slope;
    int                     gate_curve;
    int                     gate_origin;
    logic [15:0]            rnti[NUM_RNTI];
    logic [CODE_DATA_W-1:0] frozen[CODE_FROZEN_WORDS];
    logic [CODE_DATA_W-1:0] info[INFO_WORDS];
    logic [LLR_W-1:0]       llr[N_MAX];
    int                     ctx;
    int                     exp_status;
    int                     exp_cycles;
    logic                   exp_found[NUM_RNTI];
    int                     exp_path[NUM_RNTI];
    int                     exp_metric[NUM_RNTI];
    logic [A_MAX-1:0]       exp_payload[NUM_RNTI];
  } frame_t;

  frame_t frames             [MAX_FRAMES];
  longint cancel_at          [MAX_FRAMES];
  longint release_at         [MAX_FRAMES];
  bit     cancel_running     [MAX_FRAMES];
  int     mode_of            [MAX_FRAMES];
  longint sent_at            [MAX_FRAMES];
  bit     taken              [MAX_FRAMES];
  bit     dropped            [MAX_FRAMES];
  int     next_taken;
  int     last_started;
  bit     result_seen        [MAX_FRAMES];
  int     drops;
  int     busy_drops;
  int     drop_busy_min;
  int     drop_latency_max;
  int     buffered_pct;
  longint cycle;
  int     cancel_pct;
  int     cancel_latency_max;
  int     cancel_bound;

  always @(posedge clk) cycle <= cycle + 1;
  int frame_count;
  int gap_pct;
  int res_hold_pct;

  task automatic read_frames(input string path);
    int    fd;
    int    count;
    int    bit_value;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", count));
    for (int f = 0; f < count; f++) begin
      frame_t fr;
      void'($fscanf(
          fd,
          "%s %d %d %d %d %h %h %h %d %d %d %d %d %d",
          tag,
          fr.n_log,
          fr.a,
          fr.k,
          fr.dtype,
          fr.rnti_mask,
          fr.crc_seed,
          fr.group,
          fr.ctx,
          fr.et_en,
          fr.rnti_idx,
          fr.info_words,
          fr.exp_status,
          fr.exp_cycles
      ));
      if (tag != "frame") $fatal(1, "frame %0d: bad header tag %s", f, tag);
      fr.ctx         = f % NUM_CTX;
      fr.gate_en     = 0;
      fr.gate_al_log = 0;
      fr.gate_base   = 0;
      fr.gate_slope  = 0;
      fr.gate_curve  = 0;
      fr.gate_origin = 0;
      void'($fscanf(fd, "%s", tag));
      if (tag == "gate") begin
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d",
            fr.gate_en,
            fr.gate_al_log,
            fr.gate_base,
            fr.gate_slope,
            fr.gate_curve,
            fr.gate_origin
        ));
        void'($fscanf(fd, "%s", tag));
      end
      if (tag != "rnti") $fatal(1, "frame %0d: bad rnti tag %s", f, tag);
      for (int r = 0; r < NUM_RNTI; r++) void'($fscanf(fd, "%h", fr.rnti[r]));
      void'($fscanf(fd, "%s", tag));
      for (int w = 0; w < N_DCI_MAX / CODE_DATA_W; w++) void'($fscanf(fd, "%h", fr.frozen[w]));
      void'($fscanf(fd, "%s", tag));
      for (int w = 0; w < fr.info_words; w++) void'($fscanf(fd, "%h", fr.info[w]));
      void'($fscanf(fd, "%s", tag));
      if (tag != "llr") $fatal(1, "frame %0d: bad llr tag %s", f, tag);
      for (int i = 0; i < (1 << fr.n_log); i++) void'($fscanf(fd, "%h", fr.llr[i]));
      for (int r = 0; r < NUM_RNTI; r++) begin
        int found;
        void'($fscanf(
            fd, "%s %d %d %d %h", tag, found, fr.exp_path[r], fr.exp_metric[r], fr.exp_payload[r]
        ));
        if (tag != "r") $fatal(1, "frame %0d: bad result tag %s", f, tag);
        fr.exp_found[r] = found[0];
      end
      frames[f] = fr;
    end
    frame_count = count;
    $fclose(fd);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Code and channel writes of one frame, interleaved at random with random gaps
  task automatic send_frame(input frame_t fr);
    code_param_t                   param;
    int                            code_total;
    int                            chan_total;
    int                            code_sent;
    int                            chan_sent;
    int                            frozen_words;
    logic        [CODE_DATA_W-1:0] code_words   [64];
    code_kind_e                    code_kinds   [64];
    logic        [            7:0] code_addrs   [64];

    param           = '0;
    param.group     = fr.group;
    param.dtype     = 2'(fr.dtype);
    param.ctx       = CTX_W'(fr.ctx);
    param.n_log     = N_LOG_W'(fr.n_log);
    param.k         = K_W'(fr.k);
    param.a         = A_W'(fr.a);
    param.al_log    = AL_LOG_W'(fr.gate_al_log);
    param.rnti_mask = fr.rnti_mask;
    param.crc_seed  = fr.crc_seed;
    param.list16    = 1'b0;

    for (int r = 0; r < NUM_RNTI; r++) ctx.cfg[fr.ctx].rnti[r] = fr.rnti[r];
    ctx.cfg[fr.ctx].et_en   = fr.et_en[0];
    ctx.cfg[fr.ctx].gate_en = fr.gate_en[0];
    // The other levels get threshold 0, which would end the decode at its first boundary with a
    // metric if the core took the wrong set.
    for (int a = 0; a < GATE_AL_NUM; a++) ctx.cfg[fr.ctx].gate_al[a] = '0;
    ctx.cfg[fr.ctx].gate_al[fr.gate_al_log].base = GATE_BASE_W'(fr.gate_base);
    ctx.cfg[fr.ctx].gate_al[fr.gate_al_log].slope = GATE_AL_SLOPE_W'(fr.gate_slope);
    ctx.cfg[fr.ctx].gate_al[fr.gate_al_log].curve = GATE_CURVE_W'(fr.gate_curve);
    ctx.cfg[fr.ctx].gate_al[fr.gate_al_log].origin = GATE_ORIGIN_W'(fr.gate_origin);
    frozen_words = ((1 << fr.n_log) + CODE_DATA_W - 1) / CODE_DATA_W;
    code_total = 0;
    code_words[code_total] = CODE_DATA_W'(param);
    code_kinds[code_total] = CODE_PARAM;
    code_addrs[code_total] = '0;
    code_total++;
    for (int w = 0; w < frozen_words; w++) begin
      code_words[code_total] = fr.frozen[w];
      code_kinds[code_total] = CODE_FROZEN;
      code_addrs[code_total] = 8'(w);
      code_total++;
    end
    for (int w = 0; w < fr.info_words; w++) begin
      code_words[code_total] = fr.info[w];
      code_kinds[code_total] = CODE_INFO;
      code_addrs[code_total] = 8'(w);
      code_total++;
    end
    chan_total = (1 << fr.n_log) / CHAN_ROW_LLRS;
    code_sent  = 0;
    chan_sent  = 0;

    while ((code_sent < code_total) || (chan_sent < chan_total)) begin
      code.valid <= 1'b0;
      chan.valid <= 1'b0;
      if ((code_sent < code_total) && ($urandom_range(99) >= gap_pct)) begin
        code.valid <= 1'b1;
        code.core  <= '0;
        code.kind  <= code_kinds[code_sent];
        code.addr  <= code_addrs[code_sent];
        code.data  <= code_words[code_sent];
        code.last  <= code_sent == code_total - 1;
        code_sent++;
      end
      if ((chan_sent < chan_total) && ($urandom_range(99) >= gap_pct)) begin
        chan.valid <= 1'b1;
        chan.core  <= '0;
        chan.row   <= CHAN_ROW_W'(chan_sent);
        for (int i = 0; i < CHAN_ROW_LLRS; i++) chan.data[i] <= fr.llr[CHAN_ROW_LLRS*chan_sent+i];
        chan.last <= chan_sent == chan_total - 1;
        chan_sent++;
      end
      @(posedge clk);
    end
    code.valid <= 1'b0;
    chan.valid <= 1'b0;
  endtask

  // ==========================================================================
  // Checking
  // ==========================================================================

  int errors;
  int checked;
  int total_cycles;
  int started;

  int overhead_max;

  // ==========================================================================
  // Input buffer
  // ==========================================================================

  // Frames leave the input buffer in order, each by a start or, when cancelled, by a drop
  always @(posedge clk) begin
    if (rst_n && (dec.start || dec.drop)) begin
      if (dec.start && dec.drop) begin
        $error("start and drop in one cycle");
        errors++;
      end
      if (next_taken >= frame_count) begin
        $error("buffer taken with no frame sent");
        errors++;
      end else begin
        int f;
        f = next_taken;
        if (dec.start_group != frames[f].group) begin
          $error("frame %0d: group %0d left the buffer, expected %0d", f, dec.start_group,
                 frames[f].group);
          errors++;
        end
        if (dec.drop) begin
          longint from;
          from = (cancel_at[f] > sent_at[f]) ? cancel_at[f] : sent_at[f];
          if (cancel_at[f] < 0) begin
            $error("frame %0d: dropped without a cancel", f);
            errors++;
          end else if (int'(cycle - from) > DROP_LATENCY_MAX) begin
            $error("frame %0d: dropped %0d cycles after its cancel and last write, bound %0d", f,
                   cycle - from, DROP_LATENCY_MAX);
            errors++;
          end
          if (int'(cycle - from) > drop_latency_max) drop_latency_max = int'(cycle - from);
          if (dec.busy) busy_drops++;
          drops++;
          dropped[f] = 1'b1;
          dec.cancel[frames[f].group] <= 1'b0;
          if (dec.busy && (last_started >= 0) && !result_seen[last_started]) begin
            $display(
                "frame %0d dropped %0d cycles after its cancel and last write, while frame %0d (N = %0d) decodes",
                f, cycle - from, last_started, 1 << frames[last_started].n_log);
          end else begin
            $display("frame %0d dropped %0d cycles after its cancel and last write%s", f,
                     cycle - from, dec.busy ? ", behind a held result" : "");
          end
        end
        if (dec.start) last_started = f;
        taken[f] = 1'b1;
        next_taken++;
      end
    end
  end

  task automatic check_cancelled(input frame_t fr, input int index);
    checked++;
    if (cancel_running[index] && (int'(cycle - cancel_at[index]) > cancel_latency_max) && (res_hold_pct == 0)) begin
      cancel_latency_max = int'(cycle - cancel_at[index]);
    end
    // Bound of the cancel latency, counted from the later of the cancel and the release of the
    // previous result
    if (cancel_running[index] && (cancel_bound > 0)) begin
      longint from;
      from = cancel_at[index];
      if ((index > 0) && (release_at[index-1] > from)) from = release_at[index-1];
      if (int'(cycle - from) > cancel_bound) begin
        $error("frame %0d: cancel to result took %0d cycles, bound %0d", index, cycle - from,
               cancel_bound);
        errors++;
      end
    end
    if ((dec.res_group != fr.group) || (dec.res_status != DEC_CANCELLED)) begin
      $error("frame %0d: cancelled, seen group %0d status %0d", index, dec.res_group,
             dec.res_status);
      errors++;
    end
    for (int r = 0; r < NUM_RNTI; r++) begin
      if (dec.res_rnti[r].found) begin
        $error("frame %0d: cancelled, RNTI %0d found", index, r);
        errors++;
      end
    end
    $display("frame %0d cancelled %0d cycles before the result", index, cycle - cancel_at[index]);
  endtask

  task automatic check_result(input frame_t fr, input int index);
    int bad;
    bad = 0;
    checked++;
    total_cycles += int'(dec.res_cycles);
    if (int'(dec.res_cycles) - fr.exp_cycles > overhead_max)
      overhead_max = int'(dec.res_cycles) - fr.exp_cycles;

    // Fixed overhead of a completed walk, and its bound for a stopped one, when no result waits
    if ((res_hold_pct == 0) && (fr.exp_status == int'(DEC_DONE)) &&
        (int'(dec.res_cycles) - fr.exp_cycles != fr.n_log + OVERHEAD_BASE)) begin
      $error("frame %0d: %0d cycles, expected the walk's %0d plus %0d", index, dec.res_cycles,
             fr.exp_cycles, fr.n_log + OVERHEAD_BASE);
      bad++;
    end
    if ((res_hold_pct == 0) && (int'(dec.res_cycles) - fr.exp_cycles > OVERHEAD_MAX)) begin
      $error("frame %0d: %0d cycles, more than %0d above the walk's %0d", index, dec.res_cycles,
             OVERHEAD_MAX, fr.exp_cycles);
      bad++;
    end

    if (dec.res_group != fr.group) begin
      $error("frame %0d: group %0d, expected %0d", index, dec.res_group, fr.group);
      bad++;
    end
    if (dec.res_list16 !== 1'b0) begin
      $error("frame %0d: res_list16 %b, the frame files hold L = 8 decodes", index, dec.res_list16);
      bad++;
    end
    if (int'(dec.res_status) != fr.exp_status) begin
      $error("frame %0d: status %0d, expected %0d", index, dec.res_status, fr.exp_status);
      bad++;
    end
    for (int r = 0; r < NUM_RNTI; r++) begin
      rnti_result_t seen;
      seen = dec.res_rnti[r];
      if (seen.found != fr.exp_found[r]) begin
        $error("frame %0d: RNTI %0d found %0d, expected %0d", index, r, seen.found,
               fr.exp_found[r]);
        bad++;
      end else if (seen.found && ((int'(seen.path) != fr.exp_path[r]) || (int'(seen.metric) != fr.exp_metric[r]))) begin
        $error("frame %0d: RNTI %0d path %0d metric %0d, expected path %0d metric %0d", index, r,
               seen.path, seen.metric, fr.exp_path[r], fr.exp_metric[r]);
        bad++;
      end else if (seen.found && (dec.res_payload[seen.path] != fr.exp_payload[r])) begin
        $error("frame %0d: RNTI %0d payload %h, expected %h", index, r, dec.res_payload[seen.path],
               fr.exp_payload[r]);
        bad++;
      end
    end
    if (bad != 0) errors++;
    $display("frame %0d N=%0d A=%0d status %0d cycles %0d (walk %0d)%s", index, 1 << fr.n_log,
             fr.a, dec.res_status, dec.res_cycles, fr.exp_cycles, (bad != 0) ? " MISMATCH" : "");
  endtask

  initial begin
    string path;
    int    seed;
    if (!$value$plusargs("frames=%s", path)) $fatal(1, "+frames=FILE missing");
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("hold=%d", res_hold_pct)) res_hold_pct = 0;
    if (!$value$plusargs("cancel=%d", cancel_pct)) cancel_pct = 0;
    if (!$value$plusargs("cancel_bound=%d", cancel_bound)) cancel_bound = 0;
    if (!$value$plusargs("buffered=%d", buffered_pct)) buffered_pct = 0;
    if (!$value$plusargs("drop_busy_min=%d", drop_busy_min)) drop_busy_min = 0;
    cycle              = 0;
    cancel_latency_max = 0;
    drop_latency_max   = 0;
    drops              = 0;
    busy_drops         = 0;
    next_taken         = 0;
    last_started       = -1;
    read_frames(path);
    for (int f = 0; f < frame_count; f++) begin
      taken[f]       = 1'b0;
      result_seen[f] = 1'b0;
      dropped[f]     = 1'b0;
      cancel_at[f]   = -1;
      sent_at[f]     = -1;
    end

    code.valid    = 1'b0;
    chan.valid    = 1'b0;
    dec.cancel    = '0;
    dec.res_ready = 1'b0;
    ctx.open      = '0;
    ctx.valid     = '1;
    ctx.close     = '0;
    ctx.cfg       = '0;
    errors        = 0;
    checked       = 0;
    total_cycles  = 0;
    overhead_max  = 0;
    started       = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    fork
      begin
        // Modes: 1 cancels before the frame is sent, 2 while it decodes, 3 once it is complete
        // in the input buffer, mostly while the previous frame decodes
        for (int f = 0; f < frame_count; f++) begin
          int mode;
          mode = ($urandom_range(99) < cancel_pct) ? $urandom_range(1, 2) : 0;
          if ((mode == 0) && ($urandom_range(99) < buffered_pct)) mode = 3;
          mode_of[f]        = mode;
          cancel_running[f] = 1'b0;
          // After a drop two frames can be sent during one decode, so a frame never takes the
          // context whose RNTIs and settings the running decode still reads
          if ((last_started >= 0) && !result_seen[last_started]) begin
            frames[f].ctx = (frames[last_started].ctx + 1) % NUM_CTX;
          end
          if (mode == 1) begin
            dec.cancel[frames[f].group] <= 1'b1;
            cancel_at[f] = cycle + 1;
          end
          send_frame(frames[f]);
          sent_at[f] = cycle + 1;
          if (mode == 3) begin
            fork
              automatic int delay = $urandom_range(0, 30);
              automatic int index = f;
              begin
                repeat (delay) @(posedge clk);
                if (!taken[index]) begin
                  dec.cancel[frames[index].group] <= 1'b1;
                  cancel_at[index] = cycle + 1;
                end
              end
            join_none
          end
          while (!taken[f]) @(posedge clk);
          if ((mode == 2) && !dropped[f]) begin
            fork
              automatic int delay = $urandom_range(0, 400);
              automatic int index = f;
              begin
                repeat (delay) @(posedge clk);
                if (cancel_at[index] < 0) begin
                  dec.cancel[frames[index].group] <= 1'b1;
                  cancel_at[index]      = cycle + 1;
                  cancel_running[index] = 1'b1;
                end
              end
            join_none
          end
          @(posedge clk);
        end
      end
      begin
        int seen;
        int idle;
        seen = 0;
        idle = 0;
        forever begin
          @(posedge clk);
          idle = (checked == seen) ? idle + 1 : 0;
          seen = checked;
          if (idle > RESULT_WAIT_MAX) begin
            $display("TEST FAILED: watchdog, no result for %0d cycles", RESULT_WAIT_MAX);
            $fatal(1, "watchdog: %0d of %0d results, none in the last %0d cycles", checked,
                   frame_count, RESULT_WAIT_MAX);
          end
        end
      end
    join_none

    for (int f = 0; f < frame_count; f++) begin
      int hold;
      while (!taken[f]) @(posedge clk);
      if (mode_of[f] == 1 && !dropped[f]) begin
        $error("frame %0d: cancelled before it was sent, but started", f);
        errors++;
      end
      if (dropped[f]) begin
        checked++;
        release_at[f] = (f > 0) ? release_at[f-1] : 0;
        continue;
      end
      while (!dec.res_valid) @(posedge clk);
      result_seen[f] = 1'b1;
      if ((cancel_at[f] >= 0) && (cancel_at[f] < cycle)) begin
        check_cancelled(frames[f], f);
      end else begin
        if (cancel_at[f] < 0) cancel_at[f] = cycle;
        check_result(frames[f], f);
      end
      hold = ($urandom_range(99) < res_hold_pct) ? $urandom_range(1, 300) : 0;
      repeat (hold) @(posedge clk);
      dec.res_ready <= 1'b1;
      release_at[f] = cycle + 1;
      dec.cancel[frames[f].group] <= 1'b0;
      @(posedge clk);
      dec.res_ready <= 1'b0;
      @(posedge clk);
    end
    if (busy_drops < drop_busy_min) begin
      $error("%0d drops behind a decode, at least %0d expected", busy_drops, drop_busy_min);
      errors++;
    end
    if (errors != 0 || checked != frame_count) begin
      $error("FAIL: %0d errors in %0d of %0d frames", errors, checked, frame_count);
    end else begin
      $display("PASS: %0d frames, %0d decode cycles on average, at most %0d above the walk",
               checked, total_cycles / checked, overhead_max);
      $display("cancel to result: at most %0d cycles", cancel_latency_max);
      $display("drops: %0d, %0d behind a decode or a held result, at most %0d cycles", drops,
               busy_drops, drop_latency_max);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
