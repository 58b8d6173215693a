// ----------------------------------------------------------------------------
// ksc_sched.sv : search-space scheduler
// ----------------------------------------------------------------------------

module ksc_sched
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
#(
    parameter int NUM_CORES = 2,
    parameter bit PBCH_EN   = 1
) (
    input logic                clk,
    input logic                rst_n,
          ksc_ring_if.sched    ring,
          ksc_ctx_if.sched     ctx,
          ksc_fill_if.sched    fill,
          ksc_axi_rd_if.master axi,
          ksc_job_if.sched     job,
          ksc_dec_if.sched     dec  [NUM_CORES],
          ksc_rec_if.sched     rec,
          ksc_evt_if.source    evt
);

  // ==========================================================================
  // Internal interfaces
  // ==========================================================================

  ksc_sched_beat_if beat ();
  ksc_sched_cancel_if cancel ();
  ksc_sched_ins_if ins ();
  ksc_sched_free_if free ();
  ksc_sched_stat_if stat ();
  ksc_sched_disp_if disp ();
  ksc_sched_ret_if ret ();
  ksc_sched_event_if events ();
  ksc_sched_core_if #(.NUM_CORES(NUM_CORES)) core ();

  // ==========================================================================
  // Decoder cores
  // ==========================================================================

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign core.start[c]       = dec[c].start;
    assign core.drop[c]        = dec[c].drop;
    assign core.busy[c]        = dec[c].busy;
    assign core.res_valid[c]   = dec[c].res_valid;
    assign core.res_status[c]  = dec[c].res_status;
    assign core.res_list16[c]  = dec[c].res_list16;
    assign core.res_rnti[c]    = dec[c].res_rnti;
    assign core.res_payload[c] = dec[c].res_payload;
    assign dec[c].res_ready    = core.res_ready[c];
    assign dec[c].cancel       = disp.cancel;
  end

  // ==========================================================================
  // Units
  // ==========================================================================

  ksc_sched_fetch u_fetch (
      .clk   (clk),
      .rst_n (rst_n),
      .ring  (ring),
      .axi   (axi),
      .beat  (beat),
      .cancel(cancel),
      .free  (free),
      .stat  (stat)
  );

  ksc_sched_check #(
      .PBCH_EN(PBCH_EN)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx),
      .fill     (fill),
      .beat     (beat),
      .cancel   (cancel),
      .ins      (ins),
      .stat     (stat),
      .event_out(events)
  );

  ksc_sched_table u_table (
      .clk   (clk),
      .rst_n (rst_n),
      .fill  (fill),
      .ins   (ins),
      .cancel(cancel),
      .free  (free),
      .disp  (disp),
      .ret   (ret),
      .stat  (stat)
  );

  ksc_sched_dispatch #(
      .NUM_CORES(NUM_CORES)
  ) u_dispatch (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (ring.enable),
      .job      (job),
      .disp     (disp),
      .core     (core),
      .stat     (stat),
      .event_out(events)
  );

  ksc_sched_retire #(
      .NUM_CORES(NUM_CORES),
      .PBCH_EN  (PBCH_EN)
  ) u_retire (
      .clk      (clk),
      .rst_n    (rst_n),
      .rec      (rec),
      .core     (core),
      .ret      (ret),
      .cancel   (cancel),
      .free     (free),
      .stat     (stat),
      .event_out(events)
  );

  ksc_sched_timer u_timer (
      .clk   (clk),
      .rst_n (rst_n),
      .ctx   (ctx),
      .cancel(cancel),
      .stat  (stat)
  );

  // ==========================================================================
  // Events
  // ==========================================================================

  always_comb begin
    evt.err                   = '0;
    evt.cnt                   = '0;
    evt.err[ERR_DESC_BUS]     = events.desc_bus;
    evt.err[ERR_DESC_INVALID] = events.desc_invalid;
    evt.cnt[CNT_DESC]         = events.desc;
    evt.cnt[CNT_DECODE]       = events.decode;
    evt.cnt[CNT_DCI]          = events.dci;
    evt.cnt[CNT_EARLY]        = events.early;
    evt.cnt[CNT_GATE]         = events.gate;
    evt.cnt[CNT_ERRCODE]      = events.errcode;
  end

endmodule
