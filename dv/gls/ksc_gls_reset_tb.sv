// ----------------------------------------------------------------------------
// ksc_gls_reset_tb.sv : control outputs during and after reset from X
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module ksc_gls_reset_tb
  import ksc_pkg::*;
#(
    parameter int RESET_CYCLES = 4,
    parameter int WATCH_CYCLES = 32
);
  import ksc_unit_tb_pkg::*;

  logic   clk;
  longint cycle;

  ksc_unit_clock #(.MAX_CYCLES(200)) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // ==========================================================================
  // Ports, inputs idle and known
  // ==========================================================================

  logic                    rst_n;
  logic                    irq;
  logic                    apb_pready;
  logic [  APB_DATA_W-1:0] apb_prdata;
  logic                    apb_pslverr;
  logic                    m_axi_arvalid;
  logic [    AXI_ID_W-1:0] m_axi_arid;
  logic [  AXI_ADDR_W-1:0] m_axi_araddr;
  logic [   AXI_LEN_W-1:0] m_axi_arlen;
  logic [             2:0] m_axi_arsize;
  logic [             1:0] m_axi_arburst;
  logic                    m_axi_rready;
  logic                    m_axi_awvalid;
  logic [    AXI_ID_W-1:0] m_axi_awid;
  logic [  AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [   AXI_LEN_W-1:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic                    m_axi_wvalid;
  logic [  AXI_DATA_W-1:0] m_axi_wdata;
  logic [  AXI_STRB_W-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_bready;
  logic                    s_axis_tready;

  ksc_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .irq          (irq),
      .apb_psel     (1'b0),
      .apb_penable  (1'b0),
      .apb_pwrite   (1'b0),
      .apb_paddr    ('0),
      .apb_pwdata   ('0),
      .apb_pstrb    ('0),
      .apb_pprot    ('0),
      .apb_pready   (apb_pready),
      .apb_prdata   (apb_prdata),
      .apb_pslverr  (apb_pslverr),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    ('0),
      .m_axi_rdata  ('0),
      .m_axi_rresp  ('0),
      .m_axi_rlast  (1'b0),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    ('0),
      .m_axi_bresp  ('0),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata ('0),
      .s_axis_tkeep ('0),
      .s_axis_tlast (1'b0),
      .s_axis_tuser ('0)
  );

  // ==========================================================================
  // Handshake outputs closed while rst_n is low and in the cycle it rises
  // ==========================================================================

  localparam int HANDSHAKES = 7;

  logic [HANDSHAKES-1:0] handshake;
  assign handshake = {apb_pready, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready,
                      m_axi_bready, s_axis_tready};

  string handshake_name[HANDSHAKES] = '{
      "PREADY", "ARVALID", "AWVALID", "WVALID", "RREADY", "BREADY", "TREADY"
  };

  ksc_unit_report report = new("gls_reset");

  task automatic check_closed(string phase);
    for (int index = 0; index < HANDSHAKES; index++) begin
      report.check(handshake[HANDSHAKES-1-index] === 1'b0,
                   $sformatf("%s = %b %s, expected 0", handshake_name[index],
                             handshake[HANDSHAKES-1-index], phase), cycle);
    end
  endtask

  // ==========================================================================
  // Reset from X, then every control output known and idle
  // ==========================================================================

  logic [9:0] control;
  assign control = {irq, apb_pready, apb_pslverr, m_axi_arvalid, m_axi_rready, m_axi_awvalid,
                    m_axi_wvalid, m_axi_wlast, m_axi_bready, s_axis_tready};

  // Valids and the interrupt must also be low, because no register has been written
  logic [3:0] idle;
  assign idle = {irq, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid};

  int unknown_data;

  initial begin
    rst_n = 1'b0;

    // Every register is still X before the first edge, so only the gating with rst_n gives 0
    #1;
    check_closed("with rst_n low before the first edge");
    for (int reset_cycle = 1; reset_cycle < RESET_CYCLES; reset_cycle++) begin
      @(negedge clk);
      check_closed("with rst_n low");
    end

    @(posedge clk);
    #1 rst_n = 1'b1;

    for (int watched = 0; watched < WATCH_CYCLES; watched++) begin
      @(negedge clk);
      if (watched == 0) check_closed("in the cycle rst_n rises");
      report.check(!$isunknown(control), $sformatf(
                   "control outputs irq pready pslverr arvalid rready awvalid wvalid wlast bready tready = %b",
                   control), cycle);
      report.check(idle === '0, $sformatf("irq arvalid awvalid wvalid = %b, expected 0", idle), cycle);
    end

    // Data outputs may hold X while their valid is low; the count is printed only
    unknown_data = $countbits({apb_prdata, m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                               m_axi_arburst, m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                               m_axi_awburst, m_axi_wdata, m_axi_wstrb}, 1'bx, 1'bz);
    $display("data output bits unknown after reset: %0d", unknown_data);
    report.finish();
  end

endmodule
