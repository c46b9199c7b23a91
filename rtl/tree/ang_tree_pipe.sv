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
  output logic         [             1:0] mac_alloc_victim_valid_o,
  output meta_id_t     [             1:0] mac_alloc_victim_line_o,
  output logic                            mshr_read_busy_o,
  output logic                            busy_o,

  // lines in flight elsewhere
  input logic     [NumWalkSlots-1:0]                   walk_active_i,
  input logic     [NumWalkSlots-1:0]                   walk_init_first_i,
  input logic     [NumWalkSlots-1:0]                   walk_init_drop_i,
  input logic     [NumWalkSlots-1:0][PageRelWidth-1:0] walk_page_i,
  input logic     [NumWalkSlots-1:0]                   walk_mac_fetch_i,
  input logic     [NumWalkSlots-1:0]                   walk_mac_stale_i,
  input logic                                          install_wait_i,
  input logic                                          walk_free_i,
  input logic     [WalkIdxWidth-1:0]                   walk_free_idx_i,
  input logic     [       NumWb-1:0]                   wb_active_i,
  input meta_id_t [       NumWb-1:0]                   wb_line_i,
  input logic                                          tree_wb_free_i,
  input logic                                          mac_wb_free_i,
  input wb_room_t wb_room_i,
  output wb_try_t wb_try_o,
  input mac_room_t mac_room_i,
  output mac_try_t mac_try_o,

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
  input  logic                                          fill_room_i,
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
  output logic                    fill_block_kept_o,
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
  logic advance_pop, advance_valid;
  advance_t advance_head;
  logic [AdvanceCountWidth-1:0] advance_count;

  // stage 0
  logic issue;
  pipe_op_t op0;
  logic stage1_tree_tag, stage1_tree_read, stage1_mac_tag;

  logic tree_buffer_busy, mac_buffer_busy, issue_holding;

  logic store_claim;
  assign store_claim = mac_room_i.valid && (mac_room_i.owner == MacClaimerWidth'(MacClaimStore))
      && mac_wb_free_i;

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
    .store_claim_i(store_claim),
    .issue_o(issue),
    .op_o(op0),
    .tree_tag_read_o(tree_tag_read_o),
    .mac_tag_read_o(mac_tag_read_o),
    .stage1_tree_tag_o(stage1_tree_tag),
    .stage1_tree_read_o(stage1_tree_read),
    .holding_o(issue_holding),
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

  // mac lines that a walk fetches are no victims until the walk installs them
  logic [Ways-1:0] mac_fetched1;
  always_comb begin
    mac_fetched1 = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      for (int unsigned w = 0; w < NumWalkSlots; w++) begin
        if (walk_mac_fetch_i[w] && (mac_tags_i[way] == page_mac_id(walk_page_i[w]))) begin
          mac_fetched1[way] = 1'b1;
        end
      end
    end
  end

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
    .mac_held_i(mac_held1_i | mac_fetched1),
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
    end
  end

  // wide payloads without reset
  always_ff @(posedge clk_i) begin
    tree_tags_q <= {tree_tags_q[2], tree_tags_i};
    mac_tags_q  <= {mac_tags_q[2], mac_tags_i};
  end

  // stages 3 and 4: execution, side queues and bank writes
  logic update_busy;

  ang_tree_pipe_update #(
    .Sets(Sets)
  ) u_update (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .top_level_i(top_level_i),
    .tree_read1_i(tree_read1),
    .tree_use1_i(valid_q[1] && stage1_tree_read),
    .tree_set1_i(tree_set1),
    .tree_match1_i(tree_match),
    .tree_skip1_o(tree_skip1),
    .tree_buffer_busy_o(tree_buffer_busy),
    .mac_read1_i(mac_read1),
    .mac_use1_i(valid_q[1] && stage1_mac_tag),
    .mac_set1_i(mac_set1),
    .mac_match1_i(mac_match),
    .mac_skip1_o(mac_skip1),
    .mac_buffer_busy_o(mac_buffer_busy),
    .valid2_i(valid_q[2]),
    .valid3_i(valid_q[3]),
    .op_i(op_q),
    .tree_hit3_i(tree_hit_q[3]),
    .tree_read_way_i(tree_read_way_q),
    .tree_way3_i(tree_way_q[3]),
    .tree_victim3_i(tree_victim_q[3]),
    .tree_victim2_i(tree_tags_q[2][tree_victim_q[2]]),
    .tree_tags3_i(tree_tags_q[3]),
    .tree_data_i(tree_data_i),
    .tree_state_i(tree_state_i),
    .mac_hit3_i(mac_hit_q[3]),
    .mac_read_way_i(mac_read_way_q),
    .mac_way3_i(mac_way_q[3]),
    .mac_victim3_i(mac_victim_q[3]),
    .mac_victim2_i(mac_tags_q[2][mac_victim_q[2]]),
    .mac_tags3_i(mac_tags_q[3]),
    .mac_data_i(mac_data_i),
    .mac_state_i(mac_state_i),
    .tree_held3_i(tree_held3_i),
    .mac_held3_i(mac_held3_i),
    .store_valid_o(store_valid),
    .store_line_o(store_line),
    .store_field_o(store_field),
    .store_mac_o(store_mac),
    .store_count_o(store_count),
    .advance_valid_o(advance_valid),
    .advance_o(advance_head),
    .advance_count_o(advance_count),
    .advance_pop_i(advance_pop),
    .busy_o(update_busy),
    .ctr_rsp_valid_o(ctr_rsp_valid_o),
    .ctr_rsp_o(ctr_rsp_o),
    .park_o(park_o),
    .result_o(result_o),
    .parent_result_o(parent_result_o),
    .wb_alloc_o(wb_alloc_o),
    .wb_data_o(wb_data_o),
    .walk_alloc_o(walk_alloc_o),
    .walk_kind_o(walk_kind_o),
    .walk_page_o(walk_page_o),
    .pressure_o(pressure_o),
    .block_changed_o(block_changed_o),
    .stale_o(stale_o),
    .restore_owner_o(restore_owner_o),
    .restore_data_i(restore_data_i),
    .fwb_find_line_o(fwb_find_line_o),
    .fwb_find_hit_i(fwb_find_hit_i),
    .fwb_find_idx_i(fwb_find_idx_i),
    .fwb_read_idx_o(fwb_read_idx_o),
    .fwb_data_i(fwb_data_i),
    .fwb_fields_i(fwb_fields_i),
    .fwb_mac_push_o(fwb_mac_push_o),
    .fwb_mac_push_line_o(fwb_mac_push_line_o),
    .fwb_mac_push_data_o(fwb_mac_push_data_o),
    .fwb_mac_push_fields_o(fwb_mac_push_fields_o),
    .fwb_free_o(fwb_free_o),
    .fwb_free_idx_o(fwb_free_idx_o),
    .stale_walk_o(stale_walk_o),
    .mac_alloc_victim_valid_o(mac_alloc_victim_valid_o),
    .mac_alloc_victim_line_o(mac_alloc_victim_line_o),
    .walk_active_i(walk_active_i),
    .walk_init_first_i(walk_init_first_i),
    .walk_init_drop_i(walk_init_drop_i),
    .walk_page_i(walk_page_i),
    .walk_mac_fetch_i(walk_mac_fetch_i),
    .walk_mac_stale_i(walk_mac_stale_i),
    .install_wait_i(install_wait_i),
    .walk_free_i(walk_free_i),
    .walk_free_idx_i(walk_free_idx_i),
    .wb_active_i(wb_active_i),
    .wb_line_i(wb_line_i),
    .tree_wb_free_i(tree_wb_free_i),
    .mac_wb_free_i(mac_wb_free_i),
    .wb_room_i(wb_room_i),
    .wb_try_o(wb_try_o),
    .mac_room_i(mac_room_i),
    .mac_try_o(mac_try_o),
    .ctx_i(ctx_i),
    .source_i(source_i),
    .root_i(root_i),
    .source_take_o(source_take_o),
    .root_write_o(root_write_o),
    .root_idx_o(root_idx_o),
    .ctx_alloc_o(ctx_alloc_o),
    .ctx_mark_o(ctx_mark_o),
    .ctx_idx_o(ctx_idx_o),
    .ctx_new_o(ctx_new_o),
    .ctx_line_o(ctx_line_o),
    .init_release_o(init_release_o),
    .tree_tag_write_o(tree_tag_write_o),
    .tree_tag_write_set_o(tree_tag_write_set_o),
    .tree_tag_write_row_o(tree_tag_write_row_o),
    .tree_data_write_o(tree_data_write_o),
    .tree_data_write_set_o(tree_data_write_set_o),
    .tree_data_write_way_o(tree_data_write_way_o),
    .tree_data_write_data_o(tree_data_write_data_o),
    .tree_line_write_o(tree_line_write_o),
    .tree_line_set_o(tree_line_set_o),
    .tree_line_way_o(tree_line_way_o),
    .tree_line_state_o(tree_line_state_o),
    .tree_line_children_o(tree_line_children_o),
    .tree_line_install_o(tree_line_install_o),
    .tree_child_inc_o(tree_child_inc_o),
    .tree_child_inc_set_o(tree_child_inc_set_o),
    .tree_child_inc_way_o(tree_child_inc_way_o),
    .tree_child_dec_o(tree_child_dec_o),
    .tree_child_dec_set_o(tree_child_dec_set_o),
    .tree_child_dec_way_o(tree_child_dec_way_o),
    .mac_tag_write_o(mac_tag_write_o),
    .mac_tag_write_set_o(mac_tag_write_set_o),
    .mac_tag_write_row_o(mac_tag_write_row_o),
    .mac_data_write_o(mac_data_write_o),
    .mac_data_write_set_o(mac_data_write_set_o),
    .mac_data_write_way_o(mac_data_write_way_o),
    .mac_data_write_data_o(mac_data_write_data_o),
    .mac_line_write_o(mac_line_write_o),
    .mac_line_set_o(mac_line_set_o),
    .mac_line_way_o(mac_line_way_o),
    .mac_line_state_o(mac_line_state_o),
    .mac_line_install_o(mac_line_install_o),
    .fill_alloc_o(fill_alloc_o),
    .fill_alloc_line_o(fill_alloc_line_o),
    .fill_alloc_ready_i(fill_alloc_ready_i),
    .fill_open_i(fill_open_i),
    .fill_room_i(fill_room_i),
    .reserve_park_i(reserve_park_i),
    .turns_i(turns_i),
    .fill_alloc_idx_i(fill_alloc_idx_i),
    .mshr_find_line_o(mshr_find_line_o),
    .mshr_find_hit_i(mshr_find_hit_i),
    .mshr_find_idx_i(mshr_find_idx_i),
    .mshr_walk_owned_i(mshr_walk_owned_i),
    .mshr_walk_i(mshr_walk_i),
    .mshr_read_o(mshr_read_o),
    .mshr_read_idx_o(mshr_read_idx_o),
    .mshr_read_data_i(mshr_read_data_i),
    .fill_install_o(fill_install_o),
    .fill_install_mshr_o(fill_install_mshr_o),
    .fill_install_set_o(fill_install_set_o),
    .fill_install_way_o(fill_install_way_o),
    .fill_block_o(fill_block_o),
    .fill_block_kept_o(fill_block_kept_o),
    .fill_block_mshr_o(fill_block_mshr_o),
    .fill_block_set_o(fill_block_set_o),
    .fill_block_way_o(fill_block_way_o)
  );

  assign mshr_read_busy_o = mshr_read_o;
  assign busy_o = (valid_q != '0) || update_busy || issue_holding;

  `ANG_ASSERT(pipe_tree_tag_port, !(tree_tag_write_o && tree_tag_read_o))
  `ANG_ASSERT(pipe_mac_tag_port, !(mac_tag_write_o && mac_tag_read_o))

endmodule
