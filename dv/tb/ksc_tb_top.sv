// ----------------------------------------------------------------------------
// ksc_tb_top.sv : top-level testbench of ksc_top
// ----------------------------------------------------------------------------

module ksc_tb_top #(
    parameter int NUM_CORES = 2,
    parameter int PBCH_EN   = 1,
    parameter int GATE_EN   = 1
);
  import ksc_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  ksc_tb_sys_if  sys (.clk(clk));
  ksc_tb_apb_if  apb (.clk(clk));
  ksc_tb_axi_if  axi (.clk(clk));
  ksc_tb_axis_if axis (.clk(clk));

  initial sys.cycle = 0;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  ksc_top #(
      .NUM_CORES(NUM_CORES),
      .PBCH_EN  (PBCH_EN),
      .GATE_EN  (GATE_EN)
  ) dut (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .irq          (sys.irq),
      .apb_psel     (apb.psel),
      .apb_penable  (apb.penable),
      .apb_pwrite   (apb.pwrite),
      .apb_paddr    (apb.paddr),
      .apb_pwdata   (apb.pwdata),
      .apb_pstrb    (apb.pstrb),
      .apb_pprot    (apb.pprot),
      .apb_pready   (apb.pready),
      .apb_prdata   (apb.prdata),
      .apb_pslverr  (apb.pslverr),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_rvalid (axi.rvalid),
      .m_axi_rready (axi.rready),
      .m_axi_rid    (axi.rid),
      .m_axi_rdata  (axi.rdata),
      .m_axi_rresp  (axi.rresp),
      .m_axi_rlast  (axi.rlast),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .s_axis_tvalid(axis.tvalid),
      .s_axis_tready(axis.tready),
      .s_axis_tdata (axis.tdata),
      .s_axis_tkeep (axis.tkeep),
      .s_axis_tlast (axis.tlast),
      .s_axis_tuser (axis.tuser)
  );

  ksc_tb_bus_chk bus_chk (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .apb_psel     (apb.psel),
      .apb_penable  (apb.penable),
      .apb_pready   (apb.pready),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_rready (axi.rready),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_bready (axi.bready),
      .s_axis_tvalid(axis.tvalid),
      .s_axis_tready(axis.tready),
      .irq          (sys.irq)
  );

  // ==========================================================================
  // Port trace
  // ==========================================================================

  // With +PORT_TRACE=FILE every handshake and every change of rst_n, irq and the block's
  // valid and ready outputs is written with its cycle, to compare two versions of the RTL. The
  // trace starts after the first reset edge, because the outputs start from random values.
  int         trace_fd = 0;
  string      trace_file;
  bit         trace_reset_seen = 0;
  logic [8:0] trace_levels_q = 'x;
  logic [8:0] trace_levels;

  assign trace_levels = {sys.rst_n, sys.irq, apb.pready, axi.arvalid, axi.rready, axi.awvalid, axi.wvalid,
                         axi.bready, axis.tready};

  initial begin
    if ($value$plusargs("PORT_TRACE=%s", trace_file)) begin
      trace_fd = $fopen(trace_file, "w");
      if (trace_fd == 0) $fatal(1, "cannot open the port trace %s", trace_file);
    end
  end

  always @(posedge clk) begin
    if (trace_fd != 0 && trace_reset_seen) begin
      if (trace_levels !== trace_levels_q)
        $fdisplay(trace_fd, "%0d levels %b", sys.cycle, trace_levels);
      trace_levels_q = trace_levels;

      if (apb.psel && apb.penable && apb.pready)
        $fdisplay(trace_fd, "%0d apb %s %h %h %b", sys.cycle, apb.pwrite ? "write" : "read", apb.paddr,
                  apb.pwrite ? apb.pwdata : apb.prdata, apb.pslverr);
      if (axi.arvalid && axi.arready)
        $fdisplay(trace_fd, "%0d ar %h %h %h %h %h", sys.cycle, axi.arid, axi.araddr, axi.arlen, axi.arsize,
                  axi.arburst);
      if (axi.rvalid && axi.rready)
        $fdisplay(trace_fd, "%0d r %h %h %h %b", sys.cycle, axi.rid, axi.rdata, axi.rresp, axi.rlast);
      if (axi.awvalid && axi.awready)
        $fdisplay(trace_fd, "%0d aw %h %h %h %h %h", sys.cycle, axi.awid, axi.awaddr, axi.awlen, axi.awsize,
                  axi.awburst);
      if (axi.wvalid && axi.wready)
        $fdisplay(trace_fd, "%0d w %h %h %b", sys.cycle, axi.wdata, axi.wstrb, axi.wlast);
      if (axi.bvalid && axi.bready)
        $fdisplay(trace_fd, "%0d b %h %h", sys.cycle, axi.bid, axi.bresp);
      if (axis.tvalid && axis.tready)
        $fdisplay(trace_fd, "%0d axis %h %h %b %h", sys.cycle, axis.tdata, axis.tkeep, axis.tlast, axis.tuser);
    end
    trace_reset_seen = trace_reset_seen || sys.rst_n === 1'b0;
  end

  final if (trace_fd != 0) $fclose(trace_fd);

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    ksc_tb_env        env;
    ksc_tb_list_tests tests;
    string       name;
    int          seed;
    name = arg_str("TEST", "al_sweep");
    seed = arg_int("SEED", 1);
    void'($urandom(seed));
    ksc_tb_log::verbose = arg_int("VERBOSE", 0);
    env      = new(sys, apb, axi, axis, NUM_CORES, PBCH_EN, GATE_EN);
    env.seed = seed;
    tests    = new(env);
    tests.run(name);
    repeat (10) @(posedge clk);
    if (ksc_tb_log::errors != 0) begin
      $fatal(1, "TEST FAILED: %s, %0d errors in %0d checks (seed %0d)", name, ksc_tb_log::errors,
             ksc_tb_log::checks, seed);
    end
    $display("TEST PASSED: %s, %0d checks (seed %0d, %0d cycles)", name, ksc_tb_log::checks, seed, sys.cycle);
    $finish;
  end
endmodule
