// ----------------------------------------------------------------------------
// ksc_ring_if.sv : descriptor ring registers and carrier aborts
// ----------------------------------------------------------------------------

interface ksc_ring_if;
  import ksc_pkg::*;

  logic                                    enable;
  logic [       CAP_W-1:0]                 carrier_cap;
  logic [NUM_CARRIERS-1:0][AXI_ADDR_W-1:0] base;
  logic [NUM_CARRIERS-1:0][RING_LOG_W-1:0] size_log;
  logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] prod;
  logic [NUM_CARRIERS-1:0]                 ring_reset;
  logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] cons;
  logic [NUM_CARRIERS-1:0]                 abort_req;
  logic [NUM_CARRIERS-1:0]                 abort_pending;
  logic [NUM_CARRIERS-1:0]                 abort_done;
  logic [NUM_CARRIERS-1:0]                 fetch_busy;
  logic                                    idle;

  modport regs(
      output enable, carrier_cap, base, size_log, prod, ring_reset, abort_req,
      input cons, abort_pending, abort_done, fetch_busy, idle
  );
  modport sched(
      input enable, carrier_cap, base, size_log, prod, ring_reset, abort_req,
      output cons, abort_pending, abort_done, fetch_busy, idle
  );
endinterface
