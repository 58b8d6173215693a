// ----------------------------------------------------------------------------
// ksc_ctx_if.sv : slot contexts from the register block
// ----------------------------------------------------------------------------

interface ksc_ctx_if;
  import ksc_pkg::*;

  // A context is open from the cycle after its open pulse until the cycle after its close pulse.
  logic     [NUM_CTX-1:0] open;
  logic     [NUM_CTX-1:0] valid;
  ctx_cfg_t [NUM_CTX-1:0] cfg;
  logic     [NUM_CTX-1:0] close;

  modport regs(output open, valid, cfg, input close);
  modport sched(input open, valid, cfg, output close);
  modport user(input open, valid, cfg);
endinterface
