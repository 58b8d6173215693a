// ----------------------------------------------------------------------------
// ksc_core_node_if.sv : node operations from the tree controller
// ----------------------------------------------------------------------------

// valid marks the first cycle of a node operation, the cycle after its alpha was written.
// leaf is the node's first u position and k0 its first information-bit index. done pulses once
// per node, in the first cycle in which best holds the offset after the node's last rebasing.
// cut asks for no further split of the node in progress.
interface ksc_core_node_if;
  import ksc_pkg::*;

  logic                      valid;
  node_e                     kind;
  logic        [N_LOG_W-1:0] stage;
  logic        [  POS_W-1:0] leaf;
  logic        [    K_W-1:0] k0;
  logic                      cut;
  logic                      idle;
  logic                      done;
  metric_abs_t               best;

  modport ctrl(output valid, kind, stage, leaf, k0, cut, input idle);
  modport path(input valid, kind, stage, leaf, k0, cut, output idle, done, best);
  modport info(input valid, k0, done, best);
endinterface
