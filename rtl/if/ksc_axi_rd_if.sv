// ----------------------------------------------------------------------------
// ksc_axi_rd_if.sv : AXI4 read address and data channels
// ----------------------------------------------------------------------------

interface ksc_axi_rd_if;
  import ksc_pkg::*;

  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  rvalid;
  logic                  rready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  modport master(
      output arvalid, arid, araddr, arlen, arsize, arburst, rready,
      input arready, rvalid, rid, rdata, rresp, rlast
  );
  modport slave(
      input arvalid, arid, araddr, arlen, arsize, arburst, rready,
      output arready, rvalid, rid, rdata, rresp, rlast
  );
endinterface
