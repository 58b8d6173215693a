// ----------------------------------------------------------------------------
// tb_core.sv : decoder core against the reference model
// ----------------------------------------------------------------------------

module tb_core;
  import ksc_pkg::*;
  import ksc_model_pkg::*;
  import ksc_core_tb_pkg::*;

  parameter bit GATE_EN = 1;

  localparam int CORE_ID = 0;
  localparam int CYCLE_OVERHEAD = 40;
  localparam int CANCEL_LATENCY = 32;
  localparam logic [CRC_W-1:0] CRC24C_GENERATOR = 24'hB2B117;
  localparam logic [CRC6_W-1:0] CRC6_GENERATOR = 6'h21;
  localparam logic [CRC11_W-1:0] CRC11_GENERATOR = 11'h621;
  localparam real BUDGET_MARGIN = 1.1;

  // ==========================================================================
  // Clock, reset and DUT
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

  ksc_chan_if chan_if ();
  ksc_code_if code_if ();
  ksc_ctx_if ctx_if ();
  ksc_dec_if dec_if ();
  ksc_pay_if pay_if ();

  ksc_core #(
      .CORE_ID(CORE_ID),
      .GATE_EN(GATE_EN)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .chan (chan_if),
      .code (code_if),
      .ctx  (ctx_if),
      .dec  (dec_if),
      .pay  (pay_if)
  );

  // ==========================================================================
  // Run state
  // ==========================================================================

  ksc_model_rng                rng;
  ksc_model_scl                decoder;
  ksc_core_job                 written                    [          $];
  ksc_core_job                 running                    [          $];
  longint                      cycle = 0;
  longint                      last_progress = 0;
  longint                      release_cycle = 0;
  int                          watchdog;
  int                          seed;
  int                          count;
  int                          jobs_made = 0;
  int                          decodes_checked = 0;
  int                          errors = 0;
  int                          cycle_misses = 0;
  int                          spc_full_splits = 0;
  int                          metric_ties = 0;
  int                          sat_hits = 0;
  int                          early_stops = 0;
  int                          cancels_seen = 0;
  int                          found_checked = 0;
  longint                      cancel_cycle               [TABLE_DEPTH];
  longint                      cancel_at                  [TABLE_DEPTH];
  int                          release_count              [TABLE_DEPTH];
  int                          release_seen               [TABLE_DEPTH];
  logic           [RNTI_W-1:0] phase_table                [   NUM_RNTI];
  bit                          phase_et                   [    NUM_CTX];
  bit                          phase_gate                 [    NUM_CTX];
  bit                          uci_clean_frames = 0;
  int                          uci_checked = 0;
  int                          uci_passed = 0;
  int                          late_cancels = 0;
  int                          late_cancels_streaming = 0;
  int                          budget_misses = 0;
  int                          released_misses = 0;

  // List size per job, drawn from a generator of its own so that every other draw stays as at L = 8
  string                       list_mode;
  ksc_model_rng                list_rng;
  int                          list_checked               [          2];
  int                          long_early_stops = 0;
  int                          long_sat_hits = 0;
  int                          long_spc_full_splits = 0;
  int                          long_rate1_full_splits = 0;
  int                          long_metric_ties = 0;
  int                          long_cancels = 0;
  int                          equal_splits = 0;
  int                          copy_read_nodes = 0;
  int                          short_after_long_cancel = 0;
  int                          switches_up = 0;
  int                          switches_down = 0;
  bit                          have_last_start = 0;
  bit                          last_start_list16;
  longint                      last_result_seen = 0;
  bit                          last_long_cancel = 0;

  // Payload stream
  ksc_model_rng                pay_rng;
  int                          pay_ready_percent = 100;
  ksc_core_stream              pay_streams                [          $];
  ksc_core_job                 pay_jobs                   [          $];
  ksc_core_stream              pay_current;
  bit                          pay_in_stream = 0;
  int                          streams_done = 0;
  int                          streams_matched = 0;
  int                          uci_results = 0;
  int                          pay_stalls = 0;
  longint                      last_stream_end = -1;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
  endfunction

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  // Every phase starts or finishes a decode at least every few hundred cycles beyond the running
  // decode's own length, so a longer quiet spell is a hang whatever the queues hold. The length
  // counts because an L = 16 UCI decode can run past 3,000 cycles.
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3000;
    forever begin
      longint allowed;
      @(posedge clk);
      allowed = longint'(watchdog) + ((running.size() != 0) ? longint'(running[0].cycles) : 0);
      if (cycle - last_progress > allowed) begin
        $display("TEST FAILED: watchdog after %0d quiet cycles", allowed);
        $fatal(
            1, "watchdog: no start or result for %0d cycles, %0d written, %0d running (%s)",
            allowed, written.size(), running.size(),
            running.size() != 0 ? running[0].describe() : (written.size() != 0 ? written[0].describe() : "no job"));
      end
    end
  end

  // ==========================================================================
  // Independent CRC check of a decided word
  // ==========================================================================

  // Shift-register CRC24C over 24 ones and the payload, RNTI on the last 16 CRC bits. PBCH has
  // neither the ones nor the RNTI.
  function automatic bit crc_passes(const ref bit c[], input int a, input logic [RNTI_W-1:0] rnti,
                                    input bit pbch);
    logic [CRC_W-1:0] state = '0;
    for (int m = pbch ? CRC_W : 0; m < a + CRC_W; m++) begin
      bit data = (m < CRC_W) ? 1'b1 : c[m-CRC_W];
      bit feedback = data ^ state[CRC_W-1];
      state = state << 1;
      if (feedback) state ^= CRC24C_GENERATOR;
    end
    for (int j = 0; j < CRC_W; j++) begin
      bit expected = state[CRC_W-1-j];
      if (j >= CRC_UNMASKED && !pbch) expected ^= rnti[RNTI_W-1-(j-CRC_UNMASKED)];
      if (c[a+j] != expected) return 0;
    end
    return 1;
  endfunction

  // Remainder of c_0 .. c_(K-1) by the CRC6 or CRC11 generator, zero initial state
  function automatic int uci_remainder(const ref bit c[], input int l_crc);
    logic [CRC11_W-1:0] state = '0;
    logic [CRC11_W-1:0] generator = (l_crc == CRC6_W) ? CRC11_W'(CRC6_GENERATOR) : CRC11_GENERATOR;
    foreach (c[m]) begin
      bit feedback = c[m] ^ state[l_crc-1];
      state = (state << 1) & ((CRC11_W'(1) << l_crc) - 1'b1);
      if (feedback) state ^= generator;
    end
    return int'(state);
  endfunction

  // ==========================================================================
  // Payload stream
  // ==========================================================================

  // Ready draws use their own generator, so the DCI phases see the same stimulus as before
  always @(posedge clk) begin
    if (!rst_n || pay_ready_percent >= 100) pay_if.ready <= 1'b1;
    else pay_if.ready <= pay_rng.range(0, 99) < pay_ready_percent;
  end

  function automatic void match_streams();
    while (pay_streams.size() != 0 && pay_jobs.size() != 0) begin
      ksc_core_stream stream = pay_streams.pop_front();
      ksc_core_job    job = pay_jobs.pop_front();
      string          where = job.describe();
      streams_matched++;
      if (stream.start_cycle > job.result_cycle)
        fail($sformatf(
             "%s: first payload beat offered at cycle %0d, after res_valid rose at %0d",
             where,
             stream.start_cycle,
             job.result_cycle
             ));
      if (stream.beats.size() != job.payload_beats())
        fail($sformatf(
             "%s: %0d payload beats, expected %0d", where, stream.beats.size(), job.payload_beats()
             ));
      foreach (stream.beats[b]) begin
        if (b < job.payload_beats() && stream.beats[b] !== job.payload_beat(b)) begin
          fail($sformatf(
               "%s: payload beat %0d is %h, expected %h",
               where,
               b,
               stream.beats[b],
               job.payload_beat(
                   b
               )
               ));
          break;
        end
      end
    end
  endfunction

  // Beats are collected into streams, and each stream is matched with the next UCI result
  always @(posedge clk) begin
    logic [AXI_DATA_W-1:0] held_data;
    logic                  held_last;
    logic                  held_valid;
    logic                  held_ready;
    if (!rst_n) begin
      held_valid = 1'b0;
    end else begin
      if ($isunknown(pay_if.valid)) fail("payload valid is unknown");
      if (held_valid && !held_ready) begin
        if (pay_if.valid !== 1'b1) fail("payload valid fell before ready");
        else if (pay_if.data !== held_data || pay_if.last !== held_last)
          fail("payload data or last changed while waiting for ready");
      end
      if (pay_if.valid === 1'b1) begin
        if (!pay_in_stream) begin
          pay_current = new;
          pay_current.start_cycle = cycle;
          pay_in_stream = 1;
        end
        if (pay_if.ready !== 1'b1) pay_stalls++;
        else begin
          pay_current.beats.push_back(pay_if.data);
          if (pay_if.last === 1'b1) begin
            pay_current.end_cycle = cycle;
            last_stream_end = cycle;
            if (release_cycle < cycle) release_cycle = cycle;
            pay_streams.push_back(pay_current);
            pay_in_stream = 0;
            streams_done++;
            match_streams();
          end
        end
      end
      held_valid = pay_if.valid === 1'b1;
      held_ready = pay_if.ready === 1'b1;
      held_data  = pay_if.data;
      held_last  = pay_if.last;
    end
  end

  // ==========================================================================
  // Code and channel writes
  // ==========================================================================

  task automatic idle_writes();
    chan_if.valid <= 1'b0;
    chan_if.last  <= 1'b0;
    code_if.valid <= 1'b0;
    code_if.last  <= 1'b0;
  endtask

  // Code and channel writes interleave at random, with gaps and writes for the other core
  task automatic write_job(ksc_core_job job);
    logic        [CODE_DATA_W-1:0] code_words                                                [$];
    code_kind_e                    code_kinds                                                [$];
    logic        [            7:0] code_addrs                                                [$];
    int                            rows = job.code.n / CHAN_ROW_LLRS;
    int                            row = 0;
    int                            word = 0;
    code_param_t                   param = job.code.param(job.group, job.ctx, job.rnti_mask);

    param.list16 = job.list16;
    code_words.push_back(CODE_DATA_W'(param));
    code_kinds.push_back(CODE_PARAM);
    code_addrs.push_back(8'd0);
    for (int w = 0; w < job.code.frozen_words(); w++) begin
      logic [CODE_DATA_W-1:0] filler;
      filler = {rng.next(), rng.next()};
      code_words.push_back(job.code.frozen_word(w, filler));
      code_kinds.push_back(CODE_FROZEN);
      code_addrs.push_back(8'(w));
    end
    for (int w = 0; w < job.code.info_words(); w++) begin
      code_words.push_back(job.code.info_word(w));
      code_kinds.push_back(CODE_INFO);
      code_addrs.push_back(8'(w));
    end

    // parity-check map, random bits above N
    for (int w = 0; w < job.code.pc_words(); w++) begin
      logic [CODE_DATA_W-1:0] word = job.code.pc_word(w);
      logic [CODE_DATA_W-1:0] filler = {rng.next(), rng.next()};
      for (int b = 0; b < CODE_DATA_W; b++)
      if (CODE_DATA_W * w + b >= job.code.n) word[b] = filler[b];
      code_words.push_back(word);
      code_kinds.push_back(CODE_PC);
      code_addrs.push_back(8'(w));
    end

    while (row < rows || word < code_words.size()) begin
      bit send_row = row < rows && rng.range(0, 3) != 0;
      bit send_code = word < code_words.size() && rng.range(0, 2) != 0;
      bit other_core = rng.range(0, 15) == 0;
      @(posedge clk);
      idle_writes();
      if (other_core) begin
        chan_if.valid <= 1'b1;
        chan_if.core  <= CORE_W'(CORE_ID + 1);
        chan_if.row   <= CHAN_ROW_W'(rng.range(0, 63));
        chan_if.data  <= {rng.next()};
        chan_if.last  <= rng.coin();
        code_if.valid <= 1'b1;
        code_if.core  <= CORE_W'(CORE_ID + 1);
        code_if.kind  <= code_kind_e'(rng.range(0, job.code.uci ? 3 : 2));
        code_if.addr  <= 8'(rng.range(0, 40));
        code_if.data  <= {rng.next(), rng.next()};
        code_if.last  <= rng.coin();
        continue;
      end
      if (send_row) begin
        for (int i = 0; i < CHAN_ROW_LLRS; i++) begin
          chan_if.data[i] <= LLR_W'(job.chan[CHAN_ROW_LLRS*row+i]);
        end
        chan_if.valid <= 1'b1;
        chan_if.core  <= CORE_W'(CORE_ID);
        chan_if.row   <= CHAN_ROW_W'(row);
        chan_if.last  <= (row == rows - 1);
        row++;
      end
      if (send_code) begin
        code_if.valid <= 1'b1;
        code_if.core  <= CORE_W'(CORE_ID);
        code_if.kind  <= code_kinds[word];
        code_if.addr  <= code_addrs[word];
        code_if.data  <= code_words[word];
        code_if.last  <= (word == code_words.size() - 1);
        word++;
      end
      if (row == rows && word == code_words.size()) written.push_back(job);
    end
    @(posedge clk);
    idle_writes();
  endtask

  // Wait until the core has taken the previous next buffer, then write this one
  task automatic submit(ksc_core_job job);
    while (written.size() != 0) @(posedge clk);
    write_job(job);
  endtask

  task automatic drain();
    while (written.size() != 0 || running.size() != 0 || pay_jobs.size() != 0 || pay_in_stream)
      @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // ==========================================================================
  // Start monitor and cancels
  // ==========================================================================

  // This process alone drives cancel. The checker asks for a release through release_count.
  always @(posedge clk) begin
    if (!rst_n) dec_if.cancel <= '0;
    if (rst_n && dec_if.start) begin
      if (written.size() == 0) begin
        fail("start without a complete next buffer");
      end else begin
        automatic ksc_core_job job = written.pop_front();
        if (int'(dec_if.start_group) != job.group)
          fail($sformatf(
               "start_group %0d, expected %0d for %s", dec_if.start_group, job.group, job.describe()
               ));
        job.start_cycle = cycle;

        // a switch counts when the core starts straight after the previous decode
        if (have_last_start && job.list16 != last_start_list16 &&
            (running.size() != 0 || cycle - last_result_seen <= 4)) begin
          if (job.list16) switches_up++;
          else switches_down++;
        end
        have_last_start   = 1;
        last_start_list16 = job.list16;
        running.push_back(job);
        last_progress = cycle;
        if (job.cancel) cancel_at[job.group] = cycle + longint'(job.cancel_delay);
      end
    end
    for (int g = 0; g < TABLE_DEPTH; g++) begin
      if (cancel_at[g] != 0 && cancel_at[g] == cycle) begin
        dec_if.cancel[g] <= 1'b1;
        cancel_cycle[g] = cycle;
      end
      if (release_seen[g] != release_count[g]) begin
        dec_if.cancel[g] <= 1'b0;
        release_seen[g] = release_count[g];
        cancel_at[g]    = 0;
      end
    end
  end

  // ==========================================================================
  // Result checker
  // ==========================================================================

  task automatic check_result(ksc_core_job job);
    string  where = job.describe();
    longint cancel_from;
    decodes_checked++;
    list_checked[job.list16]++;
    if (int'(dec_if.res_group) != job.group)
      fail($sformatf("%s: res_group %0d", where, dec_if.res_group));
    if (dec_if.res_list16 !== job.list16)
      fail($sformatf("%s: res_list16 %b, expected %0d", where, dec_if.res_list16, job.list16));

    // an L = 8 decode that follows a cancelled L = 16 decode
    if (!job.list16 && !job.cancel && last_long_cancel) short_after_long_cancel++;
    last_long_cancel = job.cancel && job.list16;

    if (job.cancel) begin
      cancels_seen++;
      if (job.list16) long_cancels++;
      if (dec_if.res_status != DEC_CANCELLED)
        fail($sformatf("%s: status %s, expected DEC_CANCELLED", where, dec_if.res_status.name()));
      // The core may only present its result once the previous one has been released
      cancel_from = (release_cycle > cancel_cycle[job.group]) ? release_cycle : cancel_cycle[job.group];
      if (cycle - cancel_from > longint'(CANCEL_LATENCY))
        fail($sformatf(
             "%s: result %0d cycles after cancel, limit %0d (cancel %0d cycles after the start)",
             where,
             cycle - cancel_from,
             CANCEL_LATENCY,
             cancel_cycle[job.group] - job.start_cycle
             ));
      return;
    end

    if (dec_if.res_status != job.status)
      fail($sformatf(
           "%s: status %s, expected %s", where, dec_if.res_status.name(), job.status.name()));
    if (job.status == DEC_EARLY) early_stops++;
    if (job.status == DEC_EARLY && job.list16) long_early_stops++;

    if (job.code.uci) begin
      check_uci_result(job);
      check_cycle_count(job);
      return;
    end

    for (int r = 0; r < NUM_RNTI; r++) begin
      rnti_result_t seen = dec_if.res_rnti[r];
      model_rnti_t  expected = job.result[r];
      if (seen.found != expected.found) begin
        fail($sformatf(
             "%s: rnti %0d found %0d, expected %0d (path %0d metric %0.0f)",
             where,
             r,
             seen.found,
             expected.found,
             expected.path,
             expected.metric
             ));
        continue;
      end
      if (!expected.found) continue;
      found_checked++;
      if (int'(seen.path) != expected.path || real'(seen.metric) != expected.metric)
        fail($sformatf(
             "%s: rnti %0d path %0d metric %0d, expected path %0d metric %0.0f",
             where,
             r,
             seen.path,
             seen.metric,
             expected.path,
             expected.metric
             ));
      for (int i = 0; i < job.code.a; i++) begin
        if (dec_if.res_payload[expected.path][i] != job.found_payload[expected.path][i]) begin
          fail($sformatf(
               "%s: rnti %0d payload of path %0d differs first at bit %0d",
               where,
               r,
               expected.path,
               i
               ));
          break;
        end
      end
      if (!crc_passes(job.found_c[expected.path], job.code.a, job.rnti_table[r], job.code.pbch))
        fail($sformatf("%s: rnti %0d model path %0d fails its demasked CRC", where, r, expected.path
             ));
    end

    if (job.clean && job.rnti_mask[job.tx_index]) begin
      bit good = job.result[job.tx_index].found;
      for (int i = 0; good && i < job.code.a; i++)
      good = job.found_payload[job.result[job.tx_index].path][i] == job.tx_payload[i];
      if (!good)
        fail($sformatf("%s: model misses the clean frame of rnti %0d", where, job.tx_index));
    end

    check_cycle_count(job);
  endtask

  // A result cannot be presented while the previous one is held, so the overlap of this decode
  // with that hold is allowed on top of the overhead
  function automatic void check_cycle_count(ksc_core_job job);
    string where = job.describe();
    int    cycles = int'(dec_if.res_cycles);
    int    extra = cycles - job.cycles;
    int    held = (release_cycle > job.start_cycle) ? int'(release_cycle - job.start_cycle) : 0;
    int    overhead = job.code.n_log + 10;

    if (job.check_cycles || extra < 0 || extra > CYCLE_OVERHEAD + held)
      $display(
          "cycles: %s: res_cycles %0d, section-8 sum %0d, overhead %0d, previous result held %0d",
          where, cycles, job.cycles, extra, held);
    if (extra < 0 || extra > CYCLE_OVERHEAD + held) begin
      cycle_misses++;
      fail($sformatf(
           "%s: %s res_cycles %0d outside section-8 sum %0d plus 0 .. %0d + %0d held (cost model %0d)",
           where,
           job.status.name(),
           cycles,
           job.cycles,
           CYCLE_OVERHEAD,
           held,
           job.cost_cycles
           ));
    end

    // The overhead is exactly n + 10 plus any wait for the previous release
    if (job.check_cycles && (extra < overhead || extra > overhead + held)) begin
      cycle_misses++;
      fail($sformatf(
           "%s: overhead %0d cycles, expected n + 10 = %0d plus %0d held", where, extra, overhead, held
           ));
    end

    if (job.released_cycles > 0 && cycles != job.released_cycles) begin
      released_misses++;
      fail($sformatf(
           "%s: res_cycles %0d, the released L = 8 figure is %0d", where, cycles, job.released_cycles
           ));
    end

    if (job.budget > 0) begin
      real limit = BUDGET_MARGIN * real'(job.budget + CYCLE_OVERHEAD);
      $display(
          "%s cycles: L=%0d K=%0d N=%0d res_cycles %0d, section-8 sum %0d, cost model %0d + %0d (walk %0d), ratio %0.2f",
          job.code.uci ? "uci" : "dci", job.list_size(), job.code.k, job.code.n, cycles,
          job.cycles, job.budget, CYCLE_OVERHEAD, job.cost_cycles,
          real'(cycles) / real'(job.budget + CYCLE_OVERHEAD));
      if (real'(cycles) > limit) begin
        budget_misses++;
        fail($sformatf(
             "%s: res_cycles %0d more than 10%% above the cost model %0d + %0d",
             where,
             cycles,
             job.budget,
             CYCLE_OVERHEAD
             ));
      end
    end
  endfunction

  // The survivor's slot, metric and pass flag, and its payload on the stream
  function automatic void check_uci_result(ksc_core_job job);
    string        where = job.describe();
    rnti_result_t seen = dec_if.res_rnti[0];
    int           remainder = uci_remainder(job.uci_c, job.code.l_crc);
    uci_checked++;
    if (job.status != DEC_DONE) fail($sformatf("%s: model status %s", where, job.status.name()));
    if (seen.found != job.uci_pass || int'(seen.path) != job.survivor ||
        real'(seen.metric) != job.result[0].metric)
      fail($sformatf(
           "%s: found %0d path %0d metric %0d, expected found %0d path %0d metric %0.0f",
           where,
           seen.found,
           seen.path,
           seen.metric,
           job.uci_pass,
           job.survivor,
           job.result[0].metric
           ));
    for (int r = 1; r < NUM_RNTI; r++)
    if (dec_if.res_rnti[r].found !== 1'b0) fail($sformatf("%s: rnti %0d found", where, r));
    if (dec_if.res_payload !== '0) fail($sformatf("%s: res_payload is not zero", where));

    // model against its own CRC rule and the transmitted word
    if (job.uci_c.size() != job.code.k || job.uci_payload.size() != job.code.a)
      fail($sformatf(
           "%s: model gives %0d decided and %0d payload bits",
           where,
           job.uci_c.size(),
           job.uci_payload.size()
           ));
    if ((remainder == 0) != job.uci_pass)
      fail($sformatf("%s: model pass flag %0d with remainder %0h", where, job.uci_pass, remainder));
    if (job.result[0].found != job.uci_pass || job.result[0].path != job.survivor)
      fail($sformatf("%s: model result[0] disagrees with its survivor", where));
    if (job.uci_pass) uci_passed++;
    if (job.clean) begin
      bit good = job.uci_pass;
      foreach (job.tx_payload[i]) if (job.uci_payload[i] != job.tx_payload[i]) good = 0;
      if (!good) fail($sformatf("%s: model misses the clean UCI word", where));
    end

    uci_results++;
    job.result_cycle = cycle;
    pay_jobs.push_back(job);
    match_streams();
  endfunction

  initial begin
    dec_if.res_ready = 1'b0;
    forever begin
      ksc_core_job job;
      dec_status_e held_status;
      rnti_result_t [NUM_RNTI-1:0] held_rnti;
      logic held_list16;
      logic [LIST_MAX-1:0][A_MAX-1:0] held_payload;
      logic [15:0] held_cycles;
      logic [GROUP_W-1:0] held_group;
      @(posedge clk);
      if (!rst_n || dec_if.res_valid !== 1'b1) continue;
      last_progress = cycle;
      last_result_seen = cycle;

      // the slot frees only after the previous payload's last beat
      if (uci_results > streams_done ||
          (uci_results != 0 && streams_done == uci_results && last_stream_end == cycle))
        fail($sformatf("result at cycle %0d before the last beat of the previous payload", cycle));

      if (running.size() == 0) begin
        fail("res_valid with no decode running");
        job = null;
      end else begin
        job = running.pop_front();
        check_result(job);
      end

      // a cancel after the decode has ended must not stop its payload
      if (job != null && job.late_cancel) begin
        late_cancels++;
        if (pay_in_stream || streams_done < uci_results) late_cancels_streaming++;
        cancel_at[job.group] = cycle + 1;
        cancel_cycle[job.group] = cycle + 1;
      end

      // result must hold until released
      held_status  = dec_if.res_status;
      held_list16  = dec_if.res_list16;
      held_rnti    = dec_if.res_rnti;
      held_payload = dec_if.res_payload;
      held_cycles  = dec_if.res_cycles;
      held_group   = dec_if.res_group;
      repeat (job == null ? 0 : job.release_delay) begin
        @(posedge clk);
        last_progress = cycle;
        if (dec_if.res_valid !== 1'b1 || dec_if.res_status !== held_status || dec_if.res_rnti !== held_rnti
            || dec_if.res_payload !== held_payload || dec_if.res_cycles !== held_cycles
            || dec_if.res_group !== held_group || dec_if.res_list16 !== held_list16)
          fail("result changed before res_ready");
      end
      dec_if.res_ready <= 1'b1;
      @(posedge clk);
      release_cycle = cycle;
      dec_if.res_ready <= 1'b0;
      if (job != null && (job.cancel || job.late_cancel)) release_count[job.group]++;
    end
  end

  // ==========================================================================
  // Job construction
  // ==========================================================================

  typedef enum int {
    CH_AWGN,
    CH_ZERO,
    CH_SAT,
    CH_SAT_CHAN,
    CH_NOISE
  } channel_e;

  function automatic int pick_group();
    int group;
    bit busy;
    do begin
      group = rng.range(0, TABLE_DEPTH - 1);
      busy  = 0;
      foreach (written[i]) if (written[i].group == group) busy = 1;
      if (cancel_at[group] != 0 || dec_if.cancel[group] !== 1'b0) busy = 1;
      foreach (running[i]) if (running[i].group == group) busy = 1;
    end while (busy);
    return group;
  endfunction

  function automatic bit pick_list();
    case (list_mode)
      "16":    return 1;
      "mix":   return list_rng.coin();
      default: return 0;
    endcase
  endfunction

  function automatic ksc_core_job make_job(string label, int a, int e, channel_e kind, real snr_db,
                                           int ctx);
    ksc_core_job job = new;
    bit coded[];
    job.id         = jobs_made++;
    job.label      = label;
    job.group      = pick_group();
    job.list16     = pick_list();
    job.ctx        = ctx;
    job.et_en      = phase_et[ctx];
    job.code       = new(a, e);
    job.rnti_table = phase_table;
    job.tx_index   = rng.range(0, NUM_RNTI - 1);
    job.rnti_mask  = 16'(rng.next()) | (16'b1 << job.tx_index);
    if (rng.range(0, 7) == 0) job.rnti_mask[job.tx_index] = 1'b0;
    if (job.rnti_mask == '0) job.rnti_mask = 16'h0001;
    job.release_delay = rng.range(0, 3) == 0 ? rng.range(0, 200) : rng.range(0, 3);
    job.tx_payload    = new[a];
    foreach (job.tx_payload[i]) job.tx_payload[i] = rng.coin();
    job.code.encode(job.tx_payload, job.rnti_table[job.tx_index], coded);
    send(job, coded, kind, snr_db);
    return job;
  endfunction

  // Channel LLRs of the coded bits, recovered to the N channel LLRs of the core
  function automatic void send(ksc_core_job job, const ref bit coded[], input channel_e kind,
                               input real snr_db);
    int llr[];
    real unquantized[];
    real chan_real[];
    job.clean = (kind == CH_AWGN && snr_db >= 10.0);
    job.zero_channel = kind == CH_ZERO;
    llr = new[job.code.e];
    case (kind)
      CH_AWGN:  ksc_model_frame::channel(coded, snr_db, rng, llr, unquantized);
      CH_ZERO:  foreach (llr[m]) llr[m] = 0;
      CH_NOISE: foreach (llr[m]) llr[m] = rng.range(-31, 31);
      default:  foreach (llr[m]) llr[m] = rng.coin() ? 31 : -31;
    endcase
    job.code.recover_fixed(llr, chan_real);
    job.chan = new[job.code.n];
    foreach (job.chan[j]) begin
      job.chan[j] = int'(chan_real[j]);
      if (kind == CH_SAT_CHAN) job.chan[j] = rng.coin() ? LLR_MAX : -LLR_MAX;
    end
  endfunction

  // One UCI segment of a payload bits in E_r = e soft bits
  function automatic ksc_core_job make_uci_job(string label, int a, int e, channel_e kind,
                                               real snr_db, int ctx);
    ksc_core_job job = new;
    bit coded[];
    job.id            = jobs_made++;
    job.label         = label;
    job.group         = pick_group();
    job.list16        = pick_list();
    job.ctx           = ctx;
    job.et_en         = phase_et[ctx];
    job.code          = new(a, e, 0, 1);
    job.rnti_table    = phase_table;
    job.tx_index      = 0;
    job.rnti_mask     = '0;
    job.release_delay = rng.range(0, 3) == 0 ? rng.range(0, 200) : rng.range(0, 3);
    job.tx_payload    = new[a];
    foreach (job.tx_payload[i]) job.tx_payload[i] = rng.coin();
    job.code.encode(job.tx_payload, '0, coded);
    send(job, coded, kind, snr_db);
    return job;
  endfunction

  // The frame's RNTI must already be in the loaded table
  function automatic ksc_core_job job_from_frame(ksc_model_frame frame, int index);
    ksc_core_job job = new;
    real chan_real[];
    if (frame.kind inside {"uci", "uci_noise"}) return job_from_uci_frame(frame);
    job.id            = jobs_made++;
    job.label         = $sformatf("frame %0d %s", frame.index, frame.kind);
    job.group         = pick_group();
    job.list16        = pick_list();
    job.ctx           = 0;
    job.et_en         = phase_et[0];
    job.code          = new(frame.a, frame.e);
    job.rnti_table    = phase_table;
    job.tx_index      = index;
    job.rnti_mask     = 16'(rng.next()) | (16'b1 << index);
    job.release_delay = rng.range(0, 3);
    job.tx_payload    = frame.payload;
    job.clean         = 0;
    job.code.recover_fixed(frame.llr, chan_real);
    job.chan = new[job.code.n];
    foreach (job.chan[j]) job.chan[j] = int'(chan_real[j]);
    return job;
  endfunction

  function automatic ksc_core_job job_from_uci_frame(ksc_model_frame frame);
    ksc_core_job job = new;
    real chan_real[];
    job.id            = jobs_made++;
    job.label         = $sformatf("frame %0d %s", frame.index, frame.kind);
    job.group         = pick_group();
    job.list16        = pick_list();
    job.ctx           = rng.range(0, 1);
    job.et_en         = phase_et[job.ctx];
    job.code          = new(frame.a, frame.e, 0, 1);
    job.rnti_table    = phase_table;
    job.tx_index      = 0;
    job.rnti_mask     = '0;
    job.release_delay = rng.range(0, 3);
    job.tx_payload    = frame.payload;
    job.clean         = uci_clean_frames && frame.kind == "uci";
    if (job.code.n != frame.n || job.code.k != frame.k)
      fail($sformatf(
           "%s: model N=%0d K=%0d, frame N=%0d K=%0d",
           job.describe(),
           job.code.n,
           job.code.k,
           frame.n,
           frame.k
           ));
    job.code.recover_fixed(frame.llr, chan_real);
    job.chan = new[job.code.n];
    foreach (job.chan[j]) job.chan[j] = int'(chan_real[j]);
    return job;
  endfunction

  task automatic run(ksc_core_job job);
    if (!job.predicted) job.predict(decoder);
    if (job.budget < 0) job.budget = job.cost_cycles;
    if (job.cancel && job.cancel_delay < 0)
      job.cancel_delay = rng.range(10, (job.cycles > 22) ? job.cycles / 2 : 11);
    spc_full_splits += job.spc_full_splits;
    metric_ties += job.metric_ties;
    sat_hits += job.sat_hits;
    if (job.list16) begin
      long_spc_full_splits += job.spc_full_splits;
      long_rate1_full_splits += job.rate1_full_splits;
      long_metric_ties += job.metric_ties;
      long_sat_hits += job.sat_hits;
    end
    if (job.zero_channel && job.status == DEC_DONE) begin
      if (job.filled_splits != job.spc_full_splits + job.rate1_full_splits)
        fail($sformatf(
             "%s: %0d full rate-1 and SPC splits expected from the schedule, model counts %0d",
             job.describe(),
             job.filled_splits,
             job.spc_full_splits + job.rate1_full_splits
             ));
      if (job.list16) begin
        equal_splits += job.filled_splits;
        copy_read_nodes += job.copy_read_nodes;
      end
    end
    submit(job);
  endtask

  // RNTI table and ET setting per context, loaded while the core is idle
  task automatic load_table(bit et0, bit et1);
    drain();
    phase_et[0] = et0;
    phase_et[1] = et1;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int r = 0; r < NUM_RNTI; r++) ctx_if.cfg[c].rnti[r] <= phase_table[r];
      ctx_if.cfg[c].et_en   <= phase_et[c];
      ctx_if.cfg[c].gate_en <= phase_gate[c];
    end
    @(posedge clk);
  endtask

  task automatic new_phase(string name, bit et0, bit et1);
    for (int r = 0; r < NUM_RNTI; r++) begin
      bit unique_value;
      do begin
        phase_table[r] = 16'(rng.range(1, 16'hFFFF));
        unique_value   = 1;
        for (int q = 0; q < r; q++) if (phase_table[q] == phase_table[r]) unique_value = 0;
      end while (!unique_value);
    end
    load_table(et0, et1);
    $display("phase %s at cycle %0d (%0d decodes checked, %0d errors)", name, cycle,
             decodes_checked, errors);
  endtask

  function automatic int e_of(int al_log);
    return CCE_LLRS << al_log;
  endfunction

  // Largest payload that fits an aggregation level
  function automatic int a_top(int e);
    return (e - CRC_W < A_MAX) ? e - CRC_W : A_MAX;
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================

  // N = 512 codes of K = 36, 64, 100 and 164. The L = 8 figures are those of the release and may
  // not move. The L = 16 budgets are the cost model of the architecture.
  localparam int CYCLES_POINTS = 4;
  localparam int CYCLES_A[CYCLES_POINTS] = '{12, 40, 76, 140};
  localparam int CYCLES_RELEASED[CYCLES_POINTS] = '{219, 298, 422, 609};
  localparam int CYCLES_BUDGET_LONG[CYCLES_POINTS] = '{290, 410, 580, 860};

  task automatic phase_cycles(bit list16);
    new_phase(list16 ? "cycles_l16" : "cycles", 0, 0);
    for (int i = 0; i < CYCLES_POINTS; i++) begin
      ksc_core_job job = make_job("cycles", CYCLES_A[i], 864, CH_AWGN, 20.0, 0);
      job.list16        = list16;
      job.check_cycles  = 1;
      job.release_delay = 0;
      if (list16) job.budget = CYCLES_BUDGET_LONG[i];
      else job.released_cycles = CYCLES_RELEASED[i];
      run(job);
    end
    drain();
  endtask

  task automatic phase_sweep_n();
    int a_list[] = '{8, 4, 2, 12, 12, 20, 12, 60, 84, 12, 70, 120, 12, 40, 76, 140, 140, 140};
    int e_list[] = '{
        32,
        32,
        30,
        48,
        64,
        60,
        108,
        108,
        108,
        216,
        216,
        216,
        432,
        432,
        864,
        864,
        1728,
        432
    };
    new_phase("sweep_n", 0, 1);
    foreach (a_list[i])
      run(make_job("sweep_n", a_list[i], e_list[i], CH_AWGN, 20.0, rng.range(0, 1)));
  endtask

  task automatic phase_k_range();
    new_phase("k_range", 0, 1);
    for (int k = 36; k <= K_MAX; k += (k < 160 ? 8 : 4)) begin
      int al_log;
      do al_log = rng.range(0, AL_LOG_MAX); while (k > e_of(al_log));
      run(make_job("k_range", k - CRC_W, e_of(al_log), CH_AWGN, 20.0, rng.range(0, 1)));
    end
  endtask

  // Puncturing, shortening and repetition near their limits
  task automatic phase_modes();
    int a_list[] = '{23, 24, 47, 70, 71, 94, 140, 12, 100, 12, 140};
    int e_list[] = '{108, 108, 216, 216, 216, 216, 432, 864, 864, 1728, 1728};
    new_phase("modes", 0, 1);
    foreach (a_list[i]) begin
      run(make_job("modes", a_list[i], e_list[i], CH_AWGN, 20.0, rng.range(0, 1)));
      run(make_job(
          "modes_noisy",
          a_list[i],
          e_list[i],
          CH_AWGN,
          -2.0 - 2.0 * (e_list[i] / 216),
          rng.range(
              0, 1)
          ));
    end
  endtask

  task automatic phase_random(int jobs);
    new_phase("random", 0, 1);
    for (int i = 0; i < jobs; i++) begin
      int  al_log = rng.range(0, AL_LOG_MAX);
      int  e = e_of(al_log);
      int  a = rng.range(A_MIN, a_top(e));
      real snr = -14.0 + 18.0 * rng.uniform();
      run(make_job("random", a, e, CH_AWGN, snr, rng.range(0, 1)));
    end
  endtask

  task automatic phase_hostile(int jobs);
    channel_e kinds[4] = '{CH_ZERO, CH_SAT, CH_SAT_CHAN, CH_NOISE};
    new_phase("hostile", 0, 1);
    for (int i = 0; i < jobs; i++) begin
      int al_log = rng.range(0, AL_LOG_MAX);
      int e = e_of(al_log);
      int a = rng.range(A_MIN, a_top(e));
      channel_e kind = kinds[i%4];
      run(make_job($sformatf("hostile_%s", kind.name()), a, e, kind, 0.0, (i / 4) % 2));
    end
  endtask

  task automatic phase_cancel();
    new_phase("cancel", 0, 0);
    for (int i = 0; i < 3; i++) begin
      ksc_core_job job = make_job("cancel", 100 + 20 * i, 864, CH_AWGN, 20.0, 0);
      job.cancel       = 1;
      job.cancel_delay = rng.range(10, 150);
      run(job);
      run(make_job("after_cancel", rng.range(A_MIN, A_MAX), 864, CH_AWGN, 20.0, 0));
    end
  endtask

  // Distinct RNTIs of the file fill the table 16 at a time, in order of first use
  task automatic phase_frames(string path);
    ksc_model_frame frames[$];
    logic [RNTI_W-1:0] distinct[$];
    int loaded = -1;
    ksc_model_frame_file::read(path, frames);
    foreach (frames[f]) begin
      bit seen = 0;
      foreach (distinct[d]) if (distinct[d] == frames[f].rnti) seen = 1;
      if (!seen) distinct.push_back(frames[f].rnti);
    end
    $display("phase frames at cycle %0d: %0d frames, %0d RNTIs from %s", cycle, frames.size(),
             distinct.size(), path);
    foreach (frames[f]) begin
      int position = 0;
      while (distinct[position] != frames[f].rnti) position++;
      if (position / NUM_RNTI != loaded) begin
        loaded = position / NUM_RNTI;
        for (int r = 0; r < NUM_RNTI; r++) begin
          int source = loaded * NUM_RNTI + r;
          phase_table[r] = (source < distinct.size()) ? distinct[source] : 16'(r + 1);
        end
        load_table(0, 0);
      end
      run(job_from_frame(frames[f], position % NUM_RNTI));
    end
  endtask

  // ==========================================================================
  // UCI phases
  // ==========================================================================

  localparam int UCI_BUDGET_POINTS = 6;
  localparam int UCI_BUDGET_K[UCI_BUDGET_POINTS] = '{100, 300, 500, 700, 875, 1023};
  localparam int UCI_BUDGET_CYCLES[UCI_BUDGET_POINTS] = '{460, 1020, 1540, 1950, 2270, 2460};
  localparam int UCI_RELEASED[UCI_BUDGET_POINTS] = '{477, 1043, 1557, 1972, 2294, 2482};
  localparam int UCI_BUDGET_E = 1024;

  // Payload, E_r and Es/N0 spread over every code size, centred near the code rate's threshold
  function automatic ksc_core_job random_uci_job(string label, int ctx);
    int       a = rng.coin() ? rng.range(UCI_A_MIN, 40) : rng.range(UCI_A_MIN, UCI_K_MAX - CRC11_W);
    int       k = a + ((a <= UCI_A_PC_MAX) ? CRC6_W : CRC11_W);
    int       e_low = k + ((a <= UCI_A_PC_MAX) ? UCI_PC_BITS : 0);
    int       e_high = (8 * k < UCI_ER_MAX) ? 8 * k : UCI_ER_MAX;
    real      spread = rng.uniform();
    int       e = e_low + int'($floor(spread * spread * real'(e_high - e_low)));
    real      snr = 10.0 * $log10(real'(k) / real'(e)) - 1.0 + 6.0 * rng.uniform();
    channel_e kind = CH_AWGN;
    case (rng.range(
        0, 11
    ))
      0: kind = CH_NOISE;
      1: kind = CH_ZERO;
      2: kind = CH_SAT;
      3: kind = CH_SAT_CHAN;
      4: snr = 20.0;
      default: ;
    endcase
    return make_uci_job($sformatf("%s_%s", label, kind.name()), a, e, kind, snr, ctx);
  endfunction

  // The architecture gives no L = 16 table for UCI, so its budget is the cost model of the walk
  task automatic phase_uci_cycles(bit list16);
    new_phase(list16 ? "uci_cycles_l16" : "uci_cycles", 0, 0);
    pay_ready_percent = 100;
    for (int i = 0; i < UCI_BUDGET_POINTS; i++) begin
      ksc_core_job job = make_uci_job(
          "uci_cycles", UCI_BUDGET_K[i] - CRC11_W, UCI_BUDGET_E, CH_AWGN, 20.0, 0
      );
      job.list16        = list16;
      job.check_cycles  = 1;
      job.release_delay = 0;
      if (list16) begin
        job.budget = -1;
      end else begin
        job.budget          = UCI_BUDGET_CYCLES[i];
        job.released_cycles = UCI_RELEASED[i];
      end
      run(job);
    end
    drain();
  endtask

  // Early termination on context 1 and the gate on, neither of which may act on UCI
  task automatic phase_uci_random(int jobs);
    phase_gate[1] = 1;
    new_phase("uci_random", 0, 1);
    pay_ready_percent = 60;
    for (int i = 0; i < jobs; i++) run(random_uci_job("uci_random", rng.range(0, 1)));
    drain();
    phase_gate[1] = 0;
  endtask

  task automatic phase_uci_mix(int jobs);
    new_phase("uci_mix", 0, 1);
    pay_ready_percent = 40;
    for (int i = 0; i < jobs; i++) begin
      if (rng.coin()) begin
        run(random_uci_job("uci_mix", rng.range(0, 1)));
      end else begin
        int al_log = rng.range(0, AL_LOG_MAX);
        int e = e_of(al_log);
        run(make_job(
            "uci_mix_dci",
            rng.range(
                A_MIN, a_top(e)
            ),
            e,
            CH_AWGN,
            -14.0 + 18.0 * rng.uniform(),
            rng.range(
                0, 1)
            ));
      end
    end
    drain();
  endtask

  // Cancels inside a UCI decode, and after it while its payload still streams
  task automatic phase_uci_cancel();
    new_phase("uci_cancel", 0, 0);
    pay_ready_percent = 15;
    for (int i = 0; i < 4; i++) begin
      ksc_core_job job = make_uci_job(
          "uci_cancel", rng.range(UCI_A_MIN, UCI_K_MAX - CRC11_W), UCI_BUDGET_E, CH_AWGN, 20.0, 0
      );
      job.cancel       = 1;
      job.cancel_delay = -1;
      run(job);
      job = make_uci_job("uci_late_cancel", rng.range(600, UCI_K_MAX - CRC11_W), UCI_BUDGET_E,
                         CH_AWGN, 20.0, 0);
      job.late_cancel = 1;
      job.release_delay = 40;
      run(job);
      run(make_job("uci_cancel_dci", rng.range(A_MIN, A_MAX), 864, CH_AWGN, 20.0, 0));
    end
    drain();
    if (late_cancels_streaming == 0) fail("no cancel arrived while a payload was streaming");
  endtask

  // ==========================================================================
  // List size phases
  // ==========================================================================

  // L = 8 and L = 16 decodes follow each other straight away, in both orders
  task automatic phase_list_order();
    bit order[8] = '{0, 1, 0, 1, 1, 0, 0, 1};
    new_phase("list_order", 0, 1);
    pay_ready_percent = 100;
    for (int c = 0; c < 4; c++) begin
      foreach (order[i]) begin
        ksc_core_job job;
        real snr = rng.coin() ? 20.0 : -4.0 + 6.0 * rng.uniform();
        case (c)
          0: job = make_job("list_order", rng.range(A_MIN, A_MAX), 864, CH_AWGN, snr, rng.range(0, 1));
          1: job = make_job("list_order", rng.range(A_MIN, a_top(e_of(0))), e_of(0), CH_AWGN, snr, rng.range(0, 1));
          2: job = make_uci_job("list_order_uci", rng.range(UCI_A_MIN, 400), UCI_BUDGET_E, CH_AWGN, snr, 0);
          default: job = random_uci_job("list_order_uci", rng.range(0, 1));
        endcase
        job.list16        = order[i];
        job.release_delay = rng.range(0, 2);
        run(job);
      end
    end
    drain();
    $display("list_order: %0d switches from L = 8 to 16, %0d from 16 to 8", switches_up,
             switches_down);
    if (switches_up == 0 || switches_down == 0)
      fail("L = 8 and L = 16 decodes did not follow each other in both orders");
  endtask

  // A cancel inside an L = 16 decode, then L = 8 and L = 16 decodes of the same core
  task automatic phase_cancel_long();
    new_phase("cancel_l16", 0, 0);
    pay_ready_percent = 50;
    for (int i = 0; i < 4; i++) begin
      ksc_core_job job;
      if (i % 2 == 0) job = make_job("cancel_l16", 60 + 25 * i, 864, CH_AWGN, 20.0, 0);
      else
        job = make_uci_job("cancel_l16_uci", rng.range(100, 900), UCI_BUDGET_E, CH_AWGN, 20.0, 0);
      job.list16       = 1;
      job.cancel       = 1;
      job.cancel_delay = -1;
      run(job);
      job = make_job("after_cancel_l8", rng.range(A_MIN, A_MAX), 864, CH_AWGN, 20.0, 0);
      job.list16 = 0;
      run(job);
      job = make_job("after_cancel_l16", rng.range(A_MIN, A_MAX), 864, CH_AWGN, 20.0, 0);
      job.list16 = 1;
      run(job);
    end
    drain();
    if (long_cancels == 0 || short_after_long_cancel == 0)
      fail("no L = 8 decode followed a cancelled L = 16 decode");
  endtask

  // Corner cases of the list at L = 16, each counted by the model
  task automatic phase_corners_long(int jobs);
    channel_e kinds[6] = '{CH_ZERO, CH_SAT, CH_SAT_CHAN, CH_NOISE, CH_AWGN, CH_AWGN};
    new_phase("corners_l16", 0, 1);
    pay_ready_percent = 100;
    for (int i = 0; i < jobs; i++) begin
      ksc_core_job job;
      channel_e kind = kinds[i%6];
      real snr = (i % 6 == 4) ? -6.0 + 4.0 * rng.uniform() : 1.0 + 3.0 * rng.uniform();
      if (i % 7 == 6)
        job = make_uci_job($sformatf("corner_uci_%s", kind.name()), rng.range(200, 900),
                           UCI_BUDGET_E, kind, snr, 0);
      else
        job = make_job($sformatf("corner_%s", kind.name()), rng.range(60, A_MAX), 864, kind, snr,
                       (i / 6) % 2 == 0);
      job.list16 = 1;
      run(job);
    end
    drain();
    $display(
        "corners_l16: %0d early stops, %0d metric saturations, %0d SPC and %0d rate-1 splits with 16 live paths, %0d metric ties",
        long_early_stops, long_sat_hits, long_spc_full_splits, long_rate1_full_splits,
        long_metric_ties);
    if (long_early_stops == 0) fail("no L = 16 decode stopped early with all 16 paths failed");
    if (long_sat_hits == 0) fail("no L = 16 metric saturated");
    if (long_spc_full_splits == 0) fail("no SPC split with 16 live paths");
    if (long_rate1_full_splits == 0) fail("no rate-1 split with 16 live paths");
    $display("corners_l16: %0d splits of 32 equal candidates, %0d size-8 nodes reading copies",
             equal_splits, copy_read_nodes);
    if (equal_splits == 0) fail("no split of 32 equal candidates at L = 16");
    if (copy_read_nodes == 0)
      fail("no size-8 rate-1 or SPC node whose next split reads a copied slot at L = 16");
  endtask

  // ==========================================================================
  // Frame sets of the core unit testbench
  // ==========================================================================

  // These files hold code tables instead of a code, so each frame's code is found among the
  // model's codes of its size by comparing the tables
  function automatic ksc_model_code unit_code(int n_log, int a, int k, bit pbch,
                                              logic [CRC_W-1:0] seed,
                                              const ref logic [CODE_DATA_W-1:0] frozen[],
                                              const ref logic [CODE_DATA_W-1:0] info[]);
    int e_list[$];
    if (pbch) e_list.push_back(PBCH_E);
    else begin
      for (int al_log = 0; al_log <= AL_LOG_MAX; al_log++) e_list.push_back(e_of(al_log));
      e_list.push_back(1 << n_log);
    end
    foreach (e_list[i]) begin
      ksc_model_code code;
      bit            same;
      if (e_list[i] < k) continue;
      code = new(a, e_list[i], pbch);
      same = code.n_log == n_log && code.k == k && code.seed == seed &&
          code.info_words() == info.size();
      for (int w = 0; same && w < code.frozen_words(); w++)
      same = code.frozen_word(w) == frozen[w];
      foreach (info[w]) if (same && code.info_word(w) != info[w]) same = 0;
      if (same) return code;
    end
    return null;
  endfunction

  task automatic phase_unit_frames(string path);
    int fd;
    int count;
    int cross_checked = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "%s: no frame count", path);
    $display("phase unit_frames at cycle %0d: %0d frames from %s", cycle, count, path);
    phase_gate[0] = 0;
    phase_gate[1] = 0;
    for (int f = 0; f < count; f++) begin
      string                  tag;
      int                     n_log;
      int                     a;
      int                     k;
      int                     dtype;
      logic [NUM_RNTI-1:0]    mask;
      logic [   CRC_W-1:0]    seed;
      int                     group;
      int                     ctx;
      int                     et_en;
      int                     rnti_index;
      int                     words;
      int                     file_status;
      int                     file_cycles;
      int                     gate_fields[6];
      bit                     gated = 0;
      logic [  RNTI_W-1:0]    table_values[NUM_RNTI];
      logic [CODE_DATA_W-1:0] frozen      [];
      logic [CODE_DATA_W-1:0] info        [];
      logic [     LLR_W-1:0]  llr;
      int                     found       [NUM_RNTI];
      int                     path_index  [NUM_RNTI];
      int                     metric      [NUM_RNTI];
      logic [     A_MAX-1:0]  payload     [NUM_RNTI];
      bit                     reload = 0;
      ksc_core_job            job;

      // header, tables, LLRs and the file's own results
      if ($fscanf(
              fd,
              "%s %d %d %d %d %h %h %h %d %d %d %d %d %d",
              tag,
              n_log,
              a,
              k,
              dtype,
              mask,
              seed,
              group,
              ctx,
              et_en,
              rnti_index,
              words,
              file_status,
              file_cycles
          ) != 14 || tag != "frame")
        $fatal(1, "%s: frame %0d: bad header", path, f);
      void'($fscanf(fd, "%s", tag));
      if (tag == "gate") begin
        foreach (gate_fields[g]) void'($fscanf(fd, "%d", gate_fields[g]));
        gated = gate_fields[0] != 0;
        void'($fscanf(fd, "%s", tag));
      end
      if (tag != "rnti") $fatal(1, "%s: frame %0d: bad rnti tag %s", path, f, tag);
      foreach (table_values[r]) void'($fscanf(fd, "%h", table_values[r]));
      void'($fscanf(fd, "%s", tag));
      frozen = new[N_DCI_MAX / CODE_DATA_W];
      foreach (frozen[w]) void'($fscanf(fd, "%h", frozen[w]));
      void'($fscanf(fd, "%s", tag));
      info = new[words];
      foreach (info[w]) void'($fscanf(fd, "%h", info[w]));
      void'($fscanf(fd, "%s", tag));
      if (tag != "llr") $fatal(1, "%s: frame %0d: bad llr tag %s", path, f, tag);

      job       = new;
      job.code  = unit_code(n_log, a, k, dtype == DESC_PBCH, seed, frozen, info);
      job.chan  = new[1 << n_log];
      foreach (job.chan[i]) begin
        void'($fscanf(fd, "%h", llr));
        job.chan[i] = int'(signed'(llr));
      end
      for (int r = 0; r < NUM_RNTI; r++) begin
        if ($fscanf(fd, "%s %d %d %d %h", tag, found[r], path_index[r], metric[r], payload[r]) != 5 ||
            tag != "r")
          $fatal(1, "%s: frame %0d: bad result line", path, f);
      end
      if (job.code == null) $fatal(1, "%s: frame %0d: no model code has its tables", path, f);

      // table and early termination per context
      foreach (table_values[r]) if (phase_table[r] != table_values[r]) reload = 1;
      if (reload || f == 0) begin
        phase_table = table_values;
        load_table(0, 1);
      end

      job.id            = jobs_made++;
      job.label         = $sformatf("unit frame %0d", f);
      job.group         = pick_group();
      job.list16        = pick_list();
      job.ctx           = et_en;
      job.et_en         = phase_et[job.ctx];
      job.rnti_table    = phase_table;
      job.tx_index      = rnti_index;
      job.rnti_mask     = mask;
      job.release_delay = rng.range(0, 3);
      job.clean         = 0;
      job.predict(decoder);

      // the file's results come from an independent L = 8 decoder without the gate
      if (!job.list16 && !gated) begin
        cross_checked++;
        if (int'(job.status) != file_status)
          fail($sformatf("%s: model status %s, frame file %0d", job.describe(), job.status.name(),
                         file_status));
        for (int r = 0; r < NUM_RNTI; r++) begin
          bit same = job.result[r].found == found[r];
          if (same && found[r]) begin
            same = job.result[r].path == path_index[r] && int'(job.result[r].metric) == metric[r];
            for (int i = 0; same && i < a; i++)
            same = job.found_payload[job.result[r].path][i] == payload[r][i];
          end
          if (!same)
            fail($sformatf("%s: model and frame file disagree on rnti %0d", job.describe(), r));
        end
      end
      run(job);
    end
    $fclose(fd);
    drain();
    $display("unit_frames: %0d frames, %0d L = 8 frames against the file's own results", count,
             cross_checked);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  function automatic void split_list(string text, ref string items[$]);
    int from = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > from) items.push_back(text.substr(from, i - 1));
        from = i + 1;
      end
    end
  endfunction

  initial begin
    string phases;
    string path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 40;
    if (!$value$plusargs("phases=%s", phases)) phases = "all";
    if (!$value$plusargs("pay_ready=%d", pay_ready_percent)) pay_ready_percent = 100;
    if (!$value$plusargs("list=%s", list_mode)) list_mode = "8";
    if (!(list_mode inside {"8", "16", "mix"})) $fatal(1, "+list=%s, expected 8, 16 or mix", list_mode);
    uci_clean_frames = $test$plusargs("uci_clean");
    rng              = new(longint'(seed));
    pay_rng          = new(longint'(seed) + 64'd7919);
    list_rng         = new(longint'(seed) + 64'd104729);
    decoder          = new;
    $display("tb_core: seed %0d count %0d phases %s list %s", seed, count, phases, list_mode);

    foreach (phase_gate[c]) phase_gate[c] = 0;
    foreach (cancel_at[g]) begin
      cancel_at[g]     = 0;
      release_count[g] = 0;
      release_seen[g]  = 0;
    end
    idle_writes();
    chan_if.core <= '0;
    code_if.core <= '0;
    ctx_if.open  <= '0;
    ctx_if.valid <= '1;
    ctx_if.cfg   <= '0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    ctx_if.open <= '1;
    @(posedge clk);
    ctx_if.open <= '0;

    if (phases == "all" || phases == "cycles") begin
      if (list_mode != "16") phase_cycles(0);
      if (list_mode != "8") phase_cycles(1);
    end
    if (phases == "all" || phases == "sweep_n") phase_sweep_n();
    if (phases == "all" || phases == "k_range") phase_k_range();
    if (phases == "all" || phases == "modes") phase_modes();
    if (phases == "all" || phases == "cancel") phase_cancel();
    if (phases == "all" || phases == "hostile") phase_hostile(count);
    if (phases == "all" || phases == "random") phase_random(count);
    if (phases == "uci" || phases == "uci_cycles") begin
      if (list_mode != "16") phase_uci_cycles(0);
      if (list_mode != "8") phase_uci_cycles(1);
    end
    if (phases == "uci" || phases == "uci_random") phase_uci_random(count);
    if (phases == "uci" || phases == "uci_mix") phase_uci_mix(count);
    if (phases == "uci" || phases == "uci_cancel") phase_uci_cancel();
    if (phases == "list" || phases == "list_order") phase_list_order();
    if (phases == "list" || phases == "cancel_l16") phase_cancel_long();
    if (phases == "list" || phases == "corners_l16") phase_corners_long(count);
    if ($value$plusargs("frames=%s", path)) begin
      string paths[$];
      split_list(path, paths);
      foreach (paths[i]) phase_frames(paths[i]);
    end
    if ($value$plusargs("unit_frames=%s", path)) begin
      string paths[$];
      split_list(path, paths);
      foreach (paths[i]) phase_unit_frames(paths[i]);
    end
    drain();

    $display(
        "tb_core: %0d decodes checked, %0d found RNTI results, %0d early stops, %0d cancels, %0d cycle misses",
        decodes_checked, found_checked, early_stops, cancels_seen, cycle_misses);
    $display(
        "tb_core: model saw %0d SPC splits with a full list, %0d metric ties, %0d metric saturations",
        spc_full_splits, metric_ties, sat_hits);
    if (phases == "all") begin
      if (spc_full_splits == 0) fail("no SPC split with a full list was exercised");
      if (sat_hits == 0) fail("no metric saturation at 2047 was exercised");
      if (cancels_seen == 0 || early_stops == 0)
        fail("cancel or early termination was not exercised");
    end
    $display(
        "tb_core: %0d UCI results checked, %0d passed their CRC, %0d payload streams, %0d stall cycles, %0d late cancels (%0d while streaming), %0d over the cycle budget",
        uci_checked, uci_passed, streams_done, pay_stalls, late_cancels, late_cancels_streaming,
        budget_misses);
    if (pay_jobs.size() != 0 || pay_streams.size() != 0 || pay_in_stream)
      fail($sformatf(
           "%0d UCI results without a payload, %0d payloads without a UCI result",
           pay_jobs.size(),
           pay_streams.size() + pay_in_stream
           ));
    if (streams_matched != uci_results)
      fail($sformatf("%0d UCI results but %0d payload streams", uci_results, streams_matched));
    if (phases.substr(0, 2) == "uci" && uci_checked == 0) fail("no UCI result was checked");
    if ((phases == "uci" || phases == "uci_random" || phases == "uci_mix") && pay_stalls == 0)
      fail("the payload stream was never held by ready");
    $display("tb_core: %0d decodes at L = 8 and %0d at L = 16, %0d released-figure misses",
             list_checked[0], list_checked[1], released_misses);
    if (list_mode == "16" && list_checked[1] == 0) fail("no L = 16 decode under +list=16");
    if (list_mode == "mix" && (list_checked[0] == 0 || list_checked[1] == 0))
      fail("+list=mix ran only one list size");
    if (decodes_checked != jobs_made)
      fail($sformatf("%0d jobs but %0d results", jobs_made, decodes_checked));
    if (errors != 0 || decodes_checked == 0) $fatal(1, "tb_core: FAIL, %0d errors", errors);
    $display("tb_core: PASS");
    $display("TEST PASSED");
    $finish;
  end

endmodule
