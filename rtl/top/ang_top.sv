`include "ang_assert.svh"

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

  `ANG_ASSERT_INIT(top_sid_width, SIdWidth >= EngineTagWidth && SIdWidth <= SIdMaxWidth)

  // port structs
  axi_ax_t s_aw, s_ar;
  axi_w_t s_w;
  axi_b_t s_b;
  axi_r_t s_r;
  logic s_r_poison;
  maxi_ax_t m_aw, m_ar;
  axi_w_t m_w;
  maxi_b_t m_b;
  maxi_r_t m_r;

  assign s_aw = '{
    id: SIdMaxWidth'(s_axi_awid_i),
    addr: s_axi_awaddr_i,
    len: s_axi_awlen_i,
    size: s_axi_awsize_i,
    burst: axi_burst_e'(s_axi_awburst_i),
    lock: s_axi_awlock_i,
    cache: s_axi_awcache_i,
    prot: s_axi_awprot_i,
    qos: s_axi_awqos_i
  };
  assign s_ar = '{
    id: SIdMaxWidth'(s_axi_arid_i),
    addr: s_axi_araddr_i,
    len: s_axi_arlen_i,
    size: s_axi_arsize_i,
    burst: axi_burst_e'(s_axi_arburst_i),
    lock: s_axi_arlock_i,
    cache: s_axi_arcache_i,
    prot: s_axi_arprot_i,
    qos: s_axi_arqos_i
  };
  assign s_w = '{data: s_axi_wdata_i, strb: s_axi_wstrb_i, last: s_axi_wlast_i};
  assign s_axi_bid_o = SIdWidth'(s_b.id);
  assign s_axi_bresp_o = s_b.resp;
  assign s_axi_rid_o = SIdWidth'(s_r.id);
  assign s_axi_rdata_o = s_r.data;
  assign s_axi_rresp_o = s_r.resp;
  assign s_axi_rlast_o = s_r.last;
  assign s_axi_ruser_o = s_r_poison;

  assign m_axi_awid_o = MIdWidth'(m_aw.id);
  assign m_axi_awaddr_o = m_aw.addr;
  assign m_axi_awlen_o = m_aw.len;
  assign m_axi_awsize_o = m_aw.size;
  assign m_axi_awburst_o = m_aw.burst;
  assign m_axi_awlock_o = m_aw.lock;
  assign m_axi_awcache_o = m_aw.cache;
  assign m_axi_awprot_o = m_aw.prot;
  assign m_axi_awqos_o = m_aw.qos;
  assign m_axi_arid_o = MIdWidth'(m_ar.id);
  assign m_axi_araddr_o = m_ar.addr;
  assign m_axi_arlen_o = m_ar.len;
  assign m_axi_arsize_o = m_ar.size;
  assign m_axi_arburst_o = m_ar.burst;
  assign m_axi_arlock_o = m_ar.lock;
  assign m_axi_arcache_o = m_ar.cache;
  assign m_axi_arprot_o = m_ar.prot;
  assign m_axi_arqos_o = m_ar.qos;
  assign m_axi_wdata_o = m_w.data;
  assign m_axi_wstrb_o = m_w.strb;
  assign m_axi_wlast_o = m_w.last;
  assign m_b = '{id: MIdMaxWidth'(m_axi_bid_i), resp: axi_resp_e'(m_axi_bresp_i)};
  assign m_r = '{
    id: MIdMaxWidth'(m_axi_rid_i),
    data: m_axi_rdata_i,
    resp: axi_resp_e'(m_axi_rresp_i),
    last: m_axi_rlast_i
  };

  // configuration and key status
  cfg_t cfg;
  logic [NumKeys-1:0] key_valid, key_aes256, key_retiring, contained;

  // front and bypass
  logic byp_ar_valid, byp_ar_ready, byp_aw_valid, byp_aw_ready;
  logic byp_w_valid, byp_w_ready, byp_r_valid, byp_r_ready, byp_b_valid, byp_b_ready;
  axi_ax_t byp_ar, byp_aw;
  axi_w_t byp_w;
  axi_r_t byp_r;
  axi_b_t byp_b;

  logic rd_line_valid, rd_line_ready, wr_line_valid, wr_line_ready;
  logic wr_beat_valid, wr_beat_ready, prot_r_valid, prot_r_ready, prot_b_valid, prot_b_ready;
  rd_line_t rd_line;
  wr_line_t wr_line;
  wr_beat_t wr_beat;
  prot_r_t prot_r;
  prot_b_t prot_b;

  // policy
  logic pol_req_valid, pol_req_ready, pol_rsp_valid;
  pol_req_t pol_req;
  pol_rsp_t pol_rsp;
  logic walk_req_valid, walk_req_ready, walk_rsp_valid;
  int_req_t walk_req;
  int_rsp_t walk_rsp;
  logic inval_valid, inval_ready, inval_done;
  inval_req_t inval;

  // command engine
  logic cmd_req_valid, cmd_req_ready, cmd_rsp_valid;
  int_req_t cmd_req;
  int_rsp_t cmd_rsp;
  logic init_hold_valid;
  logic [PageIdxWidth-1:0] init_hold_page;
  logic [1:0] epoch_busy, front_epoch_busy, tracker_epoch_busy;

  // cryptography
  logic key_load_valid, key_load_ready, key_zero_valid, key_zero_ready;
  key_load_t key_load;
  logic [KeyIdWidth-1:0] key_zero_id;
  logic integrity_key_valid, integrity_key_ready;
  logic [IntegrityKeyWidth-1:0] integrity_key;
  logic keys_ready, hash_key_valid, hash_key_ready;
  logic [BlockWidth-1:0] hash_key;
  logic lane_issue_valid, lane_issue_ready, lane_result_valid;
  lane_issue_t lane_issue;
  lane_payload_t lane_payload;
  lane_result_t lane_result;
  logic pad_req_valid, pad_req_ready, pad_rsp_valid;
  pad_req_t pad_req;
  pad_rsp_t pad_rsp;
  logic mac_req_valid, mac_req_ready, mac_rsp_valid;
  mac_req_t mac_req;
  mac_rsp_t mac_rsp;

  // tree
  logic ctr_req_valid, ctr_req_ready, ctr_rsp_valid;
  ctr_req_t ctr_req;
  ctr_rsp_t ctr_rsp;
  logic mac_store_valid, mac_store_ready;
  mac_store_t mac_store;
  logic sweep_req_valid, sweep_req_ready, sweep_rsp_valid;
  int_req_t sweep_req;
  int_rsp_t sweep_rsp;
  logic [NumSweepCtx-1:0] sweep_busy;
  logic [NumSweepCtx-1:0][PageIdxWidth-1:0] sweep_page;
  logic [NumSweepCtx-1:0][KeyIdWidth-1:0] sweep_key_id;
  logic [NumSweepCtx-1:0] sweep_keyed;
  logic tree_idle;

  // memory port clients
  logic data_rd_req_valid, data_rd_req_ready, data_rd_rsp_valid, data_rd_rsp_ready;
  logic data_wr_req_valid, data_wr_req_ready, data_wr_rsp_valid, data_wr_rsp_ready;
  mem_rd_req_t data_rd_req;
  mem_rd_rsp_t data_rd_rsp;
  mem_wr_req_t data_wr_req;
  mem_wr_rsp_t data_wr_rsp;
  logic meta_rd_req_valid, meta_rd_req_ready, meta_rd_rsp_valid, meta_rd_rsp_ready;
  logic meta_wr_req_valid, meta_wr_req_ready, meta_wr_rsp_valid, meta_wr_rsp_ready;
  mem_rd_req_t meta_rd_req;
  mem_rd_rsp_t meta_rd_rsp;
  mem_wr_req_t meta_wr_req;
  mem_wr_rsp_t meta_wr_rsp;
  logic reenc_rd_req_valid, reenc_rd_req_ready, reenc_rd_rsp_valid, reenc_rd_rsp_ready;
  logic reenc_wr_req_valid, reenc_wr_req_ready, reenc_wr_rsp_valid, reenc_wr_rsp_ready;
  mem_rd_req_t reenc_rd_req;
  mem_rd_rsp_t reenc_rd_rsp;
  mem_wr_req_t reenc_wr_req;
  mem_wr_rsp_t reenc_wr_rsp;

  // errors
  logic err_event_valid, err_event_ready;
  err_event_t err_event;
  logic log_pop;
  logic [$clog2(ErrLogDepth+1)-1:0] log_count;
  err_log_entry_t log_head;
  logic [15:0] log_overflow, failfast_count, retry_count;
  logic trk_retry_pass, tree_retry_pass;
  logic contain_clear_valid;
  logic [KeyIdWidth-1:0] contain_clear_id;

  // tracker side of the shared crypto, metadata and error ports
  logic trk_pad_req_valid, trk_pad_req_ready, trk_pad_rsp_valid;
  pad_req_t trk_pad_req;
  logic trk_mac_req_valid, trk_mac_req_ready, trk_mac_rsp_valid;
  mac_req_t trk_mac_req;
  logic trk_meta_rd_req_valid, trk_meta_rd_req_ready, trk_meta_rd_rsp_valid, trk_meta_rd_rsp_ready;
  logic trk_meta_wr_req_valid, trk_meta_wr_req_ready, trk_meta_wr_rsp_valid, trk_meta_wr_rsp_ready;
  mem_rd_req_t trk_meta_rd_req;
  mem_wr_req_t trk_meta_wr_req;
  logic trk_err_valid, trk_err_ready;
  err_event_t trk_err;
  logic [MajorWidth-1:0] ctr_source;

  ang_front u_front (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg),
    .s_aw_valid_i(s_axi_awvalid_i),
    .s_aw_ready_o(s_axi_awready_o),
    .s_aw_i(s_aw),
    .s_w_valid_i(s_axi_wvalid_i),
    .s_w_ready_o(s_axi_wready_o),
    .s_w_i(s_w),
    .s_b_valid_o(s_axi_bvalid_o),
    .s_b_ready_i(s_axi_bready_i),
    .s_b_o(s_b),
    .s_ar_valid_i(s_axi_arvalid_i),
    .s_ar_ready_o(s_axi_arready_o),
    .s_ar_i(s_ar),
    .s_r_valid_o(s_axi_rvalid_o),
    .s_r_ready_i(s_axi_rready_i),
    .s_r_o(s_r),
    .s_r_poison_o(s_r_poison),
    .byp_ar_valid_o(byp_ar_valid),
    .byp_ar_ready_i(byp_ar_ready),
    .byp_ar_o(byp_ar),
    .byp_aw_valid_o(byp_aw_valid),
    .byp_aw_ready_i(byp_aw_ready),
    .byp_aw_o(byp_aw),
    .byp_w_valid_o(byp_w_valid),
    .byp_w_ready_i(byp_w_ready),
    .byp_w_o(byp_w),
    .byp_r_valid_i(byp_r_valid),
    .byp_r_ready_o(byp_r_ready),
    .byp_r_i(byp_r),
    .byp_b_valid_i(byp_b_valid),
    .byp_b_ready_o(byp_b_ready),
    .byp_b_i(byp_b),
    .rd_line_valid_o(rd_line_valid),
    .rd_line_ready_i(rd_line_ready),
    .rd_line_o(rd_line),
    .wr_line_valid_o(wr_line_valid),
    .wr_line_ready_i(wr_line_ready),
    .wr_line_o(wr_line),
    .wr_beat_valid_o(wr_beat_valid),
    .wr_beat_ready_i(wr_beat_ready),
    .wr_beat_o(wr_beat),
    .prot_r_valid_i(prot_r_valid),
    .prot_r_ready_o(prot_r_ready),
    .prot_r_i(prot_r),
    .prot_b_valid_i(prot_b_valid),
    .prot_b_ready_o(prot_b_ready),
    .prot_b_i(prot_b),
    .epoch_busy_o(front_epoch_busy)
  );

  ang_tracker #(
    .EnableTree(EnableTree)
  ) u_tracker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg),
    .rd_line_valid_i(rd_line_valid),
    .rd_line_ready_o(rd_line_ready),
    .rd_line_i(rd_line),
    .wr_line_valid_i(wr_line_valid),
    .wr_line_ready_o(wr_line_ready),
    .wr_line_i(wr_line),
    .wr_beat_valid_i(wr_beat_valid),
    .wr_beat_ready_o(wr_beat_ready),
    .wr_beat_i(wr_beat),
    .prot_r_valid_o(prot_r_valid),
    .prot_r_ready_i(prot_r_ready),
    .prot_r_o(prot_r),
    .prot_b_valid_o(prot_b_valid),
    .prot_b_ready_i(prot_b_ready),
    .prot_b_o(prot_b),
    .pol_req_valid_o(pol_req_valid),
    .pol_req_ready_i(pol_req_ready),
    .pol_req_o(pol_req),
    .pol_rsp_valid_i(pol_rsp_valid),
    .pol_rsp_i(pol_rsp),
    .walk_req_valid_i(walk_req_valid),
    .walk_req_ready_o(walk_req_ready),
    .walk_req_i(walk_req),
    .walk_rsp_valid_o(walk_rsp_valid),
    .walk_rsp_o(walk_rsp),
    .cmd_req_valid_i(cmd_req_valid),
    .cmd_req_ready_o(cmd_req_ready),
    .cmd_req_i(cmd_req),
    .cmd_rsp_valid_o(cmd_rsp_valid),
    .cmd_rsp_o(cmd_rsp),
    .sweep_req_valid_i(sweep_req_valid),
    .sweep_req_ready_o(sweep_req_ready),
    .sweep_req_i(sweep_req),
    .sweep_rsp_valid_o(sweep_rsp_valid),
    .sweep_rsp_o(sweep_rsp),
    .init_hold_valid_i(init_hold_valid),
    .init_hold_page_i(init_hold_page),
    .epoch_busy_o(tracker_epoch_busy),
    .contained_i(contained),
    .keys_ready_i(keys_ready),
    .lane_issue_valid_o(lane_issue_valid),
    .lane_issue_ready_i(lane_issue_ready),
    .lane_issue_o(lane_issue),
    .lane_payload_o(lane_payload),
    .lane_result_valid_i(lane_result_valid),
    .lane_result_i(lane_result),
    .pad_req_valid_o(trk_pad_req_valid),
    .pad_req_ready_i(trk_pad_req_ready),
    .pad_req_o(trk_pad_req),
    .pad_rsp_valid_i(trk_pad_rsp_valid),
    .pad_rsp_i(pad_rsp),
    .mac_req_valid_o(trk_mac_req_valid),
    .mac_req_ready_i(trk_mac_req_ready),
    .mac_req_o(trk_mac_req),
    .mac_rsp_valid_i(trk_mac_rsp_valid),
    .mac_rsp_i(mac_rsp),
    .ctr_req_valid_o(ctr_req_valid),
    .ctr_req_ready_i(ctr_req_ready),
    .ctr_req_o(ctr_req),
    .ctr_rsp_valid_i(ctr_rsp_valid),
    .ctr_rsp_i(ctr_rsp),
    .mac_store_valid_o(mac_store_valid),
    .mac_store_ready_i(mac_store_ready),
    .mac_store_o(mac_store),
    .data_rd_req_valid_o(data_rd_req_valid),
    .data_rd_req_ready_i(data_rd_req_ready),
    .data_rd_req_o(data_rd_req),
    .data_rd_rsp_valid_i(data_rd_rsp_valid),
    .data_rd_rsp_ready_o(data_rd_rsp_ready),
    .data_rd_rsp_i(data_rd_rsp),
    .data_wr_req_valid_o(data_wr_req_valid),
    .data_wr_req_ready_i(data_wr_req_ready),
    .data_wr_req_o(data_wr_req),
    .data_wr_rsp_valid_i(data_wr_rsp_valid),
    .data_wr_rsp_ready_o(data_wr_rsp_ready),
    .data_wr_rsp_i(data_wr_rsp),
    .reenc_rd_req_valid_o(reenc_rd_req_valid),
    .reenc_rd_req_ready_i(reenc_rd_req_ready),
    .reenc_rd_req_o(reenc_rd_req),
    .reenc_rd_rsp_valid_i(reenc_rd_rsp_valid),
    .reenc_rd_rsp_ready_o(reenc_rd_rsp_ready),
    .reenc_rd_rsp_i(reenc_rd_rsp),
    .reenc_wr_req_valid_o(reenc_wr_req_valid),
    .reenc_wr_req_ready_i(reenc_wr_req_ready),
    .reenc_wr_req_o(reenc_wr_req),
    .reenc_wr_rsp_valid_i(reenc_wr_rsp_valid),
    .reenc_wr_rsp_ready_o(reenc_wr_rsp_ready),
    .reenc_wr_rsp_i(reenc_wr_rsp),
    .meta_rd_req_valid_o(trk_meta_rd_req_valid),
    .meta_rd_req_ready_i(trk_meta_rd_req_ready),
    .meta_rd_req_o(trk_meta_rd_req),
    .meta_rd_rsp_valid_i(trk_meta_rd_rsp_valid),
    .meta_rd_rsp_ready_o(trk_meta_rd_rsp_ready),
    .meta_rd_rsp_i(meta_rd_rsp),
    .meta_wr_req_valid_o(trk_meta_wr_req_valid),
    .meta_wr_req_ready_i(trk_meta_wr_req_ready),
    .meta_wr_req_o(trk_meta_wr_req),
    .meta_wr_rsp_valid_i(trk_meta_wr_rsp_valid),
    .meta_wr_rsp_ready_o(trk_meta_wr_rsp_ready),
    .meta_wr_rsp_i(meta_wr_rsp),
    .err_event_valid_o(trk_err_valid),
    .err_event_ready_i(trk_err_ready),
    .err_event_o(trk_err),
    .retry_pass_o(trk_retry_pass)
  );

  ang_aes #(
    .EnableAes256(EnableAes256)
  ) u_aes (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .key_load_valid_i(key_load_valid),
    .key_load_ready_o(key_load_ready),
    .key_load_i(key_load),
    .key_zero_valid_i(key_zero_valid),
    .key_zero_ready_o(key_zero_ready),
    .key_zero_id_i(key_zero_id),
    .integrity_key_valid_i(integrity_key_valid),
    .integrity_key_ready_o(integrity_key_ready),
    .integrity_key_i(integrity_key),
    .keys_ready_o(keys_ready),
    .hash_key_valid_o(hash_key_valid),
    .hash_key_o(hash_key),
    .lane_issue_valid_i(lane_issue_valid),
    .lane_issue_ready_o(lane_issue_ready),
    .lane_issue_i(lane_issue),
    .lane_payload_i(lane_payload),
    .lane_result_valid_o(lane_result_valid),
    .lane_result_o(lane_result),
    .pad_req_valid_i(pad_req_valid),
    .pad_req_ready_o(pad_req_ready),
    .pad_req_i(pad_req),
    .pad_rsp_valid_o(pad_rsp_valid),
    .pad_rsp_o(pad_rsp)
  );

  ang_mac u_mac (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hash_key_valid_i(hash_key_valid),
    .hash_key_i(hash_key),
    .hash_key_ready_o(hash_key_ready),
    .req_valid_i(mac_req_valid),
    .req_ready_o(mac_req_ready),
    .req_i(mac_req),
    .rsp_valid_o(mac_rsp_valid),
    .rsp_o(mac_rsp)
  );

  ang_policy #(
    .EnableTree(EnableTree),
    .EnableAes256(EnableAes256)
  ) u_policy (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg),
    .req_valid_i(pol_req_valid),
    .req_ready_o(pol_req_ready),
    .req_i(pol_req),
    .rsp_valid_o(pol_rsp_valid),
    .rsp_o(pol_rsp),
    .walk_req_valid_o(walk_req_valid),
    .walk_req_ready_i(walk_req_ready),
    .walk_req_o(walk_req),
    .walk_rsp_valid_i(walk_rsp_valid),
    .walk_rsp_i(walk_rsp),
    .inval_valid_i(inval_valid),
    .inval_ready_o(inval_ready),
    .inval_i(inval),
    .inval_done_o(inval_done),
    .key_valid_i(key_valid),
    .key_aes256_i(key_aes256),
    .key_retiring_i(key_retiring),
    .contained_i(contained)
  );

  ang_mem #(
    .SIdWidth(SIdWidth)
  ) u_mem (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg),
    .byp_ar_valid_i(byp_ar_valid),
    .byp_ar_ready_o(byp_ar_ready),
    .byp_ar_i(byp_ar),
    .byp_aw_valid_i(byp_aw_valid),
    .byp_aw_ready_o(byp_aw_ready),
    .byp_aw_i(byp_aw),
    .byp_w_valid_i(byp_w_valid),
    .byp_w_ready_o(byp_w_ready),
    .byp_w_i(byp_w),
    .byp_r_valid_o(byp_r_valid),
    .byp_r_ready_i(byp_r_ready),
    .byp_r_o(byp_r),
    .byp_b_valid_o(byp_b_valid),
    .byp_b_ready_i(byp_b_ready),
    .byp_b_o(byp_b),
    .data_rd_req_valid_i(data_rd_req_valid),
    .data_rd_req_ready_o(data_rd_req_ready),
    .data_rd_req_i(data_rd_req),
    .data_rd_rsp_valid_o(data_rd_rsp_valid),
    .data_rd_rsp_ready_i(data_rd_rsp_ready),
    .data_rd_rsp_o(data_rd_rsp),
    .data_wr_req_valid_i(data_wr_req_valid),
    .data_wr_req_ready_o(data_wr_req_ready),
    .data_wr_req_i(data_wr_req),
    .data_wr_rsp_valid_o(data_wr_rsp_valid),
    .data_wr_rsp_ready_i(data_wr_rsp_ready),
    .data_wr_rsp_o(data_wr_rsp),
    .meta_rd_req_valid_i(meta_rd_req_valid),
    .meta_rd_req_ready_o(meta_rd_req_ready),
    .meta_rd_req_i(meta_rd_req),
    .meta_rd_rsp_valid_o(meta_rd_rsp_valid),
    .meta_rd_rsp_ready_i(meta_rd_rsp_ready),
    .meta_rd_rsp_o(meta_rd_rsp),
    .meta_wr_req_valid_i(meta_wr_req_valid),
    .meta_wr_req_ready_o(meta_wr_req_ready),
    .meta_wr_req_i(meta_wr_req),
    .meta_wr_rsp_valid_o(meta_wr_rsp_valid),
    .meta_wr_rsp_ready_i(meta_wr_rsp_ready),
    .meta_wr_rsp_o(meta_wr_rsp),
    .reenc_rd_req_valid_i(reenc_rd_req_valid),
    .reenc_rd_req_ready_o(reenc_rd_req_ready),
    .reenc_rd_req_i(reenc_rd_req),
    .reenc_rd_rsp_valid_o(reenc_rd_rsp_valid),
    .reenc_rd_rsp_ready_i(reenc_rd_rsp_ready),
    .reenc_rd_rsp_o(reenc_rd_rsp),
    .reenc_wr_req_valid_i(reenc_wr_req_valid),
    .reenc_wr_req_ready_o(reenc_wr_req_ready),
    .reenc_wr_req_i(reenc_wr_req),
    .reenc_wr_rsp_valid_o(reenc_wr_rsp_valid),
    .reenc_wr_rsp_ready_i(reenc_wr_rsp_ready),
    .reenc_wr_rsp_o(reenc_wr_rsp),
    .m_aw_valid_o(m_axi_awvalid_o),
    .m_aw_ready_i(m_axi_awready_i),
    .m_aw_o(m_aw),
    .m_w_valid_o(m_axi_wvalid_o),
    .m_w_ready_i(m_axi_wready_i),
    .m_w_o(m_w),
    .m_b_valid_i(m_axi_bvalid_i),
    .m_b_ready_o(m_axi_bready_o),
    .m_b_i(m_b),
    .m_ar_valid_o(m_axi_arvalid_o),
    .m_ar_ready_i(m_axi_arready_i),
    .m_ar_o(m_ar),
    .m_r_valid_i(m_axi_rvalid_i),
    .m_r_ready_o(m_axi_rready_o),
    .m_r_i(m_r)
  );

  ang_err u_err (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .event_valid_i(err_event_valid),
    .event_ready_o(err_event_ready),
    .event_i(err_event),
    .contained_o(contained),
    .contain_clear_valid_i(contain_clear_valid),
    .contain_clear_id_i(contain_clear_id),
    .log_count_o(log_count),
    .log_head_o(log_head),
    .log_pop_i(log_pop),
    .log_overflow_o(log_overflow),
    .failfast_count_o(failfast_count),
    .retry_pass_i({tree_retry_pass, trk_retry_pass}),
    .retry_count_o(retry_count)
  );

  ang_regs #(
    .EnableTree(EnableTree),
    .EnableAes256(EnableAes256),
    .SIdWidth(SIdWidth),
    .McacheKiB(McacheKiB)
  ) u_regs (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .psel_i(apb_psel_i),
    .penable_i(apb_penable_i),
    .pwrite_i(apb_pwrite_i),
    .paddr_i(apb_paddr_i),
    .pwdata_i(apb_pwdata_i),
    .pstrb_i(apb_pstrb_i),
    .pprot_i(apb_pprot_i),
    .prdata_o(apb_prdata_o),
    .pready_o(apb_pready_o),
    .pslverr_o(apb_pslverr_o),
    .cfg_o(cfg),
    .key_load_valid_o(key_load_valid),
    .key_load_ready_i(key_load_ready),
    .key_load_o(key_load),
    .key_zero_valid_o(key_zero_valid),
    .key_zero_ready_i(key_zero_ready),
    .key_zero_id_o(key_zero_id),
    .integrity_key_valid_o(integrity_key_valid),
    .integrity_key_ready_i(integrity_key_ready),
    .integrity_key_o(integrity_key),
    .keys_ready_i(keys_ready),
    .hash_key_ready_i(hash_key_ready),
    .key_valid_o(key_valid),
    .key_aes256_o(key_aes256),
    .key_retiring_o(key_retiring),
    .cmd_req_valid_o(cmd_req_valid),
    .cmd_req_ready_i(cmd_req_ready),
    .cmd_req_o(cmd_req),
    .cmd_rsp_valid_i(cmd_rsp_valid),
    .cmd_rsp_i(cmd_rsp),
    .inval_valid_o(inval_valid),
    .inval_ready_i(inval_ready),
    .inval_o(inval),
    .inval_done_i(inval_done),
    .init_hold_valid_o(init_hold_valid),
    .init_hold_page_o(init_hold_page),
    .epoch_busy_i(epoch_busy),
    .sweep_busy_i(sweep_busy),
    .sweep_page_i(sweep_page),
    .sweep_key_id_i(sweep_key_id),
    .sweep_keyed_i(sweep_keyed),
    .tree_idle_i(tree_idle),
    .contained_i(contained),
    .contain_clear_valid_o(contain_clear_valid),
    .contain_clear_id_o(contain_clear_id),
    .log_count_i(log_count),
    .log_head_i(log_head),
    .log_pop_o(log_pop),
    .log_overflow_i(log_overflow),
    .failfast_count_i(failfast_count),
    .retry_count_i(retry_count),
    .ctr_source_i(ctr_source),
    .irq_o(irq_o)
  );

  // a fence waits for requests still in the front as well as in the tracker
  assign epoch_busy = front_epoch_busy | tracker_epoch_busy;

  if (EnableTree) begin : gen_tree
    logic tree_pad_req_valid, tree_pad_req_ready, tree_pad_rsp_valid;
    pad_req_t tree_pad_req;
    logic tree_mac_req_valid, tree_mac_req_ready, tree_mac_rsp_valid;
    mac_req_t tree_mac_req;
    logic sweep_start_valid, sweep_start_ready, sweep_done_valid;
    sweep_start_t sweep_start;
    logic [SweepCtxWidth-1:0] sweep_done_ctx;
    sweep_swept_t sweep_swept;
    logic tree_err_valid, tree_err_ready, tree_unit_idle;
    err_event_t tree_err;
    logic [1:0] err_grant;
    logic err_grant_idx, err_grant_valid;

    ang_crypto_share u_share (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .trk_pad_req_valid_i(trk_pad_req_valid),
      .trk_pad_req_ready_o(trk_pad_req_ready),
      .trk_pad_req_i(trk_pad_req),
      .trk_pad_rsp_valid_o(trk_pad_rsp_valid),
      .trk_mac_req_valid_i(trk_mac_req_valid),
      .trk_mac_req_ready_o(trk_mac_req_ready),
      .trk_mac_req_i(trk_mac_req),
      .trk_mac_rsp_valid_o(trk_mac_rsp_valid),
      .tree_pad_req_valid_i(tree_pad_req_valid),
      .tree_pad_req_ready_o(tree_pad_req_ready),
      .tree_pad_req_i(tree_pad_req),
      .tree_pad_rsp_valid_o(tree_pad_rsp_valid),
      .tree_mac_req_valid_i(tree_mac_req_valid),
      .tree_mac_req_ready_o(tree_mac_req_ready),
      .tree_mac_req_i(tree_mac_req),
      .tree_mac_rsp_valid_o(tree_mac_rsp_valid),
      .pad_req_valid_o(pad_req_valid),
      .pad_req_ready_i(pad_req_ready),
      .pad_req_o(pad_req),
      .pad_rsp_valid_i(pad_rsp_valid),
      .mac_req_valid_o(mac_req_valid),
      .mac_req_ready_i(mac_req_ready),
      .mac_req_o(mac_req),
      .mac_rsp_valid_i(mac_rsp_valid)
    );

    ang_tree #(
      .McacheKiB(McacheKiB)
    ) u_tree (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .ctr_req_valid_i(ctr_req_valid),
      .ctr_req_ready_o(ctr_req_ready),
      .ctr_req_i(ctr_req),
      .ctr_rsp_valid_o(ctr_rsp_valid),
      .ctr_rsp_o(ctr_rsp),
      .mac_store_valid_i(mac_store_valid),
      .mac_store_ready_o(mac_store_ready),
      .mac_store_i(mac_store),
      .sweep_start_valid_o(sweep_start_valid),
      .sweep_start_ready_i(sweep_start_ready),
      .sweep_start_o(sweep_start),
      .sweep_done_valid_i(sweep_done_valid),
      .sweep_done_ctx_i(sweep_done_ctx),
      .pad_req_valid_o(tree_pad_req_valid),
      .pad_req_ready_i(tree_pad_req_ready),
      .pad_req_o(tree_pad_req),
      .pad_rsp_valid_i(tree_pad_rsp_valid),
      .pad_rsp_i(pad_rsp),
      .mac_req_valid_o(tree_mac_req_valid),
      .mac_req_ready_i(tree_mac_req_ready),
      .mac_req_o(tree_mac_req),
      .mac_rsp_valid_i(tree_mac_rsp_valid),
      .mac_rsp_i(mac_rsp),
      .meta_rd_req_valid_o(meta_rd_req_valid),
      .meta_rd_req_ready_i(meta_rd_req_ready),
      .meta_rd_req_o(meta_rd_req),
      .meta_rd_rsp_valid_i(meta_rd_rsp_valid),
      .meta_rd_rsp_ready_o(meta_rd_rsp_ready),
      .meta_rd_rsp_i(meta_rd_rsp),
      .meta_wr_req_valid_o(meta_wr_req_valid),
      .meta_wr_req_ready_i(meta_wr_req_ready),
      .meta_wr_req_o(meta_wr_req),
      .meta_wr_rsp_valid_i(meta_wr_rsp_valid),
      .meta_wr_rsp_ready_o(meta_wr_rsp_ready),
      .meta_wr_rsp_i(meta_wr_rsp),
      .err_event_valid_o(tree_err_valid),
      .err_event_ready_i(tree_err_ready),
      .err_event_o(tree_err),
      .sweep_swept_o(sweep_swept),
      .sweep_busy_o(sweep_busy),
      .sweep_page_o(sweep_page),
      .sweep_key_id_o(sweep_key_id),
      .sweep_keyed_o(sweep_keyed),
      .retry_pass_o(tree_retry_pass),
      .ctr_source_o(ctr_source),
      .idle_o(tree_unit_idle)
    );

    logic reenc_idle;

    ang_reenc u_reenc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .sweep_start_valid_i(sweep_start_valid),
      .sweep_start_ready_o(sweep_start_ready),
      .sweep_start_i(sweep_start),
      .sweep_swept_i(sweep_swept),
      .sweep_done_valid_o(sweep_done_valid),
      .sweep_done_ctx_o(sweep_done_ctx),
      .sweep_req_valid_o(sweep_req_valid),
      .sweep_req_ready_i(sweep_req_ready),
      .sweep_req_o(sweep_req),
      .sweep_rsp_valid_i(sweep_rsp_valid),
      .sweep_rsp_i(sweep_rsp),
      .idle_o(reenc_idle)
    );

    // the tracker keeps its mac-line ports idle in this build
    assign trk_meta_rd_req_ready = 1'b0;
    assign trk_meta_rd_rsp_valid = 1'b0;
    assign trk_meta_wr_req_ready = 1'b0;
    assign trk_meta_wr_rsp_valid = 1'b0;

    // error events, the log takes one a cycle
    ang_rr_arb #(
      .Num(2)
    ) u_err_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i({tree_err_valid, trk_err_valid}),
      .accept_i(err_event_ready),
      .grant_o(err_grant),
      .grant_idx_o(err_grant_idx),
      .grant_valid_o(err_grant_valid)
    );

    assign err_event_valid = err_grant_valid;
    assign err_event = err_grant_idx ? tree_err : trk_err;
    assign trk_err_ready = err_grant[0] && err_event_ready;
    assign tree_err_ready = err_grant[1] && err_event_ready;

    logic unused_tree;
    assign tree_idle = tree_unit_idle && reenc_idle;

    assign unused_tree = ^{trk_meta_rd_req_valid, trk_meta_rd_req,
                           trk_meta_rd_rsp_ready, trk_meta_wr_req_valid, trk_meta_wr_req,
                           trk_meta_wr_rsp_ready};

    `ANG_ASSERT(top_tracker_meta_idle, !trk_meta_rd_req_valid && !trk_meta_wr_req_valid)
  end else begin : gen_no_tree
    assign pad_req_valid = trk_pad_req_valid;
    assign pad_req = trk_pad_req;
    assign trk_pad_req_ready = pad_req_ready;
    assign trk_pad_rsp_valid = pad_rsp_valid;
    assign mac_req_valid = trk_mac_req_valid;
    assign mac_req = trk_mac_req;
    assign trk_mac_req_ready = mac_req_ready;
    assign trk_mac_rsp_valid = mac_rsp_valid;

    assign meta_rd_req_valid = trk_meta_rd_req_valid;
    assign meta_rd_req = trk_meta_rd_req;
    assign trk_meta_rd_req_ready = meta_rd_req_ready;
    assign trk_meta_rd_rsp_valid = meta_rd_rsp_valid;
    assign meta_rd_rsp_ready = trk_meta_rd_rsp_ready;
    assign meta_wr_req_valid = trk_meta_wr_req_valid;
    assign meta_wr_req = trk_meta_wr_req;
    assign trk_meta_wr_req_ready = meta_wr_req_ready;
    assign trk_meta_wr_rsp_valid = meta_wr_rsp_valid;
    assign meta_wr_rsp_ready = trk_meta_wr_rsp_ready;

    assign err_event_valid = trk_err_valid;
    assign err_event = trk_err;
    assign trk_err_ready = err_event_ready;

    // counter operations and sweeps exist only with the tree
    assign tree_retry_pass = 1'b0;
    assign ctr_source = MajorWidth'(1);
    assign ctr_req_ready = 1'b0;
    assign ctr_rsp_valid = 1'b0;
    assign ctr_rsp = '0;
    assign mac_store_ready = 1'b0;
    assign sweep_req_valid = 1'b0;
    assign sweep_req = '0;
    assign sweep_busy = '0;
    assign sweep_page = '0;
    assign sweep_key_id = '0;
    assign sweep_keyed = '0;
    assign tree_idle = 1'b1;

    logic unused_tree;
    assign unused_tree = ^{ctr_req_valid, ctr_req, mac_store_valid, mac_store, sweep_req_ready,
                           sweep_rsp_valid, sweep_rsp};
  end

endmodule
