// ----------------------------------------------------------------------------
// ksc_sbrd_if.sv : soft-bit buffer read port
// ----------------------------------------------------------------------------

interface ksc_sbrd_if;
  import ksc_pkg::*;

  // The stream has priority, so a request can wait. Data returns in request order.
  logic                  req_valid;
  logic                  req_ready;
  logic [     CTX_W-1:0] req_bank;
  logic [ROW_ADDR_W-1:0] req_row;
  logic                  rsp_valid;
  logic [     ROW_W-1:0] rsp_data;

  modport reader(output req_valid, req_bank, req_row, input req_ready, rsp_valid, rsp_data);
  modport softbuf(input req_valid, req_bank, req_row, output req_ready, rsp_valid, rsp_data);
endinterface
