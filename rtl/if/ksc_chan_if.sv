// ----------------------------------------------------------------------------
// ksc_chan_if.sv : channel-buffer writes from rate recovery
// ----------------------------------------------------------------------------

// Rows of 8 LLRs in natural codeword order into the selected core's next buffer. last marks
// the final row of one codeword.
interface ksc_chan_if;
  import ksc_pkg::*;

  logic                                valid;
  logic [CORE_W-1:0]                   core;
  logic [CHAN_ROW_W-1:0]               row;
  logic [CHAN_ROW_LLRS-1:0][LLR_W-1:0] data;
  logic                                last;

  modport rr(output valid, core, row, data, last);
  modport core_in(input valid, core, row, data, last);
endinterface
