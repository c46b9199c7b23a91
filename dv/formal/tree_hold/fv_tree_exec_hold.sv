module fv_tree_exec_hold
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
    localparam int unsigned Sets = 2,
    localparam int unsigned SetWidth = 1
) (
    input logic                                                           clk_i,
    input logic                                                           rst_ni,
    input logic                                                           valid_i,
    input pipe_op_t                                                       op_i,
    input logic        [            LevelWidth-1:0]                       top_level_i,
    input logic                                                           tree_hit_i,
    input logic        [              WayWidth-1:0]                       tree_way_i,
    input logic        [              WayWidth-1:0]                       tree_victim_i,
    input logic        [                  Ways-1:0][     MetaIdWidth-1:0] tree_tags_i,
    input logic        [             DataWidth-1:0]                       tree_data_i,
    input tree_state_t [                  Sets-1:0][            Ways-1:0] tree_state_i,
    input logic                                                           mac_hit_i,
    input logic        [              WayWidth-1:0]                       mac_way_i,
    input logic        [              WayWidth-1:0]                       mac_victim_i,
    input logic        [                  Ways-1:0][     MetaIdWidth-1:0] mac_tags_i,
    input logic        [             DataWidth-1:0]                       mac_data_i,
    input mac_state_t  [                  Sets-1:0][            Ways-1:0] mac_state_i,
    input logic        [                  Ways-1:0]                       tree_held_i,
    input logic        [                  Ways-1:0]                       mac_held_i,
    input logic        [             DataWidth-1:0]                       mshr_data_i,
    input logic        [             DataWidth-1:0]                       restore_data_i,
    input logic                                                           tree_mshr_hit_i,
    input logic                                                           tree_mshr_walk_i,
    input logic        [          WalkIdxWidth-1:0]                       tree_mshr_owner_i,
    input logic                                                           mac_mshr_hit_i,
    input logic        [          MshrIdxWidth-1:0]                       mac_mshr_idx_i,
    input logic                                                           tree_in_wb_i,
    input logic                                                           victim_mshr_hit_i,
    input logic                                                           victim_held_i,
    input logic                                                           fwb_hit_i,
    input logic        [           FwbIdxWidth-1:0]                       fwb_idx_i,
    input logic        [             DataWidth-1:0]                       fwb_data_i,
    input logic        [             NumFields-1:0]                       fwb_fields_i,
    input logic                                                           mac_in_wb_i,
    input logic                                                           fill_ready_i,
    input logic        [          MshrIdxWidth-1:0]                       fill_idx_i,
    input logic                                                           fill_open_i,
    input logic                                                           fill_room_i,
    input logic        [          ParkIdxWidth-1:0]                       reserve_park_i,
    input turns_t                                                         turns_i,
    input logic                                                           walk_page_hit_i,
    input logic        [          WalkIdxWidth-1:0]                       walk_page_idx_i,
    input logic                                                           walk_free_i,
    input logic        [          WalkIdxWidth-1:0]                       walk_free_idx_i,
    input logic                                                           tree_wb_free_i,
    input logic                                                           mac_wb_free_i,
    input logic                                                           advance_pending_i,
    input logic                                                           store_line_hit_i,
    input logic                                                           store_field_hit_i,
    input logic        [              MacWidth-1:0]                       store_value_i,
    input logic                                                           store_full_i,
    input sweep_ctx_t  [           NumSweepCtx-1:0]                       ctx_i,
    input logic                                                           init_wait_i,
    input logic        [PageRelWidth-SlotWidth-1:0]                       init_group_i,
    input logic        [            MajorWidth-1:0]                       source_i,
    input logic        [               NumRoot-1:0][NodeCounterWidth-1:0] root_i
);

  logic fill_install;
  logic [WayWidth-1:0] fill_way;
  logic fill_block;
  logic [MshrIdxWidth-1:0] fill_block_mshr;
  logic [WayWidth-1:0] fill_block_way;
  logic fwb_free;
  logic [FwbIdxWidth-1:0] fwb_free_idx;
  logic fwb_mac_push;
  logic stale;
  logic rsp_valid;
  ctr_rsp_t rsp;
  park_update_t park;
  pipe_result_t result;
  logic parent_result;
  logic store_pop;
  logic store_push;
  logic tree_write;
  logic [DataWidth-1:0] tree_write_data;
  logic [WayWidth-1:0] tree_write_way;
  logic tree_tag_write;
  logic [Ways-1:0][MetaIdWidth-1:0] tree_tag_row;
  logic tree_line_write;
  logic [WayWidth-1:0] tree_line_way;
  tree_state_t tree_line_state;
  logic tree_line_children;
  logic tree_line_install;
  logic child_inc;
  logic [SetWidth-1:0] child_inc_set;
  logic [WayWidth-1:0] child_inc_way;
  logic child_dec;
  logic [SetWidth-1:0] child_dec_set;
  logic [WayWidth-1:0] child_dec_way;
  logic mac_write;
  logic [DataWidth-1:0] mac_write_data;
  logic [WayWidth-1:0] mac_write_way;
  logic mac_tag_write;
  logic [Ways-1:0][MetaIdWidth-1:0] mac_tag_row;
  logic mac_line_write;
  logic [WayWidth-1:0] mac_line_way;
  mac_state_t mac_line_state;
  logic mac_line_install;
  wb_alloc_t wb_alloc;
  logic [DataWidth-1:0] wb_data;
  logic fill_alloc;
  logic walk_alloc;
  walk_kind_e walk_kind;
  logic advance_push;
  advance_t advance;
  logic source_take;
  logic root_write;
  logic [SlotWidth-1:0] root_idx;
  logic ctx_alloc;
  logic [SweepCtxWidth-1:0] ctx_idx;
  sweep_ctx_t ctx_new;
  logic ctx_mark;
  logic init_first;
  logic init_park;
  logic pressure;
  logic block_changed;

  ang_tree_exec #(
      .Sets(Sets)
  ) u_exec (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .valid_i             (valid_i),
      .op_i                (op_i),
      .top_level_i         (top_level_i),
      .tree_hit_i          (tree_hit_i),
      .tree_way_i          (tree_way_i),
      .tree_victim_i       (tree_victim_i),
      .tree_tags_i         (tree_tags_i),
      .tree_data_i         (tree_data_i),
      .tree_state_i        (tree_state_i),
      .mac_hit_i           (mac_hit_i),
      .mac_way_i           (mac_way_i),
      .mac_victim_i        (mac_victim_i),
      .mac_tags_i          (mac_tags_i),
      .mac_data_i          (mac_data_i),
      .mac_state_i         (mac_state_i),
      .tree_held_i         (tree_held_i),
      .mac_held_i          (mac_held_i),
      .fill_install_o      (fill_install),
      .fill_way_o          (fill_way),
      .fill_block_o        (fill_block),
      .fill_block_mshr_o   (fill_block_mshr),
      .fill_block_way_o    (fill_block_way),
      .fill_block_kept_o   (),
      .mshr_data_i         (mshr_data_i),
      .restore_data_i      (restore_data_i),
      .tree_mshr_hit_i     (tree_mshr_hit_i),
      .tree_mshr_walk_i    (tree_mshr_walk_i),
      .tree_mshr_owner_i   (tree_mshr_owner_i),
      .mac_mshr_hit_i      (mac_mshr_hit_i),
      .mac_mshr_idx_i      (mac_mshr_idx_i),
      .tree_in_wb_i        (tree_in_wb_i),
      .victim_mshr_hit_i   (victim_mshr_hit_i),
      .mac_victim_fetch_i  (1'b0),
      .victim_held_i       (victim_held_i),
      .fwb_hit_i           (fwb_hit_i),
      .fwb_idx_i           (fwb_idx_i),
      .fwb_data_i          (fwb_data_i),
      .fwb_fields_i        (fwb_fields_i),
      .fwb_free_o          (fwb_free),
      .fwb_free_idx_o      (fwb_free_idx),
      .fwb_mac_push_o      (fwb_mac_push),
      .stale_o             (stale),
      .mac_in_wb_i         (mac_in_wb_i),
      .fill_ready_i        (fill_ready_i),
      .fill_idx_i          (fill_idx_i),
      .fill_open_i         (fill_open_i),
      .fill_room_i         (fill_room_i),
      .reserve_park_i      (reserve_park_i),
      .turns_i             (turns_i),
      .walk_page_hit_i     (walk_page_hit_i),
      .walk_page_idx_i     (walk_page_idx_i),
      .walk_free_i         (walk_free_i),
      .walk_free_idx_i     (walk_free_idx_i),
      .tree_wb_free_i      (tree_wb_free_i),
      .mac_wb_free_i       (mac_wb_free_i),
      .mac_room_i          ('0),
      .mac_try_o           (),
      .advance_pending_i   (advance_pending_i),
      .store_line_hit_i    (store_line_hit_i),
      .store_field_hit_i   (store_field_hit_i),
      .store_value_i       (store_value_i),
      .store_full_i        (store_full_i),
      .ctx_i               (ctx_i),
      .init_wait_i         (init_wait_i),
      .init_group_i        (init_group_i),
      .source_i            (source_i),
      .root_i              (root_i),
      .rsp_valid_o         (rsp_valid),
      .rsp_o               (rsp),
      .park_o              (park),
      .result_o            (result),
      .parent_result_o     (parent_result),
      .store_pop_o         (store_pop),
      .store_push_o        (store_push),
      .tree_write_o        (tree_write),
      .tree_write_data_o   (tree_write_data),
      .tree_write_way_o    (tree_write_way),
      .tree_tag_write_o    (tree_tag_write),
      .tree_tag_row_o      (tree_tag_row),
      .tree_line_write_o   (tree_line_write),
      .tree_line_way_o     (tree_line_way),
      .tree_line_state_o   (tree_line_state),
      .tree_line_children_o(tree_line_children),
      .tree_line_install_o (tree_line_install),
      .child_inc_o         (child_inc),
      .child_inc_set_o     (child_inc_set),
      .child_inc_way_o     (child_inc_way),
      .child_dec_o         (child_dec),
      .child_dec_set_o     (child_dec_set),
      .child_dec_way_o     (child_dec_way),
      .mac_write_o         (mac_write),
      .mac_write_data_o    (mac_write_data),
      .mac_write_way_o     (mac_write_way),
      .mac_tag_write_o     (mac_tag_write),
      .mac_tag_row_o       (mac_tag_row),
      .mac_line_write_o    (mac_line_write),
      .mac_line_way_o      (mac_line_way),
      .mac_line_state_o    (mac_line_state),
      .mac_line_install_o  (mac_line_install),
      .wb_alloc_o          (wb_alloc),
      .wb_data_o           (wb_data),
      .fill_alloc_o        (fill_alloc),
      .walk_alloc_o        (walk_alloc),
      .walk_kind_o         (walk_kind),
      .advance_push_o      (advance_push),
      .advance_o           (advance),
      .source_take_o       (source_take),
      .root_write_o        (root_write),
      .root_idx_o          (root_idx),
      .ctx_alloc_o         (ctx_alloc),
      .ctx_idx_o           (ctx_idx),
      .ctx_new_o           (ctx_new),
      .ctx_mark_o          (ctx_mark),
      .init_first_o        (init_first),
      .init_park_o         (init_park),
      .pressure_o          (pressure),
      .block_changed_o     (block_changed)
  );

  // held ways of the stage-3 set keep their lines: no install, eviction,
  // drop or tag change takes them, in either bank
  tree_state_t [Ways-1:0] tree_set_state;
  mac_state_t  [Ways-1:0] mac_set_state;
  assign tree_set_state = tree_state_i[u_exec.tree_set];
  assign mac_set_state  = mac_state_i[u_exec.mac_set];

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      if (tree_held_i[way] && tree_set_state[way].valid) begin
        assert (!(tree_line_write && tree_line_way == WayWidth'(way)
                  && (tree_line_install || !tree_line_state.valid)));
        assert (!(tree_tag_write && tree_tag_row[way] != tree_tags_i[way]));
      end
      if (mac_held_i[way] && mac_set_state[way].valid) begin
        assert (!(mac_line_write && mac_line_way == WayWidth'(way)
                  && (mac_line_install || !mac_line_state.valid)));
        assert (!(mac_tag_write && mac_tag_row[way] != mac_tags_i[way]));
      end
    end
  end

  always_comb begin
    cover (valid_i && tree_held_i != '0 && tree_line_install);
    cover (valid_i && mac_held_i != '0 && mac_line_install);
  end

endmodule
