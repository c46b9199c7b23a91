module tb_top #(
  parameter bit EnableTree = 1'b1,
  parameter bit EnableAes256 = 1'b1,
  parameter int unsigned SIdWidth = 8,
  parameter int unsigned McacheKiB = 32
);

  import ang_pkg::*;
  import ang_crypto_pkg::*;
  import ang_ref_pkg::*;
  import ang_top_tb_pkg::*;

  localparam int unsigned MIdWidth = SIdWidth + 2;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  ang_tb_ctl_if ctl (.clk(clk));
  ang_tb_axi_if s_if (
    .clk(clk),
    .rst_n(ctl.rst_n),
    .cycle(ctl.cycle)
  );
  ang_tb_axi_if m_if (
    .clk(clk),
    .rst_n(ctl.rst_n),
    .cycle(ctl.cycle)
  );
  ang_tb_apb_if apb_if (
    .clk(clk),
    .rst_n(ctl.rst_n),
    .cycle(ctl.cycle)
  );

  // IDs at their port widths
  logic [SIdWidth-1:0] s_bid;
  logic [SIdWidth-1:0] s_rid;
  logic [MIdWidth-1:0] m_awid;
  logic [MIdWidth-1:0] m_arid;

  assign s_if.bid = 16'(s_bid);
  assign s_if.rid = 16'(s_rid);
  assign m_if.awid = 16'(m_awid);
  assign m_if.arid = 16'(m_arid);

  ang_top #(
    .EnableTree(EnableTree),
    .EnableAes256(EnableAes256),
    .SIdWidth(SIdWidth),
    .McacheKiB(McacheKiB)
  ) dut (
    .clk_i(clk),
    .rst_ni(ctl.rst_n),
    .s_axi_awvalid_i(s_if.awvalid),
    .s_axi_awready_o(s_if.awready),
    .s_axi_awid_i(s_if.awid[SIdWidth-1:0]),
    .s_axi_awaddr_i(s_if.awaddr),
    .s_axi_awlen_i(s_if.awlen),
    .s_axi_awsize_i(s_if.awsize),
    .s_axi_awburst_i(s_if.awburst),
    .s_axi_awlock_i(s_if.awlock),
    .s_axi_awcache_i(s_if.awcache),
    .s_axi_awprot_i(s_if.awprot),
    .s_axi_awqos_i(s_if.awqos),
    .s_axi_wvalid_i(s_if.wvalid),
    .s_axi_wready_o(s_if.wready),
    .s_axi_wdata_i(s_if.wdata),
    .s_axi_wstrb_i(s_if.wstrb),
    .s_axi_wlast_i(s_if.wlast),
    .s_axi_bvalid_o(s_if.bvalid),
    .s_axi_bready_i(s_if.bready),
    .s_axi_bid_o(s_bid),
    .s_axi_bresp_o(s_if.bresp),
    .s_axi_arvalid_i(s_if.arvalid),
    .s_axi_arready_o(s_if.arready),
    .s_axi_arid_i(s_if.arid[SIdWidth-1:0]),
    .s_axi_araddr_i(s_if.araddr),
    .s_axi_arlen_i(s_if.arlen),
    .s_axi_arsize_i(s_if.arsize),
    .s_axi_arburst_i(s_if.arburst),
    .s_axi_arlock_i(s_if.arlock),
    .s_axi_arcache_i(s_if.arcache),
    .s_axi_arprot_i(s_if.arprot),
    .s_axi_arqos_i(s_if.arqos),
    .s_axi_rvalid_o(s_if.rvalid),
    .s_axi_rready_i(s_if.rready),
    .s_axi_rid_o(s_rid),
    .s_axi_rdata_o(s_if.rdata),
    .s_axi_rresp_o(s_if.rresp),
    .s_axi_rlast_o(s_if.rlast),
    .s_axi_ruser_o(s_if.ruser),
    .m_axi_awvalid_o(m_if.awvalid),
    .m_axi_awready_i(m_if.awready),
    .m_axi_awid_o(m_awid),
    .m_axi_awaddr_o(m_if.awaddr),
    .m_axi_awlen_o(m_if.awlen),
    .m_axi_awsize_o(m_if.awsize),
    .m_axi_awburst_o(m_if.awburst),
    .m_axi_awlock_o(m_if.awlock),
    .m_axi_awcache_o(m_if.awcache),
    .m_axi_awprot_o(m_if.awprot),
    .m_axi_awqos_o(m_if.awqos),
    .m_axi_wvalid_o(m_if.wvalid),
    .m_axi_wready_i(m_if.wready),
    .m_axi_wdata_o(m_if.wdata),
    .m_axi_wstrb_o(m_if.wstrb),
    .m_axi_wlast_o(m_if.wlast),
    .m_axi_bvalid_i(m_if.bvalid),
    .m_axi_bready_o(m_if.bready),
    .m_axi_bid_i(m_if.bid[MIdWidth-1:0]),
    .m_axi_bresp_i(m_if.bresp),
    .m_axi_arvalid_o(m_if.arvalid),
    .m_axi_arready_i(m_if.arready),
    .m_axi_arid_o(m_arid),
    .m_axi_araddr_o(m_if.araddr),
    .m_axi_arlen_o(m_if.arlen),
    .m_axi_arsize_o(m_if.arsize),
    .m_axi_arburst_o(m_if.arburst),
    .m_axi_arlock_o(m_if.arlock),
    .m_axi_arcache_o(m_if.arcache),
    .m_axi_arprot_o(m_if.arprot),
    .m_axi_arqos_o(m_if.arqos),
    .m_axi_rvalid_i(m_if.rvalid),
    .m_axi_rready_o(m_if.rready),
    .m_axi_rid_i(m_if.rid[MIdWidth-1:0]),
    .m_axi_rdata_i(m_if.rdata),
    .m_axi_rresp_i(m_if.rresp),
    .m_axi_rlast_i(m_if.rlast),
    .apb_psel_i(apb_if.psel),
    .apb_penable_i(apb_if.penable),
    .apb_pwrite_i(apb_if.pwrite),
    .apb_paddr_i(apb_if.paddr),
    .apb_pwdata_i(apb_if.pwdata),
    .apb_pstrb_i(apb_if.pstrb),
    .apb_pprot_i(apb_if.pprot),
    .apb_prdata_o(apb_if.prdata),
    .apb_pready_o(apb_if.pready),
    .apb_pslverr_o(apb_if.pslverr),
    .irq_o(apb_if.irq)
  );

  // port protocol of the design
  property held(valid, ready, payload);
    @(posedge clk) disable iff (!ctl.rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  property known(signal);
    @(posedge clk) disable iff (!ctl.rst_n) !$isunknown(signal);
  endproperty

  s_r_held: assert property (held(s_if.rvalid, s_if.rready,
                                  {s_if.rid, s_if.rdata, s_if.rresp, s_if.rlast, s_if.ruser}))
    else $error("s_axi R changed before its handshake");
  s_b_held: assert property (held(s_if.bvalid, s_if.bready, {s_if.bid, s_if.bresp}))
    else $error("s_axi B changed before its handshake");
  m_ar_held: assert property (held(m_if.arvalid, m_if.arready,
                                   {m_if.arid, m_if.araddr, m_if.arlen, m_if.arsize,
                                    m_if.arburst, m_if.arlock, m_if.arcache, m_if.arprot,
                                    m_if.arqos}))
    else $error("m_axi AR changed before its handshake");
  m_aw_held: assert property (held(m_if.awvalid, m_if.awready,
                                   {m_if.awid, m_if.awaddr, m_if.awlen, m_if.awsize,
                                    m_if.awburst, m_if.awlock, m_if.awcache, m_if.awprot,
                                    m_if.awqos}))
    else $error("m_axi AW changed before its handshake");
  m_w_held: assert property (held(m_if.wvalid, m_if.wready,
                                  {m_if.wdata, m_if.wstrb, m_if.wlast}))
    else $error("m_axi W changed before its handshake");
  valids_known: assert property (known({s_if.rvalid, s_if.bvalid, s_if.arready, s_if.awready,
                                        s_if.wready, m_if.arvalid, m_if.awvalid, m_if.wvalid,
                                        m_if.rready, m_if.bready, apb_if.pready, apb_if.irq}))
    else $error("a valid, ready or interrupt output is unknown");
  r_payload_known: assert property (known(s_if.rvalid ? {s_if.rid, s_if.rresp, s_if.rlast,
                                                         s_if.ruser} : '0))
    else $error("s_axi R control fields unknown while valid");
  b_payload_known: assert property (known(s_if.bvalid ? {s_if.bid, s_if.bresp} : '0))
    else $error("s_axi B fields unknown while valid");

  initial begin
    ang_top_env env;
    string test_name;
    string report_name;
    s_if.arvalid = 1'b0;
    s_if.awvalid = 1'b0;
    s_if.wvalid = 1'b0;
    s_if.rready = 1'b0;
    s_if.bready = 1'b0;
    m_if.arready = 1'b0;
    m_if.awready = 1'b0;
    m_if.wready = 1'b0;
    m_if.rvalid = 1'b0;
    m_if.bvalid = 1'b0;
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    apb_if.pstrb = '0;
    apb_if.pprot = '0;
    // reset falls after time zero, so that its edge resets the flops of a
    // random initial state
    ctl.rst_n = 1'b1;
    #1 ctl.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bypass_smoke";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    reference_check();
    $display("tb_top: test %s, EnableTree %0d, EnableAes256 %0d, SIdWidth %0d", test_name,
             EnableTree, EnableAes256, SIdWidth);
    env = new(ctl, s_if, m_if, apb_if, EnableTree, EnableAes256, SIdWidth, McacheKiB);
    env.run(test_name, report_name);
  end

endmodule
