// ----------------------------------------------------------------------------
// ksc_axi_wr_if.sv : AXI4 write address, data and response channels
// ----------------------------------------------------------------------------

interface ksc_axi_wr_if;
  import ksc_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;

  modport master(
      output awvalid, awid, awaddr, awlen, awsize, awburst, wvalid, wdata, wstrb, wlast, bready,
      input awready, wready, bvalid, bid, bresp
  );
  modport slave(
      input awvalid, awid, awaddr, awlen, awsize, awburst, wvalid, wdata, wstrb, wlast, bready,
      output awready, wready, bvalid, bid, bresp
  );
endinterface
