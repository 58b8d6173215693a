// ----------------------------------------------------------------------------
// tb_ring_size.sv : RING_SIZE write with a ring burst outstanding
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_ring_size;
  import ksc_pkg::*;
  import ksc_unit_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int READ_LATENCY = 200;
  localparam int RING_LOG = 4;
  localparam int RES_LOG = 6;
  localparam int POSTED = 8;
  localparam int SETTLE_CYCLES = 300;
  localparam int FETCH_CYCLES = 2000;
  localparam logic [31:0] RING_BASE_ADDR = 32'h0000_1000;
  localparam logic [31:0] RES_BASE_ADDR = 32'h0001_0000;

  // register offsets of the Interface Specification, section 5
  localparam logic [11:0] OFS_CTRL = 12'h008;
  localparam logic [11:0] OFS_ERR_STATUS = 12'h018;
  localparam logic [11:0] OFS_PROD_OVF = 12'h034;
  localparam logic [11:0] OFS_RES_BASE_LO = 12'h040;
  localparam logic [11:0] OFS_RES_SIZE = 12'h048;
  localparam logic [11:0] OFS_RING0 = 12'h100;
  localparam logic [11:0] OFS_RING_BASE_LO = 12'h00;
  localparam logic [11:0] OFS_RING_SIZE = 12'h08;
  localparam logic [11:0] OFS_RING_PROD = 12'h0C;
  localparam logic [11:0] OFS_RING_CONS = 12'h10;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                    clk;
  longint                  cycle;
  logic                    rst_n;
  logic                    irq;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic   [APB_ADDR_W-1:0] paddr;
  logic   [APB_DATA_W-1:0] pwdata;
  logic                    pready;
  logic   [APB_DATA_W-1:0] prdata;
  logic                    pslverr;

  logic                    arvalid;
  logic                    arready;
  logic   [  AXI_ID_W-1:0] arid;
  logic   [AXI_ADDR_W-1:0] araddr;
  logic   [ AXI_LEN_W-1:0] arlen;
  logic   [           2:0] arsize;
  logic   [           1:0] arburst;
  logic                    rvalid;
  logic                    rready;
  logic   [  AXI_ID_W-1:0] rid;
  logic   [AXI_DATA_W-1:0] rdata;
  logic   [           1:0] rresp;
  logic                    rlast;

  logic                    awvalid;
  logic                    awready;
  logic   [  AXI_ID_W-1:0] awid;
  logic   [AXI_ADDR_W-1:0] awaddr;
  logic   [ AXI_LEN_W-1:0] awlen;
  logic   [           2:0] awsize;
  logic   [           1:0] awburst;
  logic                    wvalid;
  logic                    wready;
  logic   [AXI_DATA_W-1:0] wdata;
  logic   [AXI_STRB_W-1:0] wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic   [  AXI_ID_W-1:0] bid;
  logic   [           1:0] bresp;

  logic                    tready;

  ksc_unit_clock #(
      .MAX_CYCLES(20_000)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  ksc_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .irq          (irq),
      .apb_psel     (psel),
      .apb_penable  (penable),
      .apb_pwrite   (pwrite),
      .apb_paddr    (paddr),
      .apb_pwdata   (pwdata),
      .apb_pstrb    ('1),
      .apb_pprot    ('0),
      .apb_pready   (pready),
      .apb_prdata   (prdata),
      .apb_pslverr  (pslverr),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(tready),
      .s_axis_tdata ('0),
      .s_axis_tkeep ('0),
      .s_axis_tlast (1'b0),
      .s_axis_tuser ('0)
  );

  ksc_unit_report report = new("ring_size");

  // ==========================================================================
  // Memory: reads answer after READ_LATENCY cycles with all-zero descriptors
  // ==========================================================================

  typedef struct {
    longint              due;
    logic [AXI_ID_W-1:0] id;
    int                  beats;
  } burst_t;

  burst_t read_queue     [$];
  int     read_bursts;
  int     beats_returned;
  int     beat_index;

  assign arready = rst_n;
  assign rdata   = '0;
  assign rresp   = AXI_RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      rvalid         <= 1'b0;
      rlast          <= 1'b0;
      rid            <= '0;
      beat_index     <= 0;
      read_bursts    <= 0;
      beats_returned <= 0;
    end else begin
      if (arvalid && arready) begin
        read_queue.push_back('{due: cycle + READ_LATENCY, id: arid, beats: int'(arlen) + 1});
        read_bursts <= read_bursts + 1;
      end
      if (rvalid && rready) begin
        beats_returned <= beats_returned + 1;
        if (rlast) begin
          void'(read_queue.pop_front());
          rvalid     <= 1'b0;
          beat_index <= 0;
        end else begin
          beat_index <= beat_index + 1;
          rlast      <= (beat_index + 2 == read_queue[0].beats);
        end
      end else if (!rvalid && read_queue.size() > 0 && read_queue[0].due <= cycle) begin
        rvalid <= 1'b1;
        rid    <= read_queue[0].id;
        rlast  <= (read_queue[0].beats == 1);
      end
    end
  end

  // Writes: every address and data beat accepted, OKAY once both parts of a record are in
  int aw_count;
  int w_last_count;
  int b_count;

  assign awready = rst_n;
  assign wready  = rst_n;
  assign bid     = '0;
  assign bresp   = AXI_RESP_OKAY;
  assign bvalid  = rst_n && (b_count < aw_count) && (b_count < w_last_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count     <= 0;
      w_last_count <= 0;
      b_count      <= 0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready && wlast) w_last_count <= w_last_count + 1;
      if (bvalid && bready) b_count <= b_count + 1;
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] value,
                     output logic [31:0] result);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = value;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
    end
    result = prdata;
    report.check(!pslverr, $sformatf("PSLVERR at 0x%03h", addr), cycle);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    apb(1'b1, addr, value, unused);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] value);
    apb(1'b0, addr, '0, value);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // The Interface Specification, section 5.5, takes a RING_SIZE write whenever ENABLE is 0 and
  // no abort of the ring is pending, and the write resets both indices. Section 3 lets fetches
  // already started complete. Section 7.2 gives the block only the entries from RING_CONS up to
  // RING_PROD, so after the reset RING_CONS must not pass RING_PROD, and a RING_PROD write within
  // the capacity of the empty ring must be taken and fetched.
  initial begin
    logic [31:0] value;
    logic [31:0] prod;
    logic [31:0] cons;
    int          bursts_before;

    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    rst_n   = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    // result ring and descriptor ring 0
    wr(OFS_RES_BASE_LO, RES_BASE_ADDR);
    wr(OFS_RES_SIZE, RES_LOG);
    wr(OFS_RING0 + OFS_RING_BASE_LO, RING_BASE_ADDR);
    wr(OFS_RING0 + OFS_RING_SIZE, RING_LOG);
    wr(OFS_CTRL, 32'h1);
    wr(OFS_RING0 + OFS_RING_PROD, POSTED);

    // disable and reset the ring while its burst is outstanding
    while (read_bursts == 0) @(negedge clk);
    wr(OFS_CTRL, 32'h0);
    report.check(beats_returned == 0, "the burst returned before the RING_SIZE write", cycle);
    wr(OFS_RING0 + OFS_RING_SIZE, RING_LOG);
    rd(OFS_RING0 + OFS_RING_SIZE, value);
    report.check_eq(value, RING_LOG, "RING_SIZE taken with ENABLE 0", cycle);
    rd(OFS_RING0 + OFS_RING_PROD, value);
    report.check_eq(value, 0, "RING_PROD after the ring reset", cycle);
    rd(OFS_RING0 + OFS_RING_CONS, value);
    report.check_eq(value, 0, "RING_CONS after the ring reset", cycle);

    // the old burst returns
    while (beats_returned < POSTED) @(negedge clk);
    wait_cycles(SETTLE_CYCLES);
    rd(OFS_RING0 + OFS_RING_PROD, prod);
    rd(OFS_RING0 + OFS_RING_CONS, cons);
    $display("after the old burst: RING_PROD %0d, RING_CONS %0d", prod, cons);
    report.check(16'(prod[15:0] - cons[15:0]) <= 16'(1 << RING_LOG), $sformatf(
                 "RING_CONS %0d passed RING_PROD %0d of the reset ring", cons, prod), cycle);

    // one new descriptor in the empty ring
    wr(OFS_PROD_OVF, 32'hFF);
    wr(OFS_ERR_STATUS, 32'hFF);
    wr(OFS_CTRL, 32'h1);
    bursts_before = read_bursts;
    wr(OFS_RING0 + OFS_RING_PROD, prod + 1);
    rd(OFS_PROD_OVF, value);
    report.check_eq(value, 0, "PROD_OVF after a RING_PROD step of 1 into the empty ring", cycle);
    rd(OFS_RING0 + OFS_RING_PROD, value);
    report.check_eq(value, 32'(16'(prod + 1)), "RING_PROD after a step of 1", cycle);
    for (
        int wait_count = 0; wait_count < FETCH_CYCLES && read_bursts == bursts_before; wait_count++
    ) begin
      @(negedge clk);
    end
    report.check(read_bursts > bursts_before, "the new descriptor was never fetched", cycle);

    report.finish();
  end

endmodule
