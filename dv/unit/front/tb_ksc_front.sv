// ----------------------------------------------------------------------------
// tb_ksc_front.sv : soft-bit buffer and rate recovery together
// ----------------------------------------------------------------------------

module tb_ksc_front;
  import ksc_pkg::*;
  import ksc_front_ref_pkg::*;
  import ksc_unit_tb_pkg::*;
  import ksc_unit_bus_pkg::*;

  // ==========================================================================
  // Clock, reset and units
  // ==========================================================================

  // The testbench drives one time unit after a rising edge and samples at the falling edge.
  // A normal run takes about 14,000 cycles.
  localparam longint MAX_CYCLES = 25_000;
  localparam int MAX_READ_WAIT = 4;

  logic   clk;
  longint cycle;
  logic   rst_n;

  ksc_unit_clock #(
      .MAX_CYCLES(MAX_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  ksc_axis_if axis ();
  ksc_ctx_if ctx ();
  ksc_fill_if fill ();
  ksc_sbrd_if rd ();
  ksc_evt_if evt ();
  ksc_job_if job ();
  ksc_chan_if chan ();

  ksc_softbuf u_softbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .axis (axis),
      .ctx  (ctx),
      .fill (fill),
      .rd   (rd),
      .evt  (evt)
  );

  ksc_rate_recovery u_rate_recovery (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .ctx  (ctx),
      .rd   (rd),
      .chan (chan)
  );

  ksc_unit_report report = new("tb_ksc_front");
  int unsigned    seed;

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
  // Stream with a shadow of the written LLRs
  // ==========================================================================

  int shadow[NUM_CTX][int];
  int region_cces[NUM_CTX][NUM_CARRIERS];
  int beats_sent;
  int refusals;
  int tready_lows;
  int read_wait;
  int max_read_wait;
  bit rst_past;

  // Every read is taken within the wait of the buffer sharing rule.
  always @(negedge clk) begin
    if (!rst_n) begin
      read_wait = 0;
    end else begin
      if (!axis.tready && rst_past) tready_lows++;
      if (rd.req_valid && !rd.req_ready) begin
        refusals++;
        read_wait++;
      end else begin
        read_wait = 0;
      end
      check(read_wait <= MAX_READ_WAIT, $sformatf("read waited %0d cycles", read_wait));
      if (read_wait > max_read_wait) max_read_wait = read_wait;
      check(evt.err == '0, "stream error flagged");
    end
    rst_past = rst_n;
  end

  // One complete packet of a region, LLRs of the whole 8-bit range
  task automatic stream_region(input int x, input int c, input int max_gap);
    int rows, first, lane_value;
    logic [AXIS_DATA_W-1:0] data;
    rows  = (region_cces[x][c] * CCE_LLRS + LANES - 1) / LANES;
    first = int'(ctx.cfg[x].region_base[c]) * REGION_UNIT_ROWS * LANES;
    for (int r = 0; r < rows; r++) begin
      if (max_gap > 0) repeat ($urandom_range(max_gap)) tick();
      for (int lane = 0; lane < LANES; lane++) begin
        lane_value = $signed(8'($urandom()));
        data[lane*8+:8] = 8'(lane_value);
        shadow[x][first+r*LANES+lane] = clamp31(lane_value);
      end
      axis_beat(axis, r == 0, r == rows - 1, c, int'(ctx.cfg[x].slot), data);
      forever begin
        @(negedge clk);
        if (axis.tready) break;
      end
      tick();
      axis.tvalid = 1'b0;
      beats_sent++;
    end
  endtask

  // ==========================================================================
  // Jobs and channel rows
  // ==========================================================================

  codeword_t expect_queue   [$];
  int        out_row;
  int        codewords_done;
  int        last_cycles    [$];

  function automatic codeword_t expect_job();
    int e, cce_abs, first;
    int e_llr[$];
    bit pbch;
    pbch    = job.dtype == DESC_PBCH;
    e       = pbch ? PBCH_E : CCE_LLRS << job.al_log;
    cce_abs = int'(ctx.cfg[job.ctx].region_base[job.carrier]) * 4 + int'(job.cce);
    first   = cce_abs * CCE_LLRS;
    for (int m = 0; m < e; m++) begin
      if (!shadow[job.ctx].exists(first + m)) fail("job reads an LLR never streamed");
      e_llr.push_back(shadow[job.ctx][first+m]);
    end
    return recover(e_llr, pbch ? PBCH_K : int'(job.a) + CRC_W, int'(job.core), cce_abs % 4);
  endfunction

  always @(negedge clk) begin
    if (rst_n && job.valid && job.rr_ready && job.cb_ready) expect_queue.push_back(expect_job());
  end

  always @(negedge clk) begin
    if (rst_n && chan.valid) begin
      if (expect_queue.size() == 0) begin
        fail("channel row without a job");
      end else begin
        for (int i = 0; i < CHAN_ROW_LLRS; i++) begin
          check(chan.data[i] === LLR_W'(expect_queue[0].llr[out_row*CHAN_ROW_LLRS+i]), $sformatf(
                "N %0d position %0d: %0d, expected %0d",
                expect_queue[0].n,
                out_row * CHAN_ROW_LLRS + i,
                $signed(
                    chan.data[i]
                ),
                expect_queue[0].llr[out_row*CHAN_ROW_LLRS+i]
                ));
        end
        if (int'(chan.row) != out_row || int'(chan.core) != expect_queue[0].core)
          fail("channel row or core");
        if (out_row == expect_queue[0].n / CHAN_ROW_LLRS - 1) begin
          if (!chan.last) fail("last missing");
          void'(expect_queue.pop_front());
          out_row = 0;
          codewords_done++;
          last_cycles.push_back(cycle);
        end else begin
          if (chan.last) fail("early last");
          out_row++;
        end
      end
    end
  end

  task automatic send_job(input int x, input int c, input int cce, input bit pbch, input int al_log,
                          input int a);
    job.valid   = 1'b1;
    job.dtype   = pbch ? DESC_PBCH : DESC_DCI;
    job.ctx     = CTX_W'(x);
    job.carrier = CARRIER_W'(c);
    job.cce     = CCE_W'(cce);
    job.al_log  = AL_LOG_W'(al_log);
    job.a       = A_W'(a);
    job.core    = CORE_W'($urandom_range(1));
    forever begin
      @(negedge clk);
      if (job.rr_ready && job.cb_ready) break;
    end
    tick();
    job.valid = 1'b0;
  endtask

  // A random candidate inside one of the complete regions 0 .. 6
  task automatic random_job();
    int x, c, al, cce;
    bit pbch;
    x    = $urandom_range(NUM_CTX - 1);
    c    = $urandom_range(6);
    pbch = ($urandom_range(9) == 0);
    al   = pbch ? 3 : $urandom_range(AL_LOG_MAX);
    cce  = $urandom_range(region_cces[x][c] - (1 << al));
    send_job(x, c, cce, pbch, al, $urandom_range(A_MIN, A_MAX));
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (expect_queue.size() != 0 && waited < limit) begin
      tick();
      waited++;
    end
    if (expect_queue.size() != 0) fail($sformatf("%0d codewords missing", expect_queue.size()));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int  base;
    real per_job;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    beats_sent     = 0;
    refusals       = 0;
    tready_lows    = 0;
    read_wait      = 0;
    max_read_wait  = 0;
    out_row        = 0;
    codewords_done = 0;
    rst_n          = 1'b0;
    axis_idle(axis);
    ctx.open     = '0;
    ctx.valid    = '0;
    ctx.cfg      = '0;
    ctx.close    = '0;
    job.cb_ready = 1'b1;
    job.cancel   = '0;
    job_idle(job);

    // Two contexts, eight regions each, sizes not multiples of 4 CCEs. Region 6 starts between
    // rows 128 and 200 of a 256-row segment, so the last 128 rows of region 5 and the first 56
    // rows of region 6 share a segment.
    for (int x = 0; x < NUM_CTX; x++) begin
      ctx.cfg[x].slot = SLOT_W'(10 + x);
      do begin
        base = 0;
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          region_cces[x][c] = $urandom_range(16, 60);
          ctx.cfg[x].region_base[c] = REGION_BASE_W'(base);
          ctx.cfg[x].region_size[c] = CCE_CNT_W'(region_cces[x][c]);
          base += (region_cces[x][c] + 3) / 4;
        end
      end while ((int'(ctx.cfg[x].region_base[6]) * REGION_UNIT_ROWS) % 256 < 128 ||
                 (int'(ctx.cfg[x].region_base[6]) * REGION_UNIT_ROWS) % 256 > 200);
    end
    repeat (4) tick();
    rst_n = 1'b1;
    ctx.open = '1;
    tick();
    ctx.open  = '0;
    ctx.valid = '1;
    tick();

    // regions 0 .. 5 complete before any job
    for (int x = 0; x < NUM_CTX; x++) begin
      for (int c = 0; c < 6; c++) stream_region(x, c, 1);
    end
    repeat (5) tick();
    for (int x = 0; x < NUM_CTX; x++) begin
      for (int c = 0; c < 6; c++) begin
        check(fill.complete[x][c], $sformatf("region %0d of context %0d not complete", c, x));
      end
    end
    check(tready_lows == 0, "TREADY low without a read");

    // An AL16 job on the tail of region 5 while region 6 of the same bank starts to stream
    // without a gap, so that the reader and the stream meet in one segment
    for (int x = 0; x < NUM_CTX; x++) begin
      fork
        send_job(x, 5, region_cces[x][5] - 16, 0, 4, 40);
        begin
          repeat (10) tick();
          stream_region(x, 6, 0);
        end
      join
    end

    // random jobs while region 7 of both banks streams without a gap
    fork
      for (int j = 0; j < 58; j++) random_job();
      for (int x = 0; x < NUM_CTX; x++) stream_region(x, 7, 0);
    join
    wait_idle(50000);

    // back-to-back AL16 jobs on a quiet stream
    last_cycles.delete();
    for (int j = 0; j < 12; j++) begin
      int x;
      x = $urandom_range(1);
      send_job(x, 0, $urandom_range(region_cces[x][0] - 16), 0, 4, 20);
    end
    wait_idle(10000);
    per_job = real'(last_cycles[11] - last_cycles[1]) / 10.0;

    $display("front: %0d beats, %0d codewords, %0d refused reads, %0d TREADY lows", beats_sent,
             codewords_done, refusals, tready_lows);
    $display("front: longest read wait %0d cycles, AL16 %0.1f cycles per job", max_read_wait,
             per_job);
    check(codewords_done == 72, $sformatf("%0d codewords, expected 72", codewords_done));
    check(refusals > 0 && tready_lows > 0, "no read was refused, the stream never met the reader");
    check(per_job <= 230.0, $sformatf("AL16 jobs take %0.1f cycles each", per_job));
    $display("front: %0d cycles", cycle);
    report.finish();
  end

endmodule
