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
  output logic                    fill_block_kept_o,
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
  input  logic                    mac_victim_fetch_i,
  input  logic [NumWalkSlots-1:0] walk_mac_stale_i,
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
  input  logic                    fill_room_i,
  input  logic [ParkIdxWidth-1:0] reserve_park_i,
  input  turns_t                  turns_i,
  input  logic                    walk_page_hit_i,
  input  logic [WalkIdxWidth-1:0] walk_page_idx_i,
  input  logic                    walk_group_hit_i,
  input  logic [WalkIdxWidth-1:0] walk_group_idx_i,
  // the install token holder waits for a way
  input  logic                    install_wait_i,
  input  logic                    walk_free_i,
  input  logic [WalkIdxWidth-1:0] walk_free_idx_i,
  input  logic                    tree_wb_free_i,
  input  logic                    mac_wb_free_i,
  input  wb_room_t                wb_room_i,
  output wb_try_t                 wb_try_o,
  input  mac_room_t               mac_room_i,
  output mac_try_t                mac_try_o,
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
  tree_state_t hit_state;
  mac_state_t mac_hit_state, mac_victim_state;
  logic tree_hit, mac_hit;

  assign tree_set = set_of(op_i.tree_id);
  assign mac_set = (Sets > 1) ? SetWidth'(op_i.mac_id) : '0;
  assign hit_state = tree_state_i[tree_set][tree_way_i];
  assign mac_hit_state = mac_state_i[mac_set][mac_way_i];
  assign mac_victim_state = mac_state_i[mac_set][mac_victim_i];
  logic unused_victim_fields;
  assign unused_victim_fields = ^mac_victim_state.fields;
  assign tree_hit = tree_hit_i && hit_state.valid;
  assign mac_hit = mac_hit_i && mac_hit_state.valid;

  // write-back slot turn
  // While a walk holds the turn, other operations take a tree-line slot only
  // while two are free, so that the slot freed next is left to its install.
  logic wb_turn_mine, tree_wb_room, victim_dirty_leaf;
  assign wb_turn_mine = wb_room_i.valid && (op_i.kind == PipeInstall)
      && (op_i.owner == OwnerWidth'(wb_room_i.owner));
  assign tree_wb_room = tree_wb_free_i && (!wb_room_i.valid || wb_room_i.tree_two || wb_turn_mine);
  assign victim_dirty_leaf = tree_state_i[tree_set][tree_victim_i].valid
      && tree_state_i[tree_set][tree_victim_i].dirty
      && (tree_state_i[tree_set][tree_victim_i].children == '0);

  // an install needs a slot when a slot is all that keeps it from evicting
  // its dirty victim
  always_comb begin
    wb_try_o = '0;
    wb_try_o.walk = op_i.owner[WalkIdxWidth-1:0];
    wb_try_o.valid = valid_i && (op_i.kind == PipeInstall)
        && (op_i.owner < OwnerWidth'(NumWalkSlots));
    wb_try_o.need = !result_o.ok && victim_dirty_leaf && !advance_pending_i && !victim_held_i
        && !tree_held_i[tree_victim_i];
  end

  // mac-line write-back slot claim
  // While an allocator holds the claim, the others take a MAC-line slot only
  // while two are free, so that the slot freed next is left to it.
  logic mac_alloc, mac_claim_mine, mac_wb_room;
  logic [MacClaimerWidth-1:0] mac_claimer;
  always_comb begin
    mac_claimer = MacClaimerWidth'(MacClaimStore);
    if (op_i.kind == PipeMacFill) begin
      mac_claimer = (op_i.owner < OwnerWidth'(NumWalkSlots)) ? MacClaimerWidth'(op_i.owner)
          : MacClaimerWidth'(MacClaimFill);
    end else if (op_i.reserve) begin
      mac_claimer = MacClaimerWidth'(MacClaimWb) + MacClaimerWidth'(op_i.owner);
    end
  end
  assign mac_alloc = mac_allocates(valid_i, op_i.kind, op_i.reserve);
  assign mac_claim_mine = mac_room_i.valid && (mac_room_i.owner == mac_claimer);
  assign mac_wb_room = mac_wb_free_i && (!mac_room_i.valid || mac_room_i.mac_two || mac_claim_mine);

  // mac-line victim, checked again against the present state
  logic mac_victim_free, mac_victim_clean, mac_victim_dirty, mac_victim_waits;
  assign mac_victim_free = !mac_victim_state.valid;
  assign mac_victim_clean = mac_victim_state.valid && !mac_victim_state.filling
      && (mac_victim_state.dirty == '0) && !mac_held_i[mac_victim_i];
  assign mac_victim_waits = mac_victim_state.valid && !mac_victim_state.filling
      && (mac_victim_state.dirty != '0) && !mac_held_i[mac_victim_i] && !mac_victim_fetch_i;
  assign mac_victim_dirty = mac_victim_waits && mac_wb_room;

  // a walk's mac-line fill that a write of its line has overtaken
  logic mac_fill_stale;
  assign mac_fill_stale = (op_i.kind == PipeMacFill) && !op_i.reserve
      && (op_i.owner < OwnerWidth'(NumWalkSlots))
      && walk_mac_stale_i[op_i.owner[WalkIdxWidth-1:0]];

  // No hold starts while the install token holder waits for a way. A hold in
  // another set can keep a line of that set pinned through its children.
  logic hold_closed;
  assign hold_closed = install_wait_i;

  // counter operations of user requests
  logic ctr_tree_write, ctr_tree_line_write, ctr_mac_line_write, ctr_advance_push, ctr_source_take;
  logic [DataWidth-1:0] ctr_tree_write_data;
  tree_state_t ctr_tree_line_state;
  mac_state_t ctr_mac_line_state;
  advance_t ctr_advance;

  ang_tree_exec_ctr u_ctr (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(valid_i && (op_i.kind == PipeUser)),
    .op_i(op_i),
    .tree_hit_i(tree_hit),
    .hit_state_i(hit_state),
    .tree_data_i(tree_data_i),
    .mac_hit_i(mac_hit),
    .mac_hit_state_i(mac_hit_state),
    .mac_data_i(mac_data_i),
    .mac_mshr_hit_i(mac_mshr_hit_i),
    .mac_mshr_idx_i(mac_mshr_idx_i),
    .mac_in_wb_i(mac_in_wb_i),
    .fill_ready_i(fill_ready_i),
    .fill_idx_i(fill_idx_i),
    .fill_open_i(fill_open_i),
    .fill_room_i(fill_room_i),
    .reserve_park_i(reserve_park_i),
    .turns_i(turns_i),
    .walk_page_hit_i(walk_page_hit_i),
    .walk_page_idx_i(walk_page_idx_i),
    .walk_group_hit_i(walk_group_hit_i),
    .walk_group_idx_i(walk_group_idx_i),
    .hold_closed_i(hold_closed),
    .walk_free_i(walk_free_i),
    .walk_free_idx_i(walk_free_idx_i),
    .store_field_hit_i(store_field_hit_i),
    .store_value_i(store_value_i),
    .ctx_i(ctx_i),
    .init_wait_i(init_wait_i),
    .init_group_i(init_group_i),
    .source_i(source_i),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o(rsp_o),
    .park_o(park_o),
    .tree_write_o(ctr_tree_write),
    .tree_write_data_o(ctr_tree_write_data),
    .tree_line_write_o(ctr_tree_line_write),
    .tree_line_state_o(ctr_tree_line_state),
    .mac_line_write_o(ctr_mac_line_write),
    .mac_line_state_o(ctr_mac_line_state),
    .fill_alloc_o(fill_alloc_o),
    .walk_alloc_o(walk_alloc_o),
    .walk_kind_o(walk_kind_o),
    .advance_push_o(ctr_advance_push),
    .advance_o(ctr_advance),
    .source_take_o(ctr_source_take),
    .ctx_alloc_o(ctx_alloc_o),
    .ctx_idx_o(ctx_idx_o),
    .ctx_new_o(ctx_new_o),
    .ctx_mark_o(ctx_mark_o),
    .init_first_o(init_first_o),
    .init_park_o(init_park_o),
    .block_changed_o(block_changed_o)
  );

  // probes, installs, drops, evictions and advances of tree lines
  pipe_result_t node_result;
  logic node_tree_write, node_tree_line_write, node_advance_push, node_source_take, node_fwb_free;
  logic [DataWidth-1:0] node_tree_write_data, node_wb_data;
  tree_state_t node_tree_line_state;
  advance_t node_advance;
  wb_alloc_t node_wb_alloc;

  ang_tree_exec_node #(
    .Sets(Sets)
  ) u_node (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(valid_i),
    .op_i(op_i),
    .top_level_i(top_level_i),
    .tree_set_i(tree_set),
    .tree_hit_i(tree_hit_i),
    .tree_way_i(tree_way_i),
    .tree_victim_i(tree_victim_i),
    .tree_tags_i(tree_tags_i),
    .tree_data_i(tree_data_i),
    .tree_state_i(tree_state_i),
    .tree_held_i(tree_held_i),
    .hold_closed_i(hold_closed),
    .mac_block_hit_i(mac_hit && mac_hit_state.fields[BlockField]),
    .mac_data_i(mac_data_i),
    .mshr_data_i(mshr_data_i),
    .tree_mshr_hit_i(tree_mshr_hit_i),
    .tree_mshr_walk_i(tree_mshr_walk_i),
    .tree_mshr_owner_i(tree_mshr_owner_i),
    .mac_mshr_hit_i(mac_mshr_hit_i),
    .tree_in_wb_i(tree_in_wb_i),
    .mac_in_wb_i(mac_in_wb_i),
    .victim_mshr_hit_i(victim_mshr_hit_i),
    .victim_held_i(victim_held_i),
    .fwb_hit_i(fwb_hit_i),
    .fwb_data_i(fwb_data_i),
    .fwb_fields_i(fwb_fields_i),
    .tree_wb_free_i(tree_wb_room),
    .advance_pending_i(advance_pending_i),
    .fresh_counter_i(source_i[NodeCounterWidth-1:0]),
    .root_i(root_i),
    .result_o(node_result),
    .parent_result_o(parent_result_o),
    .stale_o(stale_o),
    .tree_write_o(node_tree_write),
    .tree_write_data_o(node_tree_write_data),
    .tree_write_way_o(tree_write_way_o),
    .tree_tag_write_o(tree_tag_write_o),
    .tree_tag_row_o(tree_tag_row_o),
    .tree_line_write_o(node_tree_line_write),
    .tree_line_way_o(tree_line_way_o),
    .tree_line_state_o(node_tree_line_state),
    .tree_line_children_o(tree_line_children_o),
    .tree_line_install_o(tree_line_install_o),
    .child_inc_o(child_inc_o),
    .child_inc_set_o(child_inc_set_o),
    .child_inc_way_o(child_inc_way_o),
    .child_dec_o(child_dec_o),
    .child_dec_set_o(child_dec_set_o),
    .child_dec_way_o(child_dec_way_o),
    .wb_alloc_o(node_wb_alloc),
    .wb_data_o(node_wb_data),
    .fwb_free_o(node_fwb_free),
    .advance_push_o(node_advance_push),
    .advance_o(node_advance),
    .source_take_o(node_source_take),
    .root_write_o(root_write_o),
    .pressure_o(pressure_o)
  );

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
    .stale_i(mac_fill_stale),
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

  // an allocation needs a slot when a slot is all that keeps it from
  // evicting its dirty victim
  always_comb begin
    mac_try_o = '0;
    mac_try_o.valid = mac_alloc;
    mac_try_o.claimer = mac_claimer;
    mac_try_o.need = !mac_ok && mac_victim_waits && !mac_wb_room;
  end

  // each output follows the kind of the operation
  always_comb begin
    result_o = node_result;
    store_pop_o = 1'b0;
    store_push_o = 1'b0;

    tree_write_o = node_tree_write;
    tree_write_data_o = node_tree_write_data;
    tree_line_write_o = node_tree_line_write;
    tree_line_state_o = node_tree_line_state;

    mac_write_o = 1'b0;
    mac_write_data_o = mac_data_i;
    mac_write_way_o = mac_way_i;
    mac_tag_write_o = 1'b0;
    mac_tag_row_o = mac_tags_i;
    mac_line_write_o = 1'b0;
    mac_line_way_o = mac_way_i;
    mac_line_state_o = mac_hit_state;
    mac_line_install_o = 1'b0;

    wb_alloc_o = node_wb_alloc;
    wb_data_o = node_wb_data;
    advance_push_o = node_advance_push;
    advance_o = node_advance;
    source_take_o = node_source_take;
    root_idx_o = op_i.slot;
    fwb_free_o = node_fwb_free;
    fwb_free_idx_o = fwb_idx_i;
    fill_install_o = 1'b0;
    fill_way_o = mac_way_i;
    fwb_mac_push_o = 1'b0;

    if (valid_i) begin
      unique case (op_i.kind)
        PipeUser: begin
          tree_write_o = ctr_tree_write;
          tree_write_data_o = ctr_tree_write_data;
          tree_line_write_o = ctr_tree_line_write;
          tree_line_state_o = ctr_tree_line_state;
          mac_line_write_o = ctr_mac_line_write;
          mac_line_state_o = ctr_mac_line_state;
          advance_push_o = ctr_advance_push;
          advance_o = ctr_advance;
          source_take_o = ctr_source_take;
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

        default: begin
        end
      endcase
    end

    // fills that may start a hold while the install token holder waits
    fill_block_kept_o = fill_alloc_o
        && (op_i.hold_tree || (!fill_open_i && (op_i.park == reserve_park_i)));

    // the counter block of a mac-line fill stays while the fill runs
    fill_block_o = fill_alloc_o || (valid_i && (op_i.kind == PipeMacFill) && result_o.ok
        && (op_i.owner < OwnerWidth'(NumWalkSlots)) && !mac_fill_stale);
    fill_block_mshr_o = fill_alloc_o ? fill_idx_i : op_i.mshr;
    fill_block_way_o = fill_alloc_o ? tree_way_i : op_i.way;
  end

  `ANG_ASSERT(exec_tree_write_one_port, !(tree_write_o && !valid_i))
  `ANG_ASSERT(exec_wb_owner_unheld, wb_turn_mine |-> (tree_wb_room == tree_wb_free_i))
  `ANG_ASSERT(exec_mac_owner_unheld, mac_claim_mine |-> (mac_wb_room == mac_wb_free_i))
  `ANG_ASSERT(exec_mac_others_two, mac_alloc && mac_room_i.valid && !mac_claim_mine
              && (wb_alloc_o.valid && wb_alloc_o.is_mac) |-> mac_room_i.mac_two)
  `ANG_ASSERT(exec_mac_victim_unfetched,
              valid_i && wb_alloc_o.valid && wb_alloc_o.is_mac |-> !mac_victim_fetch_i)
  `ANG_ASSERT(exec_source_single_use, source_take_o |-> valid_i)
  `ANG_ASSERT(exec_store_not_lost,
              valid_i && (op_i.kind == PipeStore) && !mac_write_o |-> store_push_o && !store_full_i)

endmodule
