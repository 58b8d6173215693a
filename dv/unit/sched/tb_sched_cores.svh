// ----------------------------------------------------------------------------
// tb_sched_cores.svh : fake rate recovery, code build and decoder cores
// ----------------------------------------------------------------------------

// ==========================================================================
// Front end: one prepared next buffer per core
// ==========================================================================

typedef struct {
  int                  group;
  bit                  pbch;
  bit                  uci;
  int                  seg;
  bit                  list16;
  int unsigned         key;
  logic [NUM_RNTI-1:0] mask;
  longint              ready_at;
} buf_t;

buf_t        prep             [NUM_CORES] [$];
int          jobs;
int          list16_jobs;
int          pbch_jobs;
int          starts;
int          drops;
int          busy_drops;
int          pair_drops;
int          pop_drops;
int          push_after_drops;
int unsigned job_keys         [        $];

always @(posedge clk) begin
  if (!rst_n) begin
    job.rr_ready <= 1'b0;
    job.cb_ready <= 1'b0;
    for (int c = 0; c < NUM_CORES; c++) prep[c].delete();
  end else begin
    if (job.valid && job.rr_ready && job.cb_ready) begin
      buf_t b;
      b.group = job.group;
      b.pbch  = job.dtype == DESC_PBCH;
      b.uci   = job.dtype == DESC_UCI;
      b.seg   = job.uci_seg;
      b.list16 = job.list16;
      if (b.uci)
        b.key = uci_job(
          job.core,
          job.group,
          job.ctx,
          job.carrier,
          job.uci_seg,
          job.uci_a,
          job.uci_e,
          job.uci_offset,
          job.rnti_mask,
          job.list16
        );
      else if (b.pbch) b.key = pbch_key_of(job.ctx, job.carrier, job.cce, job.list16);
      else b.key = key_of(job.ctx, job.carrier, job.cce, job.al_log, job.a, job.list16);
      if (job.list16) list16_jobs++;
      b.mask = job.rnti_mask;
      b.ready_at = now + $urandom_range(prep_min, prep_max);
      if (b.pbch) begin
        pbch_jobs++;
        if (!PBCH_EN) fail("PBCH job in a build without the PBCH path");
        if (job.rnti_mask != 16'h0001) fail($sformatf("PBCH job with RNTI mask %h", job.rnti_mask));
      end else if ((job.dtype != DESC_DCI) && !b.uci) begin
        fail($sformatf("job of type %0d", job.dtype));
      end else if (!b.uci) begin
        uci_other_job(job.core);
      end
      if (prep[job.core].size() != 0)
        fail($sformatf("core %0d given a second next buffer", job.core));
      prep[job.core].push_back(b);
      job_keys.push_back(b.key);
      jobs++;
    end
    job.rr_ready <= ($urandom_range(99) < p_job_ready);
    job.cb_ready <= ($urandom_range(99) < p_job_ready);
  end
end

// ==========================================================================
// Cores
// ==========================================================================

// A core may start its next buffer while its previous result still waits for res_ready.
// A cancel flag on its group ends a running decode within three cycles. A prepared buffer whose
// group is cancelled is dropped without a decode, also while the core runs or holds a result.
logic [NUM_CORES-1:0] core_res_valid;
logic [NUM_CORES-1:0] core_busy;

// Buffers prepared for core c, zero for a core the build does not have
function automatic int prepared(input int c);
  return (c < NUM_CORES) ? prep[c].size() : 0;
endfunction

for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
  assign core_res_valid[c] = dec[c].res_valid;
  assign core_busy[c]      = dec[c].busy;

  bit   running;
  bit   finished;
  bit   cancelled;
  int   left;
  buf_t cur_buf;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec[c].start     <= 1'b0;
      dec[c].drop      <= 1'b0;
      dec[c].busy      <= 1'b0;
      dec[c].res_valid <= 1'b0;
      running  = 1'b0;
      finished = 1'b0;
    end else begin
      dec[c].start <= 1'b0;
      dec[c].drop  <= 1'b0;
      if (dec[c].res_valid && dec[c].res_ready) dec[c].res_valid <= 1'b0;
      if (dec[c].res_ready && !dec[c].res_valid)
        fail($sformatf("core %0d: res_ready without result", c));

      if (running) begin
        if (dec[c].cancel[cur_buf.group] && !cancelled) begin
          cancelled = 1'b1;
          if (left > 3) left = 3;
        end
        if (!dec_block || cancelled) left--;
        if (left <= 0) begin
          running  = 1'b0;
          finished = 1'b1;
        end
      end

      if (finished && !(dec[c].res_valid && !dec[c].res_ready)) begin
        dec[c].res_valid <= 1'b1;
        dec[c].res_group <= GROUP_W'(cur_buf.group);
        // A PBCH decode may also end early or at the gate here, which the scheduler ignores.
        // A UCI segment reports at RNTI index 0 and the other indices carry noise.
        if (cur_buf.uci) begin
          dec[c].res_status <= cancelled ? DEC_CANCELLED : DEC_DONE;
          if (!cancelled) uci_seg_done(cur_buf.key, c);
        end else begin
          dec[c].res_status <= cancelled ? DEC_CANCELLED : rule_status(cur_buf.key);
        end
        dec[c].res_cycles <= 16'd0;
        dec[c].res_list16 <= cur_buf.list16;
        for (int r = 0; r < NUM_RNTI; r++) begin
          rnti_result_t rr;
          rr = rule_rnti(cur_buf.key, r);
          if (cur_buf.uci) begin
            if (r == 0) rr = uci_result(cur_buf.key, cur_buf.seg);
          end else if (!cur_buf.pbch) rr.found = rr.found && cur_buf.mask[r];
          else if (r == 0) rr = rule_pbch(cur_buf.key);
          dec[c].res_rnti[r] <= rr;
        end
        for (int p = 0; p < LIST_MAX; p++) begin
          logic [A_MAX-1:0] payload;
          payload = rule_payload(cur_buf.key, p);
          if (cur_buf.pbch && (p == int'(rule_pbch(cur_buf.key).path))) begin
            payload[PBCH_A-1:0] = pbch_vec[pbch_vec_index(cur_buf.key)].payload;
          end
          dec[c].res_payload[p] <= payload;
        end
        finished = 1'b0;
      end

      if ((prep[c].size() != 0) && (prep[c][0].ready_at <= now) &&
          dec[c].cancel[prep[c][0].group]) begin
        buf_t dropped;
        dropped = prep[c].pop_front();
        dec[c].drop        <= 1'b1;
        dec[c].start_group <= GROUP_W'(dropped.group);
        drops++;
        if (running || finished || dec[c].res_valid) busy_drops++;
      end else if (!running && !finished && (prep[c].size() != 0) &&
                   (prep[c][0].ready_at <= now)) begin
        cur_buf   = prep[c].pop_front();
        running   = 1'b1;
        cancelled = 1'b0;
        left      = $urandom_range(dec_min, dec_max);
        dec[c].start       <= 1'b1;
        dec[c].start_group <= GROUP_W'(cur_buf.group);
        starts++;
        if (cur_buf.uci) uci_started(cur_buf.key);
      end
      dec[c].busy <= running || finished;
    end
  end
end

// Drop cases that meet other events: both cores in one cycle, a drop in the cycle its core's
// result is released, and a group loaded for the core within three cycles of a drop
logic [NUM_CORES-1:0][2:0] drop_q;

always @(posedge clk) begin
  if (!rst_n) begin
    drop_q <= '0;
  end else begin
    if (&dut.core.drop) pair_drops++;
    for (int c = 0; c < NUM_CORES; c++) begin
      drop_q[c] <= {drop_q[c][1:0], dut.core.drop[c]};
      if (dut.core.drop[c] && dut.core.pop[c]) pop_drops++;
      if ((drop_q[c] != '0) && dut.u_dispatch.load && (dut.u_dispatch.sel_core_q == CORE_W'(c)))
        push_after_drops++;
    end
  end
end
