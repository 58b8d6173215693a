// ----------------------------------------------------------------------------
// ksc_res_if.sv : result ring registers and writer status
// ----------------------------------------------------------------------------

interface ksc_res_if;
  import ksc_pkg::*;

  logic                    enable;
  logic [  AXI_ADDR_W-1:0] base;
  logic [  AXI_ADDR_W-1:0] pay_base;
  logic [  RING_LOG_W-1:0] size_log;
  logic [  RING_IDX_W-1:0] cons;
  logic                    ring_reset;
  logic [COAL_COUNT_W-1:0] coal_count;
  logic [COAL_TIMER_W-1:0] coal_timer;
  logic [  RING_IDX_W-1:0] prod;
  logic                    full;
  logic                    irq_result;
  logic                    wr_error;
  logic [  AXI_ADDR_W-1:0] wr_error_addr;
  logic                    idle;

  modport regs(
      output enable, base, pay_base, size_log, cons, ring_reset, coal_count, coal_timer,
      input prod, full, irq_result, wr_error, wr_error_addr, idle
  );
  modport writer(
      input enable, base, pay_base, size_log, cons, ring_reset, coal_count, coal_timer,
      output prod, full, irq_result, wr_error, wr_error_addr, idle
  );
endinterface
