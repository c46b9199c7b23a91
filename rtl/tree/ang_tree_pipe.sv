`include "ang_assert.svh"

module ang_tree_pipe
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [  LevelWidth-1:0] top_level_i,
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

  // results
  output logic                            ctr_rsp_valid_o,
  output ctr_rsp_t                        ctr_rsp_o,
  output park_update_t                    park_o,
  output pipe_result_t                    result_o,
  output logic                            parent_result_o,
  output wb_alloc_t                       wb_alloc_o,
  output logic         [   DataWidth-1:0] wb_data_o,
  output logic                            walk_alloc_o,
  output walk_kind_e                      walk_kind_o,
  output logic         [PageRelWidth-1:0] walk_page_o,
  output logic                            pressure_o,
  output logic                            block_changed_o,
  output logic                            stale_o,
  output logic         [  OwnerWidth-1:0] restore_owner_o,
  input  logic         [   DataWidth-1:0] restore_data_i,
  output meta_id_t                        fwb_find_line_o,
  input  logic                            fwb_find_hit_i,
  input  logic         [ FwbIdxWidth-1:0] fwb_find_idx_i,
  output logic                            fwb_free_o,
  output logic         [ FwbIdxWidth-1:0] fwb_free_idx_o,
  output logic         [WalkIdxWidth-1:0] stale_walk_o,
  output logic                            mshr_read_busy_o,
  output logic                            busy_o,

  // lines in flight elsewhere
  input logic     [NumWalkSlots-1:0]                   walk_active_i,
  input logic     [NumWalkSlots-1:0]                   walk_init_first_i,
  input logic     [NumWalkSlots-1:0]                   walk_init_drop_i,
  input logic     [NumWalkSlots-1:0][PageRelWidth-1:0] walk_page_i,
  input logic                                          walk_free_i,
  input logic     [WalkIdxWidth-1:0]                   walk_free_idx_i,
  input logic     [       NumWb-1:0]                   wb_active_i,
  input meta_id_t [       NumWb-1:0]                   wb_line_i,
  input logic                                          tree_wb_free_i,
  input logic                                          mac_wb_free_i,

  // counters and contexts
  input  sweep_ctx_t [      NumSweepCtx-1:0]                       ctx_i,
  input  logic       [       MajorWidth-1:0]                       source_i,
  input  logic       [          NumRoot-1:0][NodeCounterWidth-1:0] root_i,
  output logic                                                     source_take_o,
  output logic                                                     root_write_o,
  output logic       [        SlotWidth-1:0]                       root_idx_o,
  output logic                                                     ctx_alloc_o,
  output logic                                                     ctx_mark_o,
  output logic       [    SweepCtxWidth-1:0]                       ctx_idx_o,
  output sweep_ctx_t                                               ctx_new_o,
  output logic       [LinesPerPageWidth-1:0]                       ctx_line_o,
  output logic                                                     init_release_o,

  // metadata cache
  output logic                                         tree_tag_read_o,
  output logic        [ SetWidth-1:0]                  tree_tag_read_set_o,
  input  logic        [     Ways-1:0][MetaIdWidth-1:0] tree_tags_i,
  output logic                                         tree_tag_write_o,
  output logic        [ SetWidth-1:0]                  tree_tag_write_set_o,
  output logic        [     Ways-1:0][MetaIdWidth-1:0] tree_tag_write_row_o,
  output logic                                         tree_data_read_o,
  output logic        [ SetWidth-1:0]                  tree_data_read_set_o,
  output logic        [ WayWidth-1:0]                  tree_data_read_way_o,
  input  logic        [DataWidth-1:0]                  tree_data_i,
  output logic                                         tree_data_write_o,
  output logic        [ SetWidth-1:0]                  tree_data_write_set_o,
  output logic        [ WayWidth-1:0]                  tree_data_write_way_o,
  output logic        [DataWidth-1:0]                  tree_data_write_data_o,
  input  tree_state_t [     Sets-1:0][       Ways-1:0] tree_state_i,
  input  logic        [     Sets-1:0][   WayWidth-1:0] tree_victim_ptr_i,
  output logic                                         tree_line_write_o,
  output logic        [ SetWidth-1:0]                  tree_line_set_o,
  output logic        [ WayWidth-1:0]                  tree_line_way_o,
  output tree_state_t                                  tree_line_state_o,
  output logic                                         tree_line_children_o,
  output logic                                         tree_line_install_o,
  output logic                                         tree_child_inc_o,
  output logic        [ SetWidth-1:0]                  tree_child_inc_set_o,
  output logic        [ WayWidth-1:0]                  tree_child_inc_way_o,
  output logic                                         tree_child_dec_o,
  output logic        [ SetWidth-1:0]                  tree_child_dec_set_o,
  output logic        [ WayWidth-1:0]                  tree_child_dec_way_o,

  output logic                                        mac_tag_read_o,
  output logic       [ SetWidth-1:0]                  mac_tag_read_set_o,
  input  logic       [     Ways-1:0][MetaIdWidth-1:0] mac_tags_i,
  output logic                                        mac_tag_write_o,
  output logic       [ SetWidth-1:0]                  mac_tag_write_set_o,
  output logic       [     Ways-1:0][MetaIdWidth-1:0] mac_tag_write_row_o,
  output logic                                        mac_data_read_o,
  output logic       [ SetWidth-1:0]                  mac_data_read_set_o,
  output logic       [ WayWidth-1:0]                  mac_data_read_way_o,
  input  logic       [DataWidth-1:0]                  mac_data_i,
  output logic                                        mac_data_write_o,
  output logic       [ SetWidth-1:0]                  mac_data_write_set_o,
  output logic       [ WayWidth-1:0]                  mac_data_write_way_o,
  output logic       [DataWidth-1:0]                  mac_data_write_data_o,
  input  mac_state_t [     Sets-1:0][       Ways-1:0] mac_state_i,
  input  logic       [     Sets-1:0][   WayWidth-1:0] mac_victim_ptr_i,
  output logic                                        mac_line_write_o,
  output logic       [ SetWidth-1:0]                  mac_line_set_o,
  output logic       [ WayWidth-1:0]                  mac_line_way_o,
  output mac_state_t                                  mac_line_state_o,
  output logic                                        mac_line_install_o,

  output logic                                          fill_alloc_o,
  output meta_id_t                                      fill_alloc_line_o,
  input  logic                                          fill_alloc_ready_i,
  input  logic     [MshrIdxWidth-1:0]                   fill_alloc_idx_i,
  output meta_id_t [NumFindPorts-1:0]                   mshr_find_line_o,
  input  logic     [NumFindPorts-1:0]                   mshr_find_hit_i,
  input  logic     [NumFindPorts-1:0][MshrIdxWidth-1:0] mshr_find_idx_i,
  input  logic     [    NumMshrs-1:0]                   mshr_walk_owned_i,
  input  logic     [    NumMshrs-1:0][WalkIdxWidth-1:0] mshr_walk_i,
  output logic                                          mshr_read_o,
  output logic     [MshrIdxWidth-1:0]                   mshr_read_idx_o,
  input  logic     [   DataWidth-1:0]                   mshr_read_data_i
);

  localparam int unsigned NumSources = 6;
  localparam int unsigned StoreCountWidth = $clog2(NumStoreBuf + 1);
  localparam int unsigned AdvanceCountWidth = $clog2(AdvanceDepth + 1);

  // sets take the low bits of a line's hash, and the stage-0 checks read a few
  // fields of an operation
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetWidth-1:0] tree_set(input tree_id_t id);
    return (Sets > 1) ? SetWidth'(tree_set_hash(id)) : '0;
  endfunction

  function automatic logic [SetWidth-1:0] mac_set(input logic [MacIdWidth-1:0] id);
    return (Sets > 1) ? SetWidth'(id) : '0;
  endfunction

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

  // stage registers
  logic [4:1] valid_q;
  pipe_op_t [4:1] op_q;
  usage_t [4:1] use_q;

  // store buffer and advance queue
  logic [NumStoreBuf-1:0] store_valid_q;
  logic [NumStoreBuf-1:0][MacIdWidth-1:0] store_line_q;
  logic [NumStoreBuf-1:0][FieldWidth-1:0] store_field_q;
  logic [NumStoreBuf-1:0][MacWidth-1:0] store_mac_q;
  logic [StoreCountWidth-1:0] store_count;
  logic store_push, store_pop;
  logic advance_push, advance_pop, advance_valid;
  advance_t advance_in, advance_head;
  logic [AdvanceCountWidth-1:0] advance_count;
  logic advance_ready;

  // stage 0 sources
  pipe_op_t [NumSources-1:0] source_op;
  logic [NumSources-1:0] source_valid, source_eligible;
  pipe_op_t new_op, store_op, advance_op, buffer_op;

  always_comb begin
    logic [PageRelWidth+LinesPerPageWidth-1:0] offset;
    offset = (PageRelWidth + LinesPerPageWidth)'(ctr_req_i.line)
        & {page_mask_i, {LinesPerPageWidth{1'b1}}};
    new_op = '0;
    new_op.kind = PipeUser;
    new_op.ctr_op = ctr_req_i.op;
    new_op.retry = ctr_req_i.retry;
    new_op.tag = ctr_req_i.tag;
    new_op.key = ctr_req_i.key;
    new_op.park = park_free_idx_i;
    new_op.fault = ErrNone;
    new_op.page = offset[LinesPerPageWidth+:PageRelWidth];
    new_op.line = offset[LinesPerPageWidth-1:0];
    new_op.tree_id = path_id(new_op.page, '0);
    new_op.mac_id = MacIdWidth'(offset >> MacGroupShift);

    offset = (PageRelWidth + LinesPerPageWidth)'(mac_store_i.line)
        & {page_mask_i, {LinesPerPageWidth{1'b1}}};
    store_op = '0;
    store_op.kind = PipeStore;
    store_op.fault = ErrNone;
    store_op.mac_id = MacIdWidth'(offset >> MacGroupShift);
    store_op.field = FieldWidth'(offset[MacGroupShift-1:0]);
    store_op.mac = mac_store_i.mac;

    advance_op = '0;
    advance_op.kind = PipeAdvance;
    advance_op.fault = ErrNone;
    advance_op.root = advance_head.root;
    advance_op.tree_id = advance_head.id;
    advance_op.way = advance_head.way;
    advance_op.slot = advance_head.slot;

    buffer_op = '0;
    buffer_op.kind = PipeMacWrite;
    buffer_op.fault = ErrNone;
    buffer_op.mac_id = store_line_q[0];
    buffer_op.field = store_field_q[0];
    buffer_op.mac = store_mac_q[0];
  end

  assign source_op[0] = advance_op;
  assign source_op[1] = walk_op_i;
  assign source_op[2] = wb_op_i;
  assign source_op[3] = buffer_op;
  assign source_op[4] = evict_i;
  assign source_valid[0] = advance_valid;
  assign source_valid[1] = walk_op_valid_i;
  assign source_valid[2] = wb_op_valid_i;
  assign source_valid[3] = store_valid_q[0];
  assign source_valid[4] = evict_valid_i;


  // the last source takes replays, stores and new operations in turn
  logic [2:0] user_request, user_grant;
  logic victim_waiting;
  logic user_grant_valid, user_accept;
  logic [1:0] user_grant_idx;
  pipe_op_t user_op;

  // structural hazards of the stage-0 candidate
  logic [2:0] tree_busy_q, mac_busy_q;
  logic advance_pending, store_room;
  logic [StoreCountWidth:0] stores_in_flight;

  always_comb begin
    stores_in_flight = (StoreCountWidth + 1)'(store_count);
    for (int unsigned stage = 1; stage <= 3; stage++) begin
      if (valid_q[stage] && (op_q[stage].kind == PipeStore)) stores_in_flight += 1'b1;
    end
  end
  assign store_room = (stores_in_flight < (StoreCountWidth + 1)'(NumStoreBuf));

  always_comb begin
    advance_pending = advance_valid;
    for (int unsigned stage = 1; stage <= 3; stage++) begin
      if (valid_q[stage] && use_q[stage].advance) advance_pending = 1'b1;
      if (valid_q[stage] && (op_q[stage].kind == PipeAdvance)) advance_pending = 1'b1;
    end
  end

  // a line write waits in a one-line buffer in front of each bank and goes to
  // the array in the next cycle without a read of that bank. A read is held
  // back only when the next write would find the buffer still full.
  logic tree_buffer_q, mac_buffer_q;
  logic [SetWidth-1:0] tree_buffer_set_q, mac_buffer_set_q;
  logic [WayWidth-1:0] tree_buffer_way_q, mac_buffer_way_q;
  logic [DataWidth-1:0] tree_buffer_data_q, mac_buffer_data_q;
  logic tree_buffer_busy, mac_buffer_busy;
  logic tree_held_q, mac_held_q;

  // an operation on the line that the stage-3 operation writes hits the way
  // that the buffer holds next, so it takes the line from the buffer and does
  // not need the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic follows_tree_write(input pipe_op_t op);
    return (op.kind == PipeUser) && (op_q[3].kind == PipeUser)
        && (op.tree_id == op_q[3].tree_id);
  endfunction

  function automatic logic follows_mac_write(input pipe_op_t op);
    return (op.kind inside {PipeUser, PipeStore}) && (op_q[3].kind == PipeStore)
        && (op.mac_id == op_q[3].mac_id);
  endfunction

  function automatic logic blocked(input usage_t need, input logic tree_follows,
                                   input logic mac_follows);
    logic stop;
    stop = 1'b0;
    if (need.tree_tag && (tree_busy_q != '0)) stop = 1'b1;
    if ((need.mac_tag || need.mac_write) && (mac_busy_q != '0)) stop = 1'b1;
    if (need.tree_read && valid_q[3] && use_q[3].tree_write && tree_buffer_busy
        && !tree_follows) stop = 1'b1;
    if (need.mac_tag && valid_q[3] && use_q[3].mac_write && mac_buffer_busy
        && !mac_follows) stop = 1'b1;
    if (need.victim && advance_pending) stop = 1'b1;
    if (need.advance && (advance_count >= AdvanceCountWidth'(AdvanceDepth - 4))) stop = 1'b1;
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
    user_request[0] = replay_valid_i
        && !blocked(usage_of(replay_i), follows_tree_write(replay_i), follows_mac_write(replay_i))
        && !(victim_waiting && usage_of(replay_i).advance);
    user_request[1] = mac_store_valid_i && store_room
        && !blocked(usage_of(store_op), 1'b0, follows_mac_write(store_op));
    user_request[2] = ctr_req_valid_i && park_free_i
        && !blocked(usage_of(new_op), follows_tree_write(new_op), follows_mac_write(new_op))
        && !(victim_waiting && usage_of(new_op).advance);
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

  // fixed priority, internal work first
  logic [NumSources-1:0] pick;
  logic issue;
  pipe_op_t op0;
  usage_t use0;
  always_comb begin
    pick = '0;
    for (int s = NumSources - 1; s >= 0; s--) begin
      if (source_eligible[s]) pick = NumSources'(1) << s;
    end
    op0 = user_op;
    for (int unsigned s = 0; s < NumSources - 1; s++) begin
      if (pick[s]) op0 = source_op[s];
    end
  end
  assign issue = (pick != '0);
  assign use0 = usage_of(op0);
  assign user_accept = pick[NumSources-1];

  assign advance_pop = pick[0];
  assign walk_op_ready_o = pick[1];
  assign wb_op_ready_o = pick[2];
  assign evict_ready_o = pick[4];
  assign replay_ready_o = user_accept && user_grant[0];
  assign mac_store_ready_o = user_accept && user_grant[1];
  assign ctr_req_ready_o = user_accept && user_grant[2];
  assign park_take_o = ctr_req_ready_o;
  assign park_take_op_o = new_op;

  always_comb begin
    tree_tag_read_o = issue && (use0.tree_tag || (op0.kind == PipeEvict));
    tree_tag_read_set_o = tree_set(op0.tree_id);
    mac_tag_read_o = issue && use0.mac_tag;
    mac_tag_read_set_o = mac_set(op0.mac_id);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_busy_q <= '0;
      mac_busy_q  <= '0;
    end else begin
      if (issue && use0.tree_struct) tree_busy_q <= 3'd4;
      else if (tree_busy_q != '0) tree_busy_q <= tree_busy_q - 1'b1;
      if (issue && use0.mac_struct) mac_busy_q <= 3'd4;
      else if (mac_busy_q != '0) mac_busy_q <= mac_busy_q - 1'b1;
    end
  end

  // stage 1: tag compare, victim choice and line read
  logic [Ways-1:0] tree_match, mac_match;
  logic tree_hit1, mac_hit1;
  logic [WayWidth-1:0] tree_way1, mac_way1, tree_victim1, mac_victim1;
  logic [SetWidth-1:0] tree_set1, mac_set1;

  assign tree_set1 = tree_set(op_q[1].tree_id);
  assign mac_set1  = mac_set(op_q[1].mac_id);

  always_comb begin
    logic [Ways-1:0] empty, clean, dirty, mac_empty, mac_unread, mac_clean, mac_dirty;
    logic [WayWidth-1:0] ptr, mac_ptr;
    logic mac_fill1;
    mac_fill1 = (op_q[1].kind == PipeMacFill);
    tree_way1 = '0;
    mac_way1  = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      tree_match[way] = tree_state_i[tree_set1][way].valid
          && (tree_tags_i[way] == MetaIdWidth'(op_q[1].tree_id));
      mac_match[way] = mac_state_i[mac_set1][way].valid
          && (mac_tags_i[way] == MetaIdWidth'(op_q[1].mac_id));
      if (tree_match[way]) tree_way1 = WayWidth'(way);
      if (mac_match[way]) mac_way1 = WayWidth'(way);
      empty[way] = !tree_state_i[tree_set1][way].valid;
      clean[way] = tree_state_i[tree_set1][way].valid
          && (tree_state_i[tree_set1][way].children == '0) && !tree_state_i[tree_set1][way].dirty;
      dirty[way] = tree_state_i[tree_set1][way].valid
          && (tree_state_i[tree_set1][way].children == '0) && tree_state_i[tree_set1][way].dirty;
      mac_empty[way] = !mac_state_i[mac_set1][way].valid;
      mac_unread[way] = mac_state_i[mac_set1][way].valid && !mac_state_i[mac_set1][way].filling
          && mac_state_i[mac_set1][way].unread && mac_fill1;
      mac_clean[way] = mac_state_i[mac_set1][way].valid && !mac_state_i[mac_set1][way].filling
          && !mac_unread[way] && (mac_state_i[mac_set1][way].dirty == '0);
      mac_dirty[way] = mac_state_i[mac_set1][way].valid && !mac_state_i[mac_set1][way].filling
          && !mac_unread[way] && (mac_state_i[mac_set1][way].dirty != '0);
    end
    tree_hit1 = (tree_match != '0);
    mac_hit1 = (mac_match != '0);

    // rotate from the set's pointer so that installs spread over the ways
    ptr = tree_victim_ptr_i[tree_set1];
    mac_ptr = mac_victim_ptr_i[mac_set1];
    tree_victim1 = ptr;
    mac_victim1 = mac_ptr;
    for (int unsigned step = Ways; step > 0; step--) begin
      logic [WayWidth-1:0] way;
      way = ptr + WayWidth'(step - 1);
      if (dirty[way]) tree_victim1 = way;
    end
    for (int unsigned step = Ways; step > 0; step--) begin
      logic [WayWidth-1:0] way;
      way = ptr + WayWidth'(step - 1);
      if (clean[way]) tree_victim1 = way;
    end
    for (int unsigned step = Ways; step > 0; step--) begin
      logic [WayWidth-1:0] way;
      way = ptr + WayWidth'(step - 1);
      if (empty[way]) tree_victim1 = way;
    end

    // a fill takes a mac line filled for parked reads last, even behind a
    // dirty line, because a fill that replaces the previous fill before its
    // reads replay can repeat for ever while no dirty line is written back.
    // a store takes it as a clean line, so a counter block's write-back never
    // waits for a mac write-back slot when a clean way is there
    for (int unsigned step = Ways; step > 0; step--) begin
      logic [WayWidth-1:0] way;
      way = mac_ptr + WayWidth'(step - 1);
      if (mac_unread[way]) mac_victim1 = way;
    end
    for (int unsigned step = Ways; step > 0; step--) begin
      logic [WayWidth-1:0] way;
      way = mac_ptr + WayWidth'(step - 1);
      if (mac_dirty[way]) mac_victim1 = way;
    end
    for (int unsigned step = Ways; step > 0; step--) begin
      logic [WayWidth-1:0] way;
      way = mac_ptr + WayWidth'(step - 1);
      if (mac_clean[way]) mac_victim1 = way;
    end
    for (int unsigned step = Ways; step > 0; step--) begin
      logic [WayWidth-1:0] way;
      way = mac_ptr + WayWidth'(step - 1);
      if (mac_empty[way]) mac_victim1 = way;
    end
    if (op_q[1].kind == PipeEvict) tree_victim1 = op_q[1].way;
  end

  // the line each stage-1 operation reads
  logic tree_skip1, mac_skip1;
  logic tree_read1, mac_read1;
  logic [WayWidth-1:0] tree_read_way1, mac_read_way1;
  always_comb begin
    tree_read1 = 1'b0;
    tree_read_way1 = tree_way1;
    mac_read1 = 1'b0;
    mac_read_way1 = mac_way1;
    if (valid_q[1]) begin
      unique case (op_q[1].kind)
        PipeUser, PipeProbe: tree_read1 = tree_hit1 && !tree_skip1;
        PipeInstall: begin
          tree_read1 = !tree_hit1;
          tree_read_way1 = tree_victim1;
        end
        PipeEvict: begin
          tree_read1 = 1'b1;
          tree_read_way1 = tree_victim1;
        end
        PipeAdvance, PipeParentRead: begin
          tree_read1 = !op_q[1].root;
          tree_read_way1 = op_q[1].way;
        end
        default: begin
        end
      endcase
      if (use_q[1].mac_tag) begin
        mac_read1 = !mac_skip1;
        if (!mac_hit1) mac_read_way1 = mac_victim1;
      end
    end
  end

  assign tree_data_read_o = tree_read1;
  assign tree_data_read_set_o = tree_set1;
  assign tree_data_read_way_o = tree_read_way1;
  assign mac_data_read_o = mac_read1;
  assign mac_data_read_set_o = mac_set1;
  assign mac_data_read_way_o = mac_read_way1;

  // stage 2 and 3 registers
  logic [3:2] tree_hit_q, mac_hit_q;
  logic [3:2][WayWidth-1:0] tree_way_q, mac_way_q, tree_victim_q, mac_victim_q;
  logic [3:2][WayWidth-1:0] tree_read_way_q, mac_read_way_q;
  logic [3:2][Ways-1:0][MetaIdWidth-1:0] tree_tags_q, mac_tags_q;
  logic [DataWidth-1:0] tree_data3_q, mac_data3_q;

  // stage 4 writes, forwarded to the reads they overtake
  logic tree_write4_q, tree_tag_write4_q, mac_write4_q, mac_tag_write4_q;
  logic [SetWidth-1:0] tree_write_set4_q, mac_write_set4_q;
  logic [WayWidth-1:0] tree_write_way4_q, mac_write_way4_q;
  logic [DataWidth-1:0] tree_write_data4_q, mac_write_data4_q;
  logic [Ways-1:0][MetaIdWidth-1:0] tree_tag_row4_q, mac_tag_row4_q;

  // a stage-1 hit on the line that the write buffer holds after this edge
  // takes the line from the buffer in stage 2, which leaves the bank free to
  // drain it
  always_comb begin
    logic [SetWidth-1:0] tree_next_set, mac_next_set;
    logic [WayWidth-1:0] tree_next_way, mac_next_way;
    tree_next_set = tree_write4_q ? tree_write_set4_q : tree_buffer_set_q;
    tree_next_way = tree_write4_q ? tree_write_way4_q : tree_buffer_way_q;
    mac_next_set = mac_write4_q ? mac_write_set4_q : mac_buffer_set_q;
    mac_next_way = mac_write4_q ? mac_write_way4_q : mac_buffer_way_q;
    tree_skip1 = (tree_write4_q || tree_held_q) && (tree_next_set == tree_set1)
        && tree_match[tree_next_way];
    mac_skip1 = (mac_write4_q || mac_held_q) && (mac_next_set == mac_set1)
        && mac_match[mac_next_way];
  end

  logic [DataWidth-1:0] tree_data2, mac_data2, tree_data3, mac_data3;
  logic [SetWidth-1:0] tree_set2, mac_set2, tree_set3, mac_set3;

  assign tree_set2 = tree_set(op_q[2].tree_id);
  assign mac_set2  = mac_set(op_q[2].mac_id);
  assign tree_set3 = tree_set(op_q[3].tree_id);
  assign mac_set3  = mac_set(op_q[3].mac_id);

  always_comb begin
    tree_data2 = tree_data_i;
    mac_data2  = mac_data_i;
    if (tree_held_q && (tree_buffer_set_q == tree_set2)
        && (tree_buffer_way_q == tree_read_way_q[2])) begin
      tree_data2 = tree_buffer_data_q;
    end
    if (mac_held_q && (mac_buffer_set_q == mac_set2) && (mac_buffer_way_q == mac_read_way_q[2])) begin
      mac_data2 = mac_buffer_data_q;
    end
    if (tree_write4_q && (tree_write_set4_q == tree_set2)
        && (tree_write_way4_q == tree_read_way_q[2])) begin
      tree_data2 = tree_write_data4_q;
    end
    if (mac_write4_q && (mac_write_set4_q == mac_set2) && (mac_write_way4_q == mac_read_way_q[2])) begin
      mac_data2 = mac_write_data4_q;
    end
    tree_data3 = tree_data3_q;
    mac_data3  = mac_data3_q;
    if (tree_write4_q && (tree_write_set4_q == tree_set3)
        && (tree_write_way4_q == tree_read_way_q[3])) begin
      tree_data3 = tree_write_data4_q;
    end
    if (mac_write4_q && (mac_write_set4_q == mac_set3) && (mac_write_way4_q == mac_read_way_q[3])) begin
      mac_data3 = mac_write_data4_q;
    end
  end

  // lines in flight, looked up in stage 2
  logic [3:3] tree_mshr_hit_q, tree_mshr_walk_q, mac_mshr_hit_q, tree_in_wb_q, mac_in_wb_q;
  logic [WalkIdxWidth-1:0] tree_mshr_owner_q;
  logic victim_mshr_hit_q;
  logic fwb_hit_q;
  logic [FwbIdxWidth-1:0] fwb_idx_q;
  logic [MshrIdxWidth-1:0] mac_mshr_idx_q;
  logic tree_in_wb2, mac_in_wb2;

  assign mshr_find_line_o[0] = '{is_mac: 1'b0, id: op_q[2].tree_id};
  assign mshr_find_line_o[1] = '{is_mac: 1'b1, id: MetaIdWidth'(op_q[2].mac_id)};
  assign fwb_find_line_o = '{is_mac: 1'b0, id: op_q[2].tree_id};
  assign mshr_find_line_o[2] = '{is_mac: 1'b0, id: tree_tags_q[2][tree_victim_q[2]]};

  always_comb begin
    tree_in_wb2 = 1'b0;
    mac_in_wb2  = 1'b0;
    for (int unsigned slot = 0; slot < NumWb; slot++) begin
      if (wb_active_i[slot] && (wb_line_i[slot] == mshr_find_line_o[0])) tree_in_wb2 = 1'b1;
      if (wb_active_i[slot] && (wb_line_i[slot] == mshr_find_line_o[1])) mac_in_wb2 = 1'b1;
    end
  end

  assign mshr_read_o = valid_q[2] && (((op_q[2].kind == PipeInstall) && !op_q[2].zero)
      || (op_q[2].kind == PipeMacFill));
  assign mshr_read_idx_o = op_q[2].mshr;
  assign mshr_read_busy_o = mshr_read_o;

  // first initialization waiting for a sweep of its group
  logic init_first, init_park, init_wait_q;
  logic [PageRelWidth-SlotWidth-1:0] init_group_q;

  // stage 3 context
  logic walk_page_hit;
  logic [WalkIdxWidth-1:0] walk_page_idx;
  logic store_line_hit, store_field_hit;
  logic [MacWidth-1:0] store_value;
  always_comb begin
    walk_page_hit = 1'b0;
    walk_page_idx = '0;
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      // a first initialization also holds the pages under its level-1 node
      if (walk_active_i[w] && ((walk_page_i[w] == op_q[3].page)
          || (walk_init_first_i[w] && ((walk_page_i[w] >> 3) == (op_q[3].page >> 3))))) begin
        walk_page_hit = 1'b1;
        walk_page_idx = WalkIdxWidth'(w);
      end
    end
    store_line_hit = 1'b0;
    store_field_hit = 1'b0;
    store_value = '0;
    for (int unsigned e = 0; e < NumStoreBuf; e++) begin
      if (store_valid_q[e] && (store_line_q[e] == op_q[3].mac_id)) begin
        store_line_hit = 1'b1;
        if (store_field_q[e] == FieldWidth'(op_q[3].line[MacGroupShift-1:0])) begin
          store_field_hit = 1'b1;
          store_value = store_mac_q[e];
        end
      end
    end
  end

  // while a first initialization drops its blocks and node, none of them is
  // evicted, so that a node is never written back with a counter for a
  // dropped block
  logic victim_held;
  always_comb begin
    tree_id_t victim;
    victim = tree_tags_q[3][tree_victim_q[3]];
    victim_held = 1'b0;
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      if (walk_init_drop_i[w]
          && (((victim.level == 3'd1) && (victim.index == (walk_page_i[w] >> 3)))
              || ((victim.level == 3'd0) && ((victim.index >> 3) == (walk_page_i[w] >> 3))))) begin
        victim_held = 1'b1;
      end
    end
  end

  // stage 3 execution
  logic rsp_valid3;
  ctr_rsp_t rsp3;
  logic tree_write3, tree_tag_write3, mac_write3, mac_tag_write3;
  logic [DataWidth-1:0] tree_write_data3, mac_write_data3;
  logic [WayWidth-1:0] tree_write_way3, mac_write_way3;
  logic [Ways-1:0][MetaIdWidth-1:0] tree_tag_row3, mac_tag_row3;
  logic tree_line_write3, mac_line_write3;
  logic [WayWidth-1:0] tree_line_way3, mac_line_way3;
  logic store_push3, store_pop3, advance_push3, fill_alloc3;
  advance_t advance3;

  ang_tree_exec #(
    .Sets(Sets)
  ) u_exec (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(valid_q[3]),
    .op_i(op_q[3]),
    .top_level_i(top_level_i),
    .tree_hit_i(tree_hit_q[3]),
    .tree_way_i(tree_way_q[3]),
    .tree_victim_i(tree_victim_q[3]),
    .tree_tags_i(tree_tags_q[3]),
    .tree_data_i(tree_data3),
    .tree_state_i(tree_state_i),
    .mac_hit_i(mac_hit_q[3]),
    .mac_way_i(mac_way_q[3]),
    .mac_victim_i(mac_victim_q[3]),
    .mac_tags_i(mac_tags_q[3]),
    .mac_data_i(mac_data3),
    .mac_state_i(mac_state_i),
    .mshr_data_i(mshr_read_data_i),
    .restore_data_i(restore_data_i),
    .tree_mshr_hit_i(tree_mshr_hit_q[3]),
    .tree_mshr_walk_i(tree_mshr_walk_q[3]),
    .tree_mshr_owner_i(tree_mshr_owner_q),
    .mac_mshr_hit_i(mac_mshr_hit_q[3]),
    .mac_mshr_idx_i(mac_mshr_idx_q),
    .tree_in_wb_i(tree_in_wb_q[3]),
    .victim_mshr_hit_i(victim_mshr_hit_q),
    .victim_held_i(victim_held),
    .stale_o(stale_o),
    .fwb_hit_i(fwb_hit_q),
    .fwb_idx_i(fwb_idx_q),
    .fwb_free_o(fwb_free_o),
    .fwb_free_idx_o(fwb_free_idx_o),
    .mac_in_wb_i(mac_in_wb_q[3]),
    .fill_ready_i(fill_alloc_ready_i),
    .fill_idx_i(fill_alloc_idx_i),
    .walk_page_hit_i(walk_page_hit),
    .walk_page_idx_i(walk_page_idx),
    .walk_free_i(walk_free_i),
    .walk_free_idx_i(walk_free_idx_i),
    .tree_wb_free_i(tree_wb_free_i),
    .mac_wb_free_i(mac_wb_free_i),
    .advance_pending_i(advance_valid),
    .store_line_hit_i(store_line_hit),
    .store_field_hit_i(store_field_hit),
    .store_value_i(store_value),
    .store_full_i(store_count == StoreCountWidth'(NumStoreBuf)),
    .ctx_i(ctx_i),
    .init_wait_i(init_wait_q),
    .init_group_i(init_group_q),
    .source_i(source_i),
    .root_i(root_i),
    .rsp_valid_o(rsp_valid3),
    .rsp_o(rsp3),
    .park_o(park_o),
    .result_o(result_o),
    .parent_result_o(parent_result_o),
    .store_pop_o(store_pop3),
    .store_push_o(store_push3),
    .tree_write_o(tree_write3),
    .tree_write_data_o(tree_write_data3),
    .tree_write_way_o(tree_write_way3),
    .tree_tag_write_o(tree_tag_write3),
    .tree_tag_row_o(tree_tag_row3),
    .tree_line_write_o(tree_line_write3),
    .tree_line_way_o(tree_line_way3),
    .tree_line_state_o(tree_line_state_o),
    .tree_line_children_o(tree_line_children_o),
    .tree_line_install_o(tree_line_install_o),
    .child_inc_o(tree_child_inc_o),
    .child_inc_set_o(tree_child_inc_set_o),
    .child_inc_way_o(tree_child_inc_way_o),
    .child_dec_o(tree_child_dec_o),
    .child_dec_set_o(tree_child_dec_set_o),
    .child_dec_way_o(tree_child_dec_way_o),
    .mac_write_o(mac_write3),
    .mac_write_data_o(mac_write_data3),
    .mac_write_way_o(mac_write_way3),
    .mac_tag_write_o(mac_tag_write3),
    .mac_tag_row_o(mac_tag_row3),
    .mac_line_write_o(mac_line_write3),
    .mac_line_way_o(mac_line_way3),
    .mac_line_state_o(mac_line_state_o),
    .mac_line_install_o(mac_line_install_o),
    .wb_alloc_o(wb_alloc_o),
    .wb_data_o(wb_data_o),
    .fill_alloc_o(fill_alloc3),
    .walk_alloc_o(walk_alloc_o),
    .walk_kind_o(walk_kind_o),
    .advance_push_o(advance_push3),
    .advance_o(advance3),
    .source_take_o(source_take_o),
    .root_write_o(root_write_o),
    .root_idx_o(root_idx_o),
    .ctx_alloc_o(ctx_alloc_o),
    .ctx_idx_o(ctx_idx_o),
    .ctx_new_o(ctx_new_o),
    .ctx_mark_o(ctx_mark_o),
    .init_first_o(init_first),
    .init_park_o(init_park),
    .pressure_o(pressure_o),
    .block_changed_o(block_changed_o)
  );

  assign walk_page_o = op_q[3].page;

  // the one first initialization in the unit, while it waits for a sweep of
  // its group. operations parked behind it are woken when it moves on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_wait_q  <= 1'b0;
      init_group_q <= '0;
    end else if (init_first) begin
      init_wait_q  <= init_park;
      init_group_q <= op_q[3].page[PageRelWidth-1:SlotWidth];
    end
  end

  assign init_release_o = init_wait_q && init_first && !init_park;
  assign restore_owner_o = op_q[3].owner;
  assign ctx_line_o = op_q[3].line;
  assign fill_alloc_o = fill_alloc3;

  assign fill_alloc_line_o = '{is_mac: 1'b1, id: MetaIdWidth'(op_q[3].mac_id)};

  // the stage-2 lookup does not see the fill allocated beside it, so a read of
  // the same MAC line one cycle behind would start a second fill
  logic mac_fill_follows;
  assign mac_fill_follows = fill_alloc3 && valid_q[2] && (op_q[2].mac_id == op_q[3].mac_id);
  assign tree_line_write_o = tree_line_write3;
  assign tree_line_set_o = tree_set3;
  assign tree_line_way_o = tree_line_way3;
  assign mac_line_write_o = mac_line_write3;
  assign mac_line_set_o = mac_set3;
  assign mac_line_way_o = mac_line_way3;
  assign store_push = store_push3;
  assign store_pop = store_pop3;
  assign advance_push = advance_push3;
  assign advance_in = advance3;

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      op_q <= '0;
      use_q <= '0;
      tree_hit_q <= '0;
      mac_hit_q <= '0;
      tree_way_q <= '0;
      mac_way_q <= '0;
      tree_victim_q <= '0;
      mac_victim_q <= '0;
      tree_read_way_q <= '0;
      mac_read_way_q <= '0;
      tree_mshr_hit_q <= '0;
      victim_mshr_hit_q <= 1'b0;
      fwb_hit_q <= 1'b0;
      fwb_idx_q <= '0;
      stale_walk_o <= '0;
      tree_mshr_walk_q <= '0;
      tree_mshr_owner_q <= '0;
      mac_mshr_hit_q <= '0;
      mac_mshr_idx_q <= '0;
      tree_in_wb_q <= '0;
      mac_in_wb_q <= '0;
      tree_write4_q <= 1'b0;
      tree_tag_write4_q <= 1'b0;
      mac_write4_q <= 1'b0;
      mac_tag_write4_q <= 1'b0;
      tree_write_set4_q <= '0;
      mac_write_set4_q <= '0;
      tree_write_way4_q <= '0;
      mac_write_way4_q <= '0;
      ctr_rsp_valid_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[3:1], issue};
      op_q <= {op_q[3:1], op0};
      use_q <= {use_q[3:1], use0};
      tree_hit_q <= {tree_hit_q[2], tree_hit1};
      mac_hit_q <= {mac_hit_q[2], mac_hit1};
      tree_way_q <= {tree_way_q[2], tree_way1};
      mac_way_q <= {mac_way_q[2], mac_way1};
      tree_victim_q <= {tree_victim_q[2], tree_victim1};
      mac_victim_q <= {mac_victim_q[2], mac_victim1};
      tree_read_way_q <= {tree_read_way_q[2], tree_read_way1};
      mac_read_way_q <= {mac_read_way_q[2], mac_read_way1};
      tree_mshr_hit_q <= mshr_find_hit_i[0];
      fwb_hit_q <= fwb_find_hit_i;
      fwb_idx_q <= fwb_find_idx_i;
      victim_mshr_hit_q <= mshr_find_hit_i[2] && mshr_walk_owned_i[mshr_find_idx_i[2]];
      stale_walk_o <= mshr_walk_i[mshr_find_idx_i[2]];
      tree_mshr_walk_q <= mshr_walk_owned_i[mshr_find_idx_i[0]];
      tree_mshr_owner_q <= mshr_walk_i[mshr_find_idx_i[0]];
      mac_mshr_hit_q <= mshr_find_hit_i[1] || mac_fill_follows;
      mac_mshr_idx_q <= mac_fill_follows ? fill_alloc_idx_i : mshr_find_idx_i[1];
      tree_in_wb_q <= tree_in_wb2;
      mac_in_wb_q <= mac_in_wb2;
      tree_write4_q <= tree_write3;
      tree_tag_write4_q <= tree_tag_write3;
      mac_write4_q <= mac_write3;
      mac_tag_write4_q <= mac_tag_write3;
      tree_write_set4_q <= tree_set3;
      mac_write_set4_q <= mac_set3;
      tree_write_way4_q <= tree_write_way3;
      mac_write_way4_q <= mac_write_way3;
      ctr_rsp_valid_o <= rsp_valid3;
    end
  end

  // wide payloads without reset
  always_ff @(posedge clk_i) begin
    tree_tags_q <= {tree_tags_q[2], tree_tags_i};
    mac_tags_q <= {mac_tags_q[2], mac_tags_i};
    tree_data3_q <= tree_data2;
    mac_data3_q <= mac_data2;
    tree_write_data4_q <= tree_write_data3;
    mac_write_data4_q <= mac_write_data3;
    tree_tag_row4_q <= tree_tag_row3;
    mac_tag_row4_q <= mac_tag_row3;
    ctr_rsp_o <= rsp3;
  end

  // write buffers
  logic tree_drain, mac_drain;
  assign tree_buffer_busy = tree_write4_q || (tree_buffer_q && valid_q[1] && use_q[1].tree_read);
  assign mac_buffer_busy = mac_write4_q || (mac_buffer_q && valid_q[1] && use_q[1].mac_tag);
  assign tree_drain = tree_buffer_q && !tree_read1;
  assign mac_drain = mac_buffer_q && !mac_read1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_buffer_q <= 1'b0;
      mac_buffer_q <= 1'b0;
      tree_held_q <= 1'b0;
      mac_held_q <= 1'b0;
      tree_buffer_set_q <= '0;
      mac_buffer_set_q <= '0;
      tree_buffer_way_q <= '0;
      mac_buffer_way_q <= '0;
    end else begin
      if (tree_write4_q) begin
        tree_buffer_q <= 1'b1;
        tree_held_q <= 1'b1;
        tree_buffer_set_q <= tree_write_set4_q;
        tree_buffer_way_q <= tree_write_way4_q;
      end else if (tree_drain) begin
        tree_buffer_q <= 1'b0;
      end
      if (mac_write4_q) begin
        mac_buffer_q <= 1'b1;
        mac_held_q <= 1'b1;
        mac_buffer_set_q <= mac_write_set4_q;
        mac_buffer_way_q <= mac_write_way4_q;
      end else if (mac_drain) begin
        mac_buffer_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tree_write4_q) tree_buffer_data_q <= tree_write_data4_q;
    if (mac_write4_q) mac_buffer_data_q <= mac_write_data4_q;
  end

  assign tree_data_write_o = tree_drain;
  assign tree_data_write_set_o = tree_buffer_set_q;
  assign tree_data_write_way_o = tree_buffer_way_q;
  assign tree_data_write_data_o = tree_buffer_data_q;
  assign tree_tag_write_o = tree_tag_write4_q;
  assign tree_tag_write_set_o = tree_write_set4_q;
  assign tree_tag_write_row_o = tree_tag_row4_q;
  assign mac_data_write_o = mac_drain;
  assign mac_data_write_set_o = mac_buffer_set_q;
  assign mac_data_write_way_o = mac_buffer_way_q;
  assign mac_data_write_data_o = mac_buffer_data_q;
  assign mac_tag_write_o = mac_tag_write4_q;
  assign mac_tag_write_set_o = mac_write_set4_q;
  assign mac_tag_write_row_o = mac_tag_row4_q;

  // stores that missed, replayed in order from the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_q <= '0;
      store_line_q  <= '0;
      store_field_q <= '0;
      store_mac_q   <= '0;
    end else begin
      logic [NumStoreBuf-1:0] valid_next;
      logic [NumStoreBuf-1:0][MacIdWidth-1:0] line_next;
      logic [NumStoreBuf-1:0][FieldWidth-1:0] field_next;
      logic [NumStoreBuf-1:0][MacWidth-1:0] mac_next;
      valid_next = store_valid_q;
      line_next  = store_line_q;
      field_next = store_field_q;
      mac_next   = store_mac_q;
      if (store_pop) begin
        valid_next = valid_next >> 1;
        line_next  = line_next >> MacIdWidth;
        field_next = field_next >> FieldWidth;
        mac_next   = mac_next >> MacWidth;
      end
      if (store_push) begin
        for (int e = NumStoreBuf - 1; e >= 0; e--) begin
          if (!valid_next[e]) begin
            line_next[e]  = op_q[3].mac_id;
            field_next[e] = op_q[3].field;
            mac_next[e]   = op_q[3].mac;
          end
        end
        valid_next = (valid_next << 1) | NumStoreBuf'(1);
      end
      store_valid_q <= valid_next;
      store_line_q  <= line_next;
      store_field_q <= field_next;
      store_mac_q   <= mac_next;
    end
  end

  always_comb begin
    store_count = '0;
    for (int unsigned e = 0; e < NumStoreBuf; e++)
    store_count += StoreCountWidth'(store_valid_q[e]);
  end

  // counter advances of parents, one a cycle
  ang_fifo #(
    .Width($bits(advance_t)),
    .Depth(AdvanceDepth)
  ) u_advance (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(1'b0),
    .push_valid_i(advance_push),
    .push_ready_o(advance_ready),
    .push_data_i(advance_in),
    .pop_valid_o(advance_valid),
    .pop_ready_i(advance_pop),
    .pop_data_o(advance_head),
    .count_o(advance_count)
  );

  assign busy_o = (valid_q != '0) || advance_valid || (store_valid_q != '0);

  `ANG_ASSERT_HANDSHAKE(pipe_ctr_req, ctr_req_valid_i, ctr_req_ready_o, ctr_req_i)
  `ANG_ASSERT_HANDSHAKE(pipe_mac_store, mac_store_valid_i, mac_store_ready_o, mac_store_i)
  `ANG_ASSERT_ONEHOT0(pipe_one_source, pick)
  `ANG_ASSERT(pipe_advance_room, advance_push |-> advance_ready)
  `ANG_ASSERT(pipe_store_room,
              store_push |-> (store_count < StoreCountWidth'(NumStoreBuf)) || store_pop)
  // a write that finds the buffer full drains it in a cycle without a read
  `ANG_ASSERT(pipe_tree_buffer_drains, tree_write4_q && tree_buffer_q |-> tree_drain)
  `ANG_ASSERT(pipe_mac_buffer_drains, mac_write4_q && mac_buffer_q |-> mac_drain)
  `ANG_ASSERT(pipe_tree_tag_port, !(tree_tag_write4_q && tree_tag_read_o))
  `ANG_ASSERT(pipe_mac_tag_port, !(mac_tag_write4_q && mac_tag_read_o))
  `ANG_ASSERT(pipe_single_hit_tree, valid_q[1] && use_q[1].tree_tag |-> $onehot0(tree_match))
  `ANG_ASSERT(pipe_single_hit_mac, valid_q[1] && use_q[1].mac_tag |-> $onehot0(mac_match))

endmodule
