// ----------------------------------------------------------------------------
// tb_ring_regs.sv : ring sizes and register visibility on the top level
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_ring_regs;
  import ksc_pkg::*;
  import ksc_unit_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  // The ring cases keep a burst outstanding across several register accesses, so their reads
  // answer late.
  localparam int READ_LATENCY = 200;
  localparam int VISIBLE_READ_LATENCY = 20;
  localparam int RING_LOG = 4;
  localparam int RES_LOG = 6;
  localparam int POSTED = 8;
  localparam int VISIBLE_POSTED = 2;
  localparam int SETTLE_CYCLES = 300;
  localparam int FETCH_CYCLES = 2000;
  localparam int STATUS_IDLE = 0;
  localparam int ERR_PROD_OVERFLOW = 2;
  localparam int ERR_SIZE_IGNORED = 8;
  localparam logic [31:0] ERR_ALL = 32'h0000_01FF;
  localparam int IRQ_ERROR = 3;
  localparam logic [31:0] RING_BASE_ADDR = 32'h0000_1000;
  localparam logic [31:0] RES_BASE_ADDR = 32'h0001_0000;

  // register offsets of the Interface Specification, section 5
  localparam logic [11:0] OFS_CTRL = 12'h008;
  localparam logic [11:0] OFS_STATUS = 12'h00C;
  localparam logic [11:0] OFS_IRQ_STATUS = 12'h010;
  localparam logic [11:0] OFS_ERR_STATUS = 12'h018;
  localparam logic [11:0] OFS_ABORT = 12'h028;
  localparam logic [11:0] OFS_ABORT_DONE = 12'h030;
  localparam logic [11:0] OFS_PROD_OVF = 12'h034;
  localparam logic [11:0] OFS_RES_BASE_LO = 12'h040;
  localparam logic [11:0] OFS_RES_SIZE = 12'h048;
  localparam logic [11:0] OFS_RES_PROD = 12'h04C;
  localparam logic [11:0] OFS_RING0 = 12'h100;
  localparam logic [11:0] OFS_SLOT_NUM = 12'h200;
  localparam logic [11:0] OFS_COMMIT = 12'h214;
  localparam logic [11:0] OFS_CTX_STATUS = 12'h218;
  localparam logic [11:0] OFS_DEADLINE = 12'h260;
  localparam logic [11:0] OFS_CNT_DESC = 12'h300;

  // offsets within a ring's registers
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

  ksc_unit_report report = new("ring_regs");

  // ==========================================================================
  // Memory: reads answer after read_latency cycles with all-zero descriptors
  // ==========================================================================

  typedef struct {
    longint              due;
    logic [AXI_ID_W-1:0] id;
    int                  beats;
  } burst_t;

  burst_t read_queue     [$];
  int     read_latency;
  int     read_bursts;
  int     beats_returned;
  int     beat_index;
  longint r_release;
  longint last_r_cycle;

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
      last_r_cycle   <= 0;
    end else begin
      if (arvalid && arready) begin
        read_queue.push_back('{due: cycle + read_latency, id: arid, beats: int'(arlen) + 1});
        read_bursts <= read_bursts + 1;
      end
      if (rvalid && rready) begin
        beats_returned <= beats_returned + 1;
        last_r_cycle   <= cycle;
        if (rlast) begin
          void'(read_queue.pop_front());
          rvalid     <= 1'b0;
          beat_index <= 0;
        end else begin
          beat_index <= beat_index + 1;
          rlast      <= (beat_index + 2 == read_queue[0].beats);
        end
      end else if (!rvalid && read_queue.size() > 0 && read_queue[0].due <= cycle &&
                   cycle >= r_release) begin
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

  // One transfer, with the cycle of its access phase
  task automatic apb_timed(input bit write, input logic [11:0] addr, input logic [31:0] value,
                           output logic [31:0] result, output longint access_cycle);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = value;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    access_cycle = cycle;
    report.check(pready, $sformatf("transfer at 0x%03h not completed at once", addr), cycle);
    result = prdata;
    report.check(!pslverr, $sformatf("PSLVERR at 0x%03h", addr), cycle);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] value,
                     output logic [31:0] result);
    longint unused_cycle;
    apb_timed(write, addr, value, result, unused_cycle);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    apb(1'b1, addr, value, unused);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] value);
    apb(1'b0, addr, '0, value);
  endtask

  // A write and a second transfer whose setup phase is the cycle after the write's access phase
  task automatic wr_then_access(input logic [11:0] write_addr, input logic [31:0] value,
                                input bit second_write, input logic [11:0] second_addr,
                                input logic [31:0] second_value, output logic [31:0] result);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = write_addr;
    pwdata  = value;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    report.check(pready, "write not completed in its first access cycle", cycle);
    @(negedge clk);
    penable = 1'b0;
    pwrite  = second_write;
    paddr   = second_addr;
    pwdata  = second_value;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    report.check(pready, "second transfer not completed in its first access cycle", cycle);
    result = prdata;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr_then_rd(input logic [11:0] write_addr, input logic [31:0] value,
                            input logic [11:0] read_addr, output logic [31:0] result);
    wr_then_access(write_addr, value, 1'b0, read_addr, '0, result);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // ==========================================================================
  // RING_SIZE write with a burst of the ring outstanding
  // ==========================================================================

  // The Interface Specification, section 5.5, ignores a RING_SIZE write while a read burst of
  // the ring is outstanding and resets both indices on a write that is taken. Section 7.2 gives
  // the block only the entries from RING_CONS up to RING_PROD, so RING_CONS never passes
  // RING_PROD, and a RING_PROD write within the capacity of the empty ring is taken and fetched.
  task automatic size_in_flight();
    logic [31:0] value;
    logic [31:0] prod;
    logic [31:0] cons;
    int          bursts_before;
    int          wait_count;

    wr(OFS_RES_BASE_LO, RES_BASE_ADDR);
    wr(OFS_RES_SIZE, RES_LOG);
    wr(OFS_RING0 + OFS_RING_BASE_LO, RING_BASE_ADDR);
    wr(OFS_RING0 + OFS_RING_SIZE, RING_LOG);
    wr(OFS_CTRL, 32'h1);
    wr(OFS_RING0 + OFS_RING_PROD, POSTED);

    // disable, then try to resize the ring while its burst is outstanding
    while (read_bursts == 0) @(negedge clk);
    wr(OFS_CTRL, 32'h0);
    wr(OFS_ERR_STATUS, ERR_ALL);
    wr(OFS_IRQ_STATUS, 32'hF);
    report.check(beats_returned == 0, "the burst returned before the RING_SIZE write", cycle);
    wr(OFS_RING0 + OFS_RING_SIZE, RING_LOG + 1);
    rd(OFS_RING0 + OFS_RING_SIZE, value);
    report.check_eq(value, RING_LOG, "RING_SIZE written with a burst outstanding", cycle);
    rd(OFS_RING0 + OFS_RING_PROD, value);
    report.check_eq(value, POSTED, "RING_PROD after the ignored RING_SIZE write", cycle);
    rd(OFS_ERR_STATUS, value);
    report.check(value[ERR_SIZE_IGNORED],
                 "ERR_STATUS.SIZE_IGNORED after the ignored RING_SIZE write", cycle);
    rd(OFS_IRQ_STATUS, value);
    report.check(value[IRQ_ERROR], "IRQ_STATUS.ERROR after the ignored RING_SIZE write", cycle);
    wr(OFS_ERR_STATUS, 32'(1) << ERR_SIZE_IGNORED);
    rd(OFS_ERR_STATUS, value);
    report.check(!value[ERR_SIZE_IGNORED], "ERR_STATUS.SIZE_IGNORED cleared by its W1C write",
                 cycle);
    wr(OFS_IRQ_STATUS, 32'(1) << IRQ_ERROR);

    // the burst returns into the unchanged ring
    while (beats_returned < POSTED) @(negedge clk);
    wait_cycles(SETTLE_CYCLES);
    rd(OFS_RING0 + OFS_RING_PROD, prod);
    rd(OFS_RING0 + OFS_RING_CONS, cons);
    $display("after the burst: RING_PROD %0d, RING_CONS %0d", prod, cons);
    report.check_eq(prod, POSTED, "RING_PROD after the burst", cycle);
    report.check_eq(cons, POSTED, "RING_CONS after the burst", cycle);

    // resize once idle, and read the reset indices straight after the write
    wait_count = 0;
    do begin
      rd(OFS_STATUS, value);
      wait_count++;
    end while (!value[STATUS_IDLE] && wait_count < FETCH_CYCLES);
    report.check(value[STATUS_IDLE], "STATUS.IDLE after the burst", cycle);
    wr(OFS_RING0 + OFS_RING_SIZE, RING_LOG + 1);
    rd(OFS_RING0 + OFS_RING_CONS, value);
    report.check_eq(value, 0, "RING_CONS straight after the RING_SIZE write", cycle);
    rd(OFS_RING0 + OFS_RING_PROD, value);
    report.check_eq(value, 0, "RING_PROD after the RING_SIZE write", cycle);
    rd(OFS_RING0 + OFS_RING_SIZE, value);
    report.check_eq(value, RING_LOG + 1, "RING_SIZE written while idle", cycle);
    rd(OFS_ERR_STATUS, value);
    report.check(!value[ERR_SIZE_IGNORED], "ERR_STATUS.SIZE_IGNORED after a RING_SIZE write taken",
                 cycle);

    // one new descriptor in the empty ring
    wr(OFS_PROD_OVF, 32'hFF);
    wr(OFS_ERR_STATUS, ERR_ALL);
    wr(OFS_CTRL, 32'h1);
    bursts_before = read_bursts;
    wr(OFS_RING0 + OFS_RING_PROD, 1);
    rd(OFS_PROD_OVF, value);
    report.check_eq(value, 0, "PROD_OVF after a RING_PROD step of 1 into the empty ring", cycle);
    rd(OFS_RING0 + OFS_RING_PROD, value);
    report.check_eq(value, 1, "RING_PROD after a step of 1", cycle);
    for (
        wait_count = 0; wait_count < FETCH_CYCLES && read_bursts == bursts_before; wait_count++
    ) begin
      @(negedge clk);
    end
    report.check(read_bursts > bursts_before, "the new descriptor was never fetched", cycle);
  endtask

  // ==========================================================================
  // Ring of size 0
  // ==========================================================================

  // Section 7.2 gives a ring of size 0 no room, so a RING_PROD step is refused and flagged, and
  // an abort of the ring completes because nothing is owed to it.
  task automatic size_zero();
    logic [31:0] value;
    int          wait_count;

    wr(OFS_RES_BASE_LO, RES_BASE_ADDR);
    wr(OFS_RES_SIZE, RES_LOG);
    wr(OFS_RING0 + OFS_RING_BASE_LO, RING_BASE_ADDR);
    wr(OFS_CTRL, 32'h1);
    wr(OFS_RING0 + OFS_RING_PROD, 1);
    rd(OFS_RING0 + OFS_RING_PROD, value);
    report.check_eq(value, 0, "RING_PROD after a step of 1 into a ring of size 0", cycle);
    rd(OFS_PROD_OVF, value);
    report.check_eq(value, 1, "PROD_OVF after a step into a ring of size 0", cycle);
    rd(OFS_ERR_STATUS, value);
    report.check(value[ERR_PROD_OVERFLOW],
                 "ERR_STATUS.PROD_OVERFLOW after a step into a ring of size 0", cycle);

    // the abort of the empty ring completes
    wr(OFS_ABORT, 32'h1);
    wait_count = 0;
    do begin
      rd(OFS_ABORT_DONE, value);
      wait_count++;
    end while (!value[0] && wait_count < FETCH_CYCLES);
    report.check(value[0], "ABORT_DONE of the ring of size 0", cycle);
    wr(OFS_CTRL, 32'h0);
    wait_count = 0;
    do begin
      rd(OFS_STATUS, value);
      wait_count++;
    end while (!value[STATUS_IDLE] && wait_count < FETCH_CYCLES);
    report.check(value[STATUS_IDLE], "STATUS.IDLE after the abort", cycle);

    // Section 8.4 ignores a RING_SIZE write from the cycle after the ABORT write until the abort
    // completes, and section 5.5 flags it, also with ENABLE 0.
    wr(OFS_ABORT_DONE, 32'hFF);
    wr(OFS_ERR_STATUS, ERR_ALL);
    wr(OFS_IRQ_STATUS, 32'hF);
    wr_then_access(OFS_ABORT, 32'h1, 1'b1, OFS_RING0 + OFS_RING_SIZE, RING_LOG, value);
    wait_count = 0;
    do begin
      rd(OFS_ABORT_DONE, value);
      wait_count++;
    end while (!value[0] && wait_count < FETCH_CYCLES);
    report.check(value[0], "ABORT_DONE of the second abort", cycle);
    rd(OFS_RING0 + OFS_RING_SIZE, value);
    report.check_eq(value, 0, "RING_SIZE written straight after ABORT", cycle);
    rd(OFS_ERR_STATUS, value);
    report.check_eq(value, 32'(1) << ERR_SIZE_IGNORED,
                    "ERR_STATUS after a RING_SIZE write straight after ABORT", cycle);
    rd(OFS_IRQ_STATUS, value);
    report.check(value[IRQ_ERROR], "IRQ_STATUS.ERROR after a RING_SIZE write straight after ABORT",
                 cycle);
    wr(OFS_ERR_STATUS, 32'(1) << ERR_SIZE_IGNORED);
    rd(OFS_ERR_STATUS, value);
    report.check_eq(value, 0, "ERR_STATUS after clearing SIZE_IGNORED", cycle);

    // the ring takes a size again
    wr(OFS_RING0 + OFS_RING_SIZE, RING_LOG);
    rd(OFS_RING0 + OFS_RING_SIZE, value);
    report.check_eq(value, RING_LOG, "RING_SIZE after the abort", cycle);
    rd(OFS_ERR_STATUS, value);
    report.check_eq(value, 0, "ERR_STATUS after a RING_SIZE write taken", cycle);
    report.check(read_bursts == 0, "a ring of size 0 was fetched", cycle);
  endtask

  // ==========================================================================
  // Register reads straight after a write
  // ==========================================================================

  // The Interface Specification, section 5.1: a write takes effect at the end of its access
  // phase and a read returns the value of its setup phase, so a read that starts right after a
  // write sees it. Sections 5.4, 5.5 and 6 give the effects checked here.
  task automatic write_visible();
    logic [31:0] value;

    // COMMIT opens context 0, with deadlines far enough away to keep it open
    for (int c = 0; c < NUM_CARRIERS; c++) wr(OFS_DEADLINE + 12'(4 * c), 32'hFF_FFFF);
    wr(OFS_SLOT_NUM, 32'd7);
    wr_then_rd(OFS_COMMIT, 32'h1, OFS_CTX_STATUS, value);
    report.check_eq(value[1:0], 2'b01, "CTX_STATUS open bits read straight after COMMIT", cycle);
    report.check_eq(value[15:8], 8'd7, "CTX_STATUS slot of context 0 straight after COMMIT", cycle);
    wr(OFS_SLOT_NUM, 32'd8);
    wr_then_rd(OFS_COMMIT, 32'h1, OFS_STATUS, value);
    report.check_eq(value[3:2], 2'b11, "STATUS context open bits read straight after COMMIT",
                    cycle);
    wait_cycles(4);
    rd(OFS_CTX_STATUS, value);
    report.check_eq(value[1:0], 2'b11, "CTX_STATUS open bits a few cycles after COMMIT", cycle);

    // two descriptors that fail the descriptor checks give two records and RING_CONS 2
    wr(OFS_RES_BASE_LO, RES_BASE_ADDR);
    wr(OFS_RES_SIZE, RES_LOG);
    wr(OFS_RING0 + OFS_RING_BASE_LO, RING_BASE_ADDR);
    wr(OFS_RING0 + OFS_RING_SIZE, RING_LOG);
    wr(OFS_CTRL, 32'h1);
    wr(OFS_RING0 + OFS_RING_PROD, VISIBLE_POSTED);
    while (b_count < VISIBLE_POSTED) @(negedge clk);
    wait_cycles(SETTLE_CYCLES);
    wr(OFS_CTRL, 32'h0);
    rd(OFS_STATUS, value);
    report.check_eq(value[0], 1'b1, "STATUS.IDLE before the size writes", cycle);
    rd(OFS_RES_PROD, value);
    report.check_eq(value, VISIBLE_POSTED, "RES_PROD after the records", cycle);
    rd(OFS_RING0 + OFS_RING_CONS, value);
    report.check_eq(value, VISIBLE_POSTED, "RING_CONS after the descriptors", cycle);

    // size writes reset the indices
    wr_then_rd(OFS_RES_SIZE, RES_LOG, OFS_RES_PROD, value);
    report.check_eq(value, 0, "RES_PROD read straight after RES_SIZE", cycle);
    wr_then_rd(OFS_RING0 + OFS_RING_SIZE, RING_LOG, OFS_RING0 + OFS_RING_CONS, value);
    report.check_eq(value, 0, "RING_CONS read straight after RING_SIZE", cycle);
    wait_cycles(4);
    rd(OFS_RES_PROD, value);
    report.check_eq(value, 0, "RES_PROD a few cycles after RES_SIZE", cycle);
    rd(OFS_RING0 + OFS_RING_CONS, value);
    report.check_eq(value, 0, "RING_CONS a few cycles after RING_SIZE", cycle);
  endtask

  // ==========================================================================
  // Counter clear against a descriptor beat
  // ==========================================================================

  // The Interface Specification, section 5.7: a descriptor beat counts in CNT_DESC in the cycle R
  // of its R handshake. A clear whose access phase W is before R leaves it counted, one in R or
  // later does not, and a read whose setup phase is R + 3 or later shows it.
  task automatic count_clear();
    logic   [31:0] value;
    longint        access;
    longint        release_at;
    int            seen       [2][6];
    string         spread;
    int            posted;

    wr(OFS_RES_BASE_LO, RES_BASE_ADDR);
    wr(OFS_RES_SIZE, RES_LOG);
    wr(OFS_RING0 + OFS_RING_BASE_LO, RING_BASE_ADDR);
    wr(OFS_RING0 + OFS_RING_SIZE, RING_LOG);
    wr(OFS_CTRL, 32'h1);
    posted = 0;
    spread = "";
    for (int round = 0; round < 24; round++) begin
      bit is_read;
      int aim;
      int offset;
      int bursts;

      is_read = round >= 12;
      aim = (round % 12) / 2 - 2;
      wr(OFS_CNT_DESC, 32'd0);
      r_release = cycle + 1_000_000;
      bursts = read_bursts;
      posted++;
      wr(OFS_RING0 + OFS_RING_PROD, 32'(posted));
      while (read_bursts == bursts) @(negedge clk);
      wait_cycles(read_latency + 4);
      report.check(beats_returned == posted - 1, "descriptor returned before its release", cycle);

      // the beat's R handshake follows one cycle after release_at
      release_at = cycle + 10;
      r_release  = release_at;
      while (cycle < release_at + 1 + aim - 2 + (round % 2)) @(negedge clk);
      apb_timed(!is_read, OFS_CNT_DESC, 32'd0, value, access);
      wait_cycles(10);
      offset = int'(access - last_r_cycle);
      if (is_read) begin
        // the setup phase is one cycle before the access phase
        report.check_eq(value, 32'(offset - 1 >= 3), $sformatf(
                        "CNT_DESC read with setup phase R %s %0d",
                        (offset - 1 < 0) ? "-" : "+",
                        (offset - 1 < 0) ? 1 - offset : offset - 1
                        ), cycle);
      end else begin
        rd(OFS_CNT_DESC, value);
        report.check_eq(value, 32'(offset < 0), $sformatf(
                        "CNT_DESC after a clear in R %s %0d",
                        (offset < 0) ? "-" : "+",
                        (offset < 0) ? -offset : offset
                        ), cycle);
      end
      if (offset >= -2 && offset <= 3) seen[is_read][offset+2]++;
      spread = {spread, $sformatf(" %s%0d", is_read ? "r" : "c", offset)};
    end
    $display("count_clear: access phase minus R handshake (c clear, r read):%s", spread);
    report.check(seen[0][1] != 0 && seen[0][2] != 0 && seen[0][3] != 0,
                 "clears did not land from R - 1 to R + 1", cycle);
    report.check(seen[1][3] != 0 && seen[1][4] != 0,
                 "reads did not land with setup phases R + 2 and R + 3", cycle);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    rst_n = 1'b0;
    read_latency = ($test$plusargs("visible") || $test$plusargs("count_clear")) ?
        VISIBLE_READ_LATENCY : READ_LATENCY;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    r_release = 0;
    if ($test$plusargs("visible")) write_visible();
    else if ($test$plusargs("count_clear")) count_clear();
    else if ($test$plusargs("size_zero")) size_zero();
    else size_in_flight();

    report.finish();
  end

endmodule
