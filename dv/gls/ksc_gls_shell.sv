// ----------------------------------------------------------------------------
// ksc_gls_shell.sv : parameter shell around the gate-level netlist
// ----------------------------------------------------------------------------

// The testbenches set the build parameters of ksc_top, which a netlist no longer has. This
// module takes its place in gate-level runs, with the netlist's top renamed ksc_top_netlist,
// and stops the run when a testbench asks for another build than the one synthesized.
module ksc_top
  import ksc_pkg::*;
#(
    parameter int NUM_CORES = 2,
    parameter bit PBCH_EN   = 1'b1,
    parameter bit GATE_EN   = 1'b1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    irq,
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic                    apb_pready,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pslverr,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [    AXI_ID_W-1:0] m_axi_arid,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [   AXI_LEN_W-1:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [    AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [  AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic [ AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [ AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  logic                    s_axis_tlast,
    input  logic [ AXIS_USER_W-1:0] s_axis_tuser
);

  // Default build only
  initial begin
    if (NUM_CORES != 2 || !PBCH_EN || !GATE_EN) begin
      $fatal(1, "the netlist is the default build, not NUM_CORES %0d PBCH_EN %0d GATE_EN %0d",
             NUM_CORES, PBCH_EN, GATE_EN);
    end
  end

  // Every port of the netlist has the name and width of the shell's own
  ksc_top_netlist u_netlist (.*);

endmodule
