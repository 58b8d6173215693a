// ----------------------------------------------------------------------------
// ksc_chan_if.sv : channel-buffer writes from rate recovery
// ----------------------------------------------------------------------------

interface ksc_chan_if;
  import ksc_pkg::*;

  // Natural codeword order
  logic                                valid;
  logic [       CORE_W-1:0]            core;
  logic [   CHAN_ROW_W-1:0]            row;
  logic [CHAN_ROW_LLRS-1:0][LLR_W-1:0] data;
  logic                                last;

  modport rr(output valid, core, row, data, last);
  modport core_in(input valid, core, row, data, last);
endinterface
