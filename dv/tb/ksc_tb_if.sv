// ----------------------------------------------------------------------------
// ksc_tb_if.sv : testbench bus interfaces of the top level
// ----------------------------------------------------------------------------

interface ksc_tb_sys_if (
    input logic clk
);
  logic           rst_n;
  logic           irq;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;
endinterface

interface ksc_tb_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface

interface ksc_tb_axi_if (
    input logic clk
);
  // read address
  logic         arvalid;
  logic         arready;
  logic [3:0]   arid;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;

  // read data
  logic         rvalid;
  logic         rready;
  logic [3:0]   rid;
  logic [127:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;

  // write address
  logic         awvalid;
  logic         awready;
  logic [3:0]   awid;
  logic [39:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;

  // write data
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [15:0]  wstrb;
  logic         wlast;

  // write response
  logic         bvalid;
  logic         bready;
  logic [3:0]   bid;
  logic [1:0]   bresp;
endinterface

interface ksc_tb_axis_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
  logic [15:0]  tkeep;
  logic         tlast;
  logic [11:0]  tuser;
endinterface
