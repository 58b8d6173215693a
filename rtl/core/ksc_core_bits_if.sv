// ----------------------------------------------------------------------------
// ksc_core_bits_if.sv : decided bits and path copies to the CRC stage
// ----------------------------------------------------------------------------

// In a cycle with valid, every new slot l takes the CRC state of slot parent[l] (when live[l])
// and then, when node_end is set, the first count bits of bits[l] as the information bits
// k0, k0 + 1, ... of the node. The metrics are the path manager's registers.
interface ksc_core_bits_if;
  import ksc_pkg::*;

  logic                                  valid;
  logic [    LIST_MAX-1:0][  PATH_W-1:0] parent;
  logic [    LIST_MAX-1:0]               live;
  logic                                  node_end;
  logic [             3:0]               count;
  logic [    LIST_MAX-1:0][         7:0] dbits;
  logic [    LIST_MAX-1:0][METRIC_W-1:0] metric;
  logic [METRIC_ABS_W-1:0]               offset;
  logic                                  all_failed;

  modport path(output valid, parent, live, node_end, count, dbits, metric, offset, input all_failed);
  modport crc(input valid, parent, live, node_end, count, dbits, metric, offset, output all_failed);
  modport monitor(input all_failed);
endinterface
