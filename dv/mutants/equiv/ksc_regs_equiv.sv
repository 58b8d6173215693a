// ----------------------------------------------------------------------------
// ksc_regs_equiv.sv : flat-port wrapper of the register block for eqy
// ----------------------------------------------------------------------------

module ksc_regs_equiv
  import ksc_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // APB
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic     [  APB_ADDR_W-1:0]                 paddr,
    input  logic     [  APB_DATA_W-1:0]                 pwdata,
    output logic                                        pready,
    output logic     [  APB_DATA_W-1:0]                 prdata,
    output logic                                        pslverr,
    // contexts
    output logic     [     NUM_CTX-1:0]                 ctx_open,
    output logic     [     NUM_CTX-1:0]                 ctx_valid,
    output ctx_cfg_t [     NUM_CTX-1:0]                 ctx_cfg,
    input  logic     [     NUM_CTX-1:0]                 ctx_close,
    // rings
    output logic                                        ring_enable,
    output logic     [       CAP_W-1:0]                 carrier_cap,
    output logic     [NUM_CARRIERS-1:0][AXI_ADDR_W-1:0] ring_base,
    output logic     [NUM_CARRIERS-1:0][RING_LOG_W-1:0] ring_size_log,
    output logic     [NUM_CARRIERS-1:0][RING_IDX_W-1:0] ring_prod,
    output logic     [NUM_CARRIERS-1:0]                 ring_reset,
    output logic     [NUM_CARRIERS-1:0]                 abort_req,
    input  logic     [NUM_CARRIERS-1:0][RING_IDX_W-1:0] ring_cons,
    input  logic     [NUM_CARRIERS-1:0]                 abort_pending,
    input  logic     [NUM_CARRIERS-1:0]                 abort_done,
    input  logic                                        ring_idle,
    // result ring
    output logic                                        res_enable,
    output logic     [  AXI_ADDR_W-1:0]                 res_base,
    output logic     [  RING_LOG_W-1:0]                 res_size_log,
    output logic     [  RING_IDX_W-1:0]                 res_cons,
    output logic                                        res_ring_reset,
    output logic     [COAL_COUNT_W-1:0]                 coal_count,
    output logic     [COAL_TIMER_W-1:0]                 coal_timer,
    input  logic     [  RING_IDX_W-1:0]                 res_prod,
    input  logic                                        res_full,
    input  logic                                        irq_result,
    input  logic                                        wr_error,
    input  logic     [  AXI_ADDR_W-1:0]                 wr_error_addr,
    input  logic                                        res_idle,
    // events
    input  logic     [       ERR_W-1:0]                 sched_err,
    input  logic     [     NUM_CNT-1:0]                 sched_cnt,
    input  logic     [       ERR_W-1:0]                 softbuf_err,
    input  logic     [     NUM_CNT-1:0]                 softbuf_cnt,
    input  logic     [       ERR_W-1:0]                 writer_err,
    input  logic     [     NUM_CNT-1:0]                 writer_cnt,
    output logic                                        irq
);

  ksc_apb_if apb ();
  ksc_ctx_if ctx ();
  ksc_ring_if ring ();
  ksc_res_if res ();
  ksc_evt_if evt_sched ();
  ksc_evt_if evt_softbuf ();
  ksc_evt_if evt_writer ();

  ksc_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb        (apb),
      .ctx        (ctx),
      .ring       (ring),
      .res        (res),
      .evt_sched  (evt_sched),
      .evt_softbuf(evt_softbuf),
      .evt_writer (evt_writer),
      .irq        (irq)
  );

  always_comb begin
    apb.psel           = psel;
    apb.penable        = penable;
    apb.pwrite         = pwrite;
    apb.paddr          = paddr;
    apb.pwdata         = pwdata;
    apb.pstrb          = '1;
    apb.pprot          = '0;
    pready             = apb.pready;
    prdata             = apb.prdata;
    pslverr            = apb.pslverr;

    ctx_open           = ctx.open;
    ctx_valid          = ctx.valid;
    ctx_cfg            = ctx.cfg;
    ctx.close          = ctx_close;

    ring_enable        = ring.enable;
    carrier_cap        = ring.carrier_cap;
    ring_base          = ring.base;
    ring_size_log      = ring.size_log;
    ring_prod          = ring.prod;
    ring_reset         = ring.ring_reset;
    abort_req          = ring.abort_req;
    ring.cons          = ring_cons;
    ring.abort_pending = abort_pending;
    ring.abort_done    = abort_done;
    ring.idle          = ring_idle;

    res_enable         = res.enable;
    res_base           = res.base;
    res_size_log       = res.size_log;
    res_cons           = res.cons;
    res_ring_reset     = res.ring_reset;
    coal_count         = res.coal_count;
    coal_timer         = res.coal_timer;
    res.prod           = res_prod;
    res.full           = res_full;
    res.irq_result     = irq_result;
    res.wr_error       = wr_error;
    res.wr_error_addr  = wr_error_addr;
    res.idle           = res_idle;

    evt_sched.err      = sched_err;
    evt_sched.cnt      = sched_cnt;
    evt_softbuf.err    = softbuf_err;
    evt_softbuf.cnt    = softbuf_cnt;
    evt_writer.err     = writer_err;
    evt_writer.cnt     = writer_cnt;
  end

endmodule
