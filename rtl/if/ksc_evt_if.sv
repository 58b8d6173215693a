// ----------------------------------------------------------------------------
// ksc_evt_if.sv : error and counter events into the registers
// ----------------------------------------------------------------------------

interface ksc_evt_if;
  import ksc_pkg::*;

  // One-cycle pulses
  logic [  ERR_W-1:0] err;
  logic [NUM_CNT-1:0] cnt;

  modport source(output err, cnt);
  modport sink(input err, cnt);
endinterface
