// ----------------------------------------------------------------------------
// ksc_code_if.sv : code-table writes from code construction
// ----------------------------------------------------------------------------

// Writes into the selected core's next code tables. last marks the final write of one code.
interface ksc_code_if;
  import ksc_pkg::*;

  logic                         valid;
  logic       [     CORE_W-1:0] core;
  code_kind_e                   kind;
  logic       [CODE_ADDR_W-1:0] addr;
  logic       [CODE_DATA_W-1:0] data;
  logic                         last;

  modport cb(output valid, core, kind, addr, data, last);
  modport core_in(input valid, core, kind, addr, data, last);
endinterface
