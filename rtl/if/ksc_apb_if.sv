// ----------------------------------------------------------------------------
// ksc_apb_if.sv : APB4 slave connection
// ----------------------------------------------------------------------------

interface ksc_apb_if;
  import ksc_pkg::*;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic                    pready;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pslverr;

  modport master(
      output psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
      input pready, prdata, pslverr
  );
  modport slave(
      input psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
      output pready, prdata, pslverr
  );
endinterface
