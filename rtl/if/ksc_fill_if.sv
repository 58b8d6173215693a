// ----------------------------------------------------------------------------
// ksc_fill_if.sv : soft-bit region fill levels
// ----------------------------------------------------------------------------

interface ksc_fill_if;
  import ksc_pkg::*;

  // Rows since the context opened
  logic [NUM_CTX-1:0][NUM_CARRIERS-1:0][ROW_ADDR_W-1:0] rows;
  logic [NUM_CTX-1:0][NUM_CARRIERS-1:0]                 complete;
  logic [NUM_CTX-1:0][NUM_CARRIERS-1:0]                 truncated;

  modport softbuf(output rows, complete, truncated);
  modport sched(input rows, complete, truncated);
endinterface
