// ----------------------------------------------------------------------------
// ksc_core_info_if.sv : information-bit roles of one node
// ----------------------------------------------------------------------------

// entry[e] describes information bit k0 + e of the last node issued. It is valid from the
// cycle after the node's issue until the next node's issue.
interface ksc_core_info_if;
  import ksc_pkg::*;
  import ksc_core_pkg::*;

  info_entry_t [NODE_BITS-1:0] entry;

  modport core(output entry);
  modport unit(input entry);
endinterface
