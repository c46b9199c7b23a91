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
  output logic         [ FwbIdxWidth-1:0] fwb_read_idx_o,
  input  logic         [   DataWidth-1:0] fwb_data_i,
  input  logic         [   NumFields-1:0] fwb_fields_i,
  output logic                            fwb_mac_push_o,
  output meta_id_t                        fwb_mac_push_line_o,
  output logic         [   DataWidth-1:0] fwb_mac_push_data_o,
  output logic         [   NumFields-1:0] fwb_mac_push_fields_o,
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
  input  logic                                          fill_open_i,
  input  logic     [ParkIdxWidth-1:0]                   reserve_park_i,
  input  turns_t                                        turns_i,
  input  logic     [MshrIdxWidth-1:0]                   fill_alloc_idx_i,
  output meta_id_t [NumFindPorts-1:0]                   mshr_find_line_o,
  input  logic     [NumFindPorts-1:0]                   mshr_find_hit_i,
  input  logic     [NumFindPorts-1:0][MshrIdxWidth-1:0] mshr_find_idx_i,
  input  logic     [    NumMshrs-1:0]                   mshr_walk_owned_i,
  input  logic     [    NumMshrs-1:0][WalkIdxWidth-1:0] mshr_walk_i,
  output logic                                          mshr_read_o,
  output logic     [MshrIdxWidth-1:0]                   mshr_read_idx_o,
  input  logic     [   DataWidth-1:0]                   mshr_read_data_i,

  // ways held for parked operations in the sets of stages 1 and 3
  input  logic [        Ways-1:0] tree_held1_i,
  input  logic [        Ways-1:0] mac_held1_i,
  input  logic [        Ways-1:0] tree_held3_i,
  input  logic [        Ways-1:0] mac_held3_i,
  output logic                    fill_install_o,
  output logic [MshrIdxWidth-1:0] fill_install_mshr_o,
  output logic [    SetWidth-1:0] fill_install_set_o,
  output logic [    WayWidth-1:0] fill_install_way_o,
  output logic                    fill_block_o,
  output logic [MshrIdxWidth-1:0] fill_block_mshr_o,
  output logic [    SetWidth-1:0] fill_block_set_o,
  output logic [    WayWidth-1:0] fill_block_way_o
);

  localparam int unsigned StoreCountWidth = $clog2(NumStoreBuf + 1);
  localparam int unsigned AdvanceCountWidth = $clog2(AdvanceDepth + 1);

  // sets take the low bits of a line's hash
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetWidth-1:0] tree_set(input tree_id_t id);
    return (Sets > 1) ? SetWidth'(tree_set_hash(id)) : '0;
  endfunction

  function automatic logic [SetWidth-1:0] mac_set(input logic [MacIdWidth-1:0] id);
    return (Sets > 1) ? SetWidth'(id) : '0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // stage registers
  logic [4:1] valid_q;
  pipe_op_t [3:1] op_q;

  // store buffer and advance queue
  logic store_valid;
  logic [MacIdWidth-1:0] store_line;
  logic [FieldWidth-1:0] store_field;
  logic [MacWidth-1:0] store_mac;
  logic [StoreCountWidth-1:0] store_count;
  logic store_busy;
  logic store_push, store_pop;
  logic advance_push, advance_pop, advance_valid;
  advance_t advance_in, advance_head;
  logic [AdvanceCountWidth-1:0] advance_count;
  logic advance_ready;

  // stage 0
  logic issue;
  pipe_op_t op0;
  logic stage1_tree_tag, stage1_tree_read, stage1_mac_tag;

  logic tree_buffer_busy, mac_buffer_busy;

  ang_tree_pipe_issue u_issue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .page_mask_i(page_mask_i),
    .ctr_req_valid_i(ctr_req_valid_i),
    .ctr_req_ready_o(ctr_req_ready_o),
    .ctr_req_i(ctr_req_i),
    .park_free_i(park_free_i),
    .park_free_idx_i(park_free_idx_i),
    .park_take_o(park_take_o),
    .park_take_op_o(park_take_op_o),
    .mac_store_valid_i(mac_store_valid_i),
    .mac_store_ready_o(mac_store_ready_o),
    .mac_store_i(mac_store_i),
    .replay_valid_i(replay_valid_i),
    .replay_ready_o(replay_ready_o),
    .replay_i(replay_i),
    .walk_op_valid_i(walk_op_valid_i),
    .walk_op_ready_o(walk_op_ready_o),
    .walk_op_i(walk_op_i),
    .wb_op_valid_i(wb_op_valid_i),
    .wb_op_ready_o(wb_op_ready_o),
    .wb_op_i(wb_op_i),
    .evict_valid_i(evict_valid_i),
    .evict_ready_o(evict_ready_o),
    .evict_i(evict_i),
    .store_valid_i(store_valid),
    .store_line_i(store_line),
    .store_field_i(store_field),
    .store_mac_i(store_mac),
    .store_count_i(store_count),
    .advance_valid_i(advance_valid),
    .advance_i(advance_head),
    .advance_count_i(advance_count),
    .advance_pop_o(advance_pop),
    .stage_op_i(op_q[3:1]),
    .stage_valid_i(valid_q[3:1]),
    .tree_buffer_busy_i(tree_buffer_busy),
    .mac_buffer_busy_i(mac_buffer_busy),
    .issue_o(issue),
    .op_o(op0),
    .tree_tag_read_o(tree_tag_read_o),
    .mac_tag_read_o(mac_tag_read_o),
    .stage1_tree_tag_o(stage1_tree_tag),
    .stage1_tree_read_o(stage1_tree_read),
    .stage1_mac_tag_o(stage1_mac_tag)
  );

  assign tree_tag_read_set_o = tree_set(op0.tree_id);
  assign mac_tag_read_set_o  = mac_set(op0.mac_id);

  // stage 1: tag compare, victim choice and line read
  logic [Ways-1:0] tree_match, mac_match;
  logic tree_hit1, mac_hit1;
  logic [WayWidth-1:0] tree_way1, mac_way1, tree_victim1, mac_victim1;
  logic [SetWidth-1:0] tree_set1, mac_set1;
  logic tree_skip1, mac_skip1;
  logic tree_read1, mac_read1;
  logic [WayWidth-1:0] tree_read_way1, mac_read_way1;

  assign tree_set1 = tree_set(op_q[1].tree_id);
  assign mac_set1  = mac_set(op_q[1].mac_id);

  ang_tree_pipe_lookup #(
    .Sets(Sets)
  ) u_lookup (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(valid_q[1]),
    .op_i(op_q[1]),
    .tree_tag_i(stage1_tree_tag),
    .mac_tag_i(stage1_mac_tag),
    .tree_set_i(tree_set1),
    .mac_set_i(mac_set1),
    .tree_tags_i(tree_tags_i),
    .tree_state_i(tree_state_i),
    .tree_victim_ptr_i(tree_victim_ptr_i),
    .mac_tags_i(mac_tags_i),
    .mac_state_i(mac_state_i),
    .mac_victim_ptr_i(mac_victim_ptr_i),
    .tree_held_i(tree_held1_i),
    .mac_held_i(mac_held1_i),
    .tree_skip_i(tree_skip1),
    .mac_skip_i(mac_skip1),
    .tree_match_o(tree_match),
    .tree_hit_o(tree_hit1),
    .tree_way_o(tree_way1),
    .tree_victim_o(tree_victim1),
    .tree_read_o(tree_read1),
    .tree_read_way_o(tree_read_way1),
    .mac_match_o(mac_match),
    .mac_hit_o(mac_hit1),
    .mac_way_o(mac_way1),
    .mac_victim_o(mac_victim1),
    .mac_read_o(mac_read1),
    .mac_read_way_o(mac_read_way1)
  );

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

  logic [DataWidth-1:0] tree_data2, mac_data2, tree_data3, mac_data3;
  logic [SetWidth-1:0] tree_set2, mac_set2, tree_set3, mac_set3;

  assign tree_set2 = tree_set(op_q[2].tree_id);
  assign mac_set2  = mac_set(op_q[2].mac_id);
  assign tree_set3 = tree_set(op_q[3].tree_id);
  assign mac_set3  = mac_set(op_q[3].mac_id);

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
  assign fwb_find_line_o = (op_q[2].kind inside {PipeMacFill, PipeMacWrite, PipeStore, PipeProbe}) ?
      '{is_mac: 1'b1, id: MetaIdWidth'(op_q[2].mac_id)} :
      '{is_mac: 1'b0, id: op_q[2].tree_id};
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
  logic walk_page_hit, walk_group_hit;
  logic [WalkIdxWidth-1:0] walk_page_idx, walk_group_idx;
  logic store_line_hit, store_field_hit;
  logic [MacWidth-1:0] store_value;
  always_comb begin
    walk_page_hit = 1'b0;
    walk_page_idx = '0;
    walk_group_hit = 1'b0;
    walk_group_idx = '0;
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      // a first initialization also holds the pages under its level-1 node
      if (walk_active_i[w] && ((walk_page_i[w] == op_q[3].page)
          || (walk_init_first_i[w] && ((walk_page_i[w] >> 3) == (op_q[3].page >> 3))))) begin
        walk_page_hit = 1'b1;
        walk_page_idx = WalkIdxWidth'(w);
      end
      if (walk_active_i[w] && walk_init_first_i[w] && ((walk_page_i[w] >> 3) == (op_q[3].page >> 3))) begin
        walk_group_hit = 1'b1;
        walk_group_idx = WalkIdxWidth'(w);
      end
    end
  end

  // while a first initialization drops its blocks and node, none of them is
  // evicted, so that a node is never written back with a counter for a
  // dropped block. the level-2 node stays for the whole walk, because it is
  // not pinned between the drop of the level-1 node and its new install and
  // must not go out with a counter for the dropped image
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
      if (walk_init_first_i[w] && (victim.level == 3'd2) && (victim.index == (walk_page_i[w] >> 6))) begin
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
    .tree_held_i(tree_held3_i),
    .mac_held_i(mac_held3_i),
    .fill_install_o(fill_install_o),
    .fill_way_o(fill_install_way_o),
    .fill_block_o(fill_block_o),
    .fill_block_mshr_o(fill_block_mshr_o),
    .fill_block_way_o(fill_block_way_o),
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
    .fwb_data_i(fwb_data_i),
    .fwb_fields_i(fwb_fields_i),
    .fwb_mac_push_o(fwb_mac_push_o),
    .fwb_free_o(fwb_free_o),
    .fwb_free_idx_o(fwb_free_idx_o),
    .mac_in_wb_i(mac_in_wb_q[3]),
    .fill_ready_i(fill_alloc_ready_i),
    .fill_open_i(fill_open_i),
    .reserve_park_i(reserve_park_i),
    .turns_i(turns_i),
    .fill_idx_i(fill_alloc_idx_i),
    .walk_page_hit_i(walk_page_hit),
    .walk_page_idx_i(walk_page_idx),
    .walk_group_hit_i(walk_group_hit),
    .walk_group_idx_i(walk_group_idx),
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
  assign fill_install_mshr_o = op_q[3].mshr;
  assign fill_install_set_o = mac_set3;
  assign fill_block_set_o = tree_set3;
  assign fwb_read_idx_o = fwb_idx_q;
  assign fwb_mac_push_line_o = '{is_mac: 1'b1, id: MetaIdWidth'(op_q[3].mac_id)};
  assign fwb_mac_push_data_o = restore_data_i;
  assign fwb_mac_push_fields_o = NumFields'(op_q[3].mac);

  // the stage-2 lookup does not see the fill allocated beside it, so a read of
  // the same MAC line one cycle behind would start a second fill
  logic mac_fill_follows;
  assign mac_fill_follows = fill_alloc3 && valid_q[2] && (op_q[2].mac_id == op_q[3].mac_id);
  assign fill_alloc_line_o = '{is_mac: 1'b1, id: MetaIdWidth'(op_q[3].mac_id)};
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
      op_q <= {op_q[2:1], op0};
      tree_hit_q <= {tree_hit_q[2], tree_hit1};
      mac_hit_q <= {mac_hit_q[2], mac_hit1};
      tree_way_q <= {tree_way_q[2], tree_way1};
      mac_way_q <= {mac_way_q[2], mac_way1};
      tree_victim_q <= {tree_victim_q[2], tree_victim1};
      mac_victim_q <= {mac_victim_q[2], mac_victim1};
      tree_read_way_q <= {tree_read_way_q[2], tree_read_way1};
      mac_read_way_q <= {mac_read_way_q[2], mac_read_way1};
      tree_mshr_hit_q <= mshr_find_hit_i[0];
      fwb_hit_q <= fwb_find_hit_i && !(fwb_free_o && (fwb_free_idx_o == fwb_find_idx_i));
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

  // write buffers in front of the banks
  ang_tree_pipe_wbuf #(
    .Sets(Sets)
  ) u_tree_wbuf (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i(tree_write4_q),
    .write_set_i(tree_write_set4_q),
    .write_way_i(tree_write_way4_q),
    .write_data_i(tree_write_data4_q),
    .read_i(tree_read1),
    .stage1_use_i(valid_q[1] && stage1_tree_read),
    .stage1_set_i(tree_set1),
    .stage1_match_i(tree_match),
    .skip_o(tree_skip1),
    .busy_o(tree_buffer_busy),
    .stage2_set_i(tree_set2),
    .stage2_way_i(tree_read_way_q[2]),
    .stage2_data_i(tree_data_i),
    .stage2_data_o(tree_data2),
    .stage3_set_i(tree_set3),
    .stage3_way_i(tree_read_way_q[3]),
    .stage3_data_i(tree_data3_q),
    .stage3_data_o(tree_data3),
    .bank_write_o(tree_data_write_o),
    .bank_set_o(tree_data_write_set_o),
    .bank_way_o(tree_data_write_way_o),
    .bank_data_o(tree_data_write_data_o)
  );

  ang_tree_pipe_wbuf #(
    .Sets(Sets)
  ) u_mac_wbuf (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i(mac_write4_q),
    .write_set_i(mac_write_set4_q),
    .write_way_i(mac_write_way4_q),
    .write_data_i(mac_write_data4_q),
    .read_i(mac_read1),
    .stage1_use_i(valid_q[1] && stage1_mac_tag),
    .stage1_set_i(mac_set1),
    .stage1_match_i(mac_match),
    .skip_o(mac_skip1),
    .busy_o(mac_buffer_busy),
    .stage2_set_i(mac_set2),
    .stage2_way_i(mac_read_way_q[2]),
    .stage2_data_i(mac_data_i),
    .stage2_data_o(mac_data2),
    .stage3_set_i(mac_set3),
    .stage3_way_i(mac_read_way_q[3]),
    .stage3_data_i(mac_data3_q),
    .stage3_data_o(mac_data3),
    .bank_write_o(mac_data_write_o),
    .bank_set_o(mac_data_write_set_o),
    .bank_way_o(mac_data_write_way_o),
    .bank_data_o(mac_data_write_data_o)
  );

  assign tree_tag_write_o = tree_tag_write4_q;
  assign tree_tag_write_set_o = tree_write_set4_q;
  assign tree_tag_write_row_o = tree_tag_row4_q;
  assign mac_tag_write_o = mac_tag_write4_q;
  assign mac_tag_write_set_o = mac_write_set4_q;
  assign mac_tag_write_row_o = mac_tag_row4_q;

  // stores that missed, replayed in order from the head
  ang_tree_pipe_store u_store (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(store_push),
    .push_line_i(op_q[3].mac_id),
    .push_field_i(op_q[3].field),
    .push_mac_i(op_q[3].mac),
    .pop_i(store_pop),
    .head_valid_o(store_valid),
    .head_line_o(store_line),
    .head_field_o(store_field),
    .head_mac_o(store_mac),
    .count_o(store_count),
    .busy_o(store_busy),
    .find_line_i(op_q[3].mac_id),
    .find_field_i(FieldWidth'(op_q[3].line[MacGroupShift-1:0])),
    .line_hit_o(store_line_hit),
    .field_hit_o(store_field_hit),
    .value_o(store_value)
  );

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

  assign busy_o = (valid_q != '0) || advance_valid || store_busy;

  `ANG_ASSERT(pipe_advance_room, advance_push |-> advance_ready)
  `ANG_ASSERT(pipe_tree_tag_port, !(tree_tag_write4_q && tree_tag_read_o))
  `ANG_ASSERT(pipe_mac_tag_port, !(mac_tag_write4_q && mac_tag_read_o))

endmodule
