`include "ang_assert.svh"

module ang_mem
  import ang_pkg::*;
#(
  parameter int unsigned SIdWidth = 8,
  parameter int unsigned RDepth   = 2,
  parameter int unsigned BDepth   = 4
) (
  input logic clk_i,
  input logic rst_ni,
  // only meta_cap is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // bypass traffic from the front
  input  logic    byp_ar_valid_i,
  output logic    byp_ar_ready_o,
  input  axi_ax_t byp_ar_i,
  input  logic    byp_aw_valid_i,
  output logic    byp_aw_ready_o,
  input  axi_ax_t byp_aw_i,
  input  logic    byp_w_valid_i,
  output logic    byp_w_ready_o,
  input  axi_w_t  byp_w_i,
  output logic    byp_r_valid_o,
  input  logic    byp_r_ready_i,
  output axi_r_t  byp_r_o,
  output logic    byp_b_valid_o,
  input  logic    byp_b_ready_i,
  output axi_b_t  byp_b_o,

  // data lines from the tracker
  input  logic        data_rd_req_valid_i,
  output logic        data_rd_req_ready_o,
  input  mem_rd_req_t data_rd_req_i,
  output logic        data_rd_rsp_valid_o,
  input  logic        data_rd_rsp_ready_i,
  output mem_rd_rsp_t data_rd_rsp_o,
  input  logic        data_wr_req_valid_i,
  output logic        data_wr_req_ready_o,
  input  mem_wr_req_t data_wr_req_i,
  output logic        data_wr_rsp_valid_o,
  input  logic        data_wr_rsp_ready_i,
  output mem_wr_rsp_t data_wr_rsp_o,

  // metadata lines
  input  logic        meta_rd_req_valid_i,
  output logic        meta_rd_req_ready_o,
  input  mem_rd_req_t meta_rd_req_i,
  output logic        meta_rd_rsp_valid_o,
  input  logic        meta_rd_rsp_ready_i,
  output mem_rd_rsp_t meta_rd_rsp_o,
  input  logic        meta_wr_req_valid_i,
  output logic        meta_wr_req_ready_o,
  input  mem_wr_req_t meta_wr_req_i,
  output logic        meta_wr_rsp_valid_o,
  input  logic        meta_wr_rsp_ready_i,
  output mem_wr_rsp_t meta_wr_rsp_o,

  // re-encryption lines
  input  logic        reenc_rd_req_valid_i,
  output logic        reenc_rd_req_ready_o,
  input  mem_rd_req_t reenc_rd_req_i,
  output logic        reenc_rd_rsp_valid_o,
  input  logic        reenc_rd_rsp_ready_i,
  output mem_rd_rsp_t reenc_rd_rsp_o,
  input  logic        reenc_wr_req_valid_i,
  output logic        reenc_wr_req_ready_o,
  input  mem_wr_req_t reenc_wr_req_i,
  output logic        reenc_wr_rsp_valid_o,
  input  logic        reenc_wr_rsp_ready_i,
  output mem_wr_rsp_t reenc_wr_rsp_o,

  // manager port
  output logic     m_aw_valid_o,
  input  logic     m_aw_ready_i,
  output maxi_ax_t m_aw_o,
  output logic     m_w_valid_o,
  input  logic     m_w_ready_i,
  output axi_w_t   m_w_o,
  input  logic     m_b_valid_i,
  output logic     m_b_ready_o,
  input  maxi_b_t  m_b_i,
  output logic     m_ar_valid_o,
  input  logic     m_ar_ready_i,
  output maxi_ax_t m_ar_o,
  input  logic     m_r_valid_i,
  output logic     m_r_ready_o,
  input  maxi_r_t  m_r_i
);

  localparam int unsigned NumClasses = 4;
  localparam int unsigned FirstEngine = 1;
  localparam int unsigned NumEngines = NumClasses - FirstEngine;
  localparam int unsigned ClassWidth = $bits(mem_class_e);
  localparam int unsigned PoolIdxWidth = $clog2(NumMemWriteIds);
  localparam logic [AxiSizeWidth-1:0] LineSize = AxiSizeWidth'(LineOffsetWidth);

  // normal non-cacheable bufferable
  localparam logic [AxiCacheWidth-1:0] EngineCache = 4'b0011;
  localparam logic [AxiProtWidth-1:0] EngineProt = 3'b000;

  `ANG_ASSERT_INIT(
    mem_id_widths,
    SIdWidth >= EngineTagWidth && SIdWidth >= PoolIdxWidth && SIdWidth + ClassWidth <= MIdMaxWidth)

  function automatic logic [MIdMaxWidth-1:0] mem_id(input mem_class_e cls,
                                                    input logic [SIdWidth-1:0] id);
    return MIdMaxWidth'({cls, id});
  endfunction

  function automatic maxi_ax_t bypass_ax(input axi_ax_t ax);
    maxi_ax_t result;
    result.id = mem_id(ClassBypass, ax.id[SIdWidth-1:0]);
    result.addr = ax.addr;
    result.len = ax.len;
    result.size = ax.size;
    result.burst = ax.burst;
    result.lock = ax.lock;
    result.cache = ax.cache;
    result.prot = ax.prot;
    result.qos = ax.qos;
    return result;
  endfunction

  function automatic maxi_ax_t line_ax(input mem_class_e cls, input logic [SIdWidth-1:0] id,
                                       input logic [LineIdxWidth-1:0] line);
    maxi_ax_t result;
    result.id = mem_id(cls, id);
    result.addr = line_addr(line);
    result.len = '0;
    result.size = LineSize;
    result.burst = BurstIncr;
    result.lock = 1'b0;
    result.cache = EngineCache;
    result.prot = EngineProt;
    result.qos = '0;
    return result;
  endfunction

  function automatic logic error_resp(input axi_resp_e resp);
    return (resp == RespSlvErr) || (resp == RespDecErr);
  endfunction

  // engine channels by class
  logic [NumClasses-1:FirstEngine] rd_req_valid, rd_req_ready;
  logic [NumClasses-1:FirstEngine] rd_rsp_valid, rd_rsp_ready;
  logic [NumClasses-1:FirstEngine] wr_req_valid, wr_req_ready;
  logic [NumClasses-1:FirstEngine] wr_rsp_valid, wr_rsp_ready;
  mem_rd_req_t [NumClasses-1:FirstEngine] rd_req;
  mem_rd_rsp_t [NumClasses-1:FirstEngine] rd_rsp;
  mem_wr_req_t [NumClasses-1:FirstEngine] wr_req;
  mem_wr_rsp_t [NumClasses-1:FirstEngine] wr_rsp;

  assign rd_req_valid[ClassData] = data_rd_req_valid_i;
  assign rd_req_valid[ClassMeta] = meta_rd_req_valid_i;
  assign rd_req_valid[ClassReenc] = reenc_rd_req_valid_i;
  assign rd_req[ClassData] = data_rd_req_i;
  assign rd_req[ClassMeta] = meta_rd_req_i;
  assign rd_req[ClassReenc] = reenc_rd_req_i;
  assign data_rd_req_ready_o = rd_req_ready[ClassData];
  assign meta_rd_req_ready_o = rd_req_ready[ClassMeta];
  assign reenc_rd_req_ready_o = rd_req_ready[ClassReenc];

  assign data_rd_rsp_valid_o = rd_rsp_valid[ClassData];
  assign meta_rd_rsp_valid_o = rd_rsp_valid[ClassMeta];
  assign reenc_rd_rsp_valid_o = rd_rsp_valid[ClassReenc];
  assign data_rd_rsp_o = rd_rsp[ClassData];
  assign meta_rd_rsp_o = rd_rsp[ClassMeta];
  assign reenc_rd_rsp_o = rd_rsp[ClassReenc];
  assign rd_rsp_ready[ClassData] = data_rd_rsp_ready_i;
  assign rd_rsp_ready[ClassMeta] = meta_rd_rsp_ready_i;
  assign rd_rsp_ready[ClassReenc] = reenc_rd_rsp_ready_i;

  assign wr_req_valid[ClassData] = data_wr_req_valid_i;
  assign wr_req_valid[ClassMeta] = meta_wr_req_valid_i;
  assign wr_req_valid[ClassReenc] = reenc_wr_req_valid_i;
  assign wr_req[ClassData] = data_wr_req_i;
  assign wr_req[ClassMeta] = meta_wr_req_i;
  assign wr_req[ClassReenc] = reenc_wr_req_i;
  assign data_wr_req_ready_o = wr_req_ready[ClassData];
  assign meta_wr_req_ready_o = wr_req_ready[ClassMeta];
  assign reenc_wr_req_ready_o = wr_req_ready[ClassReenc];

  assign data_wr_rsp_valid_o = wr_rsp_valid[ClassData];
  assign meta_wr_rsp_valid_o = wr_rsp_valid[ClassMeta];
  assign reenc_wr_rsp_valid_o = wr_rsp_valid[ClassReenc];
  assign data_wr_rsp_o = wr_rsp[ClassData];
  assign meta_wr_rsp_o = wr_rsp[ClassMeta];
  assign reenc_wr_rsp_o = wr_rsp[ClassReenc];
  assign wr_rsp_ready[ClassData] = data_wr_rsp_ready_i;
  assign wr_rsp_ready[ClassMeta] = meta_wr_rsp_ready_i;
  assign wr_rsp_ready[ClassReenc] = reenc_wr_rsp_ready_i;

  // read address arbitration
  logic [NumClasses-1:0] ar_request, ar_grant;
  maxi_ax_t [NumClasses-1:0] ar_candidate;
  maxi_ax_t ar_selected;
  logic ar_slot_ready, ar_push, ar_skid_ready;

  assign ar_request = {rd_req_valid, byp_ar_valid_i};
  assign ar_candidate[ClassBypass] = bypass_ax(byp_ar_i);
  for (genvar c = FirstEngine; c < NumClasses; c++) begin : gen_ar_candidate
    assign ar_candidate[c] = line_ax(mem_class_e'(c), SIdWidth'(rd_req[c].tag), rd_req[c].line);
  end

  ang_mem_arb u_ar_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .meta_cap_i(cfg_i.meta_cap),
    .request_i(ar_request),
    .accept_i(ar_slot_ready),
    .grant_o(ar_grant)
  );

  always_comb begin
    ar_selected = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (ar_grant[c]) ar_selected = ar_selected | ar_candidate[c];
    end
  end

  // readies stay low in reset because the output slices are ready from reset
  assign ar_slot_ready = rst_ni && ar_skid_ready;
  assign ar_push = ar_slot_ready && (ar_grant != '0);
  assign byp_ar_ready_o = ar_slot_ready && ar_grant[ClassBypass];
  assign rd_req_ready = ar_grant[NumClasses-1:FirstEngine] & {NumEngines{ar_slot_ready}};

  // a read leaves in the cycle it is chosen while the slice is empty, which
  // keeps the protected read inside its two-cycle request budget
  ang_mem_ar_slice #(
    .Width($bits(maxi_ax_t))
  ) u_ar_slice (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(ar_push),
    .in_ready_o(ar_skid_ready),
    .in_data_i(ar_selected),
    .out_valid_o(m_ar_valid_o),
    .out_ready_i(m_ar_ready_i),
    .out_data_o(m_ar_o)
  );

  // write address and data arbitration
  logic [NumClasses-1:0] aw_request, aw_grant;
  maxi_ax_t [NumClasses-1:0] aw_candidate;
  axi_w_t [NumClasses-1:0] w_candidate;
  maxi_ax_t aw_selected;
  axi_w_t w_selected, w_push_data;
  logic [EngineTagWidth-1:0] alloc_tag;
  logic aw_slot_ready, aw_push, aw_skid_ready, w_skid_ready, w_push;
  logic burst_open_d, burst_open_q, burst_beat, burst_slot_ready;
  logic [AxiLenWidth-1:0] burst_left_d, burst_left_q;
  logic pool_head_valid, pool_alloc, pool_free;
  logic [PoolIdxWidth-1:0] pool_head;
  logic [EngineTagWidth-1:0] pool_free_tag;

  // a bypass write is offered only with its first beat, and no write is
  // offered while a bypass burst still owes beats, so aw and w order agree
  assign aw_request[ClassBypass] = byp_aw_valid_i && byp_w_valid_i && !burst_open_q;
  assign aw_request[NumClasses-1:FirstEngine] =
      wr_req_valid & {NumEngines{pool_head_valid && !burst_open_q}};

  assign aw_candidate[ClassBypass] = bypass_ax(byp_aw_i);
  assign w_candidate[ClassBypass] = '{
      data: byp_w_i.data,
      strb: byp_w_i.strb,
      last: (byp_aw_i.len == '0)
    };
  for (genvar c = FirstEngine; c < NumClasses; c++) begin : gen_aw_candidate
    assign aw_candidate[c] = line_ax(mem_class_e'(c), SIdWidth'(pool_head), wr_req[c].line);
    assign w_candidate[c] = '{data: wr_req[c].data, strb: wr_req[c].strb, last: 1'b1};
  end

  ang_mem_arb u_aw_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .meta_cap_i(cfg_i.meta_cap),
    .request_i(aw_request),
    .accept_i(aw_slot_ready),
    .grant_o(aw_grant)
  );

  always_comb begin
    aw_selected = '0;
    w_selected = '0;
    alloc_tag = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (aw_grant[c]) begin
        aw_selected = aw_selected | aw_candidate[c];
        w_selected = w_selected | w_candidate[c];
      end
    end
    for (int unsigned c = FirstEngine; c < NumClasses; c++) begin
      if (aw_grant[c]) alloc_tag = alloc_tag | wr_req[c].tag;
    end
  end

  assign aw_slot_ready = rst_ni && aw_skid_ready && w_skid_ready;
  assign aw_push = aw_slot_ready && (aw_grant != '0);
  assign pool_alloc = aw_push && !aw_grant[ClassBypass];
  assign byp_aw_ready_o = aw_slot_ready && aw_grant[ClassBypass];
  assign wr_req_ready = aw_grant[NumClasses-1:FirstEngine] & {NumEngines{aw_slot_ready}};

  // bypass burst beats after the first
  assign burst_slot_ready = rst_ni && burst_open_q && w_skid_ready;
  assign burst_beat = burst_slot_ready && byp_w_valid_i;
  assign byp_w_ready_o = byp_aw_ready_o || burst_slot_ready;

  always_comb begin
    burst_open_d = burst_open_q;
    burst_left_d = burst_left_q;
    if (byp_aw_ready_o && byp_aw_valid_i && byp_aw_i.len != '0) begin
      burst_open_d = 1'b1;
      burst_left_d = byp_aw_i.len;
    end else if (burst_beat) begin
      burst_left_d = burst_left_q - 1'b1;
      if (burst_left_q == AxiLenWidth'(1)) burst_open_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q <= 1'b0;
      burst_left_q <= '0;
    end else begin
      burst_open_q <= burst_open_d;
      burst_left_q <= burst_left_d;
    end
  end

  // wlast follows the burst length, so the manager port stays legal even if
  // the initiator's wlast is misplaced
  assign w_push = aw_push || burst_beat;
  assign w_push_data = burst_open_q ?
    '{data: byp_w_i.data, strb: byp_w_i.strb, last: (burst_left_q == AxiLenWidth'(1))}
    : w_selected;

  ang_skid #(
    .Width($bits(maxi_ax_t))
  ) u_aw_slice (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(aw_push),
    .in_ready_o(aw_skid_ready),
    .in_data_i(aw_selected),
    .out_valid_o(m_aw_valid_o),
    .out_ready_i(m_aw_ready_i),
    .out_data_o(m_aw_o)
  );

  ang_skid #(
    .Width($bits(axi_w_t))
  ) u_w_slice (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(w_push),
    .in_ready_o(w_skid_ready),
    .in_data_i(w_push_data),
    .out_valid_o(m_w_valid_o),
    .out_ready_i(m_w_ready_i),
    .out_data_o(m_w_o)
  );

  // manager port responses
  // r beats and b responses are registered before routing or id release, so
  // no port pin reaches another unit in the cycle it arrives
  logic r_port_valid_q, b_port_valid_q, r_port_take, b_port_take;
  logic [MIdMaxWidth-1:0] r_port_id_q;
  axi_resp_e r_port_resp_q;
  logic r_port_last_q;
  logic [DataWidth-1:0] r_port_data_q;
  maxi_r_t r_port;
  maxi_b_t b_port_q;

  assign r_port_take = m_r_valid_i && m_r_ready_o;
  assign b_port_take = m_b_valid_i && m_b_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_port_valid_q <= 1'b0;
      b_port_valid_q <= 1'b0;
      r_port_id_q <= '0;
      r_port_resp_q <= RespOkay;
      r_port_last_q <= 1'b0;
      b_port_q <= '0;
    end else begin
      r_port_valid_q <= r_port_take;
      b_port_valid_q <= b_port_take;
      if (r_port_take) begin
        r_port_id_q   <= m_r_i.id;
        r_port_resp_q <= m_r_i.resp;
        r_port_last_q <= m_r_i.last;
      end
      if (b_port_take) b_port_q <= m_b_i;
    end
  end

  // read data is left unreset
  always_ff @(posedge clk_i) begin
    if (r_port_take) r_port_data_q <= m_r_i.data;
  end

  assign r_port = '{
      id: r_port_id_q,
      data: r_port_data_q,
      resp: r_port_resp_q,
      last: r_port_last_q
    };

  // engine write ids
  ang_mem_id_pool u_id_pool (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .head_valid_o(pool_head_valid),
    .head_o(pool_head),
    .alloc_i(pool_alloc),
    .alloc_tag_i(alloc_tag),
    .free_i(pool_free),
    .free_idx_i(b_port_q.id[PoolIdxWidth-1:0]),
    .free_tag_o(pool_free_tag)
  );

  // read responses
  mem_class_e r_class;
  logic [NumClasses-1:0] r_room, r_spare, r_route;
  logic r_take;
  axi_r_t byp_r_in;
  mem_rd_rsp_t engine_r_in;

  assign r_class = mem_class_e'(r_port.id[SIdWidth+:ClassWidth]);
  assign r_take = r_port_valid_q;
  assign r_route = {NumClasses{r_take}} & (NumClasses'(1) << r_class);

  // a beat is taken only while every class queue has room for the registered
  // beat and one more, so m_r_ready_o depends on no input. a client that stops
  // taking responses stops the whole channel once its queue is full, as the
  // memory returns one stream of beats.
  assign m_r_ready_o = rst_ni && (&(r_spare | (r_room & ~r_route)));

  assign byp_r_in = '{
      id: SIdMaxWidth'(r_port.id[SIdWidth-1:0]),
      data: r_port.data,
      resp: r_port.resp,
      last: r_port.last
    };
  assign engine_r_in = '{
      tag: r_port.id[EngineTagWidth-1:0],
      data: r_port.data,
      err: error_resp(r_port.resp)
    };

  // the queues fall through behind the port register, so the tracker looks a
  // beat up in the cycle after it arrives
  ang_mem_rsp_queue #(
    .Width($bits(axi_r_t)),
    .Depth(RDepth),
    .FallThrough(1'b1)
  ) u_byp_r_queue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .room_o(r_room[ClassBypass]),
    .spare_o(r_spare[ClassBypass]),
    .in_valid_i(r_route[ClassBypass]),
    .in_data_i(byp_r_in),
    .out_valid_o(byp_r_valid_o),
    .out_ready_i(byp_r_ready_i),
    .out_data_o(byp_r_o)
  );

  for (genvar c = FirstEngine; c < NumClasses; c++) begin : gen_r_queue
    ang_mem_rsp_queue #(
      .Width($bits(mem_rd_rsp_t)),
      .Depth(RDepth),
      .FallThrough(1'b1)
    ) u_r_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .room_o(r_room[c]),
      .spare_o(r_spare[c]),
      .in_valid_i(r_route[c]),
      .in_data_i(engine_r_in),
      .out_valid_o(rd_rsp_valid[c]),
      .out_ready_i(rd_rsp_ready[c]),
      .out_data_o(rd_rsp[c])
    );
  end

  // write responses
  mem_class_e b_class;
  logic [NumClasses-1:0] b_room, b_spare, b_route;
  logic b_take;
  axi_b_t byp_b_in;
  mem_wr_rsp_t engine_b_in;

  assign b_class = mem_class_e'(b_port_q.id[SIdWidth+:ClassWidth]);
  assign b_take = b_port_valid_q;
  assign b_route = {NumClasses{b_take}} & (NumClasses'(1) << b_class);

  // same room rule as the read responses
  assign m_b_ready_o = rst_ni && (&(b_spare | (b_room & ~b_route)));
  assign pool_free = b_take && (b_class != ClassBypass);

  assign byp_b_in = '{id: SIdMaxWidth'(b_port_q.id[SIdWidth-1:0]), resp: b_port_q.resp};
  assign engine_b_in = '{tag: pool_free_tag, err: error_resp(b_port_q.resp)};

  ang_mem_rsp_queue #(
    .Width($bits(axi_b_t)),
    .Depth(BDepth),
    .FallThrough(1'b0)
  ) u_byp_b_queue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .room_o(b_room[ClassBypass]),
    .spare_o(b_spare[ClassBypass]),
    .in_valid_i(b_route[ClassBypass]),
    .in_data_i(byp_b_in),
    .out_valid_o(byp_b_valid_o),
    .out_ready_i(byp_b_ready_i),
    .out_data_o(byp_b_o)
  );

  for (genvar c = FirstEngine; c < NumClasses; c++) begin : gen_b_queue
    ang_mem_rsp_queue #(
      .Width($bits(mem_wr_rsp_t)),
      .Depth(BDepth),
      .FallThrough(1'b0)
    ) u_b_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .room_o(b_room[c]),
      .spare_o(b_spare[c]),
      .in_valid_i(b_route[c]),
      .in_data_i(engine_b_in),
      .out_valid_o(wr_rsp_valid[c]),
      .out_ready_i(wr_rsp_ready[c]),
      .out_data_o(wr_rsp[c])
    );
  end

  // manager port handshakes
  `ANG_ASSERT_HANDSHAKE(m_ar_handshake, m_ar_valid_o, m_ar_ready_i, m_ar_o)
  `ANG_ASSERT_HANDSHAKE(m_aw_handshake, m_aw_valid_o, m_aw_ready_i, m_aw_o)
  `ANG_ASSERT_HANDSHAKE(m_w_handshake, m_w_valid_o, m_w_ready_i, m_w_o)
  `ANG_ASSERT_KNOWN(m_r_valid_known, m_r_valid_i)
  `ANG_ASSERT_KNOWN(m_b_valid_known, m_b_valid_i)
  `ANG_ASSERT_KNOWN(m_r_id_known, m_r_valid_i ? m_r_i.id : '0)
  `ANG_ASSERT_KNOWN(m_b_id_known, m_b_valid_i ? m_b_i.id : '0)
  `ANG_ASSERT_KNOWN(m_ar_known, m_ar_valid_o ? m_ar_o : '0)
  `ANG_ASSERT_KNOWN(m_aw_known, m_aw_valid_o ? m_aw_o : '0)

  // requests and responses of the clients
  `ANG_ASSERT_HANDSHAKE(byp_ar_handshake, byp_ar_valid_i, byp_ar_ready_o, byp_ar_i)
  `ANG_ASSERT_HANDSHAKE(byp_aw_handshake, byp_aw_valid_i, byp_aw_ready_o, byp_aw_i)
  `ANG_ASSERT_HANDSHAKE(byp_w_handshake, byp_w_valid_i, byp_w_ready_o, byp_w_i)
  `ANG_ASSERT_HANDSHAKE(byp_r_handshake, byp_r_valid_o, byp_r_ready_i, byp_r_o)
  `ANG_ASSERT_HANDSHAKE(byp_b_handshake, byp_b_valid_o, byp_b_ready_i, byp_b_o)
  for (genvar c = FirstEngine; c < NumClasses; c++) begin : gen_client_checks
    `ANG_ASSERT_HANDSHAKE(rd_req_handshake, rd_req_valid[c], rd_req_ready[c], rd_req[c])
    `ANG_ASSERT_HANDSHAKE(wr_req_handshake, wr_req_valid[c], wr_req_ready[c], wr_req[c])
    `ANG_ASSERT_HANDSHAKE(rd_rsp_handshake, rd_rsp_valid[c], rd_rsp_ready[c], rd_rsp[c])
    `ANG_ASSERT_HANDSHAKE(wr_rsp_handshake, wr_rsp_valid[c], wr_rsp_ready[c], wr_rsp[c])
  end
  `ANG_ASSERT(reenc_write_full_line, reenc_wr_req_valid_i |-> reenc_wr_req_i.strb == '1)
  `ANG_ASSERT(byp_ar_id_fits, byp_ar_valid_i |-> 32'(byp_ar_i.id) < 2 ** SIdWidth)
  `ANG_ASSERT(byp_aw_id_fits, byp_aw_valid_i |-> 32'(byp_aw_i.id) < 2 ** SIdWidth)
  `ANG_ASSERT(byp_wlast_first,
              byp_aw_ready_o && byp_aw_valid_i |-> byp_w_i.last == (byp_aw_i.len == '0))
  `ANG_ASSERT(byp_wlast_burst, burst_beat |-> byp_w_i.last == (burst_left_q == AxiLenWidth'(1)))

  // id layout on the manager port
  mem_class_e port_r_class, port_b_class;
  logic m_aw_engine, m_ar_engine, m_aw_single_line, m_ar_single_line;

  assign port_r_class = mem_class_e'(m_r_i.id[SIdWidth+:ClassWidth]);
  assign port_b_class = mem_class_e'(m_b_i.id[SIdWidth+:ClassWidth]);
  assign m_aw_engine = mem_class_e'(m_aw_o.id[SIdWidth+:ClassWidth]) != ClassBypass;
  assign m_ar_engine = mem_class_e'(m_ar_o.id[SIdWidth+:ClassWidth]) != ClassBypass;
  assign m_aw_single_line = (m_aw_o.len == '0) && (m_aw_o.size == LineSize)
                            && (m_aw_o.burst == BurstIncr);
  assign m_ar_single_line = (m_ar_o.len == '0) && (m_ar_o.size == LineSize)
                            && (m_ar_o.burst == BurstIncr);

  `ANG_ASSERT(m_r_id_fits, m_r_valid_i |-> 32'(m_r_i.id) < 2 ** (SIdWidth + ClassWidth))
  `ANG_ASSERT(m_b_id_fits, m_b_valid_i |-> 32'(m_b_i.id) < 2 ** (SIdWidth + ClassWidth))
  `ANG_ASSERT(
    m_r_engine_tag_fits,
    m_r_valid_i && port_r_class != ClassBypass |-> 32'(m_r_i.id[SIdWidth-1:0]) < 2 ** EngineTagWidth)
  `ANG_ASSERT(
    m_b_engine_idx_fits,
    m_b_valid_i && port_b_class != ClassBypass |-> 32'(m_b_i.id[SIdWidth-1:0]) < NumMemWriteIds)
  `ANG_ASSERT(m_r_engine_single_beat, r_port_take && port_r_class != ClassBypass |-> m_r_i.last)
  `ANG_ASSERT(m_aw_engine_line, m_aw_valid_o && m_aw_engine |-> m_aw_single_line)
  `ANG_ASSERT(m_ar_engine_line, m_ar_valid_o && m_ar_engine |-> m_ar_single_line)

  // routing and burst state
  `ANG_ASSERT_ONEHOT0(r_route_onehot, r_route)
  `ANG_ASSERT_ONEHOT0(b_route_onehot, b_route)
  `ANG_ASSERT(r_route_matches_id, r_take |-> r_route[r_class])
  `ANG_ASSERT(b_route_matches_id, b_take |-> b_route[b_class])
  `ANG_ASSERT(burst_no_address, burst_open_q |-> aw_grant == '0)
  `ANG_ASSERT(burst_length_nonzero, burst_open_q |-> burst_left_q != '0)
  `ANG_ASSERT(w_push_needs_room, w_push |-> w_skid_ready)

  // response room of the engine classes
  // only the bypass queue may hold up a beat on m_axi r or b. an engine queue
  // that did would stall every class behind a client that can itself be
  // waiting for one of the beats held up
  for (genvar c = FirstEngine; c < NumClasses; c++) begin : gen_room_checks
    `ANG_ASSERT(engine_r_room, m_r_valid_i |-> r_spare[c] || (r_room[c] && !r_route[c]))
    `ANG_ASSERT(engine_b_room, m_b_valid_i |-> b_spare[c] || (b_room[c] && !b_route[c]))
  end

`ifndef ANG_SYNTHESIS
  // checks that watch only the manager port and keep their own state
  localparam int unsigned OrderLogDepth = 16;
  localparam int unsigned EngineTags = 2 ** EngineTagWidth;

  logic m_ar_fire, m_aw_fire, m_w_fire, m_r_fire, m_b_fire;
  mem_class_e m_ar_class, m_aw_class;
  logic [PoolIdxWidth-1:0] m_aw_idx, m_b_idx;
  logic [EngineTagWidth-1:0] m_ar_tag, m_r_tag;

  assign m_ar_fire = m_ar_valid_o && m_ar_ready_i;
  assign m_aw_fire = m_aw_valid_o && m_aw_ready_i;
  assign m_w_fire = m_w_valid_o && m_w_ready_i;
  assign m_r_fire = m_r_valid_i && m_r_ready_o;
  assign m_b_fire = m_b_valid_i && m_b_ready_o;
  assign m_ar_class = mem_class_e'(m_ar_o.id[SIdWidth+:ClassWidth]);
  assign m_aw_class = mem_class_e'(m_aw_o.id[SIdWidth+:ClassWidth]);
  assign m_aw_idx = m_aw_o.id[PoolIdxWidth-1:0];
  assign m_b_idx = m_b_i.id[PoolIdxWidth-1:0];
  assign m_ar_tag = m_ar_o.id[EngineTagWidth-1:0];
  assign m_r_tag = m_r_i.id[EngineTagWidth-1:0];

  // aw and w order: the k-th w burst has the length of the k-th aw
  logic [AxiLenWidth-1:0] order_aw_len_q[OrderLogDepth];
  logic [AxiLenWidth-1:0] order_w_len_q[OrderLogDepth];
  int unsigned order_aw_count_q, order_w_count_q, order_gap;
  logic [AxiLenWidth:0] order_beats_q;
  logic order_aw_mismatch, order_w_mismatch, order_w_overrun;

  assign order_gap = order_aw_count_q - order_w_count_q;

  always_comb begin
    order_aw_mismatch = 1'b0;
    order_w_mismatch = 1'b0;
    order_w_overrun = 1'b0;
    if (m_aw_fire && order_aw_count_q < order_w_count_q) begin
      order_aw_mismatch = order_w_len_q[order_aw_count_q%OrderLogDepth] != m_aw_o.len;
    end
    if (m_w_fire && m_w_o.last) begin
      if (order_w_count_q < order_aw_count_q) begin
        order_w_mismatch =
            AxiLenWidth'(order_beats_q) != order_aw_len_q[order_w_count_q%OrderLogDepth];
      end else if (order_w_count_q == order_aw_count_q && m_aw_fire) begin
        order_w_mismatch = AxiLenWidth'(order_beats_q) != m_aw_o.len;
      end
    end
    if (m_w_fire && !m_w_o.last && order_w_count_q < order_aw_count_q) begin
      order_w_overrun = order_beats_q >= {1'b0, order_aw_len_q[order_w_count_q%OrderLogDepth]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_aw_count_q <= 0;
      order_w_count_q <= 0;
      order_beats_q <= '0;
    end else begin
      if (m_aw_fire) begin
        order_aw_len_q[order_aw_count_q%OrderLogDepth] <= m_aw_o.len;
        order_aw_count_q <= order_aw_count_q + 1;
      end
      if (m_w_fire) begin
        if (m_w_o.last) begin
          order_w_len_q[order_w_count_q%OrderLogDepth] <= AxiLenWidth'(order_beats_q);
          order_w_count_q <= order_w_count_q + 1;
          order_beats_q <= '0;
        end else begin
          order_beats_q <= order_beats_q + 1'b1;
        end
      end
    end
  end

  `ANG_ASSERT(order_aw_matches_w, !order_aw_mismatch)
  `ANG_ASSERT(order_w_matches_aw, !order_w_mismatch)
  `ANG_ASSERT(order_w_within_aw, !order_w_overrun)
  `ANG_ASSERT(order_log_bounded, order_gap < OrderLogDepth || -order_gap < OrderLogDepth)

  // engine write ids seen on the port
  logic [NumMemWriteIds-1:0] port_write_busy_q;
  mem_class_e port_write_class_q[NumMemWriteIds];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_write_busy_q <= '0;
    end else begin
      if (m_b_fire && port_b_class != ClassBypass) port_write_busy_q[m_b_idx] <= 1'b0;
      if (m_aw_fire && m_aw_class != ClassBypass) begin
        port_write_busy_q[m_aw_idx] <= 1'b1;
        port_write_class_q[m_aw_idx] <= m_aw_class;
      end
    end
  end

  `ANG_ASSERT(write_id_in_pool,
              m_aw_fire && m_aw_class != ClassBypass |-> 32'(m_aw_idx) < NumMemWriteIds)
  `ANG_ASSERT(write_id_not_reissued,
              m_aw_fire && m_aw_class != ClassBypass |-> !port_write_busy_q[m_aw_idx])
  `ANG_ASSERT(write_b_in_pool, m_b_fire && port_b_class != ClassBypass |-> 32'(m_b_idx) < NumMemWriteIds)
  `ANG_ASSERT(write_b_for_issued_id,
              m_b_fire && port_b_class != ClassBypass |-> port_write_busy_q[m_b_idx])
  `ANG_ASSERT(write_b_class_matches,
              m_b_fire && port_b_class != ClassBypass |-> port_write_class_q[m_b_idx] == port_b_class)

  // engine read ids seen on the port
  logic [NumClasses-1:FirstEngine][EngineTags-1:0] port_read_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_read_busy_q <= '0;
    end else begin
      if (m_r_fire && port_r_class != ClassBypass) port_read_busy_q[port_r_class][m_r_tag] <= 1'b0;
      if (m_ar_fire && m_ar_class != ClassBypass) port_read_busy_q[m_ar_class][m_ar_tag] <= 1'b1;
    end
  end

  `ANG_ASSERT(read_id_not_reissued,
              m_ar_fire && m_ar_class != ClassBypass |-> !port_read_busy_q[m_ar_class][m_ar_tag])
  `ANG_ASSERT(read_r_for_issued_id,
              m_r_fire && port_r_class != ClassBypass |-> port_read_busy_q[port_r_class][m_r_tag])

  // an engine client takes read data in the cycle it arrives while a read of
  // its class is outstanding on the port
  for (genvar c = FirstEngine; c < NumClasses; c++) begin : gen_read_rsp_ready
    `ANG_ASSERT(engine_rd_rsp_ready,
                port_read_busy_q[c] != '0 || rd_rsp_valid[c] |-> rd_rsp_ready[c])
  end
`endif

endmodule
