// ----------------------------------------------------------------------------
// tb_regs.sv : self-checking testbench for the register block
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_regs #(
    parameter int NUM_CORES = 2,
    parameter bit PBCH_EN   = 1,
    parameter bit GATE_EN   = 1
);
  import ksc_pkg::*;
  import ksc_unit_tb_pkg::*;
  import ksc_unit_bus_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CLOCK_HALF = 5;
  localparam int ERROR_PRINTS = 30;
  localparam int PROD_RANDOM_WRITES = 400;
  localparam int ACCESS_ROUNDS = 3;
  localparam longint WATCHDOG_CYCLES = 20_000;

  // expected reset values, from the register tables of the specification
  localparam logic [31:0] ID_RESET = 32'h4B53_4C12;
  localparam logic [31:0] STATUS_RESET = 32'h0000_0001;
  localparam logic [31:0] CARRIER_CAP_RST = 32'd8;
  localparam logic [31:0] COAL_COUNT_RST = 32'd1;
  localparam logic [31:0] SLOT_CTRL_RST = 32'd3;
  localparam logic [31:0] ERR_ALL = 32'h0000_01FF;
  localparam logic [31:0] ERR_SIZE = 32'h0000_0100;

  // GATE_AL[a] holds gate_al_cfg_t from bit 0 up, whatever its fields
  localparam int GATE_AL_W = $bits(gate_al_cfg_t);
  localparam logic [63:0] GATE_AL_MASK = (64'(1) << GATE_AL_W) - 64'(1);
  localparam logic [31:0] BUILD_VALUE = 32'(NUM_CORES) | (32'(PBCH_EN) << 4) | (32'(GATE_EN) << 5);

  typedef enum {
    ACC_RW,
    ACC_RO,
    ACC_WO,
    ACC_W1C
  } access_e;

  typedef struct {
    logic [11:0]     addr;
    string           name;
    access_e access;
    logic [31:0]     mask;
    logic [31:0]     reset;
  } reg_desc_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic irq;

  ksc_apb_if apb ();
  ksc_ctx_if ctx ();
  ksc_ring_if ring ();
  ksc_res_if res ();
  ksc_evt_if evt_sched ();
  ksc_evt_if evt_softbuf ();
  ksc_evt_if evt_writer ();

  ksc_regs #(
      .NUM_CORES(NUM_CORES),
      .PBCH_EN  (PBCH_EN),
      .GATE_EN  (GATE_EN)
  ) u_dut (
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

  longint cycle;

  ksc_unit_clock #(
      .HALF_PERIOD(CLOCK_HALF),
      .MAX_CYCLES (WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  ksc_unit_report report = new("regs", ERROR_PRINTS);

  function automatic void check(bit ok, string message);
    report.check(ok, message, cycle);
  endfunction

  function automatic void check_eq(logic [31:0] seen, logic [31:0] expected, string what);
    check(seen === expected, $sformatf("%s: expected 0x%08h, seen 0x%08h", what, expected, seen));
  endfunction

  // ==========================================================================
  // Scheduler, writer and event models
  // ==========================================================================

  // The scheduler clears a ring's consumer index on the edge that ends its
  // reset pulse and raises abort pending in the cycle after an abort request. It
  // shares the block's reset, so a request seen in reset, which comes from the
  // random start state, sets nothing.
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (!rst_n) begin
        ring.cons[c]          <= '0;
        ring.abort_pending[c] <= 1'b0;
      end else begin
        if (ring.ring_reset[c]) ring.cons[c] <= '0;
        if (ring.abort_req[c]) ring.abort_pending[c] <= 1'b1;
      end
    end
  end

  // counts of output pulses, to check their number and length
  int ring_reset_pulses[NUM_CARRIERS];
  int abort_req_pulses[NUM_CARRIERS];
  int res_reset_pulses;
  int open_pulses[NUM_CTX];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        ring_reset_pulses[c] += int'(ring.ring_reset[c]);
        abort_req_pulses[c] += int'(ring.abort_req[c]);
      end
      res_reset_pulses += int'(res.ring_reset);
      for (int x = 0; x < NUM_CTX; x++) open_pulses[x] += int'(ctx.open[x]);
    end
  end

  task automatic env_defaults();
    ring.cons          = '0;
    ring.abort_pending = '0;
    ring.abort_done    = '0;
    ring.fetch_busy    = '0;
    ring.idle          = 1'b1;
    ctx.close          = '0;
    res.prod           = '0;
    res.full           = 1'b0;
    res.irq_result     = 1'b0;
    res.wr_error       = 1'b0;
    res.wr_error_addr  = '0;
    res.idle           = 1'b1;
    evt_sched.err      = '0;
    evt_sched.cnt      = '0;
    evt_softbuf.err    = '0;
    evt_softbuf.cnt    = '0;
    evt_writer.err     = '0;
    evt_writer.cnt     = '0;
  endtask

  // ==========================================================================
  // APB master
  // ==========================================================================

  time bus_free_at;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    // a call straight after the previous access starts its setup phase at once
    if ($time != bus_free_at) @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = write ? wdata : $urandom;
    apb.pstrb   = 4'($urandom);
    apb.pprot   = 3'($urandom);
    @(negedge clk);
    apb.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (apb.pready) break;
    end
    rdata  = apb.prdata;
    slverr = apb.pslverr;
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    bus_free_at = $time;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused_rdata;
    bit          slverr;
    apb_access(1'b1, addr, data, unused_rdata, slverr);
    check(!slverr, $sformatf("write 0x%03h: unexpected PSLVERR", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    check(!slverr, $sformatf("read 0x%03h: unexpected PSLVERR", addr));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_eq(data, expected, what);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    apb_idle(apb);
    env_defaults();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    bus_free_at = $time;
  endtask

  function automatic logic [11:0] gate_al_reg(input int a, input int word);
    return REG_GATE_AL + 12'(a * REG_GATE_AL_STRIDE) + 12'(4 * word);
  endfunction

  function automatic logic [11:0] ring_reg(input int c, input logic [11:0] offset);
    return REG_RING_BASE + 12'(c * REG_RING_STRIDE) + offset;
  endfunction

  // ==========================================================================
  // Register table
  // ==========================================================================

  reg_desc_t regs_table[$];

  function automatic void add_reg(logic [11:0] addr, string name, access_e access,
                                  logic [31:0] mask, logic [31:0] reset);
    reg_desc_t entry;
    entry.addr   = addr;
    entry.name   = name;
    entry.access = access;
    entry.mask   = mask;
    entry.reset  = reset;
    regs_table.push_back(entry);
  endfunction

  // Registers with side effects on write (CTRL, CARRIER_CAP, sizes, RING_PROD,
  // ABORT, COMMIT, counters) are left out of the generic RW pass and tested
  // on their own.
  function automatic void build_table();
    add_reg(12'h000, "ID", ACC_RO, '1, ID_RESET);
    add_reg(12'h004, "BUILD", ACC_RO, '1, BUILD_VALUE);
    add_reg(12'h00C, "STATUS", ACC_RO, '1, STATUS_RESET);
    add_reg(12'h010, "IRQ_STATUS", ACC_W1C, 32'h0000_000F, '0);
    add_reg(12'h014, "IRQ_ENABLE", ACC_RW, 32'h0000_000F, '0);
    add_reg(12'h018, "ERR_STATUS", ACC_W1C, ERR_ALL, '0);
    add_reg(12'h01C, "ERR_ADDR_LO", ACC_RO, '1, '0);
    add_reg(12'h020, "ERR_ADDR_HI", ACC_RO, 32'h0000_00FF, '0);
    add_reg(12'h02C, "SLOT_DONE", ACC_W1C, 32'h0000_0003, '0);
    add_reg(12'h030, "ABORT_DONE", ACC_W1C, 32'h0000_00FF, '0);
    add_reg(12'h034, "PROD_OVF", ACC_W1C, 32'h0000_00FF, '0);
    add_reg(12'h040, "RES_BASE_LO", ACC_RW, 32'hFFFF_FFE0, '0);
    add_reg(12'h044, "RES_BASE_HI", ACC_RW, 32'h0000_00FF, '0);
    add_reg(12'h04C, "RES_PROD", ACC_RO, 32'h0000_FFFF, '0);
    add_reg(12'h050, "RES_CONS", ACC_RW, 32'h0000_FFFF, '0);
    add_reg(12'h054, "COAL_COUNT", ACC_RW, 32'h0000_00FF, COAL_COUNT_RST);
    add_reg(12'h058, "COAL_TIMER", ACC_RW, 32'h00FF_FFFF, '0);
    add_reg(12'h05C, "PAY_BASE_LO", ACC_RW, 32'hFFFF_FF00, '0);
    add_reg(12'h060, "PAY_BASE_HI", ACC_RW, 32'h0000_00FF, '0);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      add_reg(ring_reg(c, 12'h00), $sformatf("RING_BASE_LO[%0d]", c), ACC_RW, 32'hFFFF_FFF0, '0);
      add_reg(ring_reg(c, 12'h04), $sformatf("RING_BASE_HI[%0d]", c), ACC_RW, 32'h0000_00FF, '0);
      add_reg(ring_reg(c, 12'h10), $sformatf("RING_CONS[%0d]", c), ACC_RO, 32'h0000_FFFF, '0);
    end
    add_reg(12'h200, "SLOT_NUM", ACC_RW, 32'h0000_00FF, '0);
    add_reg(12'h204, "SLOT_CTRL", ACC_RW, 32'h0000_0003, SLOT_CTRL_RST);
    add_reg(12'h218, "CTX_STATUS", ACC_RO, '1, '0);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      add_reg(12'h240 + 12'(4 * c), $sformatf("REGION[%0d]", c), ACC_RW, 32'h03FF_007F, '0);
      add_reg(12'h260 + 12'(4 * c), $sformatf("DEADLINE[%0d]", c), ACC_RW, 32'h00FF_FFFF, '0);
    end
    for (int i = 0; i < NUM_RNTI; i++) begin
      add_reg(12'h280 + 12'(4 * i), $sformatf("RNTI[%0d]", i), ACC_RW, 32'h0000_FFFF, '0);
    end
    for (int a = 0; a < GATE_AL_NUM; a++) begin
      logic [63:0] reset;
      reset = 64'(GATE_AL_RESET[a]);
      for (int word = 0; word < 2; word++) begin
        add_reg(gate_al_reg(a, word), $sformatf("GATE_AL[%0d] word %0d", a, word), ACC_RW,
                GATE_AL_MASK[32*word+:32], reset[32*word+:32]);
      end
    end
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Reset values and access types of every table register, then the
  // registers whose writes have side effects.
  task automatic test_reset_and_access();
    logic [31:0] value;
    logic [31:0] data;
    $display("test: reset values and access types");

    foreach (regs_table[i])
      rd_check(regs_table[i].addr, regs_table[i].reset, {regs_table[i].name, " reset"});
    rd_check(12'h008, 32'h0, "CTRL reset");
    rd_check(12'h024, CARRIER_CAP_RST, "CARRIER_CAP reset");
    rd_check(12'h028, 32'h0, "ABORT reset");
    rd_check(12'h048, 32'h0, "RES_SIZE reset");
    rd_check(12'h214, 32'h0, "COMMIT reset");
    for (int n = 0; n < NUM_CNT; n++)
      rd_check(12'h300 + 12'(4 * n), 32'h0, $sformatf("CNT[%0d] reset", n));
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      rd_check(ring_reg(c, 12'h08), 32'h0, $sformatf("RING_SIZE[%0d] reset", c));
      rd_check(ring_reg(c, 12'h0C), 32'h0, $sformatf("RING_PROD[%0d] reset", c));
    end

    for (int round = 0; round < ACCESS_ROUNDS; round++) begin
      foreach (regs_table[i]) begin
        value = $urandom;
        // a W1C write of ones to a clear register leaves it clear
        if (regs_table[i].access == ACC_W1C) value = '1;
        wr(regs_table[i].addr, value);
        rd(regs_table[i].addr, data);
        if (regs_table[i].access == ACC_RW) begin
          check_eq(data, value & regs_table[i].mask, {regs_table[i].name, " read back"});
        end else begin
          check_eq(data, regs_table[i].reset, {regs_table[i].name, " unchanged by write"});
        end
      end
    end

    // write-only registers read 0
    wr(12'h028, 32'h0);
    rd_check(12'h028, 32'h0, "ABORT reads 0");
    wr(12'h214, 32'h0);
    rd_check(12'h214, 32'h0, "COMMIT reads 0");

    // CTRL
    wr(12'h008, 32'hFFFF_FFFF);
    rd_check(12'h008, 32'h1, "CTRL read back");
    check(ring.enable && res.enable, "CTRL.ENABLE drives ring and result enable");
    wr(12'h008, 32'hFFFF_FFFE);
    rd_check(12'h008, 32'h0, "CTRL cleared");
    check(!ring.enable && !res.enable, "enable low after CTRL write of 0");

    // CARRIER_CAP takes 1 to 8 only
    for (int v = 0; v < 16; v++) begin
      logic [31:0] previous;
      rd(12'h024, previous);
      wr(12'h024, 32'(v) | ($urandom & 32'hFFFF_FFF0));
      rd_check(12'h024, (v >= 1 && v <= 8) ? 32'(v) : previous, $sformatf(
               "CARRIER_CAP after write of %0d", v));
      check_eq(32'(ring.carrier_cap), (v >= 1 && v <= 8) ? 32'(v) : previous, "ring.carrier_cap");
    end

    // read-only values that follow inputs
    @(negedge clk);
    res.prod = 16'($urandom);
    rd_check(12'h04C, 32'(res.prod), "RES_PROD follows the writer");
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic [15:0] prod;
      prod = 16'($urandom_range(1, 4096));
      wr(ring_reg(c, 12'h08), 32'd12);
      idle(2);
      wr(ring_reg(c, 12'h0C), 32'(prod));
      @(negedge clk);
      ring.cons[c] = 16'($urandom_range(0, int'(prod)));
      rd_check(ring_reg(c, 12'h10), 32'(ring.cons[c]), $sformatf(
               "RING_CONS[%0d] follows the scheduler", c));
      wr(ring_reg(c, 12'h08), 32'd0);
      idle(2);
    end
    @(negedge clk);
    res.prod = '0;
  endtask

  // Unmapped and unaligned addresses answer PSLVERR with data 0 and no effect.
  task automatic test_pslverr();
    logic [11:0] holes  [$];
    logic [31:0] data;
    bit          slverr;
    $display("test: PSLVERR on unmapped addresses");
    holes = '{
        12'h038,
        12'h03C,
        12'h064,
        12'h0FC,
        12'h114,
        12'h118,
        12'h11C,
        12'h1F4,
        12'h1FC,
        12'h208,
        12'h20C,
        12'h210,
        12'h21C,
        12'h220,
        12'h23C,
        12'h2E8,
        12'h2FC,
        12'h320,
        12'h3FC,
        12'h400,
        12'hFFC,
        12'h001,
        12'h002,
        12'h00B,
        12'h209,
        12'h302
    };
    for (int k = 0; k < 40; k++) begin
      logic [11:0] addr;
      addr = 12'($urandom_range(12'h800, 12'hFFF));
      holes.push_back(addr);
    end
    foreach (holes[k]) begin
      apb_access(1'b0, holes[k], '0, data, slverr);
      check(slverr, $sformatf("read 0x%03h: PSLVERR expected", holes[k]));
      check_eq(data, 32'h0, $sformatf("read 0x%03h data", holes[k]));
      apb_access(1'b1, holes[k], '1, data, slverr);
      check(slverr, $sformatf("write 0x%03h: PSLVERR expected", holes[k]));
    end

    // the unaligned writes above must not have touched CTRL, SLOT_NUM or the counters
    rd_check(12'h008, 32'h0, "CTRL untouched by unaligned write");
    rd_check(12'h200, 32'h0, "SLOT_NUM untouched by unaligned write");

    // every table register answers without PSLVERR
    foreach (regs_table[i]) begin
      apb_access(1'b0, regs_table[i].addr, '0, data, slverr);
      check(!slverr, {regs_table[i].name, ": no PSLVERR"});
    end
  endtask

  // Back-to-back transfers with no idle cycle between them.
  task automatic test_back_to_back();
    logic [31:0] data;
    bit          slverr;
    logic [31:0] value;
    $display("test: back-to-back transfers");
    value = $urandom;
    apb_access(1'b1, 12'h058, value, data, slverr);
    apb_access(1'b0, 12'h058, '0, data, slverr);
    check_eq(data, value & 32'h00FF_FFFF, "COAL_TIMER back-to-back read");
    apb_access(1'b1, 12'h280, value, data, slverr);
    apb_access(1'b1, 12'h284, ~value, data, slverr);
    apb_access(1'b0, 12'h280, '0, data, slverr);
    check_eq(data, value & 32'hFFFF, "RNTI[0] back-to-back read");
    apb_access(1'b0, 12'h284, '0, data, slverr);
    check_eq(data, ~value & 32'hFFFF, "RNTI[1] back-to-back read");
    apb_access(1'b0, 12'h114, '0, data, slverr);
    check(slverr, "back-to-back PSLVERR");
    apb_access(1'b0, 12'h000, '0, data, slverr);
    check(!slverr && data == ID_RESET, "back-to-back read after PSLVERR");
  endtask

  // An access starts its setup phase in the cycle the reset rises and
  // completes in the first cycle after reset. A reset in mid-transfer
  // discards the write.
  task automatic test_first_cycle_after_reset();
    logic [31:0] data;
    $display("test: access in the first cycle after reset");

    // write in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    env_defaults();
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(!apb.pready, "PREADY low in reset");
    end
    rst_n       = 1'b1;
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = 12'h014;
    apb.pwdata  = 32'h0000_0005;
    @(posedge clk);
    check(!apb.pready, "PREADY low in the cycle the reset rises");
    @(negedge clk);
    apb.penable = 1'b1;
    @(posedge clk);
    check(apb.pready, "PREADY high in the first cycle after reset");
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    bus_free_at = $time;
    rd_check(12'h014, 32'h5, "IRQ_ENABLE written in the first cycle after reset");

    // read in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n       = 1'b1;
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = 12'h014;
    @(negedge clk);
    apb.penable = 1'b1;
    @(posedge clk);
    check(apb.pready, "PREADY high for the first read after reset");
    check_eq(apb.prdata, 32'h0, "IRQ_ENABLE reset value read in the first cycle after reset");
    check(!apb.pslverr, "no PSLVERR on the first read after reset");
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    bus_free_at = $time;

    // a reset during the access phase of a write
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = 12'h200;
    apb.pwdata  = 32'h0000_00A5;
    rst_n       = 1'b0;
    @(negedge clk);
    apb.penable = 1'b1;
    @(posedge clk);
    check(!apb.pready, "PREADY low in reset during an access");
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    rst_n       = 1'b1;
    @(negedge clk);
    bus_free_at = $time;
    rd_check(12'h200, 32'h0, "write during reset has no effect");

    // a reset that starts in the access phase of a read of an unmapped address
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = 12'h038;
    @(negedge clk);
    apb.penable = 1'b1;
    rst_n       = 1'b0;
    @(posedge clk);
    check(!apb.pready, "PREADY low in the first cycle of a reset");
    check(!apb.pslverr, "PSLVERR low in the first cycle of a reset");
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    rst_n       = 1'b1;
    @(negedge clk);
    bus_free_at = $time;
    rd_check(12'h014, 32'h0, "IRQ_ENABLE reset value after a reset in an access");
  endtask

  // W1C flags and the interrupt output
  task automatic test_w1c_and_irq();
    logic [31:0] data;
    $display("test: W1C flags and interrupt");

    // slot done and abort done flags from their sources
    wr(12'h014, 32'h0);
    @(negedge clk);
    ring.abort_done = 8'h81;
    @(negedge clk);
    ring.abort_done = '0;
    rd_check(12'h030, 32'h81, "ABORT_DONE set by abort_done");
    rd_check(12'h010, 32'h4, "IRQ_STATUS.ABORT_DONE");
    check(!irq, "irq low while disabled");
    wr(12'h030, 32'h01);
    rd_check(12'h030, 32'h80, "ABORT_DONE bit 0 cleared alone");
    wr(12'h030, 32'h00);
    rd_check(12'h030, 32'h80, "write of 0 clears nothing");

    @(negedge clk);
    res.irq_result = 1'b1;
    @(negedge clk);
    res.irq_result = 1'b0;
    rd_check(12'h010, 32'h5, "IRQ_STATUS.RESULT");

    // each enable bit reaches the output
    for (int b = 0; b < IRQ_W; b++) begin
      wr(12'h014, 32'(1) << b);
      idle(1);
      check(irq == (b == 0 || b == 2), $sformatf("irq with enable bit %0d", b));
    end
    wr(12'h014, 32'hF);
    idle(1);
    check(irq, "irq with all enabled");
    wr(12'h010, 32'h4);
    rd_check(12'h010, 32'h1, "IRQ_STATUS after clearing ABORT_DONE");
    check(irq, "irq still high from RESULT");
    wr(12'h010, 32'h1);
    rd_check(12'h010, 32'h0, "IRQ_STATUS cleared");
    idle(1);
    check(!irq, "irq low after clear");

    // the level output is registered: it follows IRQ_STATUS one cycle after the event
    @(negedge clk);
    res.irq_result = 1'b1;
    @(negedge clk);
    res.irq_result = 1'b0;
    check(irq, "irq high in the cycle after the event");
    wr(12'h014, 32'h0);
    idle(1);
    check(!irq, "irq low after IRQ_ENABLE is cleared");
    wr(12'h010, 32'hF);
    wr(12'h030, 32'hFF);
    rd_check(12'h030, 32'h0, "ABORT_DONE cleared");

    // event in the same cycle as its W1C clear: the event wins
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = 12'h010;
    apb.pwdata  = 32'h1;
    @(negedge clk);
    apb.penable    = 1'b1;
    res.irq_result = 1'b1;
    @(negedge clk);
    res.irq_result = 1'b0;
    apb.psel       = 1'b0;
    apb.penable    = 1'b0;
    bus_free_at    = $time;
    rd_check(12'h010, 32'h1, "RESULT set in the cycle of its clear stays set");
    wr(12'h010, 32'h1);
    rd(12'h010, data);
    check_eq(data, 32'h0, "RESULT cleared");
  endtask

  // One error event from a unit in the access cycle of the ERR_STATUS write that clears it
  task automatic error_in_clear(input int bit_index, input int source);
    logic [ERR_W-1:0] event_bits;
    event_bits = ERR_W'(1) << bit_index;
    @(negedge clk);
    evt_sched.err   = (source == 0) ? event_bits : '0;
    evt_softbuf.err = (source == 1) ? event_bits : '0;
    @(negedge clk);
    evt_sched.err   = '0;
    evt_softbuf.err = '0;
    wr(12'h010, 32'h8);
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = 12'h018;
    apb.pwdata  = 32'(event_bits);
    @(negedge clk);
    apb.penable     = 1'b1;
    evt_sched.err   = (source == 0) ? event_bits : '0;
    evt_softbuf.err = (source == 1) ? event_bits : '0;
    @(negedge clk);
    evt_sched.err   = '0;
    evt_softbuf.err = '0;
    apb.psel        = 1'b0;
    apb.penable     = 1'b0;
    bus_free_at     = $time;
    rd_check(12'h018, 32'(event_bits), $sformatf(
             "error bit %0d set in the cycle of its clear stays set", bit_index));
    rd_check(12'h010, 32'h8, $sformatf(
             "ERROR raised by bit %0d in the cycle of its clear", bit_index));
    wr(12'h018, ERR_ALL);
    wr(12'h010, 32'hF);
  endtask

  // ERR_STATUS from every source, ERR_ADDR capture and IRQ ERROR
  task automatic test_errors();
    logic [31:0] data;
    logic [39:0] addr;
    $display("test: error status");

    for (int b = 0; b < ERR_W; b++) begin
      for (int source = 0; source < 3; source++) begin
        @(negedge clk);
        case (source)
          0: evt_sched.err = ERR_W'(1) << b;
          1: evt_softbuf.err = ERR_W'(1) << b;
          default: evt_writer.err = ERR_W'(1) << b;
        endcase
        @(negedge clk);
        evt_sched.err   = '0;
        evt_softbuf.err = '0;
        evt_writer.err  = '0;
        rd_check(12'h018, 32'(1) << b, $sformatf("ERR_STATUS bit %0d from source %0d", b, source));
        rd_check(12'h010, 32'h8, "IRQ_STATUS.ERROR from a new error bit");
        wr(12'h018, 32'(1) << b);
        wr(12'h010, 32'h8);
        rd_check(12'h018, 32'h0, "ERR_STATUS cleared");
      end
    end

    // a bit that is already set does not raise ERROR again
    @(negedge clk);
    evt_sched.err = 8'h40;
    @(negedge clk);
    evt_sched.err = '0;
    wr(12'h010, 32'h8);
    @(negedge clk);
    evt_sched.err = 8'h40;
    @(negedge clk);
    evt_sched.err = '0;
    rd_check(12'h010, 32'h0, "no ERROR for a bit that was already set");
    @(negedge clk);
    evt_softbuf.err = 8'h08;
    @(negedge clk);
    evt_softbuf.err = '0;
    rd_check(12'h010, 32'h8, "ERROR for a second bit");
    rd_check(12'h018, 32'h48, "two bits held");
    wr(12'h018, ERR_ALL);
    wr(12'h010, 32'hF);

    // An event in the cycle of its own W1C clear leaves the bit set and counts as new. A
    // refused RING_SIZE write can never share a cycle with the clearing write, so SIZE_IGNORED
    // takes its event from the scheduler's input here.
    error_in_clear(ERR_STREAM_OVERRUN, 1);
    error_in_clear(ERR_SIZE_IGNORED, 0);

    // record write error captures the address
    addr = {8'($urandom), 32'($urandom)};
    @(negedge clk);
    res.wr_error      = 1'b1;
    res.wr_error_addr = addr;
    @(negedge clk);
    res.wr_error      = 1'b0;
    res.wr_error_addr = '1;
    rd_check(12'h018, 32'h1, "ERR_STATUS.REC_WRITE");
    rd_check(12'h01C, addr[31:0], "ERR_ADDR_LO");
    rd_check(12'h020, 32'(addr[39:32]), "ERR_ADDR_HI");
    rd_check(12'h010, 32'h8, "IRQ_STATUS.ERROR from REC_WRITE");
    wr(12'h018, 32'h1);
    wr(12'h010, 32'hF);
    rd(12'h01C, data);
    check_eq(data, addr[31:0], "ERR_ADDR holds after clearing");
  endtask

  // Counters count pulses of all three sinks, and a write clears one counter.
  task automatic test_counters();
    int          expected[NUM_CNT];
    logic [31:0] data;
    $display("test: counters");
    for (int n = 0; n < NUM_CNT; n++) begin
      wr(12'h300 + 12'(4 * n), $urandom);
      expected[n] = 0;
    end
    // pulses straight after a clear are dropped, which test_counter_clear checks
    idle(4);
    for (int k = 0; k < 300; k++) begin
      @(negedge clk);
      evt_sched.cnt   = NUM_CNT'($urandom);
      evt_softbuf.cnt = NUM_CNT'($urandom);
      evt_writer.cnt  = NUM_CNT'($urandom);
      for (int n = 0; n < NUM_CNT; n++) begin
        expected[n] += int'(evt_sched.cnt[n]) + int'(evt_softbuf.cnt[n]) + int'(evt_writer.cnt[n]);
      end
    end
    @(negedge clk);
    evt_sched.cnt   = '0;
    evt_softbuf.cnt = '0;
    evt_writer.cnt  = '0;
    for (int n = 0; n < NUM_CNT; n++) begin
      rd_check(12'h300 + 12'(4 * n), 32'(expected[n]), $sformatf("CNT[%0d]", n));
    end
    wr(12'h308, 32'h0);
    rd_check(12'h308, 32'h0, "CNT_RECORD cleared by a write");
    rd_check(12'h30C, 32'(expected[3]), "CNT_DCI untouched by the clear of CNT_RECORD");

    // Counters wrap rather than saturate. Counting up to 2^32 is out of reach,
    // so every counter is forced two events short of it.
    @(negedge clk);
    force u_dut.cnt_q = {NUM_CNT{32'hFFFF_FFFE}};
    @(negedge clk);
    release u_dut.cnt_q;
    evt_sched.cnt   = '1;
    evt_softbuf.cnt = '1;
    @(negedge clk);
    evt_softbuf.cnt = '0;
    @(negedge clk);
    evt_sched.cnt = '0;
    for (int n = 0; n < NUM_CNT; n++) begin
      rd_check(12'h300 + 12'(4 * n), 32'h1, $sformatf("CNT[%0d] wraps past 2^32 - 1", n));
    end
    for (int n = 0; n < NUM_CNT; n++) wr(12'h300 + 12'(4 * n), 32'h0);
  endtask

  // Interface Specification, section 5.7: CNT_DESC, CNT_RECORD and CNT_DROPPED pulses arrive 2, 1
  // and 3 cycles after their events, so a pulse up to that many cycles after a clear's access
  // phase A stands for an event in or before A and is not counted. Other counters take a pulse
  // from A + 1 on.
  task automatic test_counter_clear();
    int          counters[4] = '{CNT_DESC, CNT_DECODE, CNT_RECORD, CNT_DROPPED};
    int          delays  [4] = '{2, 0, 1, 3};
    logic [31:0] data;
    $display("test: counter clear against a pulse");
    for (int i = 0; i < 4; i++) begin
      logic [11:0] addr;
      addr = 12'h300 + 12'(4 * counters[i]);
      for (int k = 0; k <= 4; k++) begin
        wr(addr, 32'h0);
        idle(4);
        fork
          wr(addr, 32'h0);
          begin
            @(posedge apb.penable);
            repeat (k) @(negedge clk);
            case (counters[i])
              CNT_RECORD: evt_writer.cnt[counters[i]] = 1'b1;
              CNT_DROPPED: evt_softbuf.cnt[counters[i]] = 1'b1;
              default: evt_sched.cnt[counters[i]] = 1'b1;
            endcase
            @(negedge clk);
            evt_sched.cnt   = '0;
            evt_softbuf.cnt = '0;
            evt_writer.cnt  = '0;
          end
        join
        idle(6);
        rd(addr, data);
        check_eq(data, 32'(k > delays[i]), $sformatf(
                 "CNT[%0d] after a pulse in A + %0d", counters[i], k));
      end
    end
  endtask

  // STATUS follows the idle, full, context and abort inputs. IDLE reads 0 while an abort is
  // pending.
  task automatic test_status();
    $display("test: STATUS");
    for (int k = 0; k < 16; k++) begin
      logic [31:0] expected;
      @(negedge clk);
      ring.idle = 1'($urandom);
      res.idle = 1'($urandom);
      res.full = 1'($urandom);
      ring.abort_pending = 8'($urandom);
      if (k % 2 == 0) ring.abort_pending = '0;
      expected = 32'(ring.idle && res.idle && (ring.abort_pending == '0)) | (32'(res.full) << 1) |
          (32'(ring.abort_pending) << 8);
      rd_check(12'h00C, expected, "STATUS");
    end
    @(negedge clk);
    ring.idle          = 1'b1;
    res.idle           = 1'b1;
    res.full           = 1'b0;
    ring.abort_pending = '0;
  endtask

  // ==========================================================================
  // Slot contexts
  // ==========================================================================

  ctx_cfg_t shadow_model;

  task automatic program_shadow(input logic [7:0] slot);
    shadow_model.slot    = slot;
    shadow_model.et_en   = 1'($urandom);
    shadow_model.gate_en = 1'($urandom);
    wr(12'h200, 32'(slot) | ($urandom & 32'hFFFF_FF00));
    wr(12'h204, {30'($urandom), shadow_model.gate_en, shadow_model.et_en});
    for (int a = 0; a < GATE_AL_NUM; a++) begin
      logic [63:0] value;
      value                   = {$urandom, $urandom};
      shadow_model.gate_al[a] = gate_al_cfg_t'(value[GATE_AL_W-1:0]);
      wr(gate_al_reg(a, 0), value[31:0]);
      wr(gate_al_reg(a, 1), value[63:32]);
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      shadow_model.region_base[c] = 7'($urandom);
      shadow_model.region_size[c] = 10'($urandom_range(0, 512));
      shadow_model.deadline[c]    = 24'($urandom);
      wr(12'h240 + 12'(4 * c), {
         6'($urandom), shadow_model.region_size[c], 9'($urandom), shadow_model.region_base[c]});
      wr(12'h260 + 12'(4 * c), {8'($urandom), shadow_model.deadline[c]});
    end
    for (int i = 0; i < NUM_RNTI; i++) begin
      shadow_model.rnti[i] = 16'($urandom);
      wr(12'h280 + 12'(4 * i), {16'($urandom), shadow_model.rnti[i]});
    end
  endtask

  function automatic void check_cfg(int x, ctx_cfg_t expected);
    ctx_cfg_t seen;
    seen             = ctx.cfg[x];
    expected.gate_en = expected.gate_en && GATE_EN;
    check(seen.slot == expected.slot, $sformatf("ctx %0d slot", x));
    check(seen.et_en == expected.et_en, $sformatf("ctx %0d et_en", x));
    check(seen.gate_en == expected.gate_en, $sformatf("ctx %0d gate_en", x));
    check(seen.gate_al == expected.gate_al, $sformatf("ctx %0d gate_al", x));
    check(seen.region_base == expected.region_base, $sformatf("ctx %0d region_base", x));
    check(seen.region_size == expected.region_size, $sformatf("ctx %0d region_size", x));
    check(seen.deadline == expected.deadline, $sformatf("ctx %0d deadline", x));
    check(seen.rnti == expected.rnti, $sformatf("ctx %0d rnti", x));
  endfunction

  // Commit and watch the open pulse. Returns the context opened, or -1.
  task automatic commit(output int opened);
    int previous[NUM_CTX];
    for (int x = 0; x < NUM_CTX; x++) previous[x] = open_pulses[x];
    wr(12'h214, 32'h1 | ($urandom & 32'hFFFF_FFFE));
    idle(2);
    opened = -1;
    for (int x = 0; x < NUM_CTX; x++) begin
      check(open_pulses[x] - previous[x] <= 1, "at most one open pulse");
      if (open_pulses[x] != previous[x]) opened = x;
    end
  endtask

  task automatic close_ctx(input int x);
    @(negedge clk);
    ctx.close[x] = 1'b1;
    @(negedge clk);
    ctx.close[x] = 1'b0;
  endtask

  task automatic test_commit();
    int              opened;
    ctx_cfg_t        cfg0;
    ctx_cfg_t        cfg1;
    logic     [31:0] err;
    $display("test: shadow set and COMMIT");
    wr(12'h014, 32'h0);

    // first commit takes context 0
    program_shadow(8'd5);
    cfg0 = shadow_model;
    commit(opened);
    check(opened == 0, $sformatf("first commit opens context 0, opened %0d", opened));
    check(ctx.valid == 2'b01, "context 0 valid");
    check_cfg(0, cfg0);
    rd_check(12'h218, 32'h0000_0501, "CTX_STATUS after first commit");
    rd_check(12'h00C, 32'h0000_0005, "STATUS context open");

    // shadow writes leave the open context alone
    program_shadow(8'd5);
    check_cfg(0, cfg0);

    // same slot number is rejected
    commit(opened);
    check(opened == -1, "commit with the slot of an open context rejected");
    rd(12'h018, err);
    check(err[ERR_COMMIT_REJECT], "ERR_STATUS.COMMIT_REJECT set");
    rd_check(12'h010, 32'h8, "IRQ ERROR from COMMIT_REJECT");
    wr(12'h018, ERR_ALL);
    wr(12'h010, 32'hF);

    // COMMIT with bit 0 clear does nothing
    program_shadow(8'd6);
    cfg1 = shadow_model;
    wr(12'h214, 32'hFFFF_FFFE);
    idle(2);
    check(ctx.valid == 2'b01, "COMMIT write of 0 opens nothing");
    rd_check(12'h018, 32'h0, "COMMIT write of 0 sets no error");

    // second context
    commit(opened);
    check(opened == 1, "second commit opens context 1");
    check(ctx.valid == 2'b11, "both contexts valid");
    check_cfg(1, cfg1);
    check_cfg(0, cfg0);
    rd_check(12'h218, 32'h0006_0503, "CTX_STATUS with two contexts");

    // no free context
    program_shadow(8'd7);
    commit(opened);
    check(opened == -1, "commit with no free context rejected");
    rd(12'h018, err);
    check(err[ERR_COMMIT_REJECT], "COMMIT_REJECT with no free context");
    wr(12'h018, ERR_ALL);
    wr(12'h010, 32'hF);

    // close context 0
    close_ctx(0);
    idle(1);
    check(ctx.valid == 2'b10, "context 0 closed");
    rd_check(12'h02C, 32'h1, "SLOT_DONE[0]");
    rd_check(12'h010, 32'h2, "IRQ SLOT_DONE");
    wr(12'h02C, 32'h1);
    wr(12'h010, 32'h2);
    rd_check(12'h02C, 32'h0, "SLOT_DONE cleared");

    // the lowest free context is taken again
    program_shadow(8'd9);
    cfg0 = shadow_model;
    commit(opened);
    check(opened == 0, "commit reopens context 0");
    check_cfg(0, cfg0);
    check_cfg(1, cfg1);

    // COMMIT in the cycle that context 1 closes: the closing context is not free
    program_shadow(8'd11);
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = 12'h214;
    apb.pwdata  = 32'h1;
    @(negedge clk);
    apb.penable  = 1'b1;
    ctx.close[1] = 1'b1;
    @(negedge clk);
    ctx.close[1] = 1'b0;
    apb.psel     = 1'b0;
    apb.penable  = 1'b0;
    bus_free_at  = $time;
    idle(2);
    check(ctx.valid == 2'b01, "commit in the close cycle opens nothing");
    rd(12'h018, err);
    check(err[ERR_COMMIT_REJECT], "commit in the close cycle rejected");
    rd_check(12'h02C, 32'h2, "SLOT_DONE[1]");
    wr(12'h018, ERR_ALL);
    wr(12'h02C, 32'hFF);
    wr(12'h010, 32'hF);

    // a closed context's slot number may be committed again
    program_shadow(8'd6);
    cfg1 = shadow_model;
    commit(opened);
    check(opened == 1, "slot of a closed context accepted");
    check_cfg(1, cfg1);
    rd_check(12'h018, 32'h0, "no error after a good commit");

    close_ctx(0);
    close_ctx(1);
    idle(1);
    check(ctx.valid == 2'b00, "both closed");
    rd_check(12'h02C, 32'h3, "SLOT_DONE both");
    wr(12'h02C, 32'h3);
    wr(12'h010, 32'hF);
  endtask

  // ==========================================================================
  // Rings
  // ==========================================================================

  task automatic set_cons(input int c, input logic [15:0] value);
    @(negedge clk);
    ring.cons[c] = value;
    idle(1);
  endtask

  // RING_SIZE and RES_SIZE are taken only while ENABLE is 0.
  task automatic test_size_gating();
    int          reset_before;
    int          res_before;
    logic [31:0] err;
    $display("test: RING_SIZE and RES_SIZE gating");
    wr(12'h018, ERR_ALL);

    for (int c = 0; c < NUM_CARRIERS; c++) begin
      reset_before = ring_reset_pulses[c];
      wr(ring_reg(c, 12'h08), 32'h3);
      idle(2);
      check(ring_reset_pulses[c] == reset_before + 1, $sformatf("ring %0d reset pulse", c));
      rd_check(ring_reg(c, 12'h08), 32'h3, "RING_SIZE written while disabled");
      check(ring.size_log[c] == 4'd3, "ring.size_log");
      wr(ring_reg(c, 12'h0C), 32'h5);
      rd_check(ring_reg(c, 12'h0C), 32'h5, "RING_PROD written");
      check(ring.prod[c] == 16'd5, "ring.prod");
      wr(ring_reg(c, 12'h08), 32'h4);
      idle(2);
      rd_check(ring_reg(c, 12'h0C), 32'h0, "RING_SIZE write clears RING_PROD");
      check(ring_reset_pulses[c] == reset_before + 2, "second reset pulse");
    end
    rd_check(12'h018, 32'h0, "no SIZE_IGNORED for RING_SIZE writes that are taken");

    // A RING_PROD write straight after RING_SIZE, while the consumer index
    // still shows its old value, sees the whole ring free.
    wr(ring_reg(5, 12'h08), 32'h5);
    idle(2);
    wr(ring_reg(5, 12'h0C), 32'd20);
    set_cons(5, 16'd20);
    begin
      logic [31:0] unused_rdata;
      bit          slverr;
      apb_access(1'b1, ring_reg(5, 12'h08), 32'h4, unused_rdata, slverr);
      apb_access(1'b1, ring_reg(5, 12'h0C), 32'd16, unused_rdata, slverr);
    end
    rd_check(ring_reg(5, 12'h0C), 32'd16, "RING_PROD right after RING_SIZE fills the new ring");
    rd_check(12'h034, 32'h0, "no PROD_OVF right after RING_SIZE");

    // values above 12 are ignored
    reset_before = ring_reset_pulses[2];
    wr(ring_reg(2, 12'h08), 32'hD);
    idle(2);
    rd_check(ring_reg(2, 12'h08), 32'h4, "RING_SIZE of 13 ignored");
    check(ring_reset_pulses[2] == reset_before, "no reset pulse for an ignored size");
    rd(12'h018, err);
    check(err[ERR_SIZE_IGNORED], "SIZE_IGNORED for a RING_SIZE of 13");
    wr(12'h018, 32'(1) << ERR_SIZE_IGNORED);
    res_before = res_reset_pulses;
    wr(12'h048, 32'hF);
    idle(2);
    rd_check(12'h048, 32'h0, "RES_SIZE of 15 ignored");
    check(res_reset_pulses == res_before, "no result reset pulse for an ignored size");

    res_before = res_reset_pulses;
    wr(12'h048, 32'hFFFF_FFF6);
    idle(2);
    rd_check(12'h048, 32'h6, "RES_SIZE written while disabled");
    check(res.size_log == 4'd6, "res.size_log");
    check(res_reset_pulses == res_before + 1, "result ring reset pulse");

    // size 0 is taken and disables the ring
    res_before = res_reset_pulses;
    wr(12'h048, 32'h0);
    idle(2);
    rd_check(12'h048, 32'h0, "RES_SIZE of 0 taken");
    check(res.size_log == 4'd0, "res.size_log of 0");
    check(res_reset_pulses == res_before + 1, "result ring reset pulse for size 0");
    wr(12'h048, 32'h6);
    idle(2);

    // enabled: size writes are ignored
    wr(12'h008, 32'h1);
    reset_before = ring_reset_pulses[1];
    wr(ring_reg(1, 12'h0C), 32'h7);
    wr(ring_reg(1, 12'h08), 32'h9);
    idle(2);
    rd_check(ring_reg(1, 12'h08), 32'h4, "RING_SIZE ignored while enabled");
    rd_check(ring_reg(1, 12'h0C), 32'h7, "RING_PROD kept while enabled");
    check(ring_reset_pulses[1] == reset_before, "no ring reset while enabled");
    rd(12'h018, err);
    check(err[ERR_SIZE_IGNORED], "SIZE_IGNORED for a RING_SIZE write while enabled");
    wr(12'h018, 32'(1) << ERR_SIZE_IGNORED);
    res_before = res_reset_pulses;
    wr(12'h048, 32'h2);
    idle(2);
    rd_check(12'h048, 32'h6, "RES_SIZE ignored while enabled");
    check(res_reset_pulses == res_before, "no result reset while enabled");
    wr(12'h008, 32'h0);

    // RES_SIZE clears RES_CONS
    wr(12'h050, 32'h1234);
    wr(12'h048, 32'h5);
    rd_check(12'h050, 32'h0, "RES_CONS cleared by RES_SIZE write");
    wr(12'h050, 32'h0);
    for (int c = 0; c < NUM_CARRIERS; c++) wr(ring_reg(c, 12'h08), 32'h0);
  endtask

  // Producer writes obey the capacity rule of the ring protocol.
  task automatic test_prod_capacity();
    int          c;
    int          size_log;
    logic [15:0] prod;
    logic [15:0] cons;
    logic [15:0] value;
    logic [31:0] err;
    int          accepted;
    int          rejected;
    int          wraps;
    $display("test: RING_PROD capacity rule");

    // directed: ring 3 of 8 entries
    wr(ring_reg(3, 12'h08), 32'h3);
    idle(2);
    wr(ring_reg(3, 12'h0C), 32'd8);
    rd_check(ring_reg(3, 12'h0C), 32'd8, "fill to capacity accepted");
    rd_check(12'h034, 32'h0, "no PROD_OVF");
    wr(ring_reg(3, 12'h0C), 32'd9);
    rd_check(ring_reg(3, 12'h0C), 32'd8, "overfill ignored");
    rd_check(12'h034, 32'h08, "PROD_OVF[3]");
    rd(12'h018, err);
    check(err[ERR_PROD_OVERFLOW], "ERR_STATUS.PROD_OVERFLOW");
    rd_check(12'h010, 32'h8, "IRQ ERROR from PROD_OVERFLOW");
    wr(12'h034, 32'hFF);
    wr(12'h018, ERR_ALL);
    wr(12'h010, 32'hF);
    set_cons(3, 16'd3);
    wr(ring_reg(3, 12'h0C), 32'd11);
    rd_check(ring_reg(3, 12'h0C), 32'd11, "capacity after consumer advance");
    wr(ring_reg(3, 12'h0C), 32'd10);
    rd_check(ring_reg(3, 12'h0C), 32'd11, "backwards write ignored");
    rd_check(12'h034, 32'h08, "PROD_OVF for backwards write");
    wr(ring_reg(3, 12'h0C), 32'd11);
    rd_check(12'h034, 32'h08, "same value accepted without a new flag");
    wr(12'h034, 32'h08);
    wr(ring_reg(3, 12'h0C), 32'd11);
    rd_check(12'h034, 32'h0, "rewriting the same index is accepted");
    wr(12'h018, ERR_ALL);
    wr(12'h010, 32'hF);

    // back-to-back writes to one ring, where the second sees the first's index
    wr(ring_reg(5, 12'h08), 32'h3);
    idle(2);
    wr(ring_reg(5, 12'h0C), 32'd4);
    wr(ring_reg(5, 12'h0C), 32'd9);
    rd_check(ring_reg(5, 12'h0C), 32'd4, "back-to-back overfill ignored");
    rd_check(12'h034, 32'h20, "PROD_OVF[5] after a back-to-back overfill");
    wr(ring_reg(5, 12'h0C), 32'd6);
    wr(ring_reg(5, 12'h0C), 32'd8);
    rd_check(ring_reg(5, 12'h0C), 32'd8, "back-to-back fill to capacity accepted");
    wr(12'h034, 32'hFF);
    wr(12'h018, ERR_ALL);
    wr(12'h010, 32'hF);

    // random over all rings and sizes, across the 16-bit wrap
    accepted = 0;
    rejected = 0;
    wraps    = 0;
    for (c = 0; c < NUM_CARRIERS; c++) begin
      size_log = (c == 0) ? 0 : ((c == 7) ? 12 : $urandom_range(1, 12));
      wr(ring_reg(c, 12'h08), 32'(size_log));
      idle(2);
      prod = 0;
      cons = 0;
      for (int k = 0; k < PROD_RANDOM_WRITES / NUM_CARRIERS; k++) begin
        longint capacity;
        longint step;
        longint used;
        bit     expect_accept;
        // the consumer moves between transfers, never past the producer
        if ($urandom_range(0, 1)) begin
          cons = cons + 16'($urandom_range(0, int'(16'(prod - cons))));
          set_cons(c, cons);
        end
        // a ring of size 0 has no room
        capacity = (size_log == 0) ? 0 : longint'(1) << size_log;
        used     = longint'(16'(prod - cons));
        case ($urandom_range(
            0, 5
        ))
          0: value = prod + 16'(capacity - used);
          1: value = prod + 16'(capacity - used + 1);
          2: value = prod - 16'($urandom_range(1, 3));
          default: value = prod + 16'($urandom_range(0, int'(capacity - used)));
        endcase
        step          = longint'(16'(value - prod));
        expect_accept = step <= capacity - used;
        wr(ring_reg(c, 12'h0C), {16'($urandom), value});
        rd(12'h034, err);
        check(err[c] == !expect_accept, $sformatf(
              "ring %0d size %0d prod %0d cons %0d write %0d: PROD_OVF %0d",
              c,
              size_log,
              prod,
              cons,
              value,
              err[c]
              ));
        if (expect_accept) begin
          if (value < prod) wraps++;
          prod = value;
          accepted++;
        end else begin
          rejected++;
        end
        rd_check(ring_reg(c, 12'h0C), 32'(prod), "RING_PROD after capacity check");
        if (err != 0) begin
          wr(12'h034, err);
          wr(12'h018, ERR_ALL);
        end

        // the largest ring is driven across the index wrap, then tested there
        if (c == NUM_CARRIERS - 1 && k == 8) begin
          while (prod < 16'hE000) begin
            cons = prod;
            set_cons(c, cons);
            prod = prod + 16'h1000;
            wr(ring_reg(c, 12'h0C), 32'(prod));
          end
          rd_check(ring_reg(c, 12'h0C), 32'(prod), "RING_PROD before the wrap");
        end
      end
    end
    wr(12'h010, 32'hF);
    $display("  capacity writes: %0d accepted, %0d rejected, %0d index wraps", accepted, rejected,
             wraps);
    check(accepted > 50 && rejected > 50, "capacity test drew both outcomes");
    check(wraps > 0, "capacity test crossed the 16-bit wrap");
    for (c = 0; c < NUM_CARRIERS; c++) wr(ring_reg(c, 12'h08), 32'h0);
  endtask

  // A RING_SIZE write refused because a burst of its ring is outstanding sets SIZE_IGNORED and
  // raises ERROR when the bit rises.
  task automatic test_size_ignored();
    int resets[NUM_CARRIERS];
    $display("test: SIZE_IGNORED with a burst outstanding");
    wr(12'h018, ERR_ALL);
    wr(12'h010, 32'hF);
    foreach (resets[c]) resets[c] = ring_reset_pulses[c];

    @(negedge clk);
    ring.fetch_busy[4] = 1'b1;
    wr(ring_reg(4, 12'h08), 32'h5);
    idle(2);
    rd_check(ring_reg(4, 12'h08), 32'h0, "RING_SIZE refused with a burst outstanding");
    check(ring_reset_pulses[4] == resets[4], "no ring reset with a burst outstanding");
    rd_check(12'h018, ERR_SIZE, "SIZE_IGNORED after a refused RING_SIZE write");
    rd_check(12'h010, 32'h8, "IRQ_STATUS.ERROR from SIZE_IGNORED");
    wr(12'h018, ERR_SIZE);
    rd_check(12'h018, 32'h0, "SIZE_IGNORED cleared");
    wr(12'h010, 32'h8);

    // another ring is not held by the burst
    wr(ring_reg(3, 12'h08), 32'h5);
    idle(2);
    rd_check(ring_reg(3, 12'h08), 32'h5, "RING_SIZE of a ring without a burst taken");
    check(ring_reset_pulses[3] == resets[3] + 1, "ring reset of a ring without a burst");
    rd_check(12'h018, 32'h0, "no SIZE_IGNORED for a RING_SIZE write that is taken");
    rd_check(12'h010, 32'h0, "no ERROR for a RING_SIZE write that is taken");

    // a second refusal while the bit is set raises no new ERROR
    wr(ring_reg(4, 12'h08), 32'h6);
    rd_check(12'h018, ERR_SIZE, "SIZE_IGNORED after a second refusal");
    wr(12'h010, 32'h8);
    wr(ring_reg(4, 12'h08), 32'h7);
    rd_check(12'h018, ERR_SIZE, "SIZE_IGNORED held");
    rd_check(12'h010, 32'h0, "no ERROR for a refusal while SIZE_IGNORED is set");
    wr(12'h018, ERR_SIZE);

    // the ring takes its size once the burst is over
    @(negedge clk);
    ring.fetch_busy[4] = 1'b0;
    wr(ring_reg(4, 12'h08), 32'h5);
    idle(2);
    rd_check(ring_reg(4, 12'h08), 32'h5, "RING_SIZE taken after the burst");
    check(ring_reset_pulses[4] == resets[4] + 1, "ring reset after the burst");
    rd_check(12'h018, 32'h0, "no SIZE_IGNORED once the burst is over");
    rd_check(12'h010, 32'h0, "no ERROR once the burst is over");
    wr(ring_reg(3, 12'h08), 32'h0);
    wr(ring_reg(4, 12'h08), 32'h0);
  endtask

  // ABORT requests go out for carriers without an abort pending. RING_SIZE of a
  // ring is ignored from its ABORT write until ABORT_DONE.
  task automatic test_abort();
    int previous[NUM_CARRIERS];
    int resets  [NUM_CARRIERS];
    $display("test: ABORT");
    wr(12'h018, ERR_ALL);
    wr(12'h010, 32'hF);
    for (int c = 0; c < 4; c++) wr(ring_reg(c, 12'h08), 32'h3);
    idle(2);
    foreach (previous[c]) previous[c] = abort_req_pulses[c];
    foreach (resets[c]) resets[c] = ring_reset_pulses[c];

    // RING_SIZE of ring 0 straight after the ABORT write
    begin
      logic [31:0] unused_rdata;
      bit          slverr;
      apb_access(1'b1, 12'h028, 32'h05, unused_rdata, slverr);
      apb_access(1'b1, ring_reg(0, 12'h08), 32'h6, unused_rdata, slverr);
    end
    idle(2);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      check(abort_req_pulses[c] == previous[c] + int'(c == 0 || c == 2), $sformatf(
            "abort pulse %0d", c));
    end
    rd_check(12'h00C, 32'h0000_0500, "STATUS abort pending, not idle");
    rd_check(12'h018, ERR_SIZE, "SIZE_IGNORED after RING_SIZE straight after ABORT");
    rd_check(12'h010, 32'h8, "IRQ_STATUS.ERROR from SIZE_IGNORED after ABORT");
    wr(12'h018, ERR_SIZE);
    wr(12'h010, 32'h8);
    rd_check(12'h018, 32'h0, "SIZE_IGNORED cleared while the abort is pending");
    wr(ring_reg(2, 12'h08), 32'h6);
    rd_check(12'h018, ERR_SIZE, "SIZE_IGNORED while its abort is pending");
    rd_check(12'h010, 32'h8, "IRQ_STATUS.ERROR from SIZE_IGNORED while the abort is pending");
    wr(12'h018, ERR_SIZE);
    wr(12'h010, 32'h8);
    wr(ring_reg(3, 12'h08), 32'h6);
    rd_check(12'h018, 32'h0, "no SIZE_IGNORED for a ring without abort");
    idle(2);
    rd_check(ring_reg(0, 12'h08), 32'h3, "RING_SIZE ignored straight after ABORT");
    rd_check(ring_reg(2, 12'h08), 32'h3, "RING_SIZE ignored while its abort is pending");
    check(ring.size_log[0] == 4'd3 && ring.size_log[2] == 4'd3,
          "ring.size_log kept while aborting");
    check(ring_reset_pulses[0] == resets[0] && ring_reset_pulses[2] == resets[2],
          "no ring reset while aborting");
    rd_check(ring_reg(3, 12'h08), 32'h6, "RING_SIZE of a ring without abort taken");
    check(ring_reset_pulses[3] == resets[3] + 1, "ring reset of a ring without abort");

    foreach (previous[c]) previous[c] = abort_req_pulses[c];
    wr(12'h028, 32'h07);
    idle(2);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      check(abort_req_pulses[c] == previous[c] + int'(c == 1), $sformatf(
            "abort pulse %0d with 0 and 2 pending", c));
    end
    rd_check(12'h028, 32'h0, "ABORT reads 0");
    @(negedge clk);
    ring.abort_done    = 8'h07;
    ring.abort_pending = '0;
    @(negedge clk);
    ring.abort_done = '0;
    rd_check(12'h030, 32'h07, "ABORT_DONE");
    rd_check(12'h00C, 32'h0000_0001, "no abort pending");
    wr(ring_reg(0, 12'h08), 32'h6);
    idle(2);
    rd_check(ring_reg(0, 12'h08), 32'h6, "RING_SIZE taken after ABORT_DONE");
    rd_check(12'h018, 32'h0, "no SIZE_IGNORED after ABORT_DONE");
    check(ring_reset_pulses[0] == resets[0] + 1, "ring reset after ABORT_DONE");
    for (int c = 0; c < 4; c++) wr(ring_reg(c, 12'h08), 32'h0);
    wr(12'h030, 32'hFF);
    wr(12'h010, 32'hF);
  endtask

  // Register outputs of the result and ring interfaces
  task automatic test_outputs();
    logic [31:0] lo;
    logic [31:0] hi;
    $display("test: interface outputs");
    lo = $urandom;
    hi = $urandom;
    wr(12'h040, lo);
    wr(12'h044, hi);
    check(res.base == {hi[7:0], lo[31:5], 5'b0}, "res.base");
    lo = $urandom;
    hi = $urandom;
    wr(12'h05C, lo);
    wr(12'h060, hi);
    check(res.pay_base == {hi[7:0], lo[31:8], 8'b0}, "res.pay_base");
    rd_check(12'h05C, {lo[31:8], 8'b0}, "PAY_BASE_LO reads bits 7:0 as 0");
    rd_check(12'h060, {24'b0, hi[7:0]}, "PAY_BASE_HI");
    // taken while the block is enabled, as RES_BASE is
    wr(12'h008, 32'h1);
    wr(12'h05C, ~lo);
    check(res.pay_base[31:8] == ~lo[31:8], "PAY_BASE_LO written while enabled");
    wr(12'h008, 32'h0);
    wr(12'h050, 32'hABCD);
    check(res.cons == 16'hABCD, "res.cons");
    wr(12'h054, 32'h17);
    check(res.coal_count == 8'h17, "res.coal_count");
    wr(12'h058, 32'h12_3456);
    check(res.coal_timer == 24'h12_3456, "res.coal_timer");
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      lo = $urandom;
      hi = $urandom;
      wr(ring_reg(c, 12'h00), lo);
      wr(ring_reg(c, 12'h04), hi);
      check(ring.base[c] == {hi[7:0], lo[31:4], 4'b0}, $sformatf("ring.base[%0d]", c));
    end
    wr(12'h050, 32'h0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n = 1'b0;
    apb_idle(apb);
    env_defaults();
    build_table();
    bus_free_at = -1;

    apply_reset(4);
    test_reset_and_access();
    apply_reset(3);
    test_pslverr();
    test_back_to_back();
    test_first_cycle_after_reset();
    test_w1c_and_irq();
    test_errors();
    test_counters();
    test_counter_clear();
    test_status();
    apply_reset(2);
    test_commit();
    test_size_gating();
    test_prod_capacity();
    test_size_ignored();
    test_abort();
    test_outputs();

    $display("regs: %0d cycles", cycle);
    report.finish();
  end

endmodule
