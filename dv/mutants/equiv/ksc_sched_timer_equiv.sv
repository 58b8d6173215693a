// ----------------------------------------------------------------------------
// ksc_sched_timer_equiv.sv : flat-port wrapper of the timer for eqy
// ----------------------------------------------------------------------------

module ksc_sched_timer_equiv
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic         [NUM_CTX-1:0] ctx_open,
    input  logic         [NUM_CTX-1:0] ctx_valid,
    input  ctx_cfg_t     [NUM_CTX-1:0] ctx_cfg,
    output logic         [NUM_CTX-1:0] ctx_close,
    output ctx_carrier_t               expire_evt,
    output ctx_carrier_t               expired,
    output logic         [NUM_CTX-1:0] ctx_live,
    input  logic         [NUM_CTX-1:0] check_ctx_busy,
    input  logic         [NUM_CTX-1:0] table_ctx_busy,
    input  logic         [NUM_CTX-1:0] ctx_in_use
);

  ksc_ctx_if ctx ();
  ksc_sched_cancel_if cancel ();
  ksc_sched_stat_if stat ();

  ksc_sched_timer u_timer (
      .clk   (clk),
      .rst_n (rst_n),
      .ctx   (ctx),
      .cancel(cancel),
      .stat  (stat)
  );

  always_comb begin
    ctx.open             = ctx_open;
    ctx.valid            = ctx_valid;
    ctx.cfg              = ctx_cfg;
    ctx_close            = ctx.close;
    expire_evt           = cancel.expire_evt;
    expired              = cancel.expired;
    ctx_live             = cancel.ctx_live;
    stat.check_ring_busy = '0;
    stat.check_ctx_busy  = check_ctx_busy;
    stat.check_busy      = 1'b0;
    stat.table_ring_busy = '0;
    stat.table_ctx_busy  = table_ctx_busy;
    stat.carrier_marked  = '0;
    stat.ctx_in_use      = ctx_in_use;
    stat.records_pending = 1'b0;
    stat.dispatch_busy   = 1'b0;
    stat.retire_busy     = 1'b0;
  end

endmodule
