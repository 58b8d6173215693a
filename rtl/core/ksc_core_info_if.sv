// ----------------------------------------------------------------------------
// ksc_core_info_if.sv : information-bit roles of one node
// ----------------------------------------------------------------------------

// entry[e] describes information bit k0 + e of the last node issued, and count is that node's
// number of information bits. Both are valid from the cycle after the node's issue until the
// next node's issue.
interface ksc_core_info_if;
  import ksc_pkg::*;
  import ksc_core_pkg::*;

  info_entry_t [   NODE_BITS-1:0] entry;
  logic        [NODE_COUNT_W-1:0] count;

  modport core(output entry, count);
  modport unit(input entry, count);
endinterface
