// ----------------------------------------------------------------------------
// ksc_sched_beat_if.sv : returned descriptor beats and abort state
// ----------------------------------------------------------------------------

interface ksc_sched_beat_if;
  import ksc_pkg::*;

  logic                                    valid;
  logic [   CARRIER_W-1:0]                 ring;
  logic [  RING_IDX_W-1:0]                 idx;
  logic                                    err;
  logic [  AXI_DATA_W-1:0]                 data;
  logic [NUM_CARRIERS-1:0]                 abort_pending;
  logic [NUM_CARRIERS-1:0][RING_IDX_W-1:0] abort_snap;

  modport fetch(output valid, ring, idx, err, data, abort_pending, abort_snap);
  modport check(input valid, ring, idx, err, data, abort_pending, abort_snap);
endinterface
