// ----------------------------------------------------------------------------
// ksc_regs_chk.sv : assertions on the register block
// ----------------------------------------------------------------------------

module ksc_regs_chk
  import ksc_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    // APB
    input logic                                        psel,
    input logic                                        penable,
    input logic                                        pwrite,
    input logic     [  APB_ADDR_W-1:0]                 paddr,
    input logic     [  APB_DATA_W-1:0]                 pwdata,
    input logic                                        pready,
    input logic     [  APB_DATA_W-1:0]                 prdata,
    input logic                                        pslverr,
    // contexts
    input logic     [     NUM_CTX-1:0]                 ctx_open,
    input logic     [     NUM_CTX-1:0]                 ctx_valid,
    input ctx_cfg_t [     NUM_CTX-1:0]                 ctx_cfg,
    input logic     [     NUM_CTX-1:0]                 ctx_close,
    // rings
    input logic     [NUM_CARRIERS-1:0][RING_LOG_W-1:0] ring_size_log,
    input logic     [NUM_CARRIERS-1:0][RING_IDX_W-1:0] ring_prod,
    input logic     [NUM_CARRIERS-1:0][RING_IDX_W-1:0] ring_cons,
    input logic     [NUM_CARRIERS-1:0]                 abort_req,
    input logic     [NUM_CARRIERS-1:0]                 abort_pending,
    input logic     [NUM_CARRIERS-1:0]                 fetch_busy,
    input logic                                        enable,
    input logic     [       CAP_W-1:0]                 carrier_cap,
    // payload slot base
    input logic     [  AXI_ADDR_W-1:0]                 pay_base,
    // status and interrupt
    input logic     [       IRQ_W-1:0]                 irq_status,
    input logic     [       IRQ_W-1:0]                 irq_enable,
    input logic     [       ERR_W-1:0]                 err_status,
    input logic     [       ERR_W-1:0]                 unit_err,
    input logic                                        irq
);

  localparam int SPACE_W = RING_IDX_W + 1;

  logic apb_access;
  assign apb_access = psel && penable && pready;

  // ==========================================================================
  // APB slave
  // ==========================================================================

  // no transfer accepted in reset or in the cycle the reset rises
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_pslverr_reset :
  assert property (@(posedge clk) !rst_n |-> !pslverr);

  a_pready_rising :
  assert property (@(posedge clk) !rst_n |=> !pready);

  a_pready_run :
  assert property (@(posedge clk) rst_n |=> !rst_n || pready);

  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ));

  // ==========================================================================
  // Payload slot base
  // ==========================================================================

  logic pay_base_write;
  assign pay_base_write = apb_access && pwrite &&
      ((paddr == REG_PAY_BASE_LO) || (paddr == REG_PAY_BASE_HI));

  a_pay_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) pay_base[$clog2(PAY_SLOT_BYTES)-1:0] == '0);

  // Only a write of PAY_BASE_LO or PAY_BASE_HI changes it, from the next cycle
  a_pay_base_held :
  assert property (@(posedge clk) disable iff (!rst_n) !pay_base_write |=> $stable(pay_base));

  a_pay_base_reset :
  assert property (@(posedge clk) !rst_n |=> pay_base == '0);

  // ==========================================================================
  // APB master rules
  // ==========================================================================

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_apb_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_apb_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !(penable && pready) |=> $stable(
      {paddr, pwrite}
  ) && (!pwrite || $stable(
      pwdata
  )));

  // ==========================================================================
  // Slot contexts
  // ==========================================================================

  a_ctx_open_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_open));

  a_ctx_open_free :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_open & ctx_valid) == '0);

  a_ctx_open_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_open != '0 |=> (ctx_valid & $past(
      ctx_open
  )) == $past(
      ctx_open
  ));

  a_ctx_close_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_close & ~ctx_valid) == '0);

  a_ctx_slot_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid == '1 |-> ctx_cfg[0].slot != ctx_cfg[1].slot);

  // ==========================================================================
  // Rings and aborts
  // ==========================================================================

  a_abort_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (abort_req & abort_pending) == '0);

  a_carrier_cap_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      carrier_cap != '0 && carrier_cap <= CAP_W'(CARRIER_CAP_MAX));

  // A ring of size 0 has no room
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_ring
    a_prod_capacity :
    assert property (@(posedge clk) disable iff (!rst_n)
        SPACE_W'(RING_IDX_W'(ring_prod[c] - ring_cons[c])) <=
        ((ring_size_log[c] == '0) ? '0 : (SPACE_W'(1) << ring_size_log[c])));
  end

  // ==========================================================================
  // Ignored RING_SIZE writes
  // ==========================================================================

  logic                    size_value_ok;
  logic [NUM_CARRIERS-1:0] size_access;
  logic [NUM_CARRIERS-1:0] size_taken;
  logic [NUM_CARRIERS-1:0] size_refused;

  always_comb begin
    size_value_ok = pwdata[RING_LOG_W-1:0] <= RING_LOG_W'(RING_LOG_MAX);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      size_access[c] = apb_access && pwrite &&
          (paddr == REG_RING_BASE + APB_ADDR_W'(c * REG_RING_STRIDE) + RING_SIZE);
      size_taken[c] = size_access[c] && !enable && size_value_ok &&
          !(abort_req[c] || abort_pending[c] || fetch_busy[c]);
      size_refused[c] = size_access[c] && !size_taken[c];
    end
  end

  a_size_ignored_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      size_refused != '0 |=> err_status[ERR_SIZE_IGNORED]);

  a_size_ignored_cause :
  assert property (@(posedge clk) disable iff (!rst_n) err_status[ERR_SIZE_IGNORED] && !$past(
      err_status[ERR_SIZE_IGNORED]
  ) |-> $past(
      size_refused != '0 || unit_err[ERR_SIZE_IGNORED]
  ));

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_size_refused
    a_size_ignored_kept :
    assert property (@(posedge clk) disable iff (!rst_n) size_refused[c] |=> $stable(
        ring_size_log[c]
    ) && $stable(
        ring_prod[c]
    ));
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  a_error_irq :
  assert property (@(posedge clk) disable iff (!rst_n) (err_status & ~$past(
      err_status
  )) != '0 |-> irq_status[IRQ_ERROR_BIT]);

endmodule
