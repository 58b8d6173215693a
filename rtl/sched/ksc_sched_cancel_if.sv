// ----------------------------------------------------------------------------
// ksc_sched_cancel_if.sv : abort and deadline events, context state
// ----------------------------------------------------------------------------

// One-cycle registered pulses
interface ksc_sched_cancel_if;
  import ksc_pkg::*;
  import ksc_sched_pkg::*;

  logic         [NUM_CARRIERS-1:0] abort_evt;
  ctx_carrier_t                    expire_evt;
  ctx_carrier_t                    expired;
  logic         [     NUM_CTX-1:0] ctx_live;

  modport fetch(output abort_evt);
  modport timer(output expire_evt, expired, ctx_live);
  modport user(input abort_evt, expire_evt, expired, ctx_live);
endinterface
