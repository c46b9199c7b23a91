module tb_gls_reset #(
  parameter bit EnableTree = 1'b1,
  parameter bit EnableAes256 = 1'b1
);

  import ang_pkg::*;

  localparam int unsigned SIdWidth = 8;
  localparam int unsigned MIdWidth = SIdWidth + 2;
  localparam int unsigned UnknownCycles = 4;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 300;
  localparam int unsigned Controls = 12;
  localparam int unsigned ReportLimit = 20;

  logic clk_i = 1'b0;
  logic rst_ni = 1'bx;
  always #5 clk_i = ~clk_i;

  // Valid and ready inputs stay low and every other input stays unknown, so
  // that a control output which depends on an idle payload shows up.

  // subordinate port
  logic                     s_axi_awvalid_i = 1'b0;
  logic                     s_axi_awready_o;
  logic [SIdWidth-1:0]      s_axi_awid_i = 'x;
  logic [AddrWidth-1:0]     s_axi_awaddr_i = 'x;
  logic [AxiLenWidth-1:0]   s_axi_awlen_i = 'x;
  logic [AxiSizeWidth-1:0]  s_axi_awsize_i = 'x;
  logic [1:0]               s_axi_awburst_i = 'x;
  logic                     s_axi_awlock_i = 'x;
  logic [AxiCacheWidth-1:0] s_axi_awcache_i = 'x;
  logic [AxiProtWidth-1:0]  s_axi_awprot_i = 'x;
  logic [AxiQosWidth-1:0]   s_axi_awqos_i = 'x;
  logic                     s_axi_wvalid_i = 1'b0;
  logic                     s_axi_wready_o;
  logic [DataWidth-1:0]     s_axi_wdata_i = 'x;
  logic [StrbWidth-1:0]     s_axi_wstrb_i = 'x;
  logic                     s_axi_wlast_i = 'x;
  logic                     s_axi_bvalid_o;
  logic                     s_axi_bready_i = 1'b0;
  logic [SIdWidth-1:0]      s_axi_bid_o;
  logic [1:0]               s_axi_bresp_o;
  logic                     s_axi_arvalid_i = 1'b0;
  logic                     s_axi_arready_o;
  logic [SIdWidth-1:0]      s_axi_arid_i = 'x;
  logic [AddrWidth-1:0]     s_axi_araddr_i = 'x;
  logic [AxiLenWidth-1:0]   s_axi_arlen_i = 'x;
  logic [AxiSizeWidth-1:0]  s_axi_arsize_i = 'x;
  logic [1:0]               s_axi_arburst_i = 'x;
  logic                     s_axi_arlock_i = 'x;
  logic [AxiCacheWidth-1:0] s_axi_arcache_i = 'x;
  logic [AxiProtWidth-1:0]  s_axi_arprot_i = 'x;
  logic [AxiQosWidth-1:0]   s_axi_arqos_i = 'x;
  logic                     s_axi_rvalid_o;
  logic                     s_axi_rready_i = 1'b0;
  logic [SIdWidth-1:0]      s_axi_rid_o;
  logic [DataWidth-1:0]     s_axi_rdata_o;
  logic [1:0]               s_axi_rresp_o;
  logic                     s_axi_rlast_o;
  logic                     s_axi_ruser_o;

  // manager port
  logic                     m_axi_awvalid_o;
  logic                     m_axi_awready_i = 1'b0;
  logic [MIdWidth-1:0]      m_axi_awid_o;
  logic [AddrWidth-1:0]     m_axi_awaddr_o;
  logic [AxiLenWidth-1:0]   m_axi_awlen_o;
  logic [AxiSizeWidth-1:0]  m_axi_awsize_o;
  logic [1:0]               m_axi_awburst_o;
  logic                     m_axi_awlock_o;
  logic [AxiCacheWidth-1:0] m_axi_awcache_o;
  logic [AxiProtWidth-1:0]  m_axi_awprot_o;
  logic [AxiQosWidth-1:0]   m_axi_awqos_o;
  logic                     m_axi_wvalid_o;
  logic                     m_axi_wready_i = 1'b0;
  logic [DataWidth-1:0]     m_axi_wdata_o;
  logic [StrbWidth-1:0]     m_axi_wstrb_o;
  logic                     m_axi_wlast_o;
  logic                     m_axi_bvalid_i = 1'b0;
  logic                     m_axi_bready_o;
  logic [MIdWidth-1:0]      m_axi_bid_i = 'x;
  logic [1:0]               m_axi_bresp_i = 'x;
  logic                     m_axi_arvalid_o;
  logic                     m_axi_arready_i = 1'b0;
  logic [MIdWidth-1:0]      m_axi_arid_o;
  logic [AddrWidth-1:0]     m_axi_araddr_o;
  logic [AxiLenWidth-1:0]   m_axi_arlen_o;
  logic [AxiSizeWidth-1:0]  m_axi_arsize_o;
  logic [1:0]               m_axi_arburst_o;
  logic                     m_axi_arlock_o;
  logic [AxiCacheWidth-1:0] m_axi_arcache_o;
  logic [AxiProtWidth-1:0]  m_axi_arprot_o;
  logic [AxiQosWidth-1:0]   m_axi_arqos_o;
  logic                     m_axi_rvalid_i = 1'b0;
  logic                     m_axi_rready_o;
  logic [MIdWidth-1:0]      m_axi_rid_i = 'x;
  logic [DataWidth-1:0]     m_axi_rdata_i = 'x;
  logic [1:0]               m_axi_rresp_i = 'x;
  logic                     m_axi_rlast_i = 'x;

  // register port
  logic                     apb_psel_i = 1'b0;
  logic                     apb_penable_i = 1'b0;
  logic                     apb_pwrite_i = 'x;
  logic [ApbAddrWidth-1:0]  apb_paddr_i = 'x;
  logic [ApbDataWidth-1:0]  apb_pwdata_i = 'x;
  logic [3:0]               apb_pstrb_i = 'x;
  logic [2:0]               apb_pprot_i = 'x;
  logic [ApbDataWidth-1:0]  apb_prdata_o;
  logic                     apb_pready_o;
  logic                     apb_pslverr_o;

  logic                     irq_o;

  ang_top #(
    .EnableTree(EnableTree),
    .EnableAes256(EnableAes256)
  ) dut (.*);

  // valid, ready and interrupt outputs
  logic [Controls-1:0] controls;
  string control_names[Controls];

  assign controls[0] = s_axi_awready_o;
  assign controls[1] = s_axi_wready_o;
  assign controls[2] = s_axi_bvalid_o;
  assign controls[3] = s_axi_arready_o;
  assign controls[4] = s_axi_rvalid_o;
  assign controls[5] = m_axi_awvalid_o;
  assign controls[6] = m_axi_wvalid_o;
  assign controls[7] = m_axi_bready_o;
  assign controls[8] = m_axi_arvalid_o;
  assign controls[9] = m_axi_rready_o;
  assign controls[10] = apb_pready_o;
  assign controls[11] = irq_o;

  initial begin
    control_names = '{"s_axi_awready_o", "s_axi_wready_o", "s_axi_bvalid_o", "s_axi_arready_o",
                      "s_axi_rvalid_o", "m_axi_awvalid_o", "m_axi_wvalid_o", "m_axi_bready_o",
                      "m_axi_arvalid_o", "m_axi_rready_o", "apb_pready_o", "irq_o"};
  end

  int unsigned errors = 0;

  // while reset is low every control output must be known and low, and from
  // the first cycle after it every one must be known
  task automatic check(string phase, int unsigned cycle, bit in_reset);
    for (int index = 0; index < Controls; index++) begin
      if ($isunknown(controls[index]) || (in_reset && controls[index] !== 1'b0)) begin
        errors++;
        if (errors <= ReportLimit) begin
          $display("ERROR %s cycle %0d: %s is %b", phase, cycle, control_names[index],
                   controls[index]);
        end
      end
    end
  endtask

  initial begin
    string name;
    if (!$value$plusargs("name=%s", name)) name = "gls-reset";
    $display("tb_gls_reset: EnableTree %0d, EnableAes256 %0d", EnableTree, EnableAes256);

    // reset unknown, then low
    repeat (UnknownCycles) @(posedge clk_i);
    #1 rst_ni = 1'b0;

    // sampled between rising edges
    for (int unsigned cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk_i);
      check("reset", cycle, 1'b1);
    end

    // release after a rising edge, as the reset synchronizer does
    @(posedge clk_i);
    #1 rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk_i);
      check("after reset", cycle, 1'b0);
    end

    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %0d unknown or high control outputs", name, errors);
    $finish;
  end

endmodule
