// ----------------------------------------------------------------------------
// ksc_code_if.sv : code-table writes from code construction
// ----------------------------------------------------------------------------

interface ksc_code_if;
  import ksc_pkg::*;

  // Next code tables
  logic                         valid;
  logic       [     CORE_W-1:0] core;
  code_kind_e                   kind;
  logic       [CODE_ADDR_W-1:0] addr;
  logic       [CODE_DATA_W-1:0] data;
  logic                         last;

  modport cb(output valid, core, kind, addr, data, last);
  modport core_in(input valid, core, kind, addr, data, last);
endinterface
