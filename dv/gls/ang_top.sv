// the rtl top under the parameters of the testbench, holding the synthesized
// netlist whose top module is renamed ang_top_netlist
module ang_top
  import ang_pkg::*;
#(
  parameter bit EnableTree = 1'b1,
  parameter bit EnableAes256 = 1'b1,
  parameter int unsigned SIdWidth = 8,
  parameter int unsigned McacheKiB = 32,
  localparam int unsigned MIdWidth = SIdWidth + 2
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // subordinate port
  input  logic                     s_axi_awvalid_i,
  output logic                     s_axi_awready_o,
  input  logic [SIdWidth-1:0]      s_axi_awid_i,
  input  logic [AddrWidth-1:0]     s_axi_awaddr_i,
  input  logic [AxiLenWidth-1:0]   s_axi_awlen_i,
  input  logic [AxiSizeWidth-1:0]  s_axi_awsize_i,
  input  logic [1:0]               s_axi_awburst_i,
  input  logic                     s_axi_awlock_i,
  input  logic [AxiCacheWidth-1:0] s_axi_awcache_i,
  input  logic [AxiProtWidth-1:0]  s_axi_awprot_i,
  input  logic [AxiQosWidth-1:0]   s_axi_awqos_i,
  input  logic                     s_axi_wvalid_i,
  output logic                     s_axi_wready_o,
  input  logic [DataWidth-1:0]     s_axi_wdata_i,
  input  logic [StrbWidth-1:0]     s_axi_wstrb_i,
  input  logic                     s_axi_wlast_i,
  output logic                     s_axi_bvalid_o,
  input  logic                     s_axi_bready_i,
  output logic [SIdWidth-1:0]      s_axi_bid_o,
  output logic [1:0]               s_axi_bresp_o,
  input  logic                     s_axi_arvalid_i,
  output logic                     s_axi_arready_o,
  input  logic [SIdWidth-1:0]      s_axi_arid_i,
  input  logic [AddrWidth-1:0]     s_axi_araddr_i,
  input  logic [AxiLenWidth-1:0]   s_axi_arlen_i,
  input  logic [AxiSizeWidth-1:0]  s_axi_arsize_i,
  input  logic [1:0]               s_axi_arburst_i,
  input  logic                     s_axi_arlock_i,
  input  logic [AxiCacheWidth-1:0] s_axi_arcache_i,
  input  logic [AxiProtWidth-1:0]  s_axi_arprot_i,
  input  logic [AxiQosWidth-1:0]   s_axi_arqos_i,
  output logic                     s_axi_rvalid_o,
  input  logic                     s_axi_rready_i,
  output logic [SIdWidth-1:0]      s_axi_rid_o,
  output logic [DataWidth-1:0]     s_axi_rdata_o,
  output logic [1:0]               s_axi_rresp_o,
  output logic                     s_axi_rlast_o,
  output logic                     s_axi_ruser_o,

  // manager port
  output logic                     m_axi_awvalid_o,
  input  logic                     m_axi_awready_i,
  output logic [MIdWidth-1:0]      m_axi_awid_o,
  output logic [AddrWidth-1:0]     m_axi_awaddr_o,
  output logic [AxiLenWidth-1:0]   m_axi_awlen_o,
  output logic [AxiSizeWidth-1:0]  m_axi_awsize_o,
  output logic [1:0]               m_axi_awburst_o,
  output logic                     m_axi_awlock_o,
  output logic [AxiCacheWidth-1:0] m_axi_awcache_o,
  output logic [AxiProtWidth-1:0]  m_axi_awprot_o,
  output logic [AxiQosWidth-1:0]   m_axi_awqos_o,
  output logic                     m_axi_wvalid_o,
  input  logic                     m_axi_wready_i,
  output logic [DataWidth-1:0]     m_axi_wdata_o,
  output logic [StrbWidth-1:0]     m_axi_wstrb_o,
  output logic                     m_axi_wlast_o,
  input  logic                     m_axi_bvalid_i,
  output logic                     m_axi_bready_o,
  input  logic [MIdWidth-1:0]      m_axi_bid_i,
  input  logic [1:0]               m_axi_bresp_i,
  output logic                     m_axi_arvalid_o,
  input  logic                     m_axi_arready_i,
  output logic [MIdWidth-1:0]      m_axi_arid_o,
  output logic [AddrWidth-1:0]     m_axi_araddr_o,
  output logic [AxiLenWidth-1:0]   m_axi_arlen_o,
  output logic [AxiSizeWidth-1:0]  m_axi_arsize_o,
  output logic [1:0]               m_axi_arburst_o,
  output logic                     m_axi_arlock_o,
  output logic [AxiCacheWidth-1:0] m_axi_arcache_o,
  output logic [AxiProtWidth-1:0]  m_axi_arprot_o,
  output logic [AxiQosWidth-1:0]   m_axi_arqos_o,
  input  logic                     m_axi_rvalid_i,
  output logic                     m_axi_rready_o,
  input  logic [MIdWidth-1:0]      m_axi_rid_i,
  input  logic [DataWidth-1:0]     m_axi_rdata_i,
  input  logic [1:0]               m_axi_rresp_i,
  input  logic                     m_axi_rlast_i,

  // register port
  input  logic                     apb_psel_i,
  input  logic                     apb_penable_i,
  input  logic                     apb_pwrite_i,
  input  logic [ApbAddrWidth-1:0]  apb_paddr_i,
  input  logic [ApbDataWidth-1:0]  apb_pwdata_i,
  input  logic [3:0]               apb_pstrb_i,
  input  logic [2:0]               apb_pprot_i,
  output logic [ApbDataWidth-1:0]  apb_prdata_o,
  output logic                     apb_pready_o,
  output logic                     apb_pslverr_o,

  output logic                     irq_o
);

  // parameters of the synthesized build
  initial begin
    if (EnableTree != `ANG_NETLIST_TREE || EnableAes256 != `ANG_NETLIST_AES256
        || SIdWidth != 8 || McacheKiB != 32) begin
      $fatal(1, "netlist shell: parameters %0d %0d %0d %0d differ from the synthesized build",
             EnableTree, EnableAes256, SIdWidth, McacheKiB);
    end
  end

  ang_top_netlist u_netlist (.*);

endmodule
