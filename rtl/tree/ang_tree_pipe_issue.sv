`include "ang_assert.svh"

module ang_tree_pipe_issue
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  localparam int unsigned StoreCountWidth   = $clog2(NumStoreBuf + 1),
  localparam int unsigned AdvanceCountWidth = $clog2(AdvanceDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [PageRelWidth-1:0] page_mask_i,

  // new operations, each taking a park entry
  input  logic                          ctr_req_valid_i,
  output logic                          ctr_req_ready_o,
  input  ctr_req_t                      ctr_req_i,
  input  logic                          park_free_i,
  input  logic       [ParkIdxWidth-1:0] park_free_idx_i,
  output logic                          park_take_o,
  output pipe_op_t                      park_take_op_o,
  input  logic                          mac_store_valid_i,
  output logic                          mac_store_ready_o,
  input  mac_store_t                    mac_store_i,

  // operations from the park, the walks and the write-backs
  input  logic     replay_valid_i,
  output logic     replay_ready_o,
  input  pipe_op_t replay_i,
  input  logic     walk_op_valid_i,
  output logic     walk_op_ready_o,
  input  pipe_op_t walk_op_i,
  input  logic     wb_op_valid_i,
  output logic     wb_op_ready_o,
  input  pipe_op_t wb_op_i,
  input  logic     evict_valid_i,
  output logic     evict_ready_o,
  input  pipe_op_t evict_i,

  // store buffer head and advance queue
  input  logic                             store_valid_i,
  input  logic     [       MacIdWidth-1:0] store_line_i,
  input  logic     [       FieldWidth-1:0] store_field_i,
  input  logic     [         MacWidth-1:0] store_mac_i,
  input  logic     [  StoreCountWidth-1:0] store_count_i,
  input  logic                             advance_valid_i,
  input  advance_t                         advance_i,
  input  logic     [AdvanceCountWidth-1:0] advance_count_i,
  output logic                             advance_pop_o,

  // later stages and the write buffers
  /* verilator lint_off UNUSEDSIGNAL */
  input pipe_op_t [3:1] stage_op_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic     [3:1] stage_valid_i,
  input logic           tree_buffer_busy_i,
  input logic           mac_buffer_busy_i,
  input logic           store_claim_i,

  // a request taken at a port and not yet issued
  output logic holding_o,

  // operation entering stage 1
  output logic     issue_o,
  output pipe_op_t op_o,
  output logic     tree_tag_read_o,
  output logic     mac_tag_read_o,
  output logic     stage1_tree_tag_o,
  output logic     stage1_tree_read_o,
  output logic     stage1_mac_tag_o
);

  localparam int unsigned NumSources = 6;

  typedef struct packed {
    logic tree_tag;
    logic tree_read;
    logic tree_write;
    logic tree_struct;
    logic mac_tag;
    logic mac_write;
    logic mac_struct;
    logic victim;
    logic advance;
  } usage_t;

  // the checks read a few fields of an operation
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic usage_t usage_of(input pipe_op_t op);
    usage_t need;
    logic   write_class;
    write_class = (op.ctr_op != CtrRead);
    need = '0;
    unique case (op.kind)
      PipeUser: begin
        need.tree_tag = 1'b1;
        need.tree_read = 1'b1;
        need.tree_write = write_class;
        need.mac_tag = !write_class;
        need.advance = write_class;
      end
      PipeStore: begin
        need.mac_tag   = 1'b1;
        need.mac_write = 1'b1;
      end
      PipeMacWrite, PipeMacFill: begin
        need.mac_tag = 1'b1;
        need.mac_write = 1'b1;
        need.mac_struct = 1'b1;
      end
      PipeProbe: begin
        need.tree_tag  = 1'b1;
        need.tree_read = 1'b1;
        need.mac_tag   = (op.tree_id.level == '0);
      end
      PipeInstall: begin
        need.tree_tag = 1'b1;
        need.tree_read = 1'b1;
        need.tree_write = 1'b1;
        need.tree_struct = 1'b1;
        need.victim = 1'b1;
        need.advance = 1'b1;
      end
      PipeEvict, PipeDrop: begin
        need.tree_tag = 1'b1;
        need.tree_read = 1'b1;
        need.victim = 1'b1;
      end
      PipeAdvance: begin
        need.tree_read  = !op.root;
        need.tree_write = !op.root;
      end
      PipeParentRead: begin
        need.tree_read = !op.root;
      end
      default: begin
      end
    endcase
    return need;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  usage_t [3:1] use_q;

  // sources
  pipe_op_t [NumSources-1:0] source_op;
  logic [NumSources-1:0] source_valid, source_eligible;
  pipe_op_t new_op, store_op, advance_op, buffer_op;

  // Each port takes a request whenever its holding register is empty, so
  // that neither ready depends on a port input. A request that cannot issue
  // in the cycle of its handshake waits in that register and issues from it.
  logic new_full_q, store_full_q;
  ctr_req_t new_held_q, new_req;
  mac_store_t store_held_q, store_req;
  logic new_port_valid, store_port_valid, new_issue, store_issue;

  assign ctr_req_ready_o = !new_full_q;
  assign mac_store_ready_o = !store_full_q;
  assign new_port_valid = new_full_q || ctr_req_valid_i;
  assign store_port_valid = store_full_q || mac_store_valid_i;
  assign new_req = new_full_q ? new_held_q : ctr_req_i;
  assign store_req = store_full_q ? store_held_q : mac_store_i;
  assign holding_o = new_full_q || store_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_full_q <= 1'b0;
      store_full_q <= 1'b0;
      new_held_q <= '0;
      store_held_q <= '0;
    end else begin
      if (new_issue) new_full_q <= 1'b0;
      else if (ctr_req_valid_i && !new_full_q) new_full_q <= 1'b1;
      if (ctr_req_valid_i && !new_full_q) new_held_q <= ctr_req_i;
      if (store_issue) store_full_q <= 1'b0;
      else if (mac_store_valid_i && !store_full_q) store_full_q <= 1'b1;
      if (mac_store_valid_i && !store_full_q) store_held_q <= mac_store_i;
    end
  end

  always_comb begin
    logic [PageRelWidth+LinesPerPageWidth-1:0] offset;
    offset = (PageRelWidth + LinesPerPageWidth)'(new_req.line)
        & {page_mask_i, {LinesPerPageWidth{1'b1}}};
    new_op = '0;
    new_op.kind = PipeUser;
    new_op.ctr_op = new_req.op;
    new_op.retry = new_req.retry;
    new_op.tag = new_req.tag;
    new_op.key = new_req.key;
    new_op.park = park_free_idx_i;
    new_op.fault = ErrNone;
    new_op.page = offset[LinesPerPageWidth+:PageRelWidth];
    new_op.line = offset[LinesPerPageWidth-1:0];
    new_op.tree_id = path_id(new_op.page, '0);
    new_op.mac_id = MacIdWidth'(offset >> MacGroupShift);

    offset = (PageRelWidth + LinesPerPageWidth)'(store_req.line)
        & {page_mask_i, {LinesPerPageWidth{1'b1}}};
    store_op = '0;
    store_op.kind = PipeStore;
    store_op.fault = ErrNone;
    store_op.mac_id = MacIdWidth'(offset >> MacGroupShift);
    store_op.field = FieldWidth'(offset[MacGroupShift-1:0]);
    store_op.mac = store_req.mac;

    advance_op = '0;
    advance_op.kind = PipeAdvance;
    advance_op.fault = ErrNone;
    advance_op.root = advance_i.root;
    advance_op.tree_id = advance_i.id;
    advance_op.way = advance_i.way;
    advance_op.slot = advance_i.slot;

    buffer_op = '0;
    buffer_op.kind = PipeMacWrite;
    buffer_op.fault = ErrNone;
    buffer_op.mac_id = store_line_i;
    buffer_op.field = store_field_i;
    buffer_op.mac = store_mac_i;
  end

  assign source_op[0] = advance_op;
  assign source_op[1] = walk_op_i;
  assign source_op[2] = wb_op_i;
  assign source_op[3] = buffer_op;
  assign source_op[4] = evict_i;
  assign source_valid[0] = advance_valid_i;
  assign source_valid[1] = walk_op_valid_i;
  assign source_valid[2] = wb_op_valid_i;
  assign source_valid[3] = store_valid_i;
  assign source_valid[4] = evict_valid_i;

  // the last source takes replays, stores and new operations in turn
  logic user_turn_q;
  logic [2:0] user_request, user_grant;
  logic victim_waiting;
  logic user_grant_valid, user_accept;
  logic [1:0] user_grant_idx;
  pipe_op_t user_op;

  // structural hazards of the candidate
  logic [2:0] tree_busy_q, mac_busy_q;
  logic advance_pending, store_room;
  logic [StoreCountWidth:0] stores_in_flight;

  always_comb begin
    stores_in_flight = (StoreCountWidth + 1)'(store_count_i);
    for (int unsigned stage = 1; stage <= 3; stage++) begin
      if (stage_valid_i[stage] && (stage_op_i[stage].kind == PipeStore)) stores_in_flight += 1'b1;
    end
  end
  assign store_room = (stores_in_flight < (StoreCountWidth + 1)'(NumStoreBuf));

  always_comb begin
    advance_pending = advance_valid_i;
    for (int unsigned stage = 1; stage <= 3; stage++) begin
      if (stage_valid_i[stage] && use_q[stage].advance) advance_pending = 1'b1;
      if (stage_valid_i[stage] && (stage_op_i[stage].kind == PipeAdvance)) advance_pending = 1'b1;
    end
  end

  // an operation on the line that the stage-3 operation writes hits the way
  // that the buffer holds next, so it takes the line from the buffer and does
  // not need the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic follows_tree_write(input pipe_op_t op);
    return (op.kind == PipeUser) && (stage_op_i[3].kind == PipeUser)
        && (op.tree_id == stage_op_i[3].tree_id);
  endfunction

  function automatic logic follows_mac_write(input pipe_op_t op);
    return (op.kind inside {PipeUser, PipeStore}) && (stage_op_i[3].kind == PipeStore)
        && (op.mac_id == stage_op_i[3].mac_id);
  endfunction

  function automatic logic blocked(input usage_t need, input logic tree_follows,
                                   input logic mac_follows);
    logic stop;
    stop = 1'b0;
    if (need.tree_tag && (tree_busy_q != '0)) stop = 1'b1;
    if ((need.mac_tag || need.mac_write) && (mac_busy_q != '0)) stop = 1'b1;
    if (need.tree_read && stage_valid_i[3] && use_q[3].tree_write && tree_buffer_busy_i
        && !tree_follows)
      stop = 1'b1;
    if (need.mac_tag && stage_valid_i[3] && use_q[3].mac_write && mac_buffer_busy_i && !mac_follows)
      stop = 1'b1;
    if (need.victim && advance_pending) stop = 1'b1;
    if (need.advance && (advance_count_i >= AdvanceCountWidth'(AdvanceDepth - 4))) stop = 1'b1;
    return stop;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned s = 0; s < NumSources - 1; s++) begin
      source_eligible[s] = source_valid[s] && !blocked(usage_of(source_op[s]), 1'b0, 1'b0);
    end
    // user writes hold back while an install or eviction waits for advances to drain
    victim_waiting = (walk_op_valid_i && usage_of(walk_op_i).victim) ||
        (evict_valid_i && usage_of(evict_i).victim);
    user_request[0] = replay_valid_i &&
        !blocked(usage_of(replay_i), follows_tree_write(replay_i), follows_mac_write(replay_i)) &&
        !(victim_waiting && usage_of(replay_i).advance && !user_turn_q);
    user_request[1] = store_port_valid && store_room && !user_turn_q &&
        !blocked(usage_of(store_op), 1'b0, follows_mac_write(store_op));
    // a request taken after a held store issues after it
    user_request[2] = new_port_valid && park_free_i && !user_turn_q && !store_full_q &&
        !blocked(usage_of(new_op), follows_tree_write(new_op), follows_mac_write(new_op)) &&
        !(victim_waiting && usage_of(new_op).advance);
    source_eligible[NumSources-1] = user_grant_valid;
  end

  ang_rr_arb #(
    .Num(3)
  ) u_user_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(user_request),
    .accept_i(user_accept),
    .grant_o(user_grant),
    .grant_idx_o(user_grant_idx),
    .grant_valid_o(user_grant_valid)
  );

  assign source_op[NumSources-1] = user_op;
  assign source_valid[NumSources-1] = user_grant_valid;

  always_comb begin
    unique case (user_grant_idx)
      2'd0: user_op = replay_i;
      2'd1: user_op = store_op;
      default: user_op = new_op;
    endcase
  end

  // fixed priority, internal work first, except that a write-back operation
  // passed over once goes ahead of the walks next time. A walk fill that finds
  // its MAC set full retries each time the bank frees, and the restore that
  // would free a MAC write-back slot for it waits behind the write-back
  // operation, so strict priority can lock both out.
  // The store buffer, while it holds the MAC-line slot claim and a slot is
  // free, goes ahead of the walks and write-backs, because a fill that the
  // claim holds back retries each time the MAC bank frees and would keep the
  // buffered store from ever issuing.
  // A replay that waits while an operation takes a bank's tags (a MAC-line
  // fill or write, a buffered store or an install) gets the turn: until it
  // issues only advances and the replay itself go. The replays that end the
  // holds on a full set are user operations, and the fills, writes and
  // installs retrying on that set would otherwise keep a tag busy for good.
  logic [NumSources-1:0] pick, contend;
  logic wb_turn_q;
  usage_t use0;
  always_comb begin
    contend = source_eligible;
    if (wb_turn_q && source_eligible[2]) contend[1] = 1'b0;
    if (store_claim_i && source_eligible[3]) contend[2:1] = '0;
    if (user_turn_q) contend[NumSources-2:1] = '0;
    pick = '0;
    for (int s = NumSources - 1; s >= 0; s--) begin
      if (contend[s]) pick = NumSources'(1) << s;
    end
    op_o = user_op;
    for (int unsigned s = 0; s < NumSources - 1; s++) begin
      if (pick[s]) op_o = source_op[s];
    end
  end
  assign issue_o = (pick != '0);
  assign use0 = usage_of(op_o);
  assign user_accept = pick[NumSources-1];

  assign advance_pop_o = pick[0];
  assign walk_op_ready_o = pick[1];
  assign wb_op_ready_o = pick[2];
  assign evict_ready_o = pick[4];
  assign replay_ready_o = user_accept && user_grant[0];
  assign store_issue = user_accept && user_grant[1];
  assign new_issue = user_accept && user_grant[2];
  assign park_take_o = new_issue;
  assign park_take_op_o = new_op;

  assign tree_tag_read_o = issue_o && (use0.tree_tag || (op_o.kind == PipeEvict));
  assign mac_tag_read_o = issue_o && use0.mac_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_busy_q <= '0;
      mac_busy_q <= '0;
      use_q <= '0;
      wb_turn_q <= 1'b0;
      user_turn_q <= 1'b0;
    end else begin
      if (pick[2]) wb_turn_q <= 1'b0;
      else if (source_eligible[2] && pick[1]) wb_turn_q <= 1'b1;
      if (replay_ready_o) user_turn_q <= 1'b0;
      else if (replay_valid_i && issue_o && (use0.mac_struct || use0.tree_struct)) begin
        user_turn_q <= 1'b1;
      end
      if (issue_o && use0.tree_struct) tree_busy_q <= 3'd4;
      else if (tree_busy_q != '0) tree_busy_q <= tree_busy_q - 1'b1;
      if (issue_o && use0.mac_struct) mac_busy_q <= 3'd4;
      else if (mac_busy_q != '0) mac_busy_q <= mac_busy_q - 1'b1;
      use_q <= {use_q[2:1], use0};
    end
  end

  assign stage1_tree_tag_o  = use_q[1].tree_tag;
  assign stage1_tree_read_o = use_q[1].tree_read;
  assign stage1_mac_tag_o   = use_q[1].mac_tag;

  `ANG_ASSERT_HANDSHAKE(issue_ctr_req, ctr_req_valid_i, ctr_req_ready_o, ctr_req_i)
  `ANG_ASSERT_HANDSHAKE(issue_mac_store, mac_store_valid_i, mac_store_ready_o, mac_store_i)
  `ANG_ASSERT(issue_new_after_store, new_issue |-> !store_full_q)
  `ANG_ASSERT(issue_held_new, new_full_q |-> !ctr_req_ready_o)
  `ANG_ASSERT(issue_held_store, store_full_q |-> !mac_store_ready_o)
  `ANG_ASSERT_ONEHOT0(issue_one_source, pick)
  `ANG_ASSERT(issue_tree_free, issue_o && use0.tree_tag |-> (tree_busy_q == '0))
  `ANG_ASSERT(issue_mac_free, issue_o && (use0.mac_tag || use0.mac_write) |-> (mac_busy_q == '0))

  // a replay that holds the turn issues within ReplayTurnMax cycles
  logic [ReplayTurnWidth-1:0] turn_cycles_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_cycles_q <= '0;
    end else if (!user_turn_q || replay_ready_o) begin
      turn_cycles_q <= '0;
    end else if (turn_cycles_q != '1) begin
      turn_cycles_q <= turn_cycles_q + 1'b1;
    end
  end
  `ANG_ASSERT(issue_replay_turn_bound, turn_cycles_q <= ReplayTurnWidth'(ReplayTurnMax))

  // Queued advances and the operations in stages 1 to 3 that will push one
  // never exceed AdvanceChainsMax, because work that starts a chain issues
  // only while the queue holds at most 3. Each of them heads one chain of at
  // most NumLevels advances, which the turn bound counts on.
`ifndef ANG_SYNTHESIS
  logic [AdvanceCountWidth:0] chains;
  always_comb begin
    chains = (AdvanceCountWidth + 1)'(advance_count_i);
    for (int unsigned stage = 1; stage <= 3; stage++) begin
      if (stage_valid_i[stage] && (use_q[stage].advance || (stage_op_i[stage].kind == PipeAdvance))) begin
        chains += 1'b1;
      end
    end
  end
  `ANG_ASSERT(issue_advance_chains, chains <= (AdvanceCountWidth + 1)'(AdvanceChainsMax))
`endif
  `ANG_ASSERT(issue_replay_turn_held, user_turn_q && !replay_ready_o |=> user_turn_q)
  `ANG_ASSERT(issue_turn_only_replay, user_turn_q && issue_o |-> pick[0] || replay_ready_o)

endmodule
