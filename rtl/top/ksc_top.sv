// ----------------------------------------------------------------------------
// ksc_top.sv : Kouvola-SCL polar list decoder subsystem
// ----------------------------------------------------------------------------

module ksc_top
  import ksc_pkg::*;
#(
    parameter int NUM_CORES = 2,
    parameter bit PBCH_EN   = 1'b1,
    parameter bit GATE_EN   = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic irq,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_STRB_W-1:0] apb_pstrb,
    input  logic [APB_PROT_W-1:0] apb_pprot,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // AXI4 master, read channels
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    output logic [   AXI_ID_W-1:0] m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [AXI_BURST_W-1:0] m_axi_arburst,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    input  logic [   AXI_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [ AXI_RESP_W-1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,

    // AXI4 master, write channels
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp,

    // AXI4-Stream soft bits
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic [AXIS_USER_W-1:0] s_axis_tuser
);

  // ==========================================================================
  // Unit connections
  // ==========================================================================

  ksc_apb_if apb ();
  ksc_axi_rd_if axi_rd ();
  ksc_axi_wr_if axi_wr ();
  ksc_axis_if axis ();
  ksc_ctx_if ctx ();
  ksc_ring_if ring ();
  ksc_res_if res ();
  ksc_evt_if evt_sched ();
  ksc_evt_if evt_softbuf ();
  ksc_evt_if evt_writer ();
  ksc_fill_if fill ();
  ksc_sbrd_if sbrd ();
  ksc_job_if job ();
  ksc_chan_if chan ();
  ksc_code_if code ();
  ksc_rec_if records ();
  ksc_dec_if dec[NUM_CORES] ();
  ksc_pay_if pay[NUM_CORES] ();

  // ==========================================================================
  // Flat ports
  // ==========================================================================

  assign apb.psel       = apb_psel;
  assign apb.penable    = apb_penable;
  assign apb.pwrite     = apb_pwrite;
  assign apb.paddr      = apb_paddr;
  assign apb.pwdata     = apb_pwdata;
  assign apb.pstrb      = apb_pstrb;
  assign apb.pprot      = apb_pprot;
  assign apb_pready     = apb.pready;
  assign apb_prdata     = apb.prdata;
  assign apb_pslverr    = apb.pslverr;

  assign m_axi_arvalid  = axi_rd.arvalid;
  assign axi_rd.arready = m_axi_arready;
  assign m_axi_arid     = axi_rd.arid;
  assign m_axi_araddr   = axi_rd.araddr;
  assign m_axi_arlen    = axi_rd.arlen;
  assign m_axi_arsize   = axi_rd.arsize;
  assign m_axi_arburst  = axi_rd.arburst;
  assign axi_rd.rvalid  = m_axi_rvalid;
  assign m_axi_rready   = axi_rd.rready;
  assign axi_rd.rid     = m_axi_rid;
  assign axi_rd.rdata   = m_axi_rdata;
  assign axi_rd.rresp   = m_axi_rresp;
  assign axi_rd.rlast   = m_axi_rlast;

  assign m_axi_awvalid  = axi_wr.awvalid;
  assign axi_wr.awready = m_axi_awready;
  assign m_axi_awid     = axi_wr.awid;
  assign m_axi_awaddr   = axi_wr.awaddr;
  assign m_axi_awlen    = axi_wr.awlen;
  assign m_axi_awsize   = axi_wr.awsize;
  assign m_axi_awburst  = axi_wr.awburst;
  assign m_axi_wvalid   = axi_wr.wvalid;
  assign axi_wr.wready  = m_axi_wready;
  assign m_axi_wdata    = axi_wr.wdata;
  assign m_axi_wstrb    = axi_wr.wstrb;
  assign m_axi_wlast    = axi_wr.wlast;
  assign axi_wr.bvalid  = m_axi_bvalid;
  assign m_axi_bready   = axi_wr.bready;
  assign axi_wr.bid     = m_axi_bid;
  assign axi_wr.bresp   = m_axi_bresp;

  assign axis.tvalid    = s_axis_tvalid;
  assign s_axis_tready  = axis.tready;
  assign axis.tdata     = s_axis_tdata;
  assign axis.tkeep     = s_axis_tkeep;
  assign axis.tlast     = s_axis_tlast;
  assign axis.tuser     = s_axis_tuser;

  // ==========================================================================
  // Registers
  // ==========================================================================

  ksc_regs #(
      .NUM_CORES(NUM_CORES),
      .PBCH_EN  (PBCH_EN),
      .GATE_EN  (GATE_EN)
  ) u_regs (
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

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  ksc_sched #(
      .NUM_CORES(NUM_CORES),
      .PBCH_EN  (PBCH_EN)
  ) u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .ring (ring),
      .ctx  (ctx),
      .fill (fill),
      .axi  (axi_rd),
      .job  (job),
      .dec  (dec),
      .rec  (records),
      .evt  (evt_sched)
  );

  // ==========================================================================
  // Front end
  // ==========================================================================

  ksc_softbuf u_softbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .axis (axis),
      .ctx  (ctx),
      .fill (fill),
      .rd   (sbrd),
      .evt  (evt_softbuf)
  );

  ksc_rate_recovery u_rate_recovery (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .ctx  (ctx),
      .rd   (sbrd),
      .chan (chan)
  );

  ksc_code_build u_code_build (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .code (code)
  );

  // ==========================================================================
  // Decoder cores
  // ==========================================================================

  for (genvar core_index = 0; core_index < NUM_CORES; core_index++) begin : g_core
    ksc_core #(
        .CORE_ID(core_index),
        .GATE_EN(GATE_EN)
    ) u_core (
        .clk  (clk),
        .rst_n(rst_n),
        .chan (chan),
        .code (code),
        .ctx  (ctx),
        .dec  (dec[core_index]),
        .pay  (pay[core_index])
    );

  end

  // ==========================================================================
  // Result writer
  // ==========================================================================

  ksc_result_writer #(
      .NUM_CORES(NUM_CORES)
  ) u_result_writer (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (records),
      .pay  (pay),
      .axi  (axi_wr),
      .res  (res),
      .evt  (evt_writer)
  );

endmodule
