// ----------------------------------------------------------------------------
// ksc_tb_bus_chk.sv : port protocol assertions of the top level
// ----------------------------------------------------------------------------

module ksc_tb_bus_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pready,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [3:0]   m_axi_arid,
    input logic [39:0]  m_axi_araddr,
    input logic [7:0]   m_axi_arlen,
    input logic [2:0]   m_axi_arsize,
    input logic [1:0]   m_axi_arburst,
    input logic         m_axi_rready,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [3:0]   m_axi_awid,
    input logic [39:0]  m_axi_awaddr,
    input logic [7:0]   m_axi_awlen,
    input logic [2:0]   m_axi_awsize,
    input logic [1:0]   m_axi_awburst,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [127:0] m_axi_wdata,
    input logic [15:0]  m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bready,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic         irq
);

  logic reset_seen = 1'b0;
  always_ff @(posedge clk) reset_seen <= reset_seen | !rst_n;

  // ==========================================================================
  // Quiet ports in reset and in the cycle reset rises
  // ==========================================================================

  // Outputs are checked from the first reset edge on, since a synchronous reset cannot
  // clear them before it
  logic rst_n_q = 1'b0;
  logic in_reset;
  always_ff @(posedge clk) rst_n_q <= rst_n;
  assign in_reset = reset_seen && !rst_n_q;

  a_reset_arvalid: assert property (@(posedge clk) in_reset |-> !m_axi_arvalid)
  else ksc_tb_pkg::ksc_tb_log::reset_port("ARVALID high in reset or in the cycle reset rises");

  a_reset_awvalid: assert property (@(posedge clk) in_reset |-> !m_axi_awvalid)
  else ksc_tb_pkg::ksc_tb_log::reset_port("AWVALID high in reset or in the cycle reset rises");

  a_reset_wvalid: assert property (@(posedge clk) in_reset |-> !m_axi_wvalid)
  else ksc_tb_pkg::ksc_tb_log::reset_port("WVALID high in reset or in the cycle reset rises");

  a_reset_rready: assert property (@(posedge clk) in_reset |-> !m_axi_rready)
  else ksc_tb_pkg::ksc_tb_log::reset_port("RREADY high in reset or in the cycle reset rises");

  a_reset_bready: assert property (@(posedge clk) in_reset |-> !m_axi_bready)
  else ksc_tb_pkg::ksc_tb_log::reset_port("BREADY high in reset or in the cycle reset rises");

  a_reset_tready: assert property (@(posedge clk) in_reset |-> !s_axis_tready)
  else ksc_tb_pkg::ksc_tb_log::reset_port("TREADY high in reset or in the cycle reset rises");

  a_reset_pready: assert property (@(posedge clk) in_reset |-> !apb_pready)
  else ksc_tb_pkg::ksc_tb_log::reset_port("PREADY high in reset or in the cycle reset rises");

  a_apb_ready: assert property (@(posedge clk) disable iff (!rst_n)
    ($past(rst_n) && reset_seen) |-> apb_pready)
  else ksc_tb_pkg::ksc_tb_log::error("PREADY low outside reset");

  // TREADY low outside reset only four cycles after an accepted beat, and never twice in four
  // cycles (buffer sharing rule of the interface specification)
  a_tready_share: assert property (@(posedge clk) disable iff (!rst_n)
    ($past(rst_n) && reset_seen && !s_axis_tready) |->
      ($past(s_axis_tvalid && s_axis_tready, 4) && $past(s_axis_tready, 1) && $past(s_axis_tready, 2) &&
       $past(s_axis_tready, 3)))
  else ksc_tb_pkg::ksc_tb_log::error("TREADY low outside the buffer sharing rule");

  // ==========================================================================
  // Handshake stability
  // ==========================================================================

  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_arvalid && !m_axi_arready) |=> (m_axi_arvalid && $stable(m_axi_arid) && $stable(m_axi_araddr) &&
                                           $stable(m_axi_arlen) && $stable(m_axi_arsize) && $stable(m_axi_arburst)))
  else ksc_tb_pkg::ksc_tb_log::error("AR changed or dropped before ARREADY");

  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_awvalid && !m_axi_awready) |=> (m_axi_awvalid && $stable(m_axi_awid) && $stable(m_axi_awaddr) &&
                                           $stable(m_axi_awlen) && $stable(m_axi_awsize) && $stable(m_axi_awburst)))
  else ksc_tb_pkg::ksc_tb_log::error("AW changed or dropped before AWREADY");

  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_wvalid && !m_axi_wready) |=> (m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb) &&
                                         $stable(m_axi_wlast)))
  else ksc_tb_pkg::ksc_tb_log::error("W changed or dropped before WREADY");

  // ==========================================================================
  // Known values
  // ==========================================================================

  a_known: assert property (@(posedge clk) disable iff (!rst_n)
    reset_seen |-> !$isunknown({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready, irq,
                                s_axis_tready, apb_pready}))
  else ksc_tb_pkg::ksc_tb_log::error("control output unknown after reset");

  a_ar_known: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> !$isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
  else ksc_tb_pkg::ksc_tb_log::error("AR payload unknown");

  a_aw_known: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> !$isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
  else ksc_tb_pkg::ksc_tb_log::error("AW payload unknown");

  a_w_known: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> !$isunknown({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  else ksc_tb_pkg::ksc_tb_log::error("W payload unknown");

  c_ar_stall: cover property (@(posedge clk) m_axi_arvalid && !m_axi_arready);
  c_w_stall: cover property (@(posedge clk) m_axi_wvalid && !m_axi_wready);
endmodule
