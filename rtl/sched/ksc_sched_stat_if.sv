// ----------------------------------------------------------------------------
// ksc_sched_stat_if.sv : occupancy summaries for aborts, closes and idle
// ----------------------------------------------------------------------------

interface ksc_sched_stat_if;
  import ksc_pkg::*;

  logic [NUM_CARRIERS-1:0] check_ring_busy;
  logic [     NUM_CTX-1:0] check_ctx_busy;
  logic                    check_busy;
  logic [NUM_CARRIERS-1:0] table_ring_busy;
  logic [     NUM_CTX-1:0] table_ctx_busy;
  logic [NUM_CARRIERS-1:0] carrier_marked;
  logic [     NUM_CTX-1:0] ctx_in_use;
  logic                    records_pending;
  logic                    dispatch_busy;
  logic                    retire_busy;

  modport check(output check_ring_busy, check_ctx_busy, check_busy);
  modport store(
      output table_ring_busy, table_ctx_busy, carrier_marked, ctx_in_use, records_pending
  );
  modport dispatch(output dispatch_busy);
  modport retire(output retire_busy);
  modport user(
      input check_ring_busy, check_ctx_busy, check_busy, table_ring_busy,
               table_ctx_busy, carrier_marked, ctx_in_use, records_pending, dispatch_busy,
               retire_busy
  );
endinterface
