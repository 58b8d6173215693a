// ----------------------------------------------------------------------------
// ksc_sched_formal.sv : scheduler proof harness with bus and core models
// ----------------------------------------------------------------------------

// Free inputs of this module are the environment. Assumptions keep them to what the register
// block, the soft-bit buffer, an AXI4 read slave and the decoder cores may legally do, on a
// reduced scale: RINGS_ON rings of 2^RING_LOG entries, one slot context, no ring reset.
module ksc_sched_formal
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
#(
    parameter int NUM_CORES = 2,
    parameter int RINGS_ON = 2,
    parameter int RING_LOG = 2,
    parameter int RESET_CYCLES = 1,
    parameter bit INVARIANTS = 1'b0,
    parameter bit UCI_ON = 1'b1,
    parameter bit STEADY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // host registers
    input logic                                        enable_in,
    input logic     [       CAP_W-1:0]                 cap_in,
    input logic     [NUM_CARRIERS-1:0][AXI_ADDR_W-1:0] base_in,
    input logic     [NUM_CARRIERS-1:0]                 prod_write,
    input logic     [NUM_CARRIERS-1:0][RING_IDX_W-1:0] prod_value,
    input logic     [NUM_CARRIERS-1:0]                 abort_in,
    input logic                                        commit_in,
    input ctx_cfg_t                                    cfg_in,

    // soft-bit buffer
    input logic [NUM_CARRIERS-1:0][ROW_ADDR_W-1:0] rows_add,
    input logic [NUM_CARRIERS-1:0]                 complete_in,
    input logic [NUM_CARRIERS-1:0]                 truncated_in,

    // AXI4 read slave
    input logic                  arready_in,
    input logic                  r_go,
    input logic [ CARRIER_W-1:0] r_ring,
    input logic [AXI_DATA_W-1:0] rdata_in,
    input logic [           1:0] rresp_in,

    // front end and cores
    input logic                                                   rr_ready_in,
    input logic                                                   cb_ready_in,
    input logic         [NUM_CORES-1:0]                           full_go,
    input logic         [NUM_CORES-1:0]                           start_go,
    input logic         [NUM_CORES-1:0]                           done_go,
    input dec_status_e  [NUM_CORES-1:0]                           status_in,
    input rnti_result_t [NUM_CORES-1:0][ NUM_RNTI-1:0]            rnti_in,
    input logic         [NUM_CORES-1:0][ LIST_MAX-1:0][A_MAX-1:0] payload_in,

    // result writer
    input logic rec_ready_in,

    // watched descriptor and descriptor key
    input logic                  watch_pick,
    input logic [ CARRIER_W-1:0] key_ring_in,
    input logic [RING_IDX_W-1:0] key_idx_in
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int CAP_LIMIT = (RINGS_ON * CARRIER_CAP_MAX > TABLE_DEPTH) ?
      TABLE_DEPTH / RINGS_ON : CARRIER_CAP_MAX;
  localparam int RING_ENTRIES = 1 << RING_LOG;
  localparam int ENTRY_LIMIT = RINGS_ON * CAP_LIMIT;
  localparam int INSERT_LATENCY = 3;
  localparam int PORT_BOUND = ENTRY_LIMIT + 4 + INSERT_LATENCY;
  localparam int CANCEL_BOUND = 32;
  localparam int COUNT_W = 8;

  // ==========================================================================
  // Design under test
  // ==========================================================================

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
      .PBCH_EN  (1'b1)
  ) u_dut (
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
  // Reset
  // ==========================================================================

  // The proof starts in reset for RESET_CYCLES cycles from any state and never resets again
  logic [1:0] reset_count_q = '0;
  logic       started_q;

  assign started_q = reset_count_q == 2'(RESET_CYCLES);

  always_ff @(posedge clk) begin
    if (!started_q) reset_count_q <= reset_count_q + 1'b1;
  end

  always_comb assume (rst_n == started_q);

  logic handoff;
  logic r_fire;
  logic ar_fire;

  assign handoff = rec.valid && rec.ready;
  assign r_fire  = axi.rvalid && axi.rready;
  assign ar_fire = axi.arvalid && axi.arready;

  // ==========================================================================
  // Host registers
  // ==========================================================================

  logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] prod_q;
  logic [NUM_CARRIERS-1:0]                 on;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_ring_on
    assign on[c] = c < RINGS_ON;
  end

  // RING_PROD takes a host write only when it neither overfills nor moves backwards
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (on[c] && prod_write[c] &&
            ((prod_value[c] - prod_q[c]) <=
             (RING_IDX_W'(RING_ENTRIES) - (prod_q[c] - ring.cons[c])))) begin
          prod_q[c] <= prod_value[c];
        end
      end
    end
  end

  always_comb begin
    ring.enable      = enable_in;
    ring.carrier_cap = cap_in;
    ring.ring_reset  = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      ring.base[c]      = base_in[c];
      ring.size_log[c]  = on[c] ? RING_LOG_W'(RING_LOG) : '0;
      ring.prod[c]      = prod_q[c];
      ring.abort_req[c] = on[c] && abort_in[c] && !ring.abort_pending[c];
    end
  end

  logic [       CAP_W-1:0]                 cap_q;
  logic [NUM_CARRIERS-1:0][AXI_ADDR_W-1:0] base_q;

  always_ff @(posedge clk) begin
    cap_q  <= cap_in;
    base_q <= base_in;
  end

  // Ring set-up is fixed for the whole proof
  always_comb begin
    assume ((cap_in >= CAP_W'(1)) && (cap_in <= CAP_W'(CAP_LIMIT)));
    if (started_q) assume ((cap_in == cap_q) && (base_in == base_q));
    for (int c = 0; c < NUM_CARRIERS; c++) assume (base_in[c][3:0] == '0);
  end

  // ==========================================================================
  // Slot context 0
  // ==========================================================================

  logic     ctx_valid_q;
  ctx_cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ctx_valid_q <= 1'b0;
    else if (ctx.open[0]) ctx_valid_q <= 1'b1;
    else if (ctx.close[0]) ctx_valid_q <= 1'b0;
    cfg_q <= cfg_in;
  end

  always_comb begin
    ctx.open[0]  = rst_n && commit_in && !ctx_valid_q;
    ctx.valid[0] = ctx_valid_q;
    ctx.cfg[0]   = cfg_in;
    ctx.open[1]  = 1'b0;
    ctx.valid[1] = 1'b0;
    ctx.cfg[1]   = cfg_in;
  end

  // An open context never changes
  always_comb begin
    if (ctx_valid_q) assume (cfg_in == cfg_q);
  end

  // ==========================================================================
  // Fill levels of context 0
  // ==========================================================================

  logic [NUM_CARRIERS-1:0][ROW_ADDR_W-1:0] rows_q;
  logic [NUM_CARRIERS-1:0]                 complete_q;
  logic [NUM_CARRIERS-1:0]                 truncated_q;

  // Levels only rise while the context is open, and freeze once complete or truncated
  always_ff @(posedge clk) begin
    if (!rst_n || ctx.open[0]) begin
      rows_q      <= '0;
      complete_q  <= '0;
      truncated_q <= '0;
    end else if (ctx_valid_q) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (!complete_q[c] && !truncated_q[c]) begin
          rows_q[c]      <= rows_q[c] + rows_add[c];
          complete_q[c]  <= complete_in[c];
          truncated_q[c] <= truncated_in[c] && !complete_in[c];
        end
      end
    end
  end

  always_comb begin
    fill.rows      = '0;
    fill.complete  = '0;
    fill.truncated = '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      fill.rows[0][c]      = rows_q[c];
      fill.complete[0][c]  = complete_q[c];
      fill.truncated[0][c] = truncated_q[c];
      assume ((rows_q[c] + rows_add[c]) >= rows_q[c]);
    end
  end

  // ==========================================================================
  // AXI4 read slave
  // ==========================================================================

  // Bursts of one ring return in order, each ring's beats may interleave with another's, and
  // every beat has a free latency, data and response.
  localparam int QUEUE = DESC_BURSTS_OUT;

  logic [  RINGS_ON-1:0][QUEUE-1:0][3:0] q_len;
  logic [  RINGS_ON-1:0][      2:0]      q_cnt;
  logic [  RINGS_ON-1:0][      3:0]      q_beat;
  logic                                  rvalid_q;
  logic [ CARRIER_W-1:0]                 rid_q;
  logic                                  rlast_q;
  logic [AXI_DATA_W-1:0]                 rdata_q;
  logic [           1:0]                 rresp_q;
  logic [           2:0]                 outstanding;

  always_comb begin
    outstanding = '0;
    for (int r = 0; r < RINGS_ON; r++) outstanding += q_cnt[r];
  end

  always_ff @(posedge clk) begin
    logic [RINGS_ON-1:0][QUEUE-1:0][3:0] len;
    logic [RINGS_ON-1:0][      2:0]      cnt;
    logic [RINGS_ON-1:0][      3:0]      beat;
    if (!rst_n) begin
      q_len    <= '0;
      q_cnt    <= '0;
      q_beat   <= '0;
      rvalid_q <= 1'b0;
      rid_q    <= '0;
      rlast_q  <= 1'b0;
    end else begin
      len  = q_len;
      cnt  = q_cnt;
      beat = q_beat;

      // accepted beat
      if (r_fire) begin
        if (rlast_q) begin
          for (int i = 0; i < QUEUE - 1; i++) len[rid_q][i] = len[rid_q][i+1];
          len[rid_q][QUEUE-1] = '0;
          cnt[rid_q]          = cnt[rid_q] - 1'b1;
          beat[rid_q]         = '0;
        end else begin
          beat[rid_q] = beat[rid_q] + 1'b1;
        end
      end

      // next beat, from bursts accepted before this cycle
      if (!rvalid_q || axi.rready) begin
        rvalid_q <= r_go && (r_ring < CARRIER_W'(RINGS_ON)) && (cnt[r_ring] != '0);
        rid_q    <= r_ring;
        rlast_q  <= (beat[r_ring] + 1'b1) == len[r_ring][0];
        rdata_q  <= rdata_in;
        rresp_q  <= rresp_in;
      end

      // new burst
      if (ar_fire && (axi.arid < AXI_ID_W'(RINGS_ON))) begin
        len[axi.arid][cnt[axi.arid]] = 4'(axi.arlen) + 1'b1;
        cnt[axi.arid]                = cnt[axi.arid] + 1'b1;
      end

      q_len  <= len;
      q_cnt  <= cnt;
      q_beat <= beat;
    end
  end

  // Without UCI the read data never carries a TYPE 2 descriptor
  always_comb begin
    if (!UCI_ON) assume (rdata_in[DESC_TYPE_LSB+:DTYPE_W] != DESC_UCI);
  end

  always_comb begin
    axi.arready = rst_n && arready_in;
    axi.rvalid  = rvalid_q;
    axi.rid     = AXI_ID_W'(rid_q);
    axi.rdata   = rdata_q;
    axi.rresp   = rresp_q;
    axi.rlast   = rlast_q;
  end

  // ==========================================================================
  // Front end
  // ==========================================================================

  always_comb begin
    job.rr_ready = rst_n && rr_ready_in;
    job.cb_ready = rst_n && cb_ready_in;
  end

  logic job_move;

  assign job_move = job.valid && job.rr_ready && job.cb_ready;

  // ==========================================================================
  // Decoder cores
  // ==========================================================================

  // A core holds one input buffer, runs one decode and may start the next while its result
  // waits. The buffer completes after a free delay. A complete buffer whose group was cancelled
  // in the previous cycle is dropped at once, also behind a running decode, as the core does
  // with its registered cancel lookup. The result follows after a free delay, and a cancelled
  // decode ends within CANCEL_BOUND cycles.
  logic         [NUM_CORES-1:0]                           pend_q;
  logic         [NUM_CORES-1:0][  GROUP_W-1:0]            pend_group_q;
  logic         [NUM_CORES-1:0]                           full_q;
  logic         [NUM_CORES-1:0]                           pend_cancel_q;
  logic         [NUM_CORES-1:0]                           drop_now;
  logic         [NUM_CORES-1:0]                           run_q;
  logic         [NUM_CORES-1:0][  GROUP_W-1:0]            run_group_q;
  logic         [NUM_CORES-1:0]                           fin_q;
  logic         [NUM_CORES-1:0]                           cancel_seen_q;
  logic         [NUM_CORES-1:0][          5:0]            cancel_age_q;
  logic         [NUM_CORES-1:0]                           second_buffer_q;
  logic         [NUM_CORES-1:0]                           res_valid_q;
  logic         [NUM_CORES-1:0]                           start_q;
  logic         [NUM_CORES-1:0][  GROUP_W-1:0]            res_group_q;
  dec_status_e  [NUM_CORES-1:0]                           res_status_q;
  rnti_result_t [NUM_CORES-1:0][ NUM_RNTI-1:0]            res_rnti_q;
  logic         [NUM_CORES-1:0][ LIST_MAX-1:0][A_MAX-1:0] res_payload_q;
  logic         [NUM_CORES-1:0]                           pend_list16_q;
  logic         [NUM_CORES-1:0]                           run_list16_q;
  logic         [NUM_CORES-1:0]                           res_list16_q;
  logic         [NUM_CORES-1:0]                           cancel_now;
  logic         [NUM_CORES-1:0]                           res_ready;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign cancel_now[c]      = dec[c].cancel[run_group_q[c]];
    assign drop_now[c]        = pend_q[c] && full_q[c] && pend_cancel_q[c];
    assign dec[c].drop        = drop_now[c];
    assign res_ready[c]       = dec[c].res_ready;
    assign dec[c].start       = start_q[c];
    assign dec[c].start_group = run_group_q[c];
    assign dec[c].busy        = run_q[c] || fin_q[c];
    assign dec[c].res_valid   = res_valid_q[c];
    assign dec[c].res_group   = res_group_q[c];
    assign dec[c].res_status  = res_status_q[c];
    assign dec[c].res_list16  = res_list16_q[c];
    assign dec[c].res_rnti    = res_rnti_q[c];
    assign dec[c].res_payload = res_payload_q[c];
    assign dec[c].res_cycles  = '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pend_q[c]          <= 1'b0;
        full_q[c]          <= 1'b0;
        pend_cancel_q[c]   <= 1'b0;
        run_q[c]           <= 1'b0;
        fin_q[c]           <= 1'b0;
        start_q[c]         <= 1'b0;
        res_valid_q[c]     <= 1'b0;
        cancel_seen_q[c]   <= 1'b0;
        cancel_age_q[c]    <= '0;
        second_buffer_q[c] <= 1'b0;
      end else begin
        start_q[c]       <= 1'b0;
        pend_cancel_q[c] <= dec[c].cancel[pend_group_q[c]];

        // result hand-back
        if (res_valid_q[c] && res_ready[c]) res_valid_q[c] <= 1'b0;
        if (fin_q[c] && !(res_valid_q[c] && !res_ready[c])) begin
          fin_q[c]         <= 1'b0;
          res_valid_q[c]   <= 1'b1;
          res_group_q[c]   <= run_group_q[c];
          res_status_q[c]  <= status_in[c];
          res_rnti_q[c]    <= rnti_in[c];
          res_payload_q[c] <= payload_in[c];
          res_list16_q[c]  <= run_list16_q[c];
        end

        // running decode
        if (run_q[c]) begin
          if (cancel_now[c]) cancel_seen_q[c] <= 1'b1;
          if (cancel_seen_q[c]) cancel_age_q[c] <= cancel_age_q[c] + 1'b1;
          if (done_go[c]) begin
            run_q[c] <= 1'b0;
            fin_q[c] <= 1'b1;
          end
        end

        // next buffer, complete no earlier than the cycle after its group is set
        if (job_move && (job.core == CORE_W'(c))) begin
          if (pend_q[c]) second_buffer_q[c] <= 1'b1;
          pend_q[c]       <= 1'b1;
          full_q[c]       <= 1'b0;
          pend_group_q[c] <= job.group;
          pend_list16_q[c] <= job.list16;
        end else if (drop_now[c]) begin
          pend_q[c] <= 1'b0;
          full_q[c] <= 1'b0;
        end else if (pend_q[c] && full_q[c] && !run_q[c] && !fin_q[c] && start_go[c]) begin
          pend_q[c]        <= 1'b0;
          full_q[c]        <= 1'b0;
          start_q[c]       <= 1'b1;
          run_q[c]         <= 1'b1;
          run_group_q[c]   <= pend_group_q[c];
          run_list16_q[c]  <= pend_list16_q[c];
          cancel_seen_q[c] <= 1'b0;
          cancel_age_q[c]  <= '0;
        end else if (pend_q[c] && full_go[c]) begin
          full_q[c] <= 1'b1;
        end
      end
    end

    // A decode ends as cancelled only after its cancel flag, and within the cancel bound
    always_comb begin
      if (fin_q[c] && !cancel_seen_q[c]) assume (status_in[c] != DEC_CANCELLED);
      if (fin_q[c]) assume (status_in[c] <= DEC_CANCELLED);
      if (run_q[c] && (cancel_age_q[c] >= 6'(CANCEL_BOUND - 1))) assume (done_go[c]);
    end
  end

  // ==========================================================================
  // Result writer
  // ==========================================================================

  assign rec.ready = rst_n && rec_ready_in;

  // ==========================================================================
  // Steady environment
  // ==========================================================================

  // A cover proof may hold every handshake ready, ENABLE high, the read data free of errors and
  // the decoded payload zero. Each trace allowed here is also a trace of the free environment,
  // so a cover reached here is reached there too. No assertion is ever proved with STEADY set.
  if (STEADY) begin : g_steady
    always_comb begin
      assume (arready_in && rr_ready_in && cb_ready_in && rec_ready_in && enable_in);
      assume (rresp_in == '0);
      assume (payload_in == '0);
    end
  end

  // ==========================================================================
  // Descriptor bookkeeping
  // ==========================================================================

  // Beat k of ring r is descriptor k, because each ring is fetched in order from index 0
  logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] returned_q;
  logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] fetched_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned_q <= '0;
      fetched_q  <= '0;
    end else begin
      if (r_fire) returned_q[rid_q] <= returned_q[rid_q] + 1'b1;
      if (ar_fire) fetched_q[axi.arid] <= fetched_q[axi.arid] + RING_IDX_W'(axi.arlen) + 1'b1;
    end
  end

  // One descriptor, chosen freely when its beat is accepted, is followed to its record
  logic                  watch_q;
  logic                  watch_done_q;
  logic                  watch_err_q;
  logic [ CARRIER_W-1:0] watch_ring_q;
  logic [RING_IDX_W-1:0] watch_idx_q;
  logic [   COUNT_W-1:0] watch_wait_q;
  logic                  watch_hit;

  assign watch_hit = handoff && watch_q && (rec.rec.carrier == watch_ring_q) &&
      (rec.rec.ring_idx == watch_idx_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q      <= 1'b0;
      watch_done_q <= 1'b0;
      watch_wait_q <= '0;
    end else begin
      if (r_fire && !watch_q && watch_pick) begin
        watch_q      <= 1'b1;
        watch_err_q  <= rresp_q[1];
        watch_ring_q <= rid_q;
        watch_idx_q  <= returned_q[rid_q];
      end
      if (watch_hit) watch_done_q <= 1'b1;
      if (watch_q && !watch_done_q && rec.ready && (watch_wait_q != '1)) begin
        watch_wait_q <= watch_wait_q + 1'b1;
      end
    end
  end

  // One ring index of one ring, free but fixed, is counted through the block. Descriptors that
  // share it come 2^16 apart and may be in flight together, so the counts, not the order of
  // hand-offs, decide which records are due.
  logic [ CARRIER_W-1:0] key_ring_q;
  logic [RING_IDX_W-1:0] key_idx_q;
  logic                  key_beat;
  logic                  key_rec;
  logic [           2:0] key_open_q;
  logic [           2:0] key_err_q;

  assign key_beat = r_fire && (rid_q == key_ring_in) && (returned_q[rid_q] == key_idx_in);
  assign key_rec  = handoff && (rec.rec.carrier == key_ring_in) && (rec.rec.ring_idx == key_idx_in);

  always_ff @(posedge clk) begin
    key_ring_q <= key_ring_in;
    key_idx_q  <= key_idx_in;
    if (!rst_n) begin
      key_open_q <= '0;
      key_err_q  <= '0;
    end else begin
      key_open_q <= key_open_q + 3'(key_beat) - 3'(key_rec);
      key_err_q  <= key_err_q + 3'(key_beat && rresp_q[1]) -
          3'(key_rec && (rec.rec.code == RES_BUS_ERROR));
    end
  end

  always_comb begin
    if (started_q) assume ((key_ring_in == key_ring_q) && (key_idx_in == key_idx_q));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] fetch_addr_index;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_index
    assign fetch_addr_index[c] = fetched_q[c] & RING_IDX_W'(RING_ENTRIES - 1);
  end

  always_comb begin
    if (rst_n) begin

      // every record names an enabled ring
      a_rec_fetched : assert (!handoff || (rec.rec.carrier < CARRIER_W'(RINGS_ON)));

      // nothing invented or duplicated: a record takes a returned descriptor of its key that
      // has no record yet
      a_rec_once : assert (!key_rec || (key_open_q != '0));

      // bounded retire: a descriptor that retires at once leaves within the bound
      a_error_retire_bound :
      assert (!watch_q || watch_done_q || !watch_err_q || (watch_wait_q <= COUNT_W'(PORT_BOUND)));

      // a read error, and only a read error, gives BUS_ERROR
      a_error_code :
      assert (!key_rec || ((rec.rec.code == RES_BUS_ERROR) ? (key_err_q != '0) :
                           (key_open_q != key_err_q)));

      // each ring entry is read once, in order, and only below the producer index
      a_fetch_in_order :
      assert (!axi.arvalid || ((axi.arid < AXI_ID_W'(RINGS_ON)) &&
                               (axi.araddr == (ring.base[axi.arid] +
                                               (AXI_ADDR_W'(fetch_addr_index[axi.arid]) << 4))) &&
                               ((prod_q[axi.arid] - fetched_q[axi.arid]) >
                                RING_IDX_W'(axi.arlen))));

      a_bursts_outstanding : assert (!axi.arvalid || (outstanding < 3'(QUEUE)));

    end
  end

  // No read transfer in any reset cycle. The first cycle of a proof starts from any state, so it
  // stands for a reset that arrives in any state.
  always_comb begin
    if (!rst_n) begin
      a_arvalid_reset : assert (!axi.arvalid);

      a_rready_reset : assert (!axi.rready);
    end
  end

  // consumer index never passes the producer nor the returned data
  for (genvar c = 0; c < RINGS_ON; c++) begin : g_ring_prop
    always_comb begin
      if (rst_n) begin
        a_cons_behind_prod : assert ((prod_q[c] - ring.cons[c]) <= RING_IDX_W'(RING_ENTRIES));

        a_cons_behind_data : assert ((returned_q[c] - ring.cons[c]) <= RING_IDX_W'(RING_ENTRIES));
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_prop
    always_comb begin
      if (rst_n) begin
        a_one_buffer : assert (!second_buffer_q[c]);
      end
    end
  end

  // The strengthening invariants of the induction proof are left out of the bounded proofs,
  // whose elaboration at 64 entries they would slow down.
  if (INVARIANTS) begin : g_inv

    // ==========================================================================
    // Retire invariants
    // ==========================================================================

    // These strengthen a_bounded_retire and the scoreboard properties of the checker so that they
    // are inductive. Entries form one arrival order, every RET entry sits in exactly one stage of
    // the retire pipeline, and an entry that can retire has waited at most as many counted cycles
    // as it has older entries that have left the running for a pick.
    localparam int RANK_W = $clog2(TABLE_DEPTH) + 2;
    localparam int STAGES = 4;

    entry_state_e [TABLE_DEPTH-1:0]                  table_state;
    entry_vec_t   [TABLE_DEPTH-1:0]                  arrived_before;
    logic         [TABLE_DEPTH-1:0][RANK_W-1:0]      rank;
    logic         [TABLE_DEPTH-1:0][COUNT_W-1:0]     retire_wait;
    entry_vec_t                                      unpicked;
    entry_vec_t                                      retirable;
    entry_vec_t   [     STAGES-1:0]                  in_stage;
    entry_vec_t                                      alloc_vec;
    entry_vec_t                                      pick_vec;

    assign table_state = u_dut.u_table.state_q;
    assign alloc_vec   = u_dut.u_table.alloc_vec_q;
    assign pick_vec    = u_dut.u_table.rpick_q;

    always_comb begin
      for (int i = 0; i < TABLE_DEPTH; i++) begin
        rank[i] = '0;
        for (int j = 0; j < TABLE_DEPTH; j++) begin
          if (i < j) arrived_before[j][i] = !u_dut.u_table.u_age.older_q[i][j];
          else if (i > j) arrived_before[j][i] = u_dut.u_table.u_age.older_q[j][i];
          else arrived_before[j][i] = 1'b0;
          if (arrived_before[j][i]) rank[i] += 1'b1;
        end
        unpicked[i] = (table_state[i] == ENT_WAIT) || (table_state[i] == ENT_DISP) ||
            (table_state[i] == ENT_DONE);
        retirable[i] = (table_state[i] == ENT_DONE) ||
            ((table_state[i] == ENT_DISP) && u_dut.ret.members[i]);
        in_stage[0][i] = u_dut.u_table.rpick_valid_q && pick_vec[i];
        in_stage[1][i] = u_dut.u_retire.p1_valid_q && (u_dut.u_retire.p1_idx_q == entry_idx_t'(i));
        in_stage[2][i] = u_dut.u_retire.p2_valid_q && (u_dut.u_retire.p2_idx_q == entry_idx_t'(i));
        in_stage[3][i] = u_dut.u_retire.out_valid_q && (u_dut.u_retire.out_idx_q == entry_idx_t'(i));
      end
    end

    always_comb begin
      if (rst_n) begin
        a_inv_alloc_one : assert ((alloc_vec & (alloc_vec - 1'b1)) == '0);

        a_inv_alloc_free : assert ((alloc_vec & ~u_dut.u_table.is_free) == '0);

        a_inv_alloc_index :
        assert ((u_dut.u_table.alloc_ok_q == (alloc_vec != '0)) &&
                (!u_dut.u_table.alloc_ok_q ||
                 (alloc_vec == (entry_vec_t'(1) << u_dut.u_table.alloc_idx_q))));

        a_inv_pick_one :
        assert (((pick_vec & (pick_vec - 1'b1)) == '0) &&
                (u_dut.u_table.rpick_valid_q == (pick_vec != '0)));
      end
    end

    for (genvar e = 0; e < TABLE_DEPTH; e++) begin : g_retire_inv
      logic [ RANK_W-1:0] ahead;
      logic [ RANK_W-1:0] stages;
      logic [ RANK_W-1:0] stage;
      logic [COUNT_W-1:0] waited;
      logic               rank_unique;

      assign waited         = u_dut.u_chk.g_entry[e].wait_q;
      assign retire_wait[e] = waited;

      // Arrival order is a total order exactly when no two entries have the same rank
      always_comb begin
        rank_unique = 1'b1;
        for (int j = 0; j < e; j++) begin
          if (rank[j] == rank[e]) rank_unique = 1'b0;
        end
      end

      always_comb begin
        ahead  = '0;
        stages = '0;
        stage  = '0;
        for (int j = 0; j < TABLE_DEPTH; j++) begin
          if (arrived_before[j][e] && unpicked[j]) ahead += 1'b1;
        end
        for (int k = 0; k < STAGES; k++) begin
          if (in_stage[k][e]) begin
            stages += 1'b1;
            stage = RANK_W'(k);
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          a_inv_age_order : assert (rank_unique);

          a_inv_ret_staged : assert ((table_state[e] == ENT_RET) == (stages == RANK_W'(1)));

          a_inv_stage_once : assert (stages <= RANK_W'(1));

          a_inv_state_legal : assert (table_state[e] <= ENT_RET);

          a_inv_wait_idle :
          assert (retirable[e] || (table_state[e] == ENT_RET) || (waited == '0));

          a_inv_wait_rank :
          assert (!retirable[e] || ((COUNT_W'(ahead) + waited) <= COUNT_W'(TABLE_DEPTH - 1)));

          a_inv_wait_stage :
          assert ((table_state[e] != ENT_RET) || (waited <= COUNT_W'(TABLE_DEPTH) + COUNT_W'(stage)));
        end
      end
    end

    // ==========================================================================
    // Reservation invariants
    // ==========================================================================

    // These make a_insert_has_entry and the held-count properties inductive. A ring's reservation
    // covers its descriptors from the read request to the hand-off: the request not yet accepted,
    // the beats still owed by the read slave, the three insert stages and the table entries.
    localparam int HELD_SUM_W = HELD_W + 3;

    logic [NUM_CARRIERS-1:0][HELD_SUM_W-1:0] reserved;
    logic [  RINGS_ON-1:0][HELD_SUM_W-1:0]   owed;
    logic [           3:0]                   queued;
    logic                                    model_sound;

    always_comb begin
      model_sound = 1'b1;
      queued      = '0;
      for (int r = 0; r < RINGS_ON; r++) begin
        owed[r] = '0;
        queued += 4'(q_cnt[r]);
        for (int i = 0; i < QUEUE; i++) begin
          owed[r] += HELD_SUM_W'(q_len[r][i]);
          if ((3'(i) < q_cnt[r]) != (q_len[r][i] != '0)) model_sound = 1'b0;
          if (q_len[r][i] > 4'(DESC_BURST_MAX)) model_sound = 1'b0;
        end
        owed[r] -= HELD_SUM_W'(q_beat[r]);
        if ((q_cnt[r] != '0) ? (q_beat[r] >= q_len[r][0]) : (q_beat[r] != '0)) model_sound = 1'b0;
      end
      if (rvalid_q && ((rid_q >= CARRIER_W'(RINGS_ON)) || (q_cnt[rid_q] == '0) ||
                       (rlast_q != ((q_beat[rid_q] + 1'b1) == q_len[rid_q][0])))) begin
        model_sound = 1'b0;
      end
    end

    always_comb begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        reserved[c] = '0;
        if (u_dut.u_fetch.ar_valid_q && (u_dut.u_fetch.ar_ring_q == CARRIER_W'(c))) begin
          reserved[c] += HELD_SUM_W'(u_dut.u_fetch.ar_beats_q);
        end
        if (c < RINGS_ON) reserved[c] += owed[c];
        if (u_dut.u_fetch.b0_valid_q && (u_dut.u_fetch.b0_ring_q == CARRIER_W'(c))) begin
          reserved[c] += 1'b1;
        end
        if (u_dut.u_check.b1_valid_q && (u_dut.u_check.b1_cand_q.carrier == CARRIER_W'(c))) begin
          reserved[c] += 1'b1;
        end
        if (u_dut.u_table.i_valid_q && (u_dut.u_table.i_cand_q.carrier == CARRIER_W'(c))) begin
          reserved[c] += 1'b1;
        end
        for (int e = 0; e < TABLE_DEPTH; e++) begin
          if ((table_state[e] != ENT_FREE) &&
              (u_dut.u_table.cand_q[e].carrier == CARRIER_W'(c))) begin
            reserved[c] += 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        a_inv_model_sound : assert (model_sound);

        a_inv_request_sound :
        assert (!u_dut.u_fetch.ar_valid_q ||
                ((u_dut.u_fetch.ar_ring_q < CARRIER_W'(RINGS_ON)) &&
                 (u_dut.u_fetch.ar_beats_q != '0) &&
                 (u_dut.u_fetch.ar_beats_q <= BEATS_W'(DESC_BURST_MAX))));

        a_inv_bursts_counted :
        assert (u_dut.u_fetch.out_total_q ==
                3'(queued) + 3'(u_dut.u_fetch.ar_valid_q));

        a_inv_bursts_limit : assert (u_dut.u_fetch.out_total_q <= 3'(QUEUE));

        a_inv_beat_stages :
        assert ((u_dut.u_chk.beat_pipe_q[0] == u_dut.u_fetch.b0_valid_q) &&
                (u_dut.u_chk.beat_pipe_q[1] == u_dut.u_check.b1_valid_q));
      end
    end

    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_held_inv
      always_comb begin
        if (rst_n) begin
          a_inv_held_reserved : assert (HELD_SUM_W'(u_dut.u_fetch.held_q[c]) == reserved[c]);

          a_inv_held_cap :
          assert (u_dut.u_fetch.held_q[c] <= ((c < RINGS_ON) ? HELD_W'(cap_in) : '0));

          a_inv_ring_bursts :
          assert ((c < RINGS_ON) ?
                  (u_dut.u_fetch.out_ring_q[c] ==
                   q_cnt[c % RINGS_ON] + 3'(u_dut.u_fetch.ar_valid_q &&
                                            (u_dut.u_fetch.ar_ring_q == CARRIER_W'(c)))) :
                  ((u_dut.u_fetch.out_ring_q[c] == '0) && (u_dut.u_fetch.beats_q[c] == '0)));
        end
      end
    end

    for (genvar e = 0; e < TABLE_DEPTH; e++) begin : g_stage_inv
      always_comb begin
        if (rst_n) begin
          a_inv_stage_carrier :
          assert ((!in_stage[1][e] || (u_dut.u_retire.p1_cand_q.carrier ==
                                       u_dut.u_table.cand_q[e].carrier)) &&
                  (!in_stage[2][e] || (u_dut.u_retire.p2_cand_q.carrier ==
                                       u_dut.u_table.cand_q[e].carrier)) &&
                  (!in_stage[3][e] || (u_dut.u_retire.out_q.carrier ==
                                       u_dut.u_table.cand_q[e].carrier)));

          a_inv_stage_index :
          assert ((!in_stage[1][e] || (u_dut.u_retire.p1_cand_q.ring_idx ==
                                       u_dut.u_table.cand_q[e].ring_idx)) &&
                  (!in_stage[2][e] || (u_dut.u_retire.p2_cand_q.ring_idx ==
                                       u_dut.u_table.cand_q[e].ring_idx)) &&
                  (!in_stage[3][e] || (u_dut.u_retire.out_q.ring_idx ==
                                       u_dut.u_table.cand_q[e].ring_idx)));
        end
      end
    end

    // ==========================================================================
    // Fetch invariants
    // ==========================================================================

    // These make the fetch order and the ring index properties inductive. A ring's fetch pointer
    // leads the harness count of requested descriptors by the request not yet accepted, and that
    // count leads the consumer index by the beats still owed. A ring not locked by last cycle's
    // request holds a burst size and address that are still valid for its fetch pointer.
    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_fetch_inv
      logic [RING_IDX_W-1:0] pending;
      logic [RING_IDX_W-1:0] fptr;
      logic [RING_IDX_W-1:0] cons;
      logic [RING_IDX_W-1:0] slot;
      logic [           8:0] page_end;

      assign fptr = u_dut.u_fetch.fptr_q[c];
      assign cons = u_dut.u_fetch.cons_q[c];
      assign pending = (u_dut.u_fetch.ar_valid_q && (u_dut.u_fetch.ar_ring_q == CARRIER_W'(c))) ?
          RING_IDX_W'(u_dut.u_fetch.ar_beats_q) : '0;
      assign slot = fptr & RING_IDX_W'(RING_ENTRIES - 1);
      assign page_end = 9'(u_dut.u_fetch.addr_q[c][11:4]) + 9'(u_dut.u_fetch.beats_q[c]);

      always_comb begin
        if (rst_n) begin
          a_inv_fetch_count :
          assert ((fptr == (fetched_q[c] + pending)) && (returned_q[c] == cons) &&
                  (fetched_q[c] == (cons + ((c < RINGS_ON) ? RING_IDX_W'(owed[c % RINGS_ON]) :
                                            '0))));

          a_inv_fetch_window :
          assert (((fptr - cons) <= (prod_q[c] - cons)) &&
                  ((prod_q[c] - cons) <= RING_IDX_W'(RING_ENTRIES)));

          a_inv_lock :
          assert (!u_dut.u_fetch.lock_q[c] ||
                  (u_dut.u_fetch.ar_valid_q && (u_dut.u_fetch.ar_ring_q == CARRIER_W'(c))));

          a_inv_burst_next :
          assert ((c >= RINGS_ON) || u_dut.u_fetch.lock_q[c] || (u_dut.u_fetch.beats_q[c] == '0) ||
                  ((RING_IDX_W'(u_dut.u_fetch.beats_q[c]) <= (prod_q[c] - fptr)) &&
                   ((slot + RING_IDX_W'(u_dut.u_fetch.beats_q[c])) <= RING_IDX_W'(RING_ENTRIES)) &&
                   (u_dut.u_fetch.addr_q[c] == (base_in[c] + (AXI_ADDR_W'(slot) << 4))) &&
                   (page_end <= 9'd256)));
        end
      end
    end

    // ==========================================================================
    // Watched descriptor invariants
    // ==========================================================================

    // These make a_error_retire_bound inductive. Until its hand-off, a watched descriptor that
    // returned with a read error is in one insert stage, having waited at most one counted cycle
    // per stage, or in a table entry as a finished BUS_ERROR record, having waited at most three
    // counted cycles more than the entry's own retire count.
    logic                   watch_open;
    logic [  TABLE_DEPTH:0] watch_entry_ok;
    logic [            2:0] watch_stage_ok;

    assign watch_open = watch_q && !watch_done_q && watch_err_q;

    always_comb begin
      watch_stage_ok[0] = u_dut.u_fetch.b0_valid_q && (u_dut.u_fetch.b0_ring_q == watch_ring_q) &&
          (u_dut.u_fetch.b0_idx_q == watch_idx_q) && u_dut.u_fetch.b0_err_q &&
          (watch_wait_q == '0);
      watch_stage_ok[1] = u_dut.u_check.b1_valid_q &&
          (u_dut.u_check.b1_cand_q.carrier == watch_ring_q) &&
          (u_dut.u_check.b1_cand_q.ring_idx == watch_idx_q) &&
          (u_dut.u_check.b1_code_q == RES_BUS_ERROR) && (watch_wait_q <= COUNT_W'(1));
      watch_stage_ok[2] = u_dut.u_table.i_valid_q &&
          (u_dut.u_table.i_cand_q.carrier == watch_ring_q) &&
          (u_dut.u_table.i_cand_q.ring_idx == watch_idx_q) &&
          (u_dut.u_table.i_code_q == RES_BUS_ERROR) && (watch_wait_q <= COUNT_W'(2));
      watch_entry_ok = '0;
      for (int e = 0; e < TABLE_DEPTH; e++) begin
        watch_entry_ok[e] = ((table_state[e] == ENT_DONE) || (table_state[e] == ENT_RET)) &&
            (u_dut.u_table.cand_q[e].carrier == watch_ring_q) &&
            (u_dut.u_table.cand_q[e].ring_idx == watch_idx_q) &&
            (u_dut.u_table.code_q[e] == RES_BUS_ERROR) && !u_dut.u_table.decoded_q[e] &&
            (watch_wait_q <= (COUNT_W'(3) + retire_wait[e]));
      end
    end

    always_comb begin
      if (rst_n) begin
        a_inv_watch_idle : assert (watch_q || (watch_wait_q == '0));

        a_inv_watch_found : assert (!watch_open || (watch_stage_ok != '0) || (watch_entry_ok != '0));
      end
    end

    // ==========================================================================
    // Record invariants
    // ==========================================================================

    // These make the record properties inductive. The key counts equal the descriptors of the
    // key in the insert stages and the table, a BUS_ERROR code stays with the entry of a read
    // error, and each retire stage and the checker's descriptor identity agree with the entry.
    logic [3:0] key_held;
    logic [3:0] key_errors;

    always_comb begin
      key_held   = '0;
      key_errors = '0;
      if (u_dut.u_fetch.b0_valid_q && (u_dut.u_fetch.b0_ring_q == key_ring_in) &&
          (u_dut.u_fetch.b0_idx_q == key_idx_in)) begin
        key_held += 1'b1;
        if (u_dut.u_fetch.b0_err_q) key_errors += 1'b1;
      end
      if (u_dut.u_check.b1_valid_q && (u_dut.u_check.b1_cand_q.carrier == key_ring_in) &&
          (u_dut.u_check.b1_cand_q.ring_idx == key_idx_in)) begin
        key_held += 1'b1;
        if (u_dut.u_check.b1_code_q == RES_BUS_ERROR) key_errors += 1'b1;
      end
      if (u_dut.u_table.i_valid_q && (u_dut.u_table.i_cand_q.carrier == key_ring_in) &&
          (u_dut.u_table.i_cand_q.ring_idx == key_idx_in)) begin
        key_held += 1'b1;
        if (u_dut.u_table.i_code_q == RES_BUS_ERROR) key_errors += 1'b1;
      end
      for (int e = 0; e < TABLE_DEPTH; e++) begin
        if ((table_state[e] != ENT_FREE) && (u_dut.u_table.cand_q[e].carrier == key_ring_in) &&
            (u_dut.u_table.cand_q[e].ring_idx == key_idx_in)) begin
          key_held += 1'b1;
          if (u_dut.u_table.code_q[e] == RES_BUS_ERROR) key_errors += 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        a_inv_key_held : assert (4'(key_open_q) == key_held);

        a_inv_key_errors : assert (4'(key_err_q) == key_errors);
      end
    end

    for (genvar e = 0; e < TABLE_DEPTH; e++) begin : g_record_inv
      logic error_entry;

      assign error_entry = u_dut.u_table.code_q[e] == RES_BUS_ERROR;

      always_comb begin
        if (rst_n) begin
          a_inv_error_entry :
          assert ((table_state[e] == ENT_FREE) || !error_entry ||
                  (!u_dut.u_table.decoded_q[e] &&
                   ((table_state[e] == ENT_DONE) || (table_state[e] == ENT_RET))));

          a_inv_stage_error :
          assert ((!in_stage[1][e] ||
                   (((u_dut.u_retire.p1_code == RES_BUS_ERROR) == error_entry) &&
                    (u_dut.u_retire.p1_decoded_q == u_dut.u_table.decoded_q[e]))) &&
                  (!in_stage[2][e] ||
                   (((u_dut.u_retire.p2_result == RES_BUS_ERROR) == error_entry) &&
                    (u_dut.u_retire.p2_decoded_q == u_dut.u_table.decoded_q[e]))) &&
                  (!in_stage[3][e] ||
                   (((u_dut.u_retire.out_q.code == RES_BUS_ERROR) == error_entry) &&
                    (!u_dut.u_retire.out_decoded_q || u_dut.u_table.decoded_q[e]))));

          a_inv_id_entry :
          assert ((table_state[e] == ENT_FREE) ||
                  ((u_dut.u_chk.id_q[e].carrier == u_dut.u_table.cand_q[e].carrier) &&
                   (u_dut.u_chk.id_q[e].idx == u_dut.u_table.cand_q[e].ring_idx)));
        end
      end
    end

    // ==========================================================================
    // Core buffer invariants
    // ==========================================================================

    // A core's claim covers its job from the load of the job register to the start of the
    // decode, in exactly one place: the job register, the core's prepared buffer or the start.
    // The dispatch queue of a core counts its groups from that load until the release of the
    // result, and the retire stage releases only a result that the core still presents.
    // Queued groups are disjoint sets of dispatched entries, apart from the head group whose
    // result is being retired or released, whose members may already have left. The claimed
    // group, offered or buffered, is the tail of its core's queue, so a drop moves only its own
    // entries back to DONE.
    entry_vec_t                                  disp_vec;
    entry_vec_t                                  done_vec;
    entry_vec_t                                  ret_vec;
    entry_vec_t [NUM_CORES-1:0]                  tail;
    entry_vec_t [NUM_CORES-1:0][QUEUE_DEPTH-1:0] slot_vec;
    entry_vec_t                                  queued_vec;

    always_comb begin
      for (int e = 0; e < TABLE_DEPTH; e++) begin
        disp_vec[e] = table_state[e] == ENT_DISP;
        done_vec[e] = table_state[e] == ENT_DONE;
        ret_vec[e]  = table_state[e] == ENT_RET;
      end
      queued_vec = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        tail[c] = '0;
        for (int k = 0; k < QUEUE_DEPTH; k++) begin
          slot_vec[c][k] = ((u_dut.u_dispatch.qcnt_q[c] > QUEUE_CNT_W'(k)) &&
                            !((k == 0) && (u_dut.u_retire.res_ready_q[c] ||
                                           (u_dut.u_retire.act_q &&
                                            (u_dut.u_retire.act_core_q == CORE_W'(c)))))) ?
              u_dut.u_dispatch.qmem_q[c][k] : '0;
          queued_vec |= slot_vec[c][k];
          if (u_dut.u_dispatch.qcnt_q[c] == QUEUE_CNT_W'(k + 1)) tail[c] = slot_vec[c][k];
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        a_inv_queued_disp :
        assert (((queued_vec & ~disp_vec) == '0) && ((queued_vec & u_dut.ret.members) == '0));

        a_inv_ret_members : assert ((u_dut.ret.members & ~(disp_vec | done_vec | ret_vec)) == '0);
      end
    end

    always_comb begin
      if (rst_n && u_dut.u_table.grp_valid_q) begin
        a_inv_group_loaded :
        assert (u_dut.u_dispatch.busy_q &&
                ((u_dut.u_table.grp_members_q & ~disp_vec) == '0) &&
                ((u_dut.u_table.grp_members_q & u_dut.ret.members) == '0) &&
                ((u_dut.u_table.grp_members_q & queued_vec) == '0));
      end
    end

    for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_inv
      logic job_here;
      logic claim_open;

      assign job_here   = job.valid && (job.core == CORE_W'(c));
      assign claim_open = job_here || pend_q[c];

      always_comb begin
        if (rst_n) begin
          a_inv_core_claim :
          assert ((u_dut.u_dispatch.claimed_q[c] == (pend_q[c] || start_q[c] || job_here)) &&
                  ((2'(pend_q[c]) + 2'(start_q[c]) + 2'(job_here)) <= 2'd1));

          a_inv_core_queue :
          assert ((4'(u_dut.u_dispatch.qcnt_q[c]) ==
                   (4'(job_here) + 4'(pend_q[c]) + 4'(run_q[c]) + 4'(fin_q[c]) +
                    4'(res_valid_q[c]))) && !(run_q[c] && fin_q[c]));

          a_inv_core_full : assert (!full_q[c] || pend_q[c]);

          a_inv_core_tail :
          assert (!claim_open || (((tail[c] & ~disp_vec) == '0) &&
                                  ((tail[c] & u_dut.ret.members) == '0)));

          a_inv_core_result :
          assert ((!u_dut.u_retire.res_ready_q[c] || (res_valid_q[c] && !u_dut.u_retire.act_q)) &&
                  (!u_dut.u_retire.act_q || (u_dut.u_retire.act_core_q != CORE_W'(c)) ||
                   res_valid_q[c]));
        end
      end
    end

    for (genvar c = 0; c < NUM_CORES; c++) begin : g_slot_inv
      for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_slot
        for (genvar o = 0; o < NUM_CORES; o++) begin : g_other
          for (genvar j = 0; j < QUEUE_DEPTH; j++) begin : g_other_slot
            if ((o > c) || ((o == c) && (j > k))) begin : g_pair
              always_comb begin
                if (rst_n) a_inv_slot_alone : assert ((slot_vec[c][k] & slot_vec[o][j]) == '0);
              end
            end
          end
        end
      end
    end

    // ==========================================================================
    // No UCI
    // ==========================================================================

    // The induction proof runs without TYPE 2 descriptors, so no UCI state is ever set
    if (!UCI_ON) begin : g_no_uci
      logic uci_seen;

      always_comb begin
        uci_seen = (u_dut.u_check.b1_valid_q && u_dut.u_check.b1_cand_q.uci) ||
            (u_dut.u_table.i_valid_q && u_dut.u_table.i_cand_q.uci) || (job.valid && job.uci) ||
            (u_dut.u_dispatch.pend_q != '0) || (u_dut.u_dispatch.qpart_q != '0) ||
            (u_dut.u_table.seg0_out_q != '0) || (u_dut.u_table.seg1_wait_q != '0) ||
            (u_dut.u_table.seg1_out_q != '0) || (u_dut.u_table.seg0_done_q != '0) ||
            u_dut.u_retire.absorb_q || (u_dut.u_retire.p1_valid_q && u_dut.u_retire.p1_uci_q) ||
            (u_dut.u_retire.p2_valid_q && u_dut.u_retire.p2_uci_q) ||
            (u_dut.u_retire.out_valid_q &&
             (u_dut.u_retire.out_q.uci || u_dut.u_retire.out_q.pay_write ||
              (u_dut.u_retire.out_q.pay_streams != '0))) ||
            (u_dut.u_chk.owe_q != '0);
        for (int e = 0; e < TABLE_DEPTH; e++) begin
          uci_seen |= (table_state[e] != ENT_FREE) && u_dut.u_table.cand_q[e].uci;
        end
      end

      always_comb begin
        if (rst_n) a_inv_no_uci : assert (!uci_seen);
      end
    end

    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_id_inv
      always_comb begin
        if (rst_n) begin
          a_inv_id_returned : assert (u_dut.u_chk.returned_q[c] == returned_q[c]);
        end
      end
    end

  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  logic       enable_seen_q;
  logic       drop_seen_q;
  entry_vec_t drop_left_q;

  // Members of the first group dropped behind a running decode, until their records leave
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_seen_q <= 1'b0;
      drop_left_q <= '0;
    end else if (!drop_seen_q && ((drop_now & run_q) != '0) && (u_dut.disp.drop != '0)) begin
      drop_seen_q <= 1'b1;
      drop_left_q <= u_dut.disp.drop;
    end else if (handoff) begin
      drop_left_q[u_dut.u_retire.out_idx_q] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) enable_seen_q <= 1'b0;
    else if (enable_in) enable_seen_q <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      c_job : cover (job_move);

      c_start : cover (start_q[0]);

      c_result_taken : cover (res_valid_q[0] && res_ready[0]);

      c_decoded_record : cover (handoff && (rec.rec.code == RES_DCI_FOUND));

      c_second_core : cover (start_q[NUM_CORES-1]);

      c_list16_job : cover (job_move && job.list16);

      c_drop_retired : cover (drop_seen_q && (drop_left_q == '0));

      c_error_retired : cover (watch_hit && watch_err_q);

      c_aborted : cover (handoff && (rec.rec.code == RES_ABORTED));

      // aborts with ENABLE low since reset
      c_aborted_disabled : cover (handoff && (rec.rec.code == RES_ABORTED) && !enable_seen_q);

      c_abort_done_disabled : cover (ring.abort_done[0] && !enable_seen_q && (ring.cons[0] != '0));

      // both segments of a UCI decoded on one core and joined into one record
      c_uci_segment1 : cover (job_move && job.uci && job.uci_seg);

      c_uci_record :
      cover (handoff && rec.rec.two_segments && (rec.rec.code == RES_UCI_FOUND) &&
             (rec.rec.pay_streams == 2'd2));
    end
  end

endmodule
