`include "ang_assert.svh"

module ang_reenc
  import ang_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  input  logic         sweep_start_valid_i,
  output logic         sweep_start_ready_o,
  input  sweep_start_t sweep_start_i,
  input  sweep_swept_t sweep_swept_i,

  output logic                     sweep_done_valid_o,
  output logic [SweepCtxWidth-1:0] sweep_done_ctx_o,

  output logic     sweep_req_valid_o,
  input  logic     sweep_req_ready_i,
  output int_req_t sweep_req_o,

  input logic     sweep_rsp_valid_i,
  input int_rsp_t sweep_rsp_i,

  output logic idle_o
);

  localparam int unsigned LinesPerPage = 2 ** LinesPerPageWidth;
  localparam int unsigned LineCountWidth = LinesPerPageWidth + 1;
  localparam int unsigned NumTags = 2 ** IntTagWidth;
  localparam int unsigned FlightWidth = IntTagWidth + 1;
  localparam logic [LineCountWidth-1:0] AllLines = LineCountWidth'(LinesPerPage);

  // only the table region is read from the configuration, and a response
  // carries nothing but its tag back to the sweep
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, sweep_rsp_i.data, sweep_rsp_i.fault};

  // contexts
  logic [NumSweepCtx-1:0] busy_d, busy_q;
  logic [NumSweepCtx-1:0] table_q;
  logic [NumSweepCtx-1:0][PageIdxWidth-1:0] page_q;
  sweep_key_t [NumSweepCtx-1:0] key_q;
  logic [NumSweepCtx-1:0][LineCountWidth-1:0] next_d, next_q;
  logic [NumSweepCtx-1:0][FlightWidth-1:0] flight_d, flight_q;

  // tags
  logic [NumTags-1:0] tag_free_d, tag_free_q;
  logic [SweepCtxWidth-1:0] tag_ctx_q[NumTags];
  logic [IntTagWidth-1:0] alloc_tag;
  logic tag_available;

  // request register
  logic req_valid_d, req_valid_q;
  logic req_table_q;
  sweep_key_t req_key_q;
  logic [LineIdxWidth-1:0] req_line_q;
  logic [IntTagWidth-1:0] req_tag_q;

  // completion
  logic done_valid_d, done_valid_q;
  logic [SweepCtxWidth-1:0] done_ctx_d, done_ctx_q;

  // start
  logic start;
  logic [PageIdxWidth-1:0] table_base_page, table_limit_page;
  logic start_table;

  // the tree starts only a context whose done it has seen, so ready depends
  // on no input and a start to a busy context is a contract fault
  assign sweep_start_ready_o = rst_ni;
  assign start = sweep_start_valid_i && sweep_start_ready_o;

  assign table_base_page = cfg_i.table_base[AddrWidth-1:PageOffsetWidth];
  assign table_limit_page = cfg_i.table_limit[AddrWidth-1:PageOffsetWidth];
  assign start_table = (sweep_start_i.page >= table_base_page)
                       && (sweep_start_i.page < table_limit_page);

  // next line of each context
  // lines already swept when their turn comes are passed over in the same
  // cycle, so a context whose remaining lines are all swept ends at once
  logic [NumSweepCtx-1:0][LinesPerPage-1:0] remaining;
  logic [NumSweepCtx-1:0][LinesPerPageWidth-1:0] first_line;
  logic [NumSweepCtx-1:0] pending, exhausted;

  for (genvar c = 0; c < NumSweepCtx; c++) begin : gen_next_line
    logic [LinesPerPage-1:0] not_passed;

    assign not_passed   = (next_q[c] == AllLines) ? '0 : ('1 << next_q[c][LinesPerPageWidth-1:0]);
    assign remaining[c] = not_passed & ~sweep_swept_i[c];

    always_comb begin
      first_line[c] = '0;
      for (int line = LinesPerPage - 1; line >= 0; line--) begin
        if (remaining[c][line]) first_line[c] = LinesPerPageWidth'(line);
      end
    end

    assign pending[c]   = busy_q[c] && (remaining[c] != '0);
    assign exhausted[c] = busy_q[c] && (remaining[c] == '0);
  end

  // issue
  logic [  NumSweepCtx-1:0] grant_unused;
  logic [SweepCtxWidth-1:0] grant_ctx;
  logic grant_valid, load, issue;

  assign load  = (!req_valid_q || sweep_req_ready_i) && tag_available;
  assign issue = load && grant_valid;

  ang_rr_arb #(
    .Num(NumSweepCtx)
  ) u_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(pending),
    .accept_i(load),
    .grant_o(grant_unused),
    .grant_idx_o(grant_ctx),
    .grant_valid_o(grant_valid)
  );

  // lowest free tag
  always_comb begin
    alloc_tag = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (tag_free_q[t]) alloc_tag = IntTagWidth'(t);
    end
  end

  assign tag_available = (tag_free_q != '0);

  // responses
  logic [SweepCtxWidth-1:0] rsp_ctx;

  assign rsp_ctx = tag_ctx_q[sweep_rsp_i.tag];

  // a context ends once every line has been sent or passed over and every
  // sent line is answered. one context ends per cycle, because the done
  // port names one, and the other follows a cycle later
  logic [  NumSweepCtx-1:0] finished;
  logic [SweepCtxWidth-1:0] finish_ctx;

  for (genvar c = 0; c < NumSweepCtx; c++) begin : gen_finished
    assign finished[c] = busy_q[c] && (next_q[c] == AllLines) && (flight_q[c] == '0);
  end

  always_comb begin
    finish_ctx = '0;
    for (int c = NumSweepCtx - 1; c >= 0; c--) begin
      if (finished[c]) finish_ctx = SweepCtxWidth'(c);
    end
  end

  // next state
  always_comb begin
    busy_d = busy_q;
    next_d = next_q;
    flight_d = flight_q;
    tag_free_d = tag_free_q;
    req_valid_d = req_valid_q && !sweep_req_ready_i;
    done_valid_d = 1'b0;
    done_ctx_d = done_ctx_q;

    for (int c = 0; c < NumSweepCtx; c++) begin
      if (exhausted[c]) next_d[c] = AllLines;
    end

    if (start) begin
      busy_d[sweep_start_i.ctx]   = 1'b1;
      next_d[sweep_start_i.ctx]   = '0;
      flight_d[sweep_start_i.ctx] = '0;
    end

    if (issue) begin
      next_d[grant_ctx] = LineCountWidth'(first_line[grant_ctx]) + 1'b1;
      flight_d[grant_ctx] = flight_d[grant_ctx] + 1'b1;
      tag_free_d[alloc_tag] = 1'b0;
      req_valid_d = 1'b1;
    end

    if (sweep_rsp_valid_i) begin
      flight_d[rsp_ctx] = flight_d[rsp_ctx] - 1'b1;
      tag_free_d[sweep_rsp_i.tag] = 1'b1;
    end

    // the context is free in the cycle its done pulse is seen, so the tree
    // can start it again at once
    if (finished != '0) begin
      busy_d[finish_ctx] = 1'b0;
      done_valid_d = 1'b1;
      done_ctx_d = finish_ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      next_q <= '0;
      flight_q <= '0;
      tag_free_q <= '1;
      req_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_ctx_q <= '0;
    end else begin
      busy_q <= busy_d;
      next_q <= next_d;
      flight_q <= flight_d;
      tag_free_q <= tag_free_d;
      req_valid_q <= req_valid_d;
      done_valid_q <= done_valid_d;
      done_ctx_q <= done_ctx_d;
    end
  end

  // context and request payload, written only as a context starts or a line issues
  always_ff @(posedge clk_i) begin
    if (start) begin
      page_q[sweep_start_i.ctx]  <= sweep_start_i.page;
      key_q[sweep_start_i.ctx]   <= sweep_start_i.key;
      table_q[sweep_start_i.ctx] <= start_table;
    end
    if (issue) begin
      tag_ctx_q[alloc_tag] <= grant_ctx;
      req_line_q <= {page_q[grant_ctx], first_line[grant_ctx]};
      req_table_q <= table_q[grant_ctx];
      req_key_q <= key_q[grant_ctx];
      req_tag_q <= alloc_tag;
    end
  end

  // outputs
  assign sweep_req_valid_o = req_valid_q;
  always_comb begin
    sweep_req_o = '0;
    sweep_req_o.op = IntSweepLine;
    sweep_req_o.table_line = req_table_q;
    sweep_req_o.line = req_line_q;
    sweep_req_o.key = req_key_q;
    sweep_req_o.tag = req_tag_q;
  end

  assign sweep_done_valid_o = done_valid_q;
  assign sweep_done_ctx_o = done_ctx_q;
  assign idle_o = (busy_q == '0) && !done_valid_q;

  // handshakes
  `ANG_ASSERT_HANDSHAKE(sweep_start_in, sweep_start_valid_i, sweep_start_ready_o, sweep_start_i)
  `ANG_ASSERT(sweep_start_ctx_free, sweep_start_valid_i |-> !busy_q[sweep_start_i.ctx])
  `ANG_ASSERT_HANDSHAKE(sweep_req_out, sweep_req_valid_o, sweep_req_ready_i, sweep_req_o)
  `ANG_ASSERT_KNOWN(sweep_rsp_valid_known, sweep_rsp_valid_i)
  `ANG_ASSERT_KNOWN(sweep_rsp_tag_known, sweep_rsp_valid_i ? sweep_rsp_i.tag : '0)
  `ANG_ASSERT_KNOWN(sweep_done_known, {sweep_done_valid_o, idle_o, sweep_start_ready_o})

  // a response answers a line that has gone out and not been answered yet
  `ANG_ASSERT(rsp_tag_in_flight, sweep_rsp_valid_i |-> !tag_free_q[sweep_rsp_i.tag])
  `ANG_ASSERT(rsp_tag_sent, sweep_rsp_valid_i && req_valid_q |-> sweep_rsp_i.tag != req_tag_q)
  `ANG_ASSERT(rsp_context_busy, sweep_rsp_valid_i |-> busy_q[rsp_ctx])
  `ANG_ASSERT(issue_tag_free, issue |-> tag_free_q[alloc_tag])
  `ANG_ASSERT(issue_line_unswept, issue |-> !sweep_swept_i[grant_ctx][first_line[grant_ctx]])

  // context state
  for (genvar c = 0; c < NumSweepCtx; c++) begin : gen_context_checks
    `ANG_ASSERT(next_in_page, next_q[c] <= AllLines)
    `ANG_ASSERT(flight_within_tags, 32'(flight_q[c]) <= NumTags)
    `ANG_ASSERT(idle_context_empty, !busy_q[c] |-> flight_q[c] == '0)
    `ANG_ASSERT(done_single_cycle,
                done_valid_q && done_ctx_q == c |=> !(done_valid_q && done_ctx_q == c))
    `ANG_ASSERT(done_context_free, done_valid_q && done_ctx_q == c |-> !busy_q[c])
  end

`ifndef ANG_SYNTHESIS
  // tags held by each context match its lines in flight, the request
  // register included
  logic [NumSweepCtx-1:0][FlightWidth-1:0] held_tags;

  always_comb begin
    held_tags = '0;
    for (int t = 0; t < NumTags; t++) begin
      if (!tag_free_q[t]) held_tags[tag_ctx_q[t]] = held_tags[tag_ctx_q[t]] + 1'b1;
    end
  end

  // lines leave in address order, and a line is passed over only while swept
  logic [NumSweepCtx-1:0][LinesPerPage-1:0] passed;

  for (genvar c = 0; c < NumSweepCtx; c++) begin : gen_passed
    logic [LinesPerPage:0] below_next_q, below_next_d;

    assign below_next_q = ({(LinesPerPage + 1) {1'b1}} << next_q[c]) ^ '1;
    assign below_next_d = ({(LinesPerPage + 1) {1'b1}} << next_d[c]) ^ '1;
    assign passed[c] = LinesPerPage'(below_next_d & ~below_next_q)
                       & ~((issue && grant_ctx == c) ? (LinesPerPage'(1) << first_line[c]) : '0);
  end

  for (genvar c = 0; c < NumSweepCtx; c++) begin : gen_flight_checks
    `ANG_ASSERT(tags_match_flight, held_tags[c] == flight_q[c])
    `ANG_ASSERT(passed_only_swept, busy_q[c] |-> (passed[c] & ~sweep_swept_i[c]) == '0)
    `ANG_ASSERT(next_never_back,
                busy_q[c] && !(start && sweep_start_i.ctx == c) |-> next_d[c] >= next_q[c])
  end
`endif

endmodule
