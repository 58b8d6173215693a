// ----------------------------------------------------------------------------
// ksc_axis_if.sv : AXI4-Stream soft-bit input
// ----------------------------------------------------------------------------

interface ksc_axis_if;
  import ksc_pkg::*;

  logic                   tvalid;
  logic                   tready;
  logic [AXIS_DATA_W-1:0] tdata;
  logic [AXIS_KEEP_W-1:0] tkeep;
  logic                   tlast;
  logic [AXIS_USER_W-1:0] tuser;

  modport source(output tvalid, tdata, tkeep, tlast, tuser, input tready);
  modport sink(input tvalid, tdata, tkeep, tlast, tuser, output tready);
endinterface
