// ----------------------------------------------------------------------------
// tb_ksc_rate_recovery.sv : rate-recovery unit testbench
// ----------------------------------------------------------------------------

module tb_ksc_rate_recovery;
  import ksc_pkg::*;
  import ksc_front_ref_pkg::*;
  import ksc_unit_tb_pkg::*;

  // ==========================================================================
  // Clock, reset and interfaces
  // ==========================================================================

  // The testbench drives one time unit after a rising edge and samples at the falling edge.
  // A normal run takes about 51,000 cycles, the UCI vectors about 200,000 and the cancel test
  // about 120,000 more.
  localparam longint MAX_CYCLES = 700_000;

  logic   clk;
  longint cycle;
  logic   rst_n;

  ksc_unit_clock #(
      .MAX_CYCLES(MAX_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  ksc_job_if job ();
  ksc_ctx_if ctx ();
  ksc_sbrd_if rd ();
  ksc_chan_if chan ();

  ksc_rate_recovery dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .ctx  (ctx),
      .rd   (rd),
      .chan (chan)
  );

  ksc_unit_report report = new("tb_ksc_rate_recovery", 3000);
  int unsigned    seed;

  // Cancel flags per table entry. Jobs of the normal tests use groups 0 to 31, whose flags stay
  // clear, while the flags of entries 32 to 63 change at random.
  localparam int CANCEL_LIMIT = 16;

  logic   [TABLE_DEPTH-1:0] cancel_flags;
  longint                   cancel_cycle      [TABLE_DEPTH];
  longint                   taken_cycle       [TABLE_DEPTH];
  int                       forced_group;
  int                       forced_core;
  longint                   offer_cycle;
  int                       offered_cancelled;
  int                       offered_worst;
  int                       reading_group;
  bit                       reading_valid;
  int                       cancel_done;
  int                       cancel_cut;
  int                       cancel_mid_drain;
  int                       cancel_between;
  int                       cancel_worst;
  int                       cancel_worst_rows;

  assign job.cancel = cancel_flags;

  // A group whose job has sent its last row has retired, and its flag is not set again
  task automatic cancel_group(input int group, input bit pending);
    if (pending && !cancel_flags[group]) begin
      cancel_flags[group] = 1'b1;
      cancel_cycle[group] = cycle;
    end
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  function automatic void check(input bit ok, input string what);
    report.check(ok, what, cycle);
  endfunction

  function automatic void fail(input string what);
    check(1'b0, what);
  endfunction

  // ==========================================================================
  // Soft-bit memory model
  // ==========================================================================

  typedef logic [ROW_W-1:0] row_t;

  row_t bank_mem[NUM_CTX][BANK_ROWS];

  typedef struct {
    row_t data;
    int   due;
  } rsp_t;

  rsp_t rsp_queue[$];
  int ready_percent;
  int latency_min;
  int latency_max;
  int last_due;
  int requests;

  function automatic int llr_at(input int bank, input int index);
    row_t row;
    row = bank_mem[bank][index/LANES];
    return $signed(row[(index%LANES)*LLR_CH_W+:LLR_CH_W]);
  endfunction

  task automatic fill_banks();
    for (int b = 0; b < NUM_CTX; b++) begin
      for (int r = 0; r < BANK_ROWS; r++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          bank_mem[b][r][lane*LLR_CH_W+:LLR_CH_W] = LLR_CH_W'($urandom());
        end
      end
    end
  endtask

  // Cycle in which the request now presented first appeared, since a refused one is held
  longint presented_cycle;
  bit     presented_held;
  int     refusals;

  // requests are sampled at the falling edge, responses driven after the rising edge
  always @(negedge clk) begin
    if (rd.req_valid && !presented_held) presented_cycle = cycle;
    presented_held = rst_n && rd.req_valid && !rd.req_ready;
    refusals = presented_held ? refusals + 1 : 0;
    if (!rst_n) begin
      rsp_queue.delete();
      last_due = 0;
    end else if (rd.req_valid && rd.req_ready) begin
      rsp_t item;
      if (int'(rd.req_row) >= BANK_ROWS) begin
        fail($sformatf("read of row %0d", rd.req_row));
        item.data = 'x;
      end else begin
        item.data = bank_mem[rd.req_bank][rd.req_row];
      end
      item.due = cycle + $urandom_range(latency_min, latency_max);
      if (item.due <= last_due) item.due = last_due + 1;
      last_due = item.due;
      rsp_queue.push_back(item);
      requests++;
      // a request first presented after the cycle that takes the flag breaks the cancel
      if (reading_valid && cancel_flags[reading_group] && presented_cycle > cancel_cycle[reading_group] + 1) begin
        fail($sformatf(
             "row read presented %0d cycles after the cancel of group %0d",
             presented_cycle - cancel_cycle[reading_group],
             reading_group
             ));
      end
    end
  end

  initial begin
    rd.req_ready = 1'b0;
    rd.rsp_valid = 1'b0;
    rd.rsp_data  = '0;
    forever begin
      tick();
      // a request refused four times is taken next, as the soft-bit buffer guarantees
      rd.req_ready = rst_n && (($urandom_range(99) < ready_percent) || (refusals >= 4));
      if (rst_n && rsp_queue.size() > 0 && rsp_queue[0].due <= cycle) begin
        rd.rsp_valid = 1'b1;
        rd.rsp_data  = rsp_queue.pop_front().data;
      end else begin
        rd.rsp_valid = 1'b0;
        rd.rsp_data  = 'x;
      end
    end
  end

  // ==========================================================================
  // Reference rate recovery
  // ==========================================================================

  codeword_t expect_queue   [$];
  int        expect_group   [$];
  codeword_t uci_expect     [$];
  longint    expect_accept  [$];
  int        codewords_done;
  int        mode_count     [3];
  int        n_count        [int];
  int        phase_count    [4];

  function automatic codeword_t expect_job(input int core, input int bank, input int carrier,
                                           input int cce, input bit pbch, input int al_log,
                                           input int a);
    int e, first, cce_abs;
    int e_llr[$];
    e       = pbch ? PBCH_E : CCE_LLRS << al_log;
    cce_abs = int'(ctx.cfg[bank].region_base[carrier]) * 4 + cce;
    first   = cce_abs * CCE_LLRS;
    for (int m = 0; m < e; m++) e_llr.push_back(llr_at(bank, first + m));
    return recover(e_llr, pbch ? PBCH_K : a + CRC_W, core, cce_abs % 4);
  endfunction

  // Channel LLRs of a UCI segment of a payload bits from its E_r received soft bits. The
  // coded-bit interleaver of TS 38.212 section 5.4.1.3 writes e row by row into a triangle of T
  // rows and reads it by columns, so the k-th soft bit is e of the k-th cell in column order.
  function automatic codeword_t expect_uci(input int llr[$], input int a);
    int e, k, side, index;
    int e_llr[$];
    e    = llr.size();
    k    = a + ((a <= UCI_A_PC_MAX) ? CRC6_W : CRC11_W);
    side = 0;
    while (side * (side + 1) / 2 < e) side++;
    repeat (e) e_llr.push_back(0);
    index = 0;
    for (int column = 0; column < side; column++) begin
      for (int row = 0; row < side - column; row++) begin
        int position;
        position = row * side - row * (row - 1) / 2 + column;
        if (position < e) begin
          e_llr[position] = llr[index];
          index++;
        end
      end
    end
    return recover(e_llr, k, 0, -1, N_LOG_MAX);
  endfunction

  // ==========================================================================
  // Channel monitor
  // ==========================================================================

  function automatic int jobs_of_group(input int group);
    int count;
    count = 0;
    foreach (expect_group[i]) if (expect_group[i] == group) count++;
    return count;
  endfunction

  // Rows of one job are contiguous per core. The zero row of a cancelled job may come between
  // the rows of the other core's job, or ahead of an earlier job of the other core, but never
  // ahead of an earlier job of its own core.
  int     out_row      [2];
  int     current_group[2];
  longint core_last_row[2];
  int     last_cycles  [$];
  longint first_cycles [$];
  int     cancel_rows  [$];
  longint job_cycles;
  int     uci_count    [3];

  always @(negedge clk) begin
    if (!rst_n) begin
      expect_queue.delete();
      expect_group.delete();
      expect_accept.delete();
      out_row       = '{0, 0};
      core_last_row = '{0, 0};
    end else if (chan.valid) begin
      int core;
      int current;
      core    = int'(chan.core);
      current = -1;
      if (out_row[core] == 0) begin
        foreach (expect_queue[i]) if (current < 0 && expect_queue[i].core == core) current = i;
        if (current >= 0) current_group[core] = expect_group[current];
      end else begin
        foreach (expect_group[i])
        if (current < 0 && expect_group[i] == current_group[core]) current = i;
      end
      if (current < 0) begin
        fail("channel row without an accepted job of its core");
      end else begin
        codeword_t word;
        int        group;
        bit        cancelled;
        bit        zero_row;
        word      = expect_queue[current];
        group     = expect_group[current];
        cancelled = cancel_flags[group];
        if (out_row[core] == 0) first_cycles.push_back(cycle);
        if (out_row[core] == 0 && current != 0 && !cancelled) begin
          fail($sformatf("job of group %0d sent ahead of %0d earlier jobs", group, current));
        end
        zero_row = 1'b1;
        for (int i = 0; i < CHAN_ROW_LLRS; i++) zero_row &= chan.data[i] == '0;
        if (int'(chan.row) != out_row[core])
          fail($sformatf("channel row %0d, expected %0d", chan.row, out_row[core]));
        // A cancelled job may end on any row, and that row carries zeros
        if (!(cancelled && chan.last && zero_row))
          for (int i = 0; i < CHAN_ROW_LLRS; i++) begin
            check(chan.data[i] === LLR_W'(word.llr[out_row[core]*CHAN_ROW_LLRS+i]), $sformatf(
                  "N %0d mode %0d position %0d: %0d, expected %0d",
                  word.n,
                  word.mode,
                  out_row[core] * CHAN_ROW_LLRS + i,
                  $signed(
                      chan.data[i]
                  ),
                  word.llr[out_row[core]*CHAN_ROW_LLRS+i]
                  ));
          end
        if (chan.last != (out_row[core] == word.n / CHAN_ROW_LLRS - 1) && !(cancelled && chan.last)) begin
          fail($sformatf("last %0b on row %0d of N %0d", chan.last, out_row[core], word.n));
        end
        if (chan.last || out_row[core] == word.n / CHAN_ROW_LLRS - 1) begin
          if (cancelled) begin
            longint from;
            int     latency;
            // Counted from the later of the cancel and the taking of the job, and from the
            // last row of an earlier job of the same core, which the scheduler never leaves in
            // rate recovery beside a later one
            from = (taken_cycle[group] > cancel_cycle[group]) ? taken_cycle[group] : cancel_cycle[group];
            if (core_last_row[core] > from) from = core_last_row[core];
            latency = int'(cycle - from);
            if (out_row[core] < word.n / CHAN_ROW_LLRS - 1) cancel_cut++;
            if (out_row[core] > 0 && out_row[core] < word.n / CHAN_ROW_LLRS - 1) cancel_mid_drain++;
            if (out_row[1-core] != 0) cancel_between++;
            cancel_done++;
            if (latency > cancel_worst) begin
              cancel_worst = latency;
              cancel_worst_rows = out_row[core] + 1;
            end
            check(latency <= CANCEL_LIMIT, $sformatf(
                  "cancelled job's last row %0d cycles after the cancel, above %0d",
                  latency,
                  CANCEL_LIMIT
                  ));
            cancel_rows.push_back(out_row[core]);
            // The group retires after the last row of its last job, and its entry is free
            // again. Both segments of a UCI belong to one group.
            if (jobs_of_group(group) == 1) cancel_flags[group] = 1'b0;
          end
          job_cycles = cycle - expect_accept[current];
          expect_group.delete(current);
          expect_queue.delete(current);
          expect_accept.delete(current);
          out_row[core] = 0;
          core_last_row[core] = cycle;
          codewords_done++;
          mode_count[word.mode]++;
          n_count[word.n]++;
          if (word.cce_phase >= 0) phase_count[word.cce_phase]++;
          else uci_count[word.mode]++;
          last_cycles.push_back(cycle);
        end else begin
          out_row[core]++;
        end
      end
    end
  end

  // ==========================================================================
  // Job driver
  // ==========================================================================

  int cb_percent;
  int jobs_accepted;
  int accept_cycles [$];


  initial begin
    job.cb_ready = 1'b0;
    forever begin
      tick();
      job.cb_ready = ($urandom_range(99) < cb_percent);
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      if (job.rr_ready) fail("job ready in reset");
    end else if (job.valid && job.rr_ready && job.cb_ready) begin
      if (job.uci) begin
        codeword_t word;
        if (uci_expect.size() == 0) begin
          fail("UCI job without expected channel LLRs");
        end else begin
          word      = uci_expect.pop_front();
          word.core = int'(job.core);
          expect_queue.push_back(word);
        end
      end else begin
        expect_queue.push_back(expect_job(
                               int'(job.core),
                               int'(job.ctx),
                               int'(job.carrier),
                               int'(job.cce),
                               job.dtype == DESC_PBCH,
                               int'(job.al_log),
                               int'(job.a)
                               ));
      end
      expect_accept.push_back(cycle);
      expect_group.push_back(int'(job.group));
      taken_cycle[int'(job.group)] = cycle;
      // A job cancelled before its offer is taken without waiting for the reads ahead
      if (cancel_flags[int'(job.group)] && cancel_cycle[int'(job.group)] <= offer_cycle) begin
        offered_cancelled++;
        if (cycle - offer_cycle > offered_worst) offered_worst = int'(cycle - offer_cycle);
        check(cycle - offer_cycle <= 2, $sformatf(
              "cancelled job taken %0d cycles after its offer", cycle - offer_cycle));
      end
      // a job cancelled when taken reads nothing, and the reads go on for the job ahead
      if (!cancel_flags[int'(job.group)]) begin
        reading_group = int'(job.group);
        reading_valid = 1'b1;
      end
      jobs_accepted++;
      accept_cycles.push_back(cycle);
    end
  end

  // Offers one job and waits until both front-end units take it.
  task automatic send_job(input int bank, input int carrier, input int cce, input bit pbch,
                          input int al_log, input int a, input int gap = 0);
    repeat (gap) tick();
    job.valid   = 1'b1;
    offer_cycle = cycle;
    job.dtype   = pbch ? DESC_PBCH : DESC_DCI;
    job.uci     = 1'b0;
    job.ctx     = CTX_W'(bank);
    job.carrier = CARRIER_W'(carrier);
    job.cce     = CCE_W'(cce);
    job.al_log  = AL_LOG_W'(al_log);
    job.a       = A_W'(a);
    job.core    = CORE_W'((forced_core >= 0) ? forced_core : $urandom_range(1));
    if (forced_group >= 0) begin
      job.group = GROUP_W'(forced_group);
    end else begin
      job.group = GROUP_W'($urandom_range(31));
      cancel_flags[TABLE_DEPTH-1:TABLE_DEPTH/2] = $urandom();
    end
    forever begin
      @(negedge clk);
      if (rst_n && job.rr_ready && job.cb_ready) break;
    end
    tick();
    job.valid = 1'b0;
  endtask

  // Offers one UCI segment, whose expected channel LLRs wait in uci_expect
  task automatic send_uci(input int bank, input int carrier, input int offset, input int a,
                          input int e, input bit segment = 1'b0);
    job.valid      = 1'b1;
    offer_cycle    = cycle;
    job.dtype      = DESC_UCI;
    job.uci        = 1'b1;
    job.uci_seg    = segment;
    job.uci_a      = UCI_A_W'(a);
    job.uci_e      = UCI_ER_W'(e);
    job.uci_offset = UCI_OFFSET_W'(offset);
    job.ctx        = CTX_W'(bank);
    job.carrier    = CARRIER_W'(carrier);
    job.cce        = '0;
    job.al_log     = '0;
    job.a          = '0;
    job.core       = CORE_W'((forced_core >= 0) ? forced_core : $urandom_range(1));
    job.group      = GROUP_W'((forced_group >= 0) ? forced_group : $urandom_range(31));
    forever begin
      @(negedge clk);
      if (rst_n && job.rr_ready && job.cb_ready) break;
    end
    tick();
    job.valid = 1'b0;
    job.uci   = 1'b0;
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (expect_queue.size() != 0 && waited < limit) begin
      tick();
      waited++;
    end
    if (expect_queue.size() != 0)
      fail($sformatf("%0d codewords missing after %0d cycles", expect_queue.size(), limit));
  endtask

  // Random region bases, keeping room for a CCE offset up to 400
  task automatic random_regions();
    for (int x = 0; x < NUM_CTX; x++) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        ctx.cfg[x].region_base[c] = REGION_BASE_W'($urandom_range(24));
        ctx.cfg[x].region_size[c] = CCE_CNT_W'(400);
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Every reachable N, mode and lane phase, with the puncture-versus-shorten boundaries
  task automatic test_directed();
    int payloads[$];
    int al_log;
    for (int al = 0; al <= AL_LOG_MAX; al++) begin
      case (al)
        0: payloads = '{12, 23, 24, 84};
        1: payloads = '{12, 70, 71, 140};
        default: payloads = '{12, 140};
      endcase
      foreach (payloads[p]) begin
        for (int phase = 0; phase < 4; phase++) begin
          send_job($urandom_range(1), $urandom_range(7), 4 * $urandom_range(80) + phase, 0, al,
                   payloads[p]);
        end
      end
    end
    for (int phase = 0; phase < 4; phase++) begin
      send_job($urandom_range(1), $urandom_range(7), 4 * $urandom_range(80) + phase, 1, 0, 0);
    end
    wait_idle(5000);
  endtask

  task automatic test_random(input int jobs);
    for (int j = 0; j < jobs; j++) begin
      int al;
      bit pbch;
      pbch = ($urandom_range(15) == 0);
      al   = $urandom_range(AL_LOG_MAX);
      send_job($urandom_range(1), $urandom_range(7), $urandom_range(400), pbch, al, $urandom_range(
               A_MIN, A_MAX), ($urandom_range(3) == 0) ? $urandom_range(300) : 0);
    end
    wait_idle(20000);
  endtask

  // Reset with jobs in flight, one of them a UCI segment, then a job in the first cycle after it
  task automatic test_reset();
    int reset_end;
    int index;
    index = $urandom_range(kept_uci.size() - 1);
    place_uci(kept_uci[index]);
    fork
      begin
        for (int j = 0; j < 6; j++) begin
          if (j == 1)
            send_uci(kept_uci[index].bank, kept_uci[index].carrier, kept_uci[index].offset,
                     kept_uci[index].a, kept_uci[index].e);
          else send_job($urandom_range(1), $urandom_range(7), $urandom_range(400), 0, 4, 40);
        end
      end
      begin
        repeat (300) tick();
        rst_n = 1'b0;
        repeat (3) tick();
        rst_n = 1'b1;
      end
    join
    wait_idle(5000);
    // a job waiting through reset is taken in the first cycle after it
    cb_percent = 100;
    rst_n = 1'b0;
    fork
      send_job(0, 1, 5, 0, 2, 50);
      begin
        repeat (3) tick();
        rst_n = 1'b1;
        reset_end = cycle;
      end
    join
    if (accept_cycles[$] != reset_end) begin
      fail($sformatf("job after reset taken %0d cycles late", accept_cycles[$] - reset_end));
    end
    wait_idle(5000);
    cb_percent = 60;
  endtask

  // Back-to-back AL16 jobs with a read port that never refuses and answers in two cycles
  task automatic test_throughput(input int jobs, output real per_job);
    int first_last;
    ready_percent = 100;
    latency_min   = 2;
    latency_max   = 2;
    cb_percent    = 100;
    last_cycles.delete();
    for (int j = 0; j < jobs; j++)
      send_job($urandom_range(1), $urandom_range(7), $urandom_range(400), 0, 4, 12);
    wait_idle(jobs * 400);
    first_last = last_cycles[1];
    per_job = real'(last_cycles[jobs-1] - first_last) / real'(jobs - 2);
  endtask

  // UCI vectors kept for the cancel test
  typedef struct {
    int bank;
    int carrier;
    int base;
    int offset;
    int a;
    int e;
    int n;
    int mode;
    int llr[$];
    int expected[$];
  } uci_vector_t;

  localparam int KEEP_E_MAX = 2500;

  uci_vector_t kept_uci[$];

  // Writes a UCI vector's soft bits and queues its channel LLRs for the job that follows
  task automatic place_uci(input uci_vector_t vector);
    codeword_t word;
    int        first;
    ctx.cfg[vector.bank].region_base[vector.carrier] = REGION_BASE_W'(vector.base);
    first = vector.base * REGION_UNIT_CCES * CCE_LLRS + vector.offset;
    for (int m = 0; m < vector.e; m++) begin
      bank_mem[vector.bank][(first+m)/LANES][((first+m)%LANES)*LLR_CH_W+:LLR_CH_W] =
          LLR_CH_W'(vector.llr[m]);
    end
    word.core      = 0;
    word.n         = vector.n;
    word.cce_phase = -1;
    word.mode      = vector.mode;
    for (int j = 0; j < vector.n; j++) word.llr[j] = vector.expected[j];
    uci_expect.push_back(word);
  endtask

  // Jobs whose soft bits and channel LLRs come from the stimulus library. The reference above
  // must agree with them for DCI and PBCH, and the design is compared with the reference as for
  // every job. UCI segments are compared with the library's values directly, each between a
  // random DCI or PBCH job ahead of it and one behind it on the other bank. With timing_e set,
  // only UCI segments of E_r = timing_e run, alone, and their cycles from acceptance to the
  // last channel row are reported. With timing_e below zero the UCI vectors are only kept.
  task automatic test_vectors(input string path, input int timing_e = 0);
    int    fd;
    string tag;
    int bank, carrier, base, cce, pbch, al_log, a, n, e, first, value;
    int          expected    [N_MAX];
    int          vectors;
    int          uci_vectors;
    uci_vector_t kept;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("vector file %s not readable", path));
      return;
    end
    vectors     = 0;
    uci_vectors = 0;
    forever begin
      bit uci;
      if ($fscanf(fd, "%s", tag) != 1) begin
        fail("vector file ends without end line");
        break;
      end
      if (tag == "end") break;
      uci = tag == "uci";
      if (uci) begin
        if ($fscanf(fd, "%d %d %d %d %d %d %d", bank, carrier, base, cce, a, e, n) != 7) begin
          fail("vector file: bad uci line");
          break;
        end
        first = base * REGION_UNIT_CCES * CCE_LLRS + cce;
      end else begin
        if (tag != "job" || $fscanf(
                fd, "%d %d %d %d %d %d %d %d", bank, carrier, base, cce, pbch, al_log, a, n
            ) != 8) begin
          fail("vector file: bad job line");
          break;
        end
        e     = pbch ? PBCH_E : CCE_LLRS << al_log;
        first = (base * 4 + cce) * CCE_LLRS;
      end
      kept.bank    = bank;
      kept.carrier = carrier;
      kept.base    = base;
      kept.offset  = cce;
      kept.a       = a;
      kept.e       = e;
      kept.n       = n;
      kept.mode    = MODE_REPEAT;
      kept.llr.delete();
      kept.expected.delete();
      void'($fscanf(fd, "%s", tag));
      for (int m = 0; m < e; m++) begin
        void'($fscanf(fd, "%d", value));
        kept.llr.push_back(value);
        if (timing_e >= 0 && (!uci || timing_e == 0 || e == timing_e)) begin
          bank_mem[bank][(first+m)/LANES][((first+m)%LANES)*LLR_CH_W+:LLR_CH_W] = LLR_CH_W'(value);
        end
      end
      void'($fscanf(fd, "%s", tag));
      for (int j = 0; j < n; j++) begin
        void'($fscanf(fd, "%d", expected[j]));
        kept.expected.push_back(expected[j]);
      end
      if (uci) begin
        if (e < n) begin
          kept.mode = (16 * (a + ((a <= UCI_A_PC_MAX) ? CRC6_W : CRC11_W)) <= 7 * e) ?
              MODE_PUNCTURE : MODE_SHORTEN;
        end
        if (timing_e <= 0 && e <= KEEP_E_MAX) kept_uci.push_back(kept);
      end
      if (timing_e < 0) continue;
      if (timing_e != 0 && !(uci && e == timing_e)) continue;
      ctx.cfg[bank].region_base[carrier] = REGION_BASE_W'(base);
      if (uci) begin
        place_uci(kept);
        if (timing_e == 0) begin
          send_job(1 - bank, $urandom_range(7), $urandom_range(400), $urandom_range(3) == 0,
                   $urandom_range(AL_LOG_MAX), $urandom_range(A_MIN, A_MAX));
        end
        send_uci(bank, carrier, cce, a, e);
        if (timing_e == 0) begin
          send_job(1 - bank, $urandom_range(7), $urandom_range(400), $urandom_range(3) == 0,
                   $urandom_range(AL_LOG_MAX), $urandom_range(A_MIN, A_MAX));
        end
        wait_idle(20000);
        if (timing_e != 0) begin
          $display(
              "rate recovery: UCI segment E_r = %0d, N = %0d, %0d cycles from acceptance to the last channel row",
              e, n, job_cycles);
          uci_timing = job_cycles;
        end
        uci_vectors++;
      end else begin
        send_job(bank, carrier, cce, pbch[0], al_log, a);
        if (expect_queue.size() == 0 || expect_queue[$].n != n) begin
          fail($sformatf(
               "vector %0d: reference N differs from the stimulus library's %0d", vectors, n));
        end else begin
          for (int j = 0; j < n; j++) begin
            if (expect_queue[$].llr[j] != expected[j]) begin
              fail($sformatf(
                   "vector %0d position %0d: reference %0d, stimulus library %0d",
                   vectors,
                   j,
                   expect_queue[$].llr[j],
                   expected[j]
                   ));
            end
          end
        end
        wait_idle(2000);
      end
      vectors++;
    end
    $fclose(fd);
    $display("rate recovery: %0d vectors from the stimulus library, %0d of them UCI segments",
             vectors, uci_vectors);
    if (timing_e == 0 && (vectors < 50 || uci_vectors < 40)) fail("too few vectors");
    if (timing_e > 0 && uci_vectors == 0) fail($sformatf("no UCI vector of E_r = %0d", timing_e));
    if (timing_e < 0 && kept_uci.size() < 10) fail("too few UCI vectors kept");
  endtask

  // Pairs of AL16 or PBCH jobs, E = 1,728 or 864, on a read port that refuses most requests.
  // The second job, the first or both are cancelled at a random point of their reads, intake
  // or drain, or before the second is taken. Every cancelled job must end on a zero row marked
  // last, read nothing one cycle after its cancel, and leave the other job's rows intact.
  function automatic bit pending(input int group);
    foreach (expect_group[i]) if (expect_group[i] == group) return 1'b1;
    return 1'b0;
  endfunction

  // Offers the job of one side of a cancel pair: a UCI vector of the given bank, or an AL16 or
  // PBCH job of the given payload
  task automatic send_pair_job(input bit uci, input int index, input int a);
    if (uci)
      send_uci(kept_uci[index].bank, kept_uci[index].carrier, kept_uci[index].offset,
               kept_uci[index].a, kept_uci[index].e);
    else
      send_job($urandom_range(1), $urandom_range(7), $urandom_range(400), $urandom_range(5) == 0, 4,
               a);
  endtask

  // With uci set, either job of a pair is a kept UCI vector at random. Both vectors of a pair
  // lie in different banks, so that neither overwrites the other's soft bits.
  task automatic test_cancel(input int pairs, input bit uci = 1'b0);
    int saved_ready;
    saved_ready   = ready_percent;
    cancel_flags  = '0;
    ready_percent = 35;
    latency_min   = 1;
    latency_max   = 5;
    cb_percent    = 100;
    for (int p = 0; p < pairs; p++) begin
      int first_group;
      int first_core;
      int second_group;
      int pick;
      int offset;
      bit early;
      bit first_uci;
      bit second_uci;
      int first_index;
      int second_index;
      first_group  = 2 * (p % 32);
      second_group = first_group + 1;
      pick         = $urandom_range(5);
      early        = ($urandom_range(7) == 0);
      offset       = ($urandom_range(1) == 0) ? $urandom_range(120) : $urandom_range(700);
      first_core   = $urandom_range(1);
      first_uci    = uci && ($urandom_range(2) != 0);
      second_uci   = uci && ($urandom_range(2) != 0);
      first_index  = $urandom_range(kept_uci.size() - 1);
      do
      second_index = $urandom_range(kept_uci.size() - 1);
      while (first_uci && kept_uci[second_index].bank == kept_uci[first_index].bank);
      if (first_uci) place_uci(kept_uci[first_index]);
      if (second_uci) place_uci(kept_uci[second_index]);
      if (first_uci || second_uci) uci_pairs++;
      forced_core  = first_core;
      forced_group = first_group;
      send_pair_job(first_uci, first_index, 12);
      if (early && pick != 0) cancel_group(second_group, 1'b1);
      forced_core  = 1 - first_core;
      forced_group = second_group;
      send_pair_job(second_uci, second_index, 140);
      forced_group = -1;
      forced_core  = -1;
      // Pick 3 cancels the second job as the first starts its drain, which the second must
      // then wait for with its rows in flight: the longest case of the stop
      if (pick == 3) begin
        while (!(chan.valid && int'(chan.core) == first_core && chan.row == '0) &&
               pending(first_group)) tick();
      end else begin
        repeat (offset) tick();
      end
      case (pick)
        0: cancel_group(first_group, pending(first_group));
        1, 2, 3: cancel_group(second_group, pending(second_group));
        default: begin
          cancel_group(first_group, pending(first_group));
          cancel_group(second_group, pending(second_group));
        end
      endcase
      wait_idle(uci ? 8000 : 3000);
      if (cancel_flags[first_group] || cancel_flags[second_group])
        fail("cancelled job without a last row");
      cancel_flags[first_group]  = 1'b0;
      cancel_flags[second_group] = 1'b0;
    end
    ready_percent = saved_ready;
    cb_percent    = 60;
  endtask

  // The reference of UCI segments must agree with the stimulus library on every kept vector
  task automatic check_uci_reference();
    foreach (kept_uci[v]) begin
      codeword_t word;
      int        differ;
      word   = expect_uci(kept_uci[v].llr, kept_uci[v].a);
      differ = 0;
      for (int j = 0; j < kept_uci[v].n; j++) if (word.llr[j] != kept_uci[v].expected[j]) differ++;
      check(word.n == kept_uci[v].n && differ == 0, $sformatf(
            "UCI vector a = %0d, E_r = %0d: reference N %0d, stimulus library N %0d, %0d positions differ",
            kept_uci[v].a,
            kept_uci[v].e,
            word.n,
            kept_uci[v].n,
            differ
            ));
    end
    $display("rate recovery: UCI reference checked on %0d vectors of the stimulus library",
             kept_uci.size());
  endtask

  // A = 400 in E_UCI = 2,400 coded bits is sent as two segments of 200 payload bits in
  // E_r = 1,200, one after the other on one core and in one group
  localparam int SEGMENT_A = 200;
  localparam int SEGMENT_E = 1200;
  localparam int SWEEP = 6;
  localparam int FIRST_ROW_DELAY = 5;
  localparam int DATA_ROW_SHIFT = 3;

  // Offers one segment, whose channel LLRs come from the reference of UCI segments
  task automatic send_segment(input bit segment, input int bank, input int carrier,
                              input int offset);
    int first;
    int llr[$];
    first = int'(ctx.cfg[bank].region_base[carrier]) * REGION_UNIT_CCES * CCE_LLRS + offset +
        segment * SEGMENT_E;
    for (int m = 0; m < SEGMENT_E; m++) llr.push_back(llr_at(bank, first + m));
    uci_expect.push_back(expect_uci(llr, SEGMENT_A));
    send_uci(bank, carrier, offset + segment * SEGMENT_E, SEGMENT_A, SEGMENT_E, segment);
  endtask

  // The two segments of one UCI, accepted back to back. Returns the cycle of segment 0's
  // acceptance.
  task automatic send_segments(input int bank, input int carrier, input int offset, input int core,
                               input int group, output int accepted);
    forced_core  = core;
    forced_group = group;
    send_segment(1'b0, bank, carrier, offset);
    accepted = accept_cycles[$];
    send_segment(1'b1, bank, carrier, offset);
    forced_core  = -1;
    forced_group = -1;
  endtask

  // A two-segment UCI cancelled in the cycle of the last group of one segment's coded-bit
  // deinterleaver and in the cycles around it, each run followed by DCI jobs in both buffers.
  // The read port never refuses and answers in two cycles, so every run keeps the timing of an
  // uncancelled run of the same UCI. That run gives the last groups: the drain of a segment
  // starts in the cycle after its last group, and its first row leaves four cycles later. A
  // flag written in cycle c is seen by the unit in cycle c + 1.
  task automatic test_last_group(input int dci_jobs);
    int     bank;
    int     carrier;
    int     offset;
    int     core;
    int     group;
    int     accepted;
    longint last_group[2];
    int     rows_sent [2] [2*SWEEP+1];
    ready_percent = 100;
    latency_min   = 2;
    latency_max   = 2;
    cb_percent    = 100;
    cancel_flags  = '0;
    bank          = $urandom_range(1);
    carrier       = $urandom_range(7);
    offset        = $urandom_range(20000);
    core          = $urandom_range(1);
    group         = $urandom_range(31);

    // Uncancelled run
    first_cycles.delete();
    send_segments(bank, carrier, offset, core, group, accepted);
    wait_idle(4000);
    if (first_cycles.size() != 2) begin
      fail($sformatf("%0d first rows seen for the two segments", first_cycles.size()));
      return;
    end
    for (int s = 0; s < 2; s++) last_group[s] = first_cycles[s] - FIRST_ROW_DELAY - accepted;
    $display("rate recovery: last groups of the two segments %0d and %0d cycles after acceptance",
             last_group[0], last_group[1]);
    repeat (20) tick();

    // Cancelled runs
    for (int target = 0; target < 2; target++) begin
      for (int shift = -SWEEP; shift <= SWEEP; shift++) begin
        longint aim;
        cancel_rows.delete();
        send_segments(bank, carrier, offset, core, group, accepted);
        aim = accepted + last_group[target] + shift - 1;
        if (cycle > aim) fail($sformatf("cancel aim passed by %0d cycles", cycle - aim));
        while (cycle < aim) tick();
        cancel_group(group, pending(group));
        wait_idle(4000);
        if (cancel_flags[group]) fail("cancelled UCI without a last row");
        cancel_flags[group] = 1'b0;
        rows_sent[target][shift+SWEEP] = (cancel_rows.size() != 0) ? cancel_rows[0] : -1;
        for (int j = 0; j < dci_jobs; j++) begin
          send_job($urandom_range(1), $urandom_range(7), $urandom_range(400), 0, $urandom_range(
                   AL_LOG_MAX), $urandom_range(A_MIN, A_MAX));
        end
        wait_idle(4000);
        repeat (20) tick();
      end
    end

    // A cancel seen up to two cycles after the last group comes ahead of the first row, and a
    // later one ends the drain after rows. Any other step means the aim is lost.
    for (int target = 0; target < 2; target++) begin
      string rows;
      int    first_data;
      rows       = "";
      first_data = SWEEP + 1;
      for (int shift = SWEEP; shift >= -SWEEP; shift--) begin
        if (rows_sent[target][shift+SWEEP] > 0) first_data = shift;
      end
      for (int shift = -SWEEP; shift <= SWEEP; shift++) begin
        rows = {rows, $sformatf(" %0d", rows_sent[target][shift+SWEEP])};
      end
      $display(
          "rate recovery: segment %0d cancelled %0d to %0d cycles from its last group, rows sent:%s",
          target, -SWEEP, SWEEP, rows);
      check(first_data == DATA_ROW_SHIFT, $sformatf(
            "segment %0d: first rows sent at a cancel %0d cycles after the last group, expected %0d",
            target,
            first_data,
            DATA_ROW_SHIFT
            ));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  longint uci_timing;
  int     uci_pairs;

  initial begin
    real   per_job;
    string vector_path;
    bit    uci_cancel;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n             = 1'b0;
    codewords_done    = 0;
    jobs_accepted     = 0;
    requests          = 0;
    mode_count        = '{0, 0, 0};
    uci_count         = '{0, 0, 0};
    phase_count       = '{0, 0, 0, 0};
    ready_percent     = 70;
    latency_min       = 1;
    latency_max       = 5;
    cb_percent        = 60;
    cancel_flags      = '0;
    forced_group      = -1;
    forced_core       = -1;
    reading_group     = 0;
    reading_valid     = 1'b0;
    cancel_done       = 0;
    cancel_cut        = 0;
    cancel_mid_drain  = 0;
    cancel_between    = 0;
    offered_cancelled = 0;
    offered_worst     = -1;
    cancel_worst      = -1;
    ctx.open          = '0;
    ctx.valid         = '1;
    ctx.cfg           = '0;
    ctx.close         = '0;
    job_idle(job);
    fill_banks();
    random_regions();
    uci_pairs = 0;
    repeat (5) tick();
    rst_n = 1'b1;
    repeat (2) tick();

    // Cancels around the last group of a UCI segment, then DCI jobs
    if ($test$plusargs("uci_last_group")) begin
      if (!$value$plusargs("vectors=%s", vector_path)) fail("+vectors=FILE not given");
      else test_vectors(vector_path, -1);
      check_uci_reference();
      test_last_group(4);
      $display("rate recovery: %0d jobs, %0d codewords, %0d cancelled jobs, %0d cycles",
               jobs_accepted, codewords_done, cancel_done, cycle);
      report.finish();
    end

    // Cancelled UCI segments alone, beside DCI and PBCH jobs
    uci_cancel = $test$plusargs("uci_cancel");
    if (uci_cancel) begin
      if (!$value$plusargs("vectors=%s", vector_path)) fail("+vectors=FILE not given");
      else test_vectors(vector_path, -1);
      test_cancel(120, 1'b1);
      $display(
          "rate recovery: %0d cancel pairs with UCI segments, %0d cancelled jobs, %0d ended short, %0d of them in their drain, %0d between the rows of the other core, worst %0d cycles from cancel to last row (%0d rows sent, limit %0d)",
          uci_pairs, cancel_done, cancel_cut, cancel_mid_drain, cancel_between, cancel_worst,
          cancel_worst_rows, CANCEL_LIMIT);
      if (uci_pairs < 60 || cancel_done < 80 || cancel_between == 0)
        fail("UCI cancel test covered too few jobs");
      report.finish();
    end

    test_directed();
    if ($value$plusargs("vectors=%s", vector_path)) begin
      test_vectors(vector_path);
    end else begin
      fail("+vectors=FILE not given");
    end
    random_regions();
    test_random(150);
    test_reset();
    ready_percent = 100;
    latency_min   = 1;
    latency_max   = 1;
    cb_percent    = 100;
    test_random(60);
    test_throughput(20, per_job);
    if (vector_path != "") test_vectors(vector_path, UCI_ER_MAX);
    test_cancel(80);

    $display("rate recovery: %0d jobs, %0d codewords, %0d row requests", jobs_accepted,
             codewords_done, requests);
    $display("rate recovery: repetition %0d, puncturing %0d, shortening %0d",
             mode_count[MODE_REPEAT], mode_count[MODE_PUNCTURE], mode_count[MODE_SHORTEN]);
    foreach (n_count[n]) $display("rate recovery: N = %0d, %0d codewords", n, n_count[n]);
    $display("rate recovery: CCE phases 0..3: %0d %0d %0d %0d", phase_count[0], phase_count[1],
             phase_count[2], phase_count[3]);
    $display("rate recovery: AL16 throughput %0.1f cycles per job", per_job);
    $display(
        "rate recovery: %0d cancelled jobs, %0d ended short, %0d of them in their drain, worst %0d cycles from cancel to last row (%0d rows sent, limit %0d)",
        cancel_done, cancel_cut, cancel_mid_drain, cancel_worst, cancel_worst_rows, CANCEL_LIMIT);
    if (cancel_mid_drain == 0) fail("no cancel ended a drain");
    $display(
        "rate recovery: %0d jobs cancelled before their offer, taken at worst %0d cycles after it",
        offered_cancelled, offered_worst);
    if (offered_cancelled < 3) fail("too few jobs cancelled before their offer");
    if (cancel_done < 60 || cancel_cut < 40) fail("cancel test covered too few cancelled jobs");
    for (int m = 0; m < 3; m++)
    if (mode_count[m] < 10) fail($sformatf("mode %0d rarely covered", m));
    for (int p = 0; p < 4; p++)
    if (phase_count[p] < 10) fail($sformatf("CCE phase %0d rarely covered", p));
    for (int m = 0; m < 3; m++)
    if (uci_count[m] < 5) fail($sformatf("UCI mode %0d rarely covered", m));
    $display("rate recovery: UCI repetition %0d, puncturing %0d, shortening %0d",
             uci_count[MODE_REPEAT], uci_count[MODE_PUNCTURE], uci_count[MODE_SHORTEN]);
    for (int n_log = N_LOG_MIN; n_log <= N_LOG_MAX; n_log++)
    if (!n_count.exists(1 << n_log)) fail($sformatf("N = %0d not covered", 1 << n_log));
    check(per_job <= 230.0, $sformatf("AL16 throughput %0.1f cycles per job exceeds 230", per_job));
    $display("rate recovery: %0d cycles", cycle);
    report.finish();
  end

endmodule
