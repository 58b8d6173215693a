// ----------------------------------------------------------------------------
// ksc_sched_free_if.sv : record hand-off that frees a table entry
// ----------------------------------------------------------------------------

interface ksc_sched_free_if;
  import ksc_pkg::*;
  import ksc_sched_pkg::*;

  logic                       valid;
  entry_idx_t                 idx;
  logic       [CARRIER_W-1:0] carrier;

  modport retire(output valid, idx, carrier);
  modport user(input valid, idx, carrier);
endinterface
