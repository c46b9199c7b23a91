`include "ang_assert.svh"

module ang_tree_exec
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                      valid_i,
  // the park index and the retry flag are read elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  input pipe_op_t                  op_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic     [LevelWidth-1:0] top_level_i,

  // counter blocks and nodes
  input logic                                         tree_hit_i,
  input logic        [ WayWidth-1:0]                  tree_way_i,
  input logic        [ WayWidth-1:0]                  tree_victim_i,
  input logic        [     Ways-1:0][MetaIdWidth-1:0] tree_tags_i,
  input logic        [DataWidth-1:0]                  tree_data_i,
  input tree_state_t [     Sets-1:0][       Ways-1:0] tree_state_i,

  // mac lines
  input logic                                        mac_hit_i,
  input logic       [ WayWidth-1:0]                  mac_way_i,
  input logic       [ WayWidth-1:0]                  mac_victim_i,
  input logic       [     Ways-1:0][MetaIdWidth-1:0] mac_tags_i,
  input logic       [DataWidth-1:0]                  mac_data_i,
  input mac_state_t [     Sets-1:0][       Ways-1:0] mac_state_i,

  // ways held for parked operations, and the mac lines that fills install
  input  logic [        Ways-1:0] tree_held_i,
  input  logic [        Ways-1:0] mac_held_i,
  output logic                    fill_install_o,
  output logic [    WayWidth-1:0] fill_way_o,
  output logic                    fill_block_o,
  output logic [MshrIdxWidth-1:0] fill_block_mshr_o,
  output logic [    WayWidth-1:0] fill_block_way_o,

  // lines in flight
  input  logic [   DataWidth-1:0] mshr_data_i,
  input  logic [   DataWidth-1:0] restore_data_i,
  input  logic                    tree_mshr_hit_i,
  input  logic                    tree_mshr_walk_i,
  input  logic [WalkIdxWidth-1:0] tree_mshr_owner_i,
  input  logic                    mac_mshr_hit_i,
  input  logic [MshrIdxWidth-1:0] mac_mshr_idx_i,
  input  logic                    tree_in_wb_i,
  input  logic                    victim_mshr_hit_i,
  input  logic                    victim_held_i,
  input  logic                    fwb_hit_i,
  input  logic [ FwbIdxWidth-1:0] fwb_idx_i,
  input  logic [   DataWidth-1:0] fwb_data_i,
  input  logic [   NumFields-1:0] fwb_fields_i,
  output logic                    fwb_free_o,
  output logic [ FwbIdxWidth-1:0] fwb_free_idx_o,
  output logic                    fwb_mac_push_o,
  output logic                    stale_o,
  input  logic                    mac_in_wb_i,
  input  logic                    fill_ready_i,
  input  logic [MshrIdxWidth-1:0] fill_idx_i,
  input  logic                    fill_open_i,
  input  logic [ParkIdxWidth-1:0] reserve_park_i,
  input  turns_t                  turns_i,
  input  logic                    walk_page_hit_i,
  input  logic [WalkIdxWidth-1:0] walk_page_idx_i,
  input  logic                    walk_group_hit_i,
  input  logic [WalkIdxWidth-1:0] walk_group_idx_i,
  input  logic                    walk_free_i,
  input  logic [WalkIdxWidth-1:0] walk_free_idx_i,
  input  logic                    tree_wb_free_i,
  input  logic                    mac_wb_free_i,
  input  logic                    advance_pending_i,

  // pending stores, sweep contexts, counters
  input logic                                                          store_line_hit_i,
  input logic                                                          store_field_hit_i,
  input logic       [              MacWidth-1:0]                       store_value_i,
  input logic                                                          store_full_i,
  input sweep_ctx_t [           NumSweepCtx-1:0]                       ctx_i,
  input logic                                                          init_wait_i,
  input logic       [PageRelWidth-SlotWidth-1:0]                       init_group_i,
  input logic       [            MajorWidth-1:0]                       source_i,
  input logic       [               NumRoot-1:0][NodeCounterWidth-1:0] root_i,

  // results
  output logic         rsp_valid_o,
  output ctr_rsp_t     rsp_o,
  output park_update_t park_o,
  output pipe_result_t result_o,
  output logic         parent_result_o,
  output logic         store_pop_o,
  output logic         store_push_o,

  output logic                                         tree_write_o,
  output logic        [DataWidth-1:0]                  tree_write_data_o,
  output logic        [ WayWidth-1:0]                  tree_write_way_o,
  output logic                                         tree_tag_write_o,
  output logic        [     Ways-1:0][MetaIdWidth-1:0] tree_tag_row_o,
  output logic                                         tree_line_write_o,
  output logic        [ WayWidth-1:0]                  tree_line_way_o,
  output tree_state_t                                  tree_line_state_o,
  output logic                                         tree_line_children_o,
  output logic                                         tree_line_install_o,
  output logic                                         child_inc_o,
  output logic        [ SetWidth-1:0]                  child_inc_set_o,
  output logic        [ WayWidth-1:0]                  child_inc_way_o,
  output logic                                         child_dec_o,
  output logic        [ SetWidth-1:0]                  child_dec_set_o,
  output logic        [ WayWidth-1:0]                  child_dec_way_o,

  output logic                                        mac_write_o,
  output logic       [DataWidth-1:0]                  mac_write_data_o,
  output logic       [ WayWidth-1:0]                  mac_write_way_o,
  output logic                                        mac_tag_write_o,
  output logic       [     Ways-1:0][MetaIdWidth-1:0] mac_tag_row_o,
  output logic                                        mac_line_write_o,
  output logic       [ WayWidth-1:0]                  mac_line_way_o,
  output mac_state_t                                  mac_line_state_o,
  output logic                                        mac_line_install_o,

  output wb_alloc_t                      wb_alloc_o,
  output logic       [    DataWidth-1:0] wb_data_o,
  output logic                           fill_alloc_o,
  output logic                           walk_alloc_o,
  output walk_kind_e                     walk_kind_o,
  output logic                           advance_push_o,
  output advance_t                       advance_o,
  output logic                           source_take_o,
  output logic                           root_write_o,
  output logic       [    SlotWidth-1:0] root_idx_o,
  output logic                           ctx_alloc_o,
  output logic       [SweepCtxWidth-1:0] ctx_idx_o,
  output sweep_ctx_t                     ctx_new_o,
  output logic                           ctx_mark_o,
  output logic                           init_first_o,
  output logic                           init_park_o,
  output logic                           pressure_o,
  output logic                           block_changed_o
);

  function automatic logic [SetWidth-1:0] set_of(input tree_id_t id);
    return (Sets > 1) ? SetWidth'(tree_set_hash(id)) : '0;
  endfunction

  // the looked-up lines as they stand now
  logic [SetWidth-1:0] tree_set, mac_set;
  tree_state_t hit_state, victim_state;
  mac_state_t mac_hit_state, mac_victim_state;
  logic tree_hit, mac_hit;
  tree_id_t victim_id, parent, victim_parent;
  logic [NodeCounterWidth-1:0] fresh_counter;

  assign tree_set = set_of(op_i.tree_id);
  assign mac_set = (Sets > 1) ? SetWidth'(op_i.mac_id) : '0;
  assign hit_state = tree_state_i[tree_set][tree_way_i];
  assign victim_state = tree_state_i[tree_set][tree_victim_i];
  assign mac_hit_state = mac_state_i[mac_set][mac_way_i];
  assign mac_victim_state = mac_state_i[mac_set][mac_victim_i];
  logic [(1 << MacGroupShift)-1:0] line_fields;
  assign line_fields = mac_hit_state.fields[(1<<MacGroupShift)-1:0];
  logic unused_victim_fields;
  assign unused_victim_fields = ^mac_victim_state.fields;
  assign tree_hit = tree_hit_i && hit_state.valid;
  assign mac_hit = mac_hit_i && mac_hit_state.valid;
  assign victim_id = tree_tags_i[tree_victim_i];
  assign parent = parent_id(op_i.tree_id);
  assign victim_parent = parent_id(victim_id);
  assign fresh_counter = source_i[NodeCounterWidth-1:0];

  // sweep context of the page
  logic under_sweep, unswept, ctx_free_any;
  logic [SweepCtxWidth-1:0] ctx_match, ctx_free;
  always_comb begin
    under_sweep = 1'b0;
    ctx_match = '0;
    ctx_free_any = 1'b0;
    ctx_free = '0;
    for (int c = NumSweepCtx - 1; c >= 0; c--) begin
      if (ctx_i[c].valid && (ctx_i[c].page == op_i.page)) begin
        under_sweep = 1'b1;
        ctx_match   = SweepCtxWidth'(c);
      end
      if (!ctx_i[c].valid) begin
        ctx_free_any = 1'b1;
        ctx_free = SweepCtxWidth'(c);
      end
    end
  end
  assign unswept = under_sweep && !ctx_i[ctx_match].swept[op_i.line];

  // while another operation has the context turn, an overflow takes a context
  // only when both are free
  logic ctx_turn_waits;
  always_comb begin
    ctx_turn_waits = turns_i.ctx_taken && (op_i.park != turns_i.ctx_owner);
    for (int c = 0; c < NumSweepCtx; c++) begin
      if (!ctx_i[c].valid && (ctx_free != SweepCtxWidth'(c))) ctx_turn_waits = 1'b0;
    end
  end

  // a first initialization and the sweeps of its group are ordered here, so
  // that no sweep runs over a sibling page whose counters the node reset drops
  logic [PageRelWidth-SlotWidth-1:0] group;
  logic group_under_sweep, group_init_waits;
  assign group = op_i.page[PageRelWidth-1:SlotWidth];
  always_comb begin
    group_under_sweep = 1'b0;
    for (int c = 0; c < NumSweepCtx; c++) begin
      if (ctx_i[c].valid && (ctx_i[c].page[PageRelWidth-1:SlotWidth] == group)) begin
        group_under_sweep = 1'b1;
      end
    end
  end
  assign group_init_waits = init_wait_i && (init_group_i == group);

  // counter block fields
  logic [MajorWidth-1:0] major;
  logic [MinorWidth-1:0] minor;
  logic [FieldWidth-1:0] field;
  assign major = tree_data_i[MajorWidth-1:0];
  assign minor = block_minor(tree_data_i, op_i.line);
  assign field = FieldWidth'(op_i.line[MacGroupShift-1:0]);

  // victim choice for an install, checked again against the present state
  logic tree_victim_free, tree_victim_clean, tree_victim_dirty;
  logic mac_victim_free, mac_victim_clean, mac_victim_dirty;
  assign tree_victim_free = !victim_state.valid;
  assign tree_victim_clean = victim_state.valid && (victim_state.children == '0)
      && !victim_state.dirty && !victim_held_i && !tree_held_i[tree_victim_i];
  assign tree_victim_dirty = victim_state.valid && (victim_state.children == '0)
      && victim_state.dirty && tree_wb_free_i && !advance_pending_i && !victim_held_i
      && !tree_held_i[tree_victim_i];
  // a walk that also holds the leaving line has a copy that may now be stale
  assign stale_o = valid_i && (op_i.kind inside {PipeInstall, PipeEvict}) && victim_mshr_hit_i
      && (tree_victim_clean || tree_victim_dirty)
      && ((op_i.kind == PipeEvict) || !tree_hit_i || !hit_state.valid);
  assign mac_victim_free = !mac_victim_state.valid;
  assign mac_victim_clean = mac_victim_state.valid && !mac_victim_state.filling
      && (mac_victim_state.dirty == '0) && !mac_held_i[mac_victim_i];
  assign mac_victim_dirty = mac_victim_state.valid && !mac_victim_state.filling
      && (mac_victim_state.dirty != '0) && mac_wb_free_i && !mac_held_i[mac_victim_i];

  // stores and fills of mac lines
  logic mac_ok, mac_result_valid, mac_store_pop, mac_store_push;
  logic mac_op_write, mac_op_tag_write, mac_op_line_write, mac_op_line_install;
  logic [DataWidth-1:0] mac_op_write_data, mac_wb_data;
  logic [WayWidth-1:0] mac_op_write_way, mac_op_line_way, mac_fill_way;
  logic [Ways-1:0][MetaIdWidth-1:0] mac_op_tag_row;
  mac_state_t mac_op_line_state;
  wb_alloc_t mac_wb_alloc;
  logic mac_fwb_free, mac_fwb_push, mac_fill_install;

  ang_tree_exec_mac u_mac (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(valid_i),
    .op_i(op_i),
    .mac_hit_i(mac_hit),
    .mac_hit_state_i(mac_hit_state),
    .mac_way_i(mac_way_i),
    .mac_victim_i(mac_victim_i),
    .mac_victim_fields_i(mac_victim_state.dirty),
    .mac_victim_dirty_i(mac_victim_dirty),
    .mac_room_i(mac_victim_free || mac_victim_clean || mac_victim_dirty),
    .mac_tags_i(mac_tags_i),
    .mac_data_i(mac_data_i),
    .mac_mshr_hit_i(mac_mshr_hit_i),
    .mshr_data_i(mshr_data_i),
    .restore_data_i(restore_data_i),
    .store_line_hit_i(store_line_hit_i),
    .fwb_hit_i(fwb_hit_i),
    .fwb_data_i(fwb_data_i),
    .fwb_fields_i(fwb_fields_i),
    .ok_o(mac_ok),
    .result_valid_o(mac_result_valid),
    .store_pop_o(mac_store_pop),
    .store_push_o(mac_store_push),
    .mac_write_o(mac_op_write),
    .mac_write_data_o(mac_op_write_data),
    .mac_write_way_o(mac_op_write_way),
    .mac_tag_write_o(mac_op_tag_write),
    .mac_tag_row_o(mac_op_tag_row),
    .mac_line_write_o(mac_op_line_write),
    .mac_line_way_o(mac_op_line_way),
    .mac_line_state_o(mac_op_line_state),
    .mac_line_install_o(mac_op_line_install),
    .wb_alloc_o(mac_wb_alloc),
    .wb_data_o(mac_wb_data),
    .fwb_free_o(mac_fwb_free),
    .fwb_mac_push_o(mac_fwb_push),
    .fill_install_o(mac_fill_install),
    .fill_way_o(mac_fill_way)
  );

  always_comb begin
    logic [ DataWidth-1:0] block;
    logic [MinorWidth-1:0] new_minor;
    logic write_block, served;
    logic [MacWidth-1:0] mac_value;

    rsp_valid_o = 1'b0;
    rsp_o = '0;
    rsp_o.tag = op_i.tag;
    rsp_o.fault = ErrNone;
    park_o = '0;
    park_o.park = op_i.park;
    result_o = '0;
    result_o.kind = op_i.kind;
    result_o.owner = op_i.owner;
    result_o.level = op_i.level;
    parent_result_o = 1'b0;
    store_pop_o = 1'b0;
    store_push_o = 1'b0;

    tree_write_o = 1'b0;
    tree_write_data_o = tree_data_i;
    tree_write_way_o = tree_way_i;
    tree_tag_write_o = 1'b0;
    tree_tag_row_o = tree_tags_i;
    tree_line_write_o = 1'b0;
    tree_line_way_o = tree_way_i;
    tree_line_state_o = hit_state;
    tree_line_children_o = 1'b0;
    tree_line_install_o = 1'b0;
    child_inc_o = 1'b0;
    child_inc_set_o = tree_set;
    child_inc_way_o = tree_way_i;
    child_dec_o = 1'b0;
    child_dec_set_o = set_of(parent);
    child_dec_way_o = op_i.way;

    mac_write_o = 1'b0;
    mac_write_data_o = mac_data_i;
    mac_write_way_o = mac_way_i;
    mac_tag_write_o = 1'b0;
    mac_tag_row_o = mac_tags_i;
    mac_line_write_o = 1'b0;
    mac_line_way_o = mac_way_i;
    mac_line_state_o = mac_hit_state;
    mac_line_install_o = 1'b0;

    wb_alloc_o = '0;
    wb_data_o = tree_data_i;
    fill_alloc_o = 1'b0;
    walk_alloc_o = 1'b0;
    walk_kind_o = WalkNormal;
    advance_push_o = 1'b0;
    advance_o = '0;
    source_take_o = 1'b0;
    root_write_o = 1'b0;
    root_idx_o = op_i.slot;
    ctx_alloc_o = 1'b0;
    ctx_idx_o = ctx_free;
    ctx_new_o = '0;
    ctx_mark_o = 1'b0;
    init_park_o = 1'b0;
    pressure_o = 1'b0;
    block_changed_o = 1'b0;
    fwb_free_o = 1'b0;
    fwb_free_idx_o = fwb_idx_i;
    fill_install_o = 1'b0;
    fill_way_o = mac_way_i;
    fwb_mac_push_o = 1'b0;

    block = tree_data_i;
    new_minor = minor;
    write_block = 1'b0;
    served = 1'b0;
    mac_value = '0;

    if (valid_i) begin
      unique case (op_i.kind)
        PipeUser: begin
          park_o.valid = 1'b1;
          rsp_o.major = unswept ? ctx_i[ctx_match].major : major;
          rsp_o.minor = unswept ? ctx_i[ctx_match].minors[MinorWidth*op_i.line+:MinorWidth] : minor;
          if (op_i.fault != ErrNone) begin
            rsp_valid_o = 1'b1;
            rsp_o.major = '0;
            rsp_o.minor = '0;
            rsp_o.fault = op_i.fault;
            park_o.done = 1'b1;
          end else if ((op_i.ctr_op == CtrInitFirst) && !op_i.second && group_under_sweep) begin
            park_o.wait_kind = WaitContext;
            init_park_o = 1'b1;
          end else if (!tree_hit || ((op_i.ctr_op == CtrInitFirst) && !op_i.second)) begin
            // the page's path is walked, and a walk already on it is joined
            park_o.wait_kind = WaitAny;
            if (walk_page_hit_i) begin
              park_o.wait_kind = WaitWalk;
              park_o.wait_id   = MshrIdxWidth'(walk_page_idx_i);
            end else if (walk_free_i
                && (turns_i.walk_open || (op_i.park == turns_i.walk_owner))) begin
              walk_alloc_o = 1'b1;
              park_o.fresh = 1'b1;
              park_o.wait_kind = WaitWalk;
              park_o.wait_id = MshrIdxWidth'(walk_free_idx_i);
            end
            park_o.want_walk = (park_o.wait_kind == WaitAny);
            if (op_i.ctr_op == CtrInitFirst) begin
              walk_kind_o = WalkInitFirst;
              park_o.set_second = walk_alloc_o;
            end else if (op_i.ctr_op == CtrInitNext) begin
              walk_kind_o = WalkInitNext;
            end
          end else begin
            unique case (op_i.ctr_op)
              CtrRead: begin
                if (store_field_hit_i) begin
                  served = 1'b1;
                  mac_value = store_value_i;
                end else if (mac_hit && line_fields[field[MacGroupShift-1:0]] && !op_i.retry) begin
                  served = 1'b1;
                  mac_value = mac_field(mac_data_i, field);
                end else if (walk_group_hit_i && !op_i.hold_tree) begin
                  // a fill would hold the block that the group's first
                  // initialization must drop, so a read that no walk woke waits
                  // for that walk instead
                  park_o.wait_kind = WaitWalk;
                  park_o.wait_id   = MshrIdxWidth'(walk_group_idx_i);
                end else if (mac_mshr_hit_i) begin
                  park_o.wait_kind = WaitMshr;
                  park_o.wait_id = mac_mshr_idx_i;
                  park_o.clear_retry = 1'b1;
                end else if (!mac_in_wb_i && fill_ready_i
                    && (fill_open_i || (op_i.park == reserve_park_i))) begin
                  fill_alloc_o = 1'b1;
                  park_o.fresh = 1'b1;
                  park_o.wait_kind = WaitMshr;
                  park_o.wait_id = fill_idx_i;
                  park_o.clear_retry = 1'b1;
                  if (mac_hit) begin
                    mac_line_write_o = 1'b1;
                    mac_line_state_o.filling = 1'b1;
                  end
                end else begin
                  // a read that its walk woke keeps the walk's hold on its
                  // block while it waits for an mshr
                  park_o.wait_kind = WaitAny;
                  park_o.keep_hold = op_i.hold_tree;
                  park_o.want_mshr = !mac_in_wb_i;
                end
                rsp_o.mac = mac_value;
              end
              CtrIncrement: begin
                if (unswept) begin
                  new_minor = minor + 1'b1;
                  write_block = 1'b1;
                  ctx_mark_o = 1'b1;
                  served = 1'b1;
                end else if (minor == MinorWidth'(MinorMax)) begin
                  // overflow waits outside the pipeline until a context is free
                  if (under_sweep || !ctx_free_any || group_init_waits || ctx_turn_waits) begin
                    park_o.wait_kind = WaitContext;
                    park_o.want_ctx  = !under_sweep && !group_init_waits;
                  end else if (walk_page_hit_i) begin
                    // a first initialization of the group may be dropping this block
                    park_o.wait_kind = WaitWalk;
                    park_o.wait_id   = MshrIdxWidth'(walk_page_idx_i);
                  end else begin
                    source_take_o = 1'b1;
                    block = '0;
                    block[MajorWidth-1:0] = source_i;
                    new_minor = MinorWidth'(1);
                    write_block = 1'b1;
                    ctx_alloc_o = 1'b1;
                    ctx_new_o.valid = 1'b1;
                    ctx_new_o.page = op_i.page;
                    ctx_new_o.key = op_i.key;
                    ctx_new_o.major = major;
                    ctx_new_o.minors = tree_data_i[DataWidth-1:MajorWidth];
                    ctx_new_o.swept = LinesPerPage'(1) << op_i.line;
                    served = 1'b1;
                  end
                end else begin
                  new_minor = minor + 1'b1;
                  write_block = 1'b1;
                  served = 1'b1;
                end
              end
              CtrSetWritten: begin
                served = 1'b1;
                if (minor == '0) begin
                  new_minor   = MinorWidth'(1);
                  write_block = 1'b1;
                end else begin
                  rsp_o.fault = ErrWriteOnce;
                end
              end
              CtrInitFirst, CtrInitNext: begin
                source_take_o = 1'b1;
                block = '0;
                block[MajorWidth-1:0] = source_i;
                new_minor = '0;
                write_block = 1'b1;
                served = 1'b1;
              end
              CtrSweepCommit: begin
                new_minor = '0;
                write_block = (minor != '0);
                ctx_mark_o = under_sweep;
                served = 1'b1;
              end
              default: begin
                served = 1'b1;
                rsp_o.fault = ErrTree;
              end
            endcase

            // a write-class operation on a page that was never initialized
            if ((major == '0) && (op_i.ctr_op inside {CtrIncrement, CtrSetWritten, CtrSweepCommit})) begin
              served = 1'b1;
              write_block = 1'b0;
              source_take_o = 1'b0;
              ctx_alloc_o = 1'b0;
              ctx_mark_o = 1'b0;
              park_o.wait_kind = WaitNone;
              rsp_o.fault = ErrUninitialized;
            end
            rsp_o.unswept   = (op_i.ctr_op == CtrRead) && unswept;
            block_changed_o = write_block;
            if (write_block) begin
              block[MajorWidth+MinorWidth*op_i.line+:MinorWidth] = new_minor;
              tree_write_o = 1'b1;
              tree_write_data_o = block;
              tree_line_write_o = 1'b1;
              tree_line_state_o.dirty = 1'b1;
              advance_push_o = !hit_state.dirty;
              advance_o.root = 1'b0;
              advance_o.id = parent;
              advance_o.way = hit_state.parent_way;
              advance_o.slot = child_slot(op_i.tree_id);
            end
            if (served) begin
              rsp_valid_o = 1'b1;
              park_o.done = 1'b1;
              if (op_i.ctr_op != CtrRead) begin
                rsp_o.major = block[MajorWidth-1:0];
                rsp_o.minor = (rsp_o.fault == ErrNone) ? new_minor : minor;
              end
            end
          end
        end

        PipeStore, PipeMacWrite, PipeMacFill: begin
          result_o.valid = mac_result_valid;
          result_o.ok = mac_ok;
          store_pop_o = mac_store_pop;
          store_push_o = mac_store_push;
          mac_write_o = mac_op_write;
          mac_write_data_o = mac_op_write_data;
          mac_write_way_o = mac_op_write_way;
          mac_tag_write_o = mac_op_tag_write;
          mac_tag_row_o = mac_op_tag_row;
          mac_line_write_o = mac_op_line_write;
          mac_line_way_o = mac_op_line_way;
          mac_line_state_o = mac_op_line_state;
          mac_line_install_o = mac_op_line_install;
          wb_alloc_o = mac_wb_alloc;
          wb_data_o = mac_wb_data;
          fwb_free_o = mac_fwb_free;
          fwb_mac_push_o = mac_fwb_push;
          fill_install_o = mac_fill_install;
          fill_way_o = mac_fill_way;
        end

        PipeProbe: begin
          result_o.valid = 1'b1;
          result_o.ok = 1'b1;
          result_o.hit = tree_hit;
          result_o.way = tree_way_i;
          result_o.counter = node_counter(tree_data_i, op_i.slot);
          result_o.conflict = tree_in_wb_i
              || (tree_mshr_hit_i && !(tree_mshr_walk_i && (tree_mshr_owner_i == op_i.owner[WalkIdxWidth-1:0])));
          result_o.mac_hit = mac_hit && mac_hit_state.fields[BlockField];
          result_o.mac = mac_field(mac_data_i, FieldWidth'(BlockField));
          // a block mac whose write-back failed is taken from the buffer, not memory
          if (!result_o.mac_hit && fwb_hit_i && fwb_fields_i[BlockField]) begin
            result_o.mac_hit = 1'b1;
            result_o.mac = mac_field(fwb_data_i, FieldWidth'(BlockField));
          end
          result_o.mac_conflict = mac_in_wb_i || mac_mshr_hit_i;
          // the walk keeps its topmost parent until the install
          if (tree_hit && op_i.reserve && !result_o.conflict) begin
            child_inc_o = 1'b1;
          end
        end

        PipeInstall: begin
          result_o.valid = 1'b1;
          if (tree_hit) begin
            result_o.ok  = 1'b1;
            result_o.way = tree_way_i;
            child_inc_o  = op_i.reserve;
            child_dec_o  = !op_i.root;
          end else if (tree_victim_free || tree_victim_clean || tree_victim_dirty) begin
            result_o.ok  = 1'b1;
            result_o.way = tree_victim_i;
            if (tree_victim_clean || tree_victim_dirty) begin
              if (victim_id.level != top_level_i) begin
                child_dec_o = tree_victim_clean;
                child_dec_set_o = set_of(victim_parent);
                child_dec_way_o = victim_state.parent_way;
              end
            end
            if (tree_victim_dirty) begin
              wb_alloc_o.valid = 1'b1;
              wb_alloc_o.id = victim_id;
              wb_alloc_o.parent_way = victim_state.parent_way;
              wb_data_o = tree_data_i;
            end
            tree_write_o = 1'b1;
            tree_write_way_o = tree_victim_i;
            tree_write_data_o = op_i.zero ? '0 : mshr_data_i;
            tree_tag_write_o = 1'b1;
            tree_tag_row_o[tree_victim_i] = op_i.tree_id;
            tree_line_write_o = 1'b1;
            tree_line_way_o = tree_victim_i;
            tree_line_install_o = 1'b1;
            tree_line_children_o = 1'b1;
            tree_line_state_o = '0;
            tree_line_state_o.valid = 1'b1;
            tree_line_state_o.children = ChildWidth'(op_i.reserve);
            tree_line_state_o.parent_way = op_i.way;
            // a line back from the failed-write-back buffer is dirty again under a
            // fresh parent counter, because its content already went out on the bus
            if (fwb_hit_i) begin
              fwb_free_o = 1'b1;
              tree_line_state_o.dirty = 1'b1;
              advance_push_o = 1'b1;
              advance_o.root = op_i.root;
              advance_o.id = parent;
              advance_o.way = op_i.way;
              advance_o.slot = op_i.root ? op_i.tree_id.index[SlotWidth-1:0] :
                  child_slot(op_i.tree_id);
            end
          end else begin
            pressure_o = 1'b1;
          end
        end

        PipeDrop: begin
          result_o.valid = 1'b1;
          fwb_free_o = fwb_hit_i;
          if (!tree_hit) begin
            result_o.ok = 1'b1;
          end else if ((hit_state.children == '0) && !tree_held_i[tree_way_i]) begin
            result_o.ok = 1'b1;
            tree_line_write_o = 1'b1;
            tree_line_children_o = 1'b1;
            tree_line_state_o = '0;
            child_dec_o = (op_i.tree_id.level != top_level_i);
            child_dec_way_o = hit_state.parent_way;
          end
        end

        PipeUnpin: begin
          result_o.valid = 1'b1;
          result_o.ok = 1'b1;
          child_dec_o = 1'b1;
          child_dec_set_o = tree_set;
          child_dec_way_o = op_i.way;
        end

        PipeEvict: begin
          if (tree_victim_clean || tree_victim_dirty) begin
            tree_line_write_o = 1'b1;
            tree_line_way_o = tree_victim_i;
            tree_line_children_o = 1'b1;
            tree_line_state_o = '0;
            if (victim_id.level != top_level_i) begin
              child_dec_o = tree_victim_clean;
              child_dec_set_o = set_of(victim_parent);
              child_dec_way_o = victim_state.parent_way;
            end
            if (tree_victim_dirty) begin
              wb_alloc_o.valid = 1'b1;
              wb_alloc_o.id = victim_id;
              wb_alloc_o.parent_way = victim_state.parent_way;
              wb_data_o = tree_data_i;
            end
          end
        end

        PipeAdvance: begin
          source_take_o = 1'b1;
          if (op_i.root) begin
            root_write_o = 1'b1;
          end else begin
            tree_write_o = 1'b1;
            tree_write_way_o = op_i.way;
            tree_write_data_o[NodeCounterWidth*op_i.slot+:NodeCounterWidth] = fresh_counter;
            tree_line_write_o = 1'b1;
            tree_line_way_o = op_i.way;
            tree_line_state_o = tree_state_i[tree_set][op_i.way];
            tree_line_state_o.dirty = 1'b1;
            advance_push_o = !tree_state_i[tree_set][op_i.way].dirty;
            advance_o.root = (op_i.tree_id.level == top_level_i);
            advance_o.id = parent;
            advance_o.way = tree_state_i[tree_set][op_i.way].parent_way;
            advance_o.slot = (op_i.tree_id.level == top_level_i) ? op_i.tree_id.index[SlotWidth-1:0]
                : child_slot(op_i.tree_id);
          end
        end

        PipeParentRead: begin
          parent_result_o  = 1'b1;
          result_o.owner   = op_i.owner;
          result_o.counter = op_i.root ? root_i[op_i.slot] : node_counter(tree_data_i, op_i.slot);
        end

        default: begin
        end
      endcase
    end
    ctx_idx_o = ctx_alloc_o ? ctx_free : ctx_match;

    // the counter block of a mac-line fill stays while the fill runs
    fill_block_o = fill_alloc_o || (valid_i && (op_i.kind == PipeMacFill) && result_o.ok
        && (op_i.owner < OwnerWidth'(NumWalkSlots)));
    fill_block_mshr_o = fill_alloc_o ? fill_idx_i : op_i.mshr;
    fill_block_way_o = fill_alloc_o ? tree_way_i : op_i.way;
    init_first_o = valid_i && (op_i.kind == PipeUser) && (op_i.ctr_op == CtrInitFirst)
        && !op_i.second;
  end

  // an operation woken by the install of its line finds the line
  `ANG_ASSERT(
      exec_held_block_hit,
      valid_i && (op_i.kind == PipeUser) && op_i.hold_tree && (op_i.fault == ErrNone) |-> tree_hit)
  `ANG_ASSERT(
      exec_held_mac_hit,
      valid_i && (op_i.kind == PipeUser) && op_i.hold_mac && (op_i.fault == ErrNone) |-> tree_hit && rsp_valid_o)
  `ANG_ASSERT(exec_tree_write_one_port, !(tree_write_o && !valid_i))
  `ANG_ASSERT(exec_source_single_use, source_take_o |-> valid_i)
  `ANG_ASSERT(exec_store_not_lost,
              valid_i && (op_i.kind == PipeStore) && !mac_write_o |-> store_push_o && !store_full_i)
  `ANG_ASSERT(
      exec_advance_known_line,
      valid_i && (op_i.kind == PipeAdvance) && !op_i.root |-> tree_state_i[tree_set][op_i.way].valid)
  `ANG_ASSERT(exec_block_overflow_context, ctx_alloc_o |-> ctx_free_any)
  `ANG_ASSERT(exec_walk_turn,
              walk_alloc_o |-> turns_i.walk_open || (op_i.park == turns_i.walk_owner))
  `ANG_ASSERT(exec_ctx_turn, ctx_alloc_o |-> !ctx_turn_waits)
  `ANG_ASSERT(exec_init_first_alone, init_first_o |-> !ctx_alloc_o)
  `ANG_ASSERT(exec_overflow_outside_init, ctx_alloc_o |-> !group_init_waits)

endmodule
