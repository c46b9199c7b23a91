`include "ang_assert.svh"

module ang_tree_pipe_update
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1,
  localparam int unsigned StoreCountWidth = $clog2(NumStoreBuf + 1),
  localparam int unsigned AdvanceCountWidth = $clog2(AdvanceDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [LevelWidth-1:0] top_level_i,

  // stage 1 reads, for the write buffers
  input  logic                tree_read1_i,
  input  logic                tree_use1_i,
  input  logic [SetWidth-1:0] tree_set1_i,
  input  logic [    Ways-1:0] tree_match1_i,
  output logic                tree_skip1_o,
  output logic                tree_buffer_busy_o,
  input  logic                mac_read1_i,
  input  logic                mac_use1_i,
  input  logic [SetWidth-1:0] mac_set1_i,
  input  logic [    Ways-1:0] mac_match1_i,
  output logic                mac_skip1_o,
  output logic                mac_buffer_busy_o,

  // operations of stages 1 to 3 and their lookups
  input logic                                           valid2_i,
  input logic                                           valid3_i,
  // the line, field and mac of stage 1 are read elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  input pipe_op_t    [            3:1]                  op_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                           tree_hit3_i,
  input logic        [            3:2][   WayWidth-1:0] tree_read_way_i,
  input logic        [   WayWidth-1:0]                  tree_way3_i,
  input logic        [   WayWidth-1:0]                  tree_victim3_i,
  input logic        [MetaIdWidth-1:0]                  tree_victim2_i,
  input logic        [       Ways-1:0][MetaIdWidth-1:0] tree_tags3_i,
  input logic        [  DataWidth-1:0]                  tree_data_i,
  input tree_state_t [       Sets-1:0][       Ways-1:0] tree_state_i,
  input logic                                           mac_hit3_i,
  input logic        [            3:2][   WayWidth-1:0] mac_read_way_i,
  input logic        [   WayWidth-1:0]                  mac_way3_i,
  input logic        [   WayWidth-1:0]                  mac_victim3_i,
  input logic        [MetaIdWidth-1:0]                  mac_victim2_i,
  input logic        [       Ways-1:0][MetaIdWidth-1:0] mac_tags3_i,
  input logic        [  DataWidth-1:0]                  mac_data_i,
  input mac_state_t  [       Sets-1:0][       Ways-1:0] mac_state_i,
  input logic        [       Ways-1:0]                  tree_held3_i,
  input logic        [       Ways-1:0]                  mac_held3_i,

  // store buffer and advance queue heads, for the issue stage
  output logic                             store_valid_o,
  output logic     [       MacIdWidth-1:0] store_line_o,
  output logic     [       FieldWidth-1:0] store_field_o,
  output logic     [         MacWidth-1:0] store_mac_o,
  output logic     [  StoreCountWidth-1:0] store_count_o,
  output logic                             advance_valid_o,
  output advance_t                         advance_o,
  output logic     [AdvanceCountWidth-1:0] advance_count_o,
  input  logic                             advance_pop_i,
  output logic                             busy_o,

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

  // metadata cache writes
  output logic                                         tree_tag_write_o,
  output logic        [ SetWidth-1:0]                  tree_tag_write_set_o,
  output logic        [     Ways-1:0][MetaIdWidth-1:0] tree_tag_write_row_o,
  output logic                                         tree_data_write_o,
  output logic        [ SetWidth-1:0]                  tree_data_write_set_o,
  output logic        [ WayWidth-1:0]                  tree_data_write_way_o,
  output logic        [DataWidth-1:0]                  tree_data_write_data_o,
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

  output logic                                        mac_tag_write_o,
  output logic       [ SetWidth-1:0]                  mac_tag_write_set_o,
  output logic       [     Ways-1:0][MetaIdWidth-1:0] mac_tag_write_row_o,
  output logic                                        mac_data_write_o,
  output logic       [ SetWidth-1:0]                  mac_data_write_set_o,
  output logic       [ WayWidth-1:0]                  mac_data_write_way_o,
  output logic       [DataWidth-1:0]                  mac_data_write_data_o,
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

  // sets take the low bits of a line's hash
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetWidth-1:0] tree_set(input tree_id_t id);
    return (Sets > 1) ? SetWidth'(tree_set_hash(id)) : '0;
  endfunction

  function automatic logic [SetWidth-1:0] mac_set(input logic [MacIdWidth-1:0] id);
    return (Sets > 1) ? SetWidth'(id) : '0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  logic [SetWidth-1:0] tree_set2, mac_set2, tree_set3, mac_set3;
  assign tree_set2 = tree_set(op_i[2].tree_id);
  assign mac_set2  = mac_set(op_i[2].mac_id);
  assign tree_set3 = tree_set(op_i[3].tree_id);
  assign mac_set3  = mac_set(op_i[3].mac_id);

  // store buffer and advance queue
  logic store_busy, store_push, store_pop;
  logic advance_push, advance_ready;
  advance_t advance_in;

  // lines of stage 3
  logic [DataWidth-1:0] tree_data3, mac_data3;

  // lines in flight, walks and the waiting first initialization
  logic tree_mshr_hit, tree_mshr_walk, mac_mshr_hit, tree_in_wb, mac_in_wb;
  logic [WalkIdxWidth-1:0] tree_mshr_owner;
  logic victim_mshr_hit, victim_held, mac_victim_fetch;
  logic fwb_hit;
  logic [FwbIdxWidth-1:0] fwb_idx;
  logic [MshrIdxWidth-1:0] mac_mshr_idx;
  logic walk_page_hit, walk_group_hit;
  logic [WalkIdxWidth-1:0] walk_page_idx, walk_group_idx;
  logic init_first, init_park, init_wait;
  logic [PageRelWidth-SlotWidth-1:0] init_group;

  ang_tree_pipe_context u_context (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid2_i(valid2_i),
    .valid3_i(valid3_i),
    .op2_i(op_i[2]),
    .op3_i(op_i[3]),
    .victim2_i(tree_victim2_i),
    .victim3_i(tree_tags3_i[tree_victim3_i]),
    .mac_victim2_i(mac_victim2_i),
    .mac_victim3_i(mac_tags3_i[mac_victim3_i]),
    .wb_active_i(wb_active_i),
    .wb_line_i(wb_line_i),
    .mshr_find_line_o(mshr_find_line_o),
    .mshr_find_hit_i(mshr_find_hit_i),
    .mshr_find_idx_i(mshr_find_idx_i),
    .mshr_walk_owned_i(mshr_walk_owned_i),
    .mshr_walk_i(mshr_walk_i),
    .mshr_read_o(mshr_read_o),
    .mshr_read_idx_o(mshr_read_idx_o),
    .fwb_find_line_o(fwb_find_line_o),
    .fwb_find_hit_i(fwb_find_hit_i),
    .fwb_find_idx_i(fwb_find_idx_i),
    .fwb_free_i(fwb_free_o),
    .fwb_free_idx_i(fwb_free_idx_o),
    .fill_alloc_i(fill_alloc_o),
    .fill_alloc_idx_i(fill_alloc_idx_i),
    .tree_mshr_hit_o(tree_mshr_hit),
    .tree_mshr_walk_o(tree_mshr_walk),
    .tree_mshr_owner_o(tree_mshr_owner),
    .mac_mshr_hit_o(mac_mshr_hit),
    .mac_mshr_idx_o(mac_mshr_idx),
    .tree_in_wb_o(tree_in_wb),
    .mac_in_wb_o(mac_in_wb),
    .victim_mshr_hit_o(victim_mshr_hit),
    .mac_victim_fetch_o(mac_victim_fetch),
    .stale_walk_o(stale_walk_o),
    .fwb_hit_o(fwb_hit),
    .fwb_idx_o(fwb_idx),
    .walk_active_i(walk_active_i),
    .walk_init_first_i(walk_init_first_i),
    .walk_init_drop_i(walk_init_drop_i),
    .walk_page_i(walk_page_i),
    .walk_mac_fetch_i(walk_mac_fetch_i),
    .walk_page_hit_o(walk_page_hit),
    .walk_page_idx_o(walk_page_idx),
    .walk_group_hit_o(walk_group_hit),
    .walk_group_idx_o(walk_group_idx),
    .victim_held_o(victim_held),
    .mac_alloc_victim_valid_o(mac_alloc_victim_valid_o),
    .mac_alloc_victim_line_o(mac_alloc_victim_line_o),
    .init_first_i(init_first),
    .init_park_i(init_park),
    .init_wait_o(init_wait),
    .init_group_o(init_group),
    .init_release_o(init_release_o)
  );

  // stage 3 execution
  logic rsp_valid3;
  ctr_rsp_t rsp3;
  logic tree_write3, tree_tag_write3, mac_write3, mac_tag_write3;
  logic [DataWidth-1:0] tree_write_data3, mac_write_data3;
  logic [WayWidth-1:0] tree_write_way3, mac_write_way3;
  logic [Ways-1:0][MetaIdWidth-1:0] tree_tag_row3, mac_tag_row3;
  logic store_line_hit, store_field_hit;
  logic [MacWidth-1:0] store_value;

  ang_tree_exec #(
    .Sets(Sets)
  ) u_exec (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(valid3_i),
    .op_i(op_i[3]),
    .top_level_i(top_level_i),
    .tree_hit_i(tree_hit3_i),
    .tree_way_i(tree_way3_i),
    .tree_victim_i(tree_victim3_i),
    .tree_tags_i(tree_tags3_i),
    .tree_data_i(tree_data3),
    .tree_state_i(tree_state_i),
    .mac_hit_i(mac_hit3_i),
    .mac_way_i(mac_way3_i),
    .mac_victim_i(mac_victim3_i),
    .mac_tags_i(mac_tags3_i),
    .mac_data_i(mac_data3),
    .mac_state_i(mac_state_i),
    .tree_held_i(tree_held3_i),
    .mac_held_i(mac_held3_i),
    .fill_install_o(fill_install_o),
    .fill_way_o(fill_install_way_o),
    .fill_block_o(fill_block_o),
    .fill_block_kept_o(fill_block_kept_o),
    .fill_block_mshr_o(fill_block_mshr_o),
    .fill_block_way_o(fill_block_way_o),
    .mshr_data_i(mshr_read_data_i),
    .restore_data_i(restore_data_i),
    .tree_mshr_hit_i(tree_mshr_hit),
    .tree_mshr_walk_i(tree_mshr_walk),
    .tree_mshr_owner_i(tree_mshr_owner),
    .mac_mshr_hit_i(mac_mshr_hit),
    .mac_mshr_idx_i(mac_mshr_idx),
    .tree_in_wb_i(tree_in_wb),
    .victim_mshr_hit_i(victim_mshr_hit),
    .mac_victim_fetch_i(mac_victim_fetch),
    .walk_mac_stale_i(walk_mac_stale_i),
    .victim_held_i(victim_held),
    .stale_o(stale_o),
    .fwb_hit_i(fwb_hit),
    .fwb_idx_i(fwb_idx),
    .fwb_data_i(fwb_data_i),
    .fwb_fields_i(fwb_fields_i),
    .fwb_mac_push_o(fwb_mac_push_o),
    .fwb_free_o(fwb_free_o),
    .fwb_free_idx_o(fwb_free_idx_o),
    .mac_in_wb_i(mac_in_wb),
    .fill_ready_i(fill_alloc_ready_i),
    .fill_idx_i(fill_alloc_idx_i),
    .fill_open_i(fill_open_i),
    .fill_room_i(fill_room_i),
    .reserve_park_i(reserve_park_i),
    .turns_i(turns_i),
    .walk_page_hit_i(walk_page_hit),
    .walk_page_idx_i(walk_page_idx),
    .walk_group_hit_i(walk_group_hit),
    .walk_group_idx_i(walk_group_idx),
    .install_wait_i(install_wait_i),
    .walk_free_i(walk_free_i),
    .walk_free_idx_i(walk_free_idx_i),
    .tree_wb_free_i(tree_wb_free_i),
    .mac_wb_free_i(mac_wb_free_i),
    .wb_room_i(wb_room_i),
    .wb_try_o(wb_try_o),
    .mac_room_i(mac_room_i),
    .mac_try_o(mac_try_o),
    .advance_pending_i(advance_valid_o),
    .store_line_hit_i(store_line_hit),
    .store_field_hit_i(store_field_hit),
    .store_value_i(store_value),
    .store_full_i(store_count_o == StoreCountWidth'(NumStoreBuf)),
    .ctx_i(ctx_i),
    .init_wait_i(init_wait),
    .init_group_i(init_group),
    .source_i(source_i),
    .root_i(root_i),
    .rsp_valid_o(rsp_valid3),
    .rsp_o(rsp3),
    .park_o(park_o),
    .result_o(result_o),
    .parent_result_o(parent_result_o),
    .store_pop_o(store_pop),
    .store_push_o(store_push),
    .tree_write_o(tree_write3),
    .tree_write_data_o(tree_write_data3),
    .tree_write_way_o(tree_write_way3),
    .tree_tag_write_o(tree_tag_write3),
    .tree_tag_row_o(tree_tag_row3),
    .tree_line_write_o(tree_line_write_o),
    .tree_line_way_o(tree_line_way_o),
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
    .mac_line_write_o(mac_line_write_o),
    .mac_line_way_o(mac_line_way_o),
    .mac_line_state_o(mac_line_state_o),
    .mac_line_install_o(mac_line_install_o),
    .wb_alloc_o(wb_alloc_o),
    .wb_data_o(wb_data_o),
    .fill_alloc_o(fill_alloc_o),
    .walk_alloc_o(walk_alloc_o),
    .walk_kind_o(walk_kind_o),
    .advance_push_o(advance_push),
    .advance_o(advance_in),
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

  assign walk_page_o = op_i[3].page;
  assign restore_owner_o = op_i[3].owner;
  assign ctx_line_o = op_i[3].line;
  assign fill_install_mshr_o = op_i[3].mshr;
  assign fill_install_set_o = mac_set3;
  assign fill_block_set_o = tree_set3;
  assign fwb_read_idx_o = fwb_idx;
  assign fwb_mac_push_line_o = '{is_mac: 1'b1, id: MetaIdWidth'(op_i[3].mac_id)};
  assign fwb_mac_push_data_o = restore_data_i;
  assign fwb_mac_push_fields_o = NumFields'(op_i[3].mac);
  assign fill_alloc_line_o = '{is_mac: 1'b1, id: MetaIdWidth'(op_i[3].mac_id)};
  assign tree_line_set_o = tree_set3;
  assign mac_line_set_o = mac_set3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctr_rsp_valid_o <= 1'b0;
    else ctr_rsp_valid_o <= rsp_valid3;
  end

  always_ff @(posedge clk_i) begin
    ctr_rsp_o <= rsp3;
  end

  // stage 4 writes of each bank
  ang_tree_pipe_bank #(
    .Sets(Sets)
  ) u_tree_bank (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i(tree_write3),
    .tag_write_i(tree_tag_write3),
    .set3_i(tree_set3),
    .write_way_i(tree_write_way3),
    .write_data_i(tree_write_data3),
    .tag_row_i(tree_tag_row3),
    .read1_i(tree_read1_i),
    .use1_i(tree_use1_i),
    .set1_i(tree_set1_i),
    .match1_i(tree_match1_i),
    .skip1_o(tree_skip1_o),
    .busy_o(tree_buffer_busy_o),
    .set2_i(tree_set2),
    .read_way2_i(tree_read_way_i[2]),
    .data2_i(tree_data_i),
    .read_way3_i(tree_read_way_i[3]),
    .data3_o(tree_data3),
    .tag_write_o(tree_tag_write_o),
    .tag_write_set_o(tree_tag_write_set_o),
    .tag_write_row_o(tree_tag_write_row_o),
    .data_write_o(tree_data_write_o),
    .data_write_set_o(tree_data_write_set_o),
    .data_write_way_o(tree_data_write_way_o),
    .data_write_data_o(tree_data_write_data_o)
  );

  ang_tree_pipe_bank #(
    .Sets(Sets)
  ) u_mac_bank (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i(mac_write3),
    .tag_write_i(mac_tag_write3),
    .set3_i(mac_set3),
    .write_way_i(mac_write_way3),
    .write_data_i(mac_write_data3),
    .tag_row_i(mac_tag_row3),
    .read1_i(mac_read1_i),
    .use1_i(mac_use1_i),
    .set1_i(mac_set1_i),
    .match1_i(mac_match1_i),
    .skip1_o(mac_skip1_o),
    .busy_o(mac_buffer_busy_o),
    .set2_i(mac_set2),
    .read_way2_i(mac_read_way_i[2]),
    .data2_i(mac_data_i),
    .read_way3_i(mac_read_way_i[3]),
    .data3_o(mac_data3),
    .tag_write_o(mac_tag_write_o),
    .tag_write_set_o(mac_tag_write_set_o),
    .tag_write_row_o(mac_tag_write_row_o),
    .data_write_o(mac_data_write_o),
    .data_write_set_o(mac_data_write_set_o),
    .data_write_way_o(mac_data_write_way_o),
    .data_write_data_o(mac_data_write_data_o)
  );

  // stores that missed, replayed in order from the head
  ang_tree_pipe_store u_store (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(store_push),
    .push_line_i(op_i[3].mac_id),
    .push_field_i(op_i[3].field),
    .push_mac_i(op_i[3].mac),
    .pop_i(store_pop),
    .head_valid_o(store_valid_o),
    .head_line_o(store_line_o),
    .head_field_o(store_field_o),
    .head_mac_o(store_mac_o),
    .count_o(store_count_o),
    .busy_o(store_busy),
    .find_line_i(op_i[3].mac_id),
    .find_field_i(FieldWidth'(op_i[3].line[MacGroupShift-1:0])),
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
    .pop_valid_o(advance_valid_o),
    .pop_ready_i(advance_pop_i),
    .pop_data_o(advance_o),
    .count_o(advance_count_o)
  );

  assign busy_o = advance_valid_o || store_busy;

  `ANG_ASSERT(pipe_advance_room, advance_push |-> advance_ready)

endmodule
