`include "ang_assert.svh"

module ang_tree
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned McacheKiB = 32,
  localparam int unsigned Sets = McacheKiB,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  input  logic     ctr_req_valid_i,
  output logic     ctr_req_ready_o,
  input  ctr_req_t ctr_req_i,
  output logic     ctr_rsp_valid_o,
  output ctr_rsp_t ctr_rsp_o,

  input  logic       mac_store_valid_i,
  output logic       mac_store_ready_o,
  input  mac_store_t mac_store_i,

  output logic                                               sweep_start_valid_o,
  input  logic                                               sweep_start_ready_i,
  output sweep_start_t                                       sweep_start_o,
  input  logic                                               sweep_done_valid_i,
  input  logic         [SweepCtxWidth-1:0]                   sweep_done_ctx_i,
  output sweep_swept_t                                       sweep_swept_o,
  output logic         [  NumSweepCtx-1:0]                   sweep_busy_o,
  output logic         [  NumSweepCtx-1:0][PageIdxWidth-1:0] sweep_page_o,
  output logic         [  NumSweepCtx-1:0][  KeyIdWidth-1:0] sweep_key_id_o,
  output logic         [  NumSweepCtx-1:0]                   sweep_keyed_o,

  output logic     pad_req_valid_o,
  input  logic     pad_req_ready_i,
  output pad_req_t pad_req_o,
  input  logic     pad_rsp_valid_i,
  input  pad_rsp_t pad_rsp_i,
  output logic     mac_req_valid_o,
  input  logic     mac_req_ready_i,
  output mac_req_t mac_req_o,
  input  logic     mac_rsp_valid_i,
  input  mac_rsp_t mac_rsp_i,

  output logic        meta_rd_req_valid_o,
  input  logic        meta_rd_req_ready_i,
  output mem_rd_req_t meta_rd_req_o,
  input  logic        meta_rd_rsp_valid_i,
  output logic        meta_rd_rsp_ready_o,
  input  mem_rd_rsp_t meta_rd_rsp_i,
  output logic        meta_wr_req_valid_o,
  input  logic        meta_wr_req_ready_i,
  output mem_wr_req_t meta_wr_req_o,
  input  logic        meta_wr_rsp_valid_i,
  output logic        meta_wr_rsp_ready_o,
  input  mem_wr_rsp_t meta_wr_rsp_i,

  output logic       err_event_valid_o,
  input  logic       err_event_ready_i,
  output err_event_t err_event_o,

  output logic [MajorWidth-1:0] ctr_source_o,
  output logic retry_pass_o,

  output logic idle_o
);

  // layout
  level_bases_t bases;
  logic [LevelWidth-1:0] top_level;
  logic [PageRelWidth-1:0] page_mask;
  logic [PageIdxWidth-1:0] range_page;

  ang_tree_layout u_layout (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg_i),
    .bases_o(bases),
    .top_level_o(top_level),
    .page_mask_o(page_mask),
    .range_page_o(range_page)
  );

  // operations are taken from the second cycle after reset, once the layout
  // registers hold the configuration
  logic started_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  logic ctr_req_room, mac_store_room;
  assign ctr_req_ready_o = ctr_req_room && started_q;
  assign mac_store_ready_o = mac_store_room && started_q;

  // cache wiring
  logic fetch_retry_pass, verify_retry_pass;
  logic tree_tag_read, tree_tag_write, tree_data_read, tree_data_write;
  logic [SetWidth-1:0]
      tree_tag_read_set, tree_tag_write_set, tree_data_read_set, tree_data_write_set;
  logic [Ways-1:0][MetaIdWidth-1:0] tree_tags, tree_tag_write_row;
  logic [WayWidth-1:0] tree_data_read_way, tree_data_write_way;
  logic [DataWidth-1:0] tree_data, tree_data_write_data;
  tree_state_t [Sets-1:0][Ways-1:0] tree_state;
  logic [Sets-1:0][WayWidth-1:0] tree_victim_ptr;
  logic tree_line_write, tree_line_children, tree_line_install;
  logic [SetWidth-1:0] tree_line_set;
  logic [WayWidth-1:0] tree_line_way;
  tree_state_t tree_line_state;
  logic tree_child_inc, tree_child_dec, tree_release;
  logic [SetWidth-1:0] tree_child_inc_set, tree_child_dec_set, tree_release_set;
  logic [WayWidth-1:0] tree_child_inc_way, tree_child_dec_way, tree_release_way;

  logic mac_tag_read, mac_tag_write, mac_data_read, mac_data_write;
  logic [SetWidth-1:0] mac_tag_read_set, mac_tag_write_set, mac_data_read_set, mac_data_write_set;
  logic [Ways-1:0][MetaIdWidth-1:0] mac_tags, mac_tag_write_row;
  logic [WayWidth-1:0] mac_data_read_way, mac_data_write_way;
  logic [DataWidth-1:0] mac_data, mac_data_write_data;
  mac_state_t [Sets-1:0][Ways-1:0] mac_state;
  logic [Sets-1:0][WayWidth-1:0] mac_victim_ptr;
  logic mac_line_write, mac_line_install;
  logic [SetWidth-1:0] mac_line_set;
  logic [WayWidth-1:0] mac_line_way;
  mac_state_t mac_line_state;

  logic fill_alloc, fill_alloc_ready;
  meta_id_t fill_alloc_line;
  logic [MshrIdxWidth-1:0] fill_alloc_idx;
  logic walk_alloc, walk_alloc_ready;
  logic [WalkIdxWidth-1:0] walk_alloc_walk;
  logic [WalkLines-1:0] walk_alloc_need, walk_alloc_zero;
  meta_id_t [WalkLines-1:0] walk_alloc_line;
  logic [WalkLines-1:0][MshrIdxWidth-1:0] walk_alloc_idx;
  logic [MshrIdxWidth:0] mshr_free_count;
  meta_id_t [NumFindPorts-1:0] mshr_find_line;
  logic [NumFindPorts-1:0] mshr_find_hit;
  logic [NumFindPorts-1:0][MshrIdxWidth-1:0] mshr_find_idx;
  logic mshr_issue_valid, mshr_issue_ready;
  meta_id_t mshr_issue_line;
  logic [MshrIdxWidth-1:0] mshr_issue_idx;
  logic [NumMshrs-1:0] mshr_valid, mshr_done, mshr_failed, mshr_walk_owned;
  logic [NumMshrs-1:0] mshr_reading;
  logic [NumMshrs-1:0][WalkIdxWidth-1:0] mshr_walk;
  meta_id_t [NumMshrs-1:0] mshr_line;
  logic mshr_free_walk, mshr_free_one;
  logic [WalkIdxWidth-1:0] mshr_free_walk_idx;
  logic [MshrIdxWidth-1:0] mshr_free_one_idx;
  logic pipe_mshr_read, walk_mshr_read, pipe_mshr_busy;
  logic [MshrIdxWidth-1:0] pipe_mshr_read_idx, walk_mshr_read_idx;
  logic [DataWidth-1:0] mshr_read_data;
  logic fill_valid, fill_err;
  logic [MshrIdxWidth-1:0] fill_idx;
  logic [DataWidth-1:0] fill_data;

  // lines held for woken operations
  logic [NumWalkSlots-1:0] walk_hold, walk_hold_active, walk_blocked;
  logic hold_waits, fill_open, walk_fill_room;
  logic [ParkIdxWidth-1:0] reserve_park;
  turns_t turns;
  logic [NumWalkSlots-1:0][WayWidth-1:0] walk_hold_way;
  logic [NumMshrs-1:0] mshr_hold, mshr_blocked;
  logic fill_install, fill_block, fill_block_kept;
  logic [MshrIdxWidth-1:0] fill_block_mshr;
  logic [SetWidth-1:0] fill_block_set;
  logic [WayWidth-1:0] fill_block_way;
  logic [MshrIdxWidth-1:0] fill_install_mshr;
  logic [SetWidth-1:0] fill_install_set;
  logic [WayWidth-1:0] fill_install_way;
  logic [2:0][Ways-1:0] tree_held;
  logic [1:0][Ways-1:0] mac_held;
  logic [SetWidth-1:0] clean_set;

  // failed-write-back buffer
  logic fwb_push, fwb_dropped, fwb_free, fwb_busy;
  meta_id_t fwb_push_line;
  logic [DataWidth-1:0] fwb_push_data, fwb_read_data;
  logic fwb_mac_push, fwb_mac_dropped;
  meta_id_t fwb_mac_push_line;
  logic [DataWidth-1:0] fwb_mac_push_data, fwb_pipe_data;
  logic [NumFields-1:0] fwb_mac_push_fields, fwb_pipe_fields;
  logic [FwbIdxWidth-1:0] fwb_pipe_idx;
  meta_id_t [1:0] fwb_find_line;
  logic [1:0] fwb_find_hit;
  logic [1:0][FwbIdxWidth-1:0] fwb_find_idx;
  logic [FwbIdxWidth-1:0] fwb_free_idx;
  fwb_retry_t fwb_retry;
  logic [DataWidth-1:0] fwb_retry_data;
  logic [NumFwb-1:0] fwb_retry_live;
  logic fwb_retry_take;
  fwb_retry_done_t fwb_retry_done;

  ang_mcache #(
    .McacheKiB(McacheKiB)
  ) u_mcache (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tree_tag_read_i(tree_tag_read),
    .tree_tag_read_set_i(tree_tag_read_set),
    .tree_tags_o(tree_tags),
    .tree_tag_write_i(tree_tag_write),
    .tree_tag_write_set_i(tree_tag_write_set),
    .tree_tag_write_row_i(tree_tag_write_row),
    .tree_data_read_i(tree_data_read),
    .tree_data_read_set_i(tree_data_read_set),
    .tree_data_read_way_i(tree_data_read_way),
    .tree_data_o(tree_data),
    .tree_data_write_i(tree_data_write),
    .tree_data_write_set_i(tree_data_write_set),
    .tree_data_write_way_i(tree_data_write_way),
    .tree_data_write_data_i(tree_data_write_data),
    .tree_state_o(tree_state),
    .tree_victim_ptr_o(tree_victim_ptr),
    .tree_line_write_i(tree_line_write),
    .tree_line_set_i(tree_line_set),
    .tree_line_way_i(tree_line_way),
    .tree_line_state_i(tree_line_state),
    .tree_line_children_i(tree_line_children),
    .tree_line_install_i(tree_line_install),
    .tree_child_inc_i(tree_child_inc),
    .tree_child_inc_set_i(tree_child_inc_set),
    .tree_child_inc_way_i(tree_child_inc_way),
    .tree_child_dec_i(tree_child_dec),
    .tree_child_dec_set_i(tree_child_dec_set),
    .tree_child_dec_way_i(tree_child_dec_way),
    .tree_release_i(tree_release),
    .tree_release_set_i(tree_release_set),
    .tree_release_way_i(tree_release_way),
    .mac_tag_read_i(mac_tag_read),
    .mac_tag_read_set_i(mac_tag_read_set),
    .mac_tags_o(mac_tags),
    .mac_tag_write_i(mac_tag_write),
    .mac_tag_write_set_i(mac_tag_write_set),
    .mac_tag_write_row_i(mac_tag_write_row),
    .mac_data_read_i(mac_data_read),
    .mac_data_read_set_i(mac_data_read_set),
    .mac_data_read_way_i(mac_data_read_way),
    .mac_data_o(mac_data),
    .mac_data_write_i(mac_data_write),
    .mac_data_write_set_i(mac_data_write_set),
    .mac_data_write_way_i(mac_data_write_way),
    .mac_data_write_data_i(mac_data_write_data),
    .mac_state_o(mac_state),
    .mac_victim_ptr_o(mac_victim_ptr),
    .mac_line_write_i(mac_line_write),
    .mac_line_set_i(mac_line_set),
    .mac_line_way_i(mac_line_way),
    .mac_line_state_i(mac_line_state),
    .mac_line_install_i(mac_line_install),
    .fill_alloc_i(fill_alloc),
    .fill_alloc_line_i(fill_alloc_line),
    .fill_alloc_ready_o(fill_alloc_ready),
    .fill_alloc_idx_o(fill_alloc_idx),
    .walk_alloc_i(walk_alloc),
    .walk_alloc_walk_i(walk_alloc_walk),
    .walk_alloc_need_i(walk_alloc_need),
    .walk_alloc_zero_i(walk_alloc_zero),
    .walk_alloc_line_i(walk_alloc_line),
    .walk_alloc_ready_o(walk_alloc_ready),
    .walk_alloc_idx_o(walk_alloc_idx),
    .mshr_free_count_o(mshr_free_count),
    .mshr_blocked_i(mshr_blocked),
    .mshr_find_line_i(mshr_find_line),
    .mshr_find_hit_o(mshr_find_hit),
    .mshr_find_idx_o(mshr_find_idx),
    .mshr_issue_valid_o(mshr_issue_valid),
    .mshr_issue_ready_i(mshr_issue_ready),
    .mshr_issue_line_o(mshr_issue_line),
    .mshr_issue_idx_o(mshr_issue_idx),
    .mshr_fill_valid_i(fill_valid),
    .mshr_fill_idx_i(fill_idx),
    .mshr_fill_data_i(fill_data),
    .mshr_fill_err_i(fill_err),
    .mshr_valid_o(mshr_valid),
    .mshr_done_o(mshr_done),
    .mshr_failed_o(mshr_failed),
    .mshr_walk_owned_o(mshr_walk_owned),
    .mshr_walk_o(mshr_walk),
    .mshr_line_o(mshr_line),
    .mshr_free_walk_i(mshr_free_walk),
    .mshr_free_walk_idx_i(mshr_free_walk_idx),
    .mshr_free_one_i(mshr_free_one),
    .mshr_free_one_idx_i(mshr_free_one_idx),
    .mshr_read_i(pipe_mshr_read || walk_mshr_read),
    .mshr_read_idx_i(pipe_mshr_read ? pipe_mshr_read_idx : walk_mshr_read_idx),
    .mshr_read_data_o(mshr_read_data),
    .fwb_push_i(fwb_push),
    .fwb_push_line_i(fwb_push_line),
    .fwb_push_data_i(fwb_push_data),
    .fwb_dropped_o(fwb_dropped),
    .fwb_mac_push_i(fwb_mac_push),
    .fwb_mac_push_line_i(fwb_mac_push_line),
    .fwb_mac_push_data_i(fwb_mac_push_data),
    .fwb_mac_push_fields_i(fwb_mac_push_fields),
    .fwb_mac_dropped_o(fwb_mac_dropped),
    .fwb_find_line_i(fwb_find_line),
    .fwb_find_hit_o(fwb_find_hit),
    .fwb_find_idx_o(fwb_find_idx),
    .fwb_read_idx_i(fwb_find_idx[0]),
    .fwb_read_data_o(fwb_read_data),
    .fwb_pipe_read_idx_i(fwb_pipe_idx),
    .fwb_pipe_read_data_o(fwb_pipe_data),
    .fwb_pipe_read_fields_o(fwb_pipe_fields),
    .fwb_free_i(fwb_free),
    .fwb_free_idx_i(fwb_free_idx),
    .fwb_retry_o(fwb_retry),
    .fwb_retry_data_o(fwb_retry_data),
    .fwb_retry_live_o(fwb_retry_live),
    .fwb_retry_take_i(fwb_retry_take),
    .fwb_retry_done_i(fwb_retry_done),
    .fwb_busy_o(fwb_busy),
    .mshr_retry_pass_o(fetch_retry_pass)
  );

  // metadata reads, and fetches answered from the failed-write-back buffer
  assign fwb_find_line[0] = mshr_issue_line;

  ang_tree_fetch u_fetch (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .bases_i(bases),
    .issue_valid_i(mshr_issue_valid),
    .issue_ready_o(mshr_issue_ready),
    .issue_line_i(mshr_issue_line),
    .issue_idx_i(mshr_issue_idx),
    .fwb_hit_i(fwb_find_hit[0]),
    .fwb_data_i(fwb_read_data),
    .meta_rd_req_valid_o(meta_rd_req_valid_o),
    .meta_rd_req_ready_i(meta_rd_req_ready_i),
    .meta_rd_req_o(meta_rd_req_o),
    .meta_rd_rsp_valid_i(meta_rd_rsp_valid_i),
    .meta_rd_rsp_i(meta_rd_rsp_i),
    .fill_valid_o(fill_valid),
    .fill_idx_o(fill_idx),
    .fill_data_o(fill_data),
    .fill_err_o(fill_err)
  );

  // every response has its room when its request leaves
  assign meta_rd_rsp_ready_o = rst_ni;
  assign meta_wr_rsp_ready_o = rst_ni;

  // counters and sweep contexts
  logic [MajorWidth-1:0] source;
  logic [NumRoot-1:0][NodeCounterWidth-1:0] root;
  sweep_ctx_t [NumSweepCtx-1:0] ctx;
  logic source_take, root_write, ctx_alloc, ctx_mark;
  logic [SlotWidth-1:0] root_idx;
  logic [SweepCtxWidth-1:0] ctx_idx;
  sweep_ctx_t ctx_new;
  logic [LinesPerPageWidth-1:0] ctx_line;

  ang_tree_ctx u_ctx (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .range_page_i(range_page),
    .source_take_i(source_take),
    .root_write_i(root_write),
    .root_idx_i(root_idx),
    .ctx_alloc_i(ctx_alloc),
    .ctx_mark_i(ctx_mark),
    .ctx_idx_i(ctx_idx),
    .ctx_new_i(ctx_new),
    .ctx_line_i(ctx_line),
    .sweep_done_valid_i(sweep_done_valid_i),
    .sweep_done_ctx_i(sweep_done_ctx_i),
    .source_o(source),
    .root_o(root),
    .ctx_o(ctx),
    .sweep_start_valid_o(sweep_start_valid_o),
    .sweep_start_ready_i(sweep_start_ready_i),
    .sweep_start_o(sweep_start_o),
    .sweep_swept_o(sweep_swept_o),
    .sweep_busy_o(sweep_busy_o),
    .sweep_page_o(sweep_page_o),
    .sweep_key_id_o(sweep_key_id_o),
    .sweep_keyed_o(sweep_keyed_o)
  );

  assign ctr_source_o = source;

  // the pipeline and its clients
  logic park_free, park_take, park_busy;
  logic [ParkIdxWidth-1:0] park_free_idx;
  park_update_t park_update;
  logic replay_valid, replay_ready;
  pipe_op_t replay_op;
  logic walk_op_valid, walk_op_ready, wb_op_valid, wb_op_ready, evict_valid, evict_ready;
  pipe_op_t walk_op, wb_op, evict_op;
  pipe_result_t result;
  logic parent_result;
  wb_alloc_t wb_alloc;
  logic [DataWidth-1:0] wb_data;
  logic walk_start, pressure, pipe_busy;
  walk_kind_e walk_kind;
  logic [PageRelWidth-1:0] walk_page;
  logic [NumWalkSlots-1:0] walk_active, walk_done, walk_init_first, walk_init_drop;
  logic [NumWalkSlots-1:0][PageRelWidth-1:0] walk_pages;
  logic [NumWalkSlots-1:0] walk_mac_fetch, walk_mac_stale;
  logic install_wait;
  err_type_e [NumWalkSlots-1:0] walk_fault;
  logic walk_free, walk_busy;
  logic [WalkIdxWidth-1:0] walk_free_idx;
  logic [NumWb-1:0] wb_active;
  meta_id_t [NumWb-1:0] wb_line;
  logic tree_wb_free, mac_wb_free, wb_busy;
  logic tree_wb_free_two, wb_turn_valid;
  logic [WalkIdxWidth-1:0] wb_turn_owner;
  wb_room_t wb_room;
  wb_try_t wb_try;
  logic mac_wb_free_two, mac_claim_valid;
  logic [MacClaimerWidth-1:0] mac_claim_owner;
  logic [NumMacClaimers-1:0] mac_claim_active;
  mac_room_t mac_room;
  mac_try_t mac_try;
  logic fill_done;
  logic [MshrIdxWidth-1:0] fill_done_idx;
  err_type_e fill_fault;
  logic [1:0] job_valid, job_ready, job_result_valid;
  logic [1:0][DataWidth-1:0] job_data;
  logic [1:0][BlockWidth-1:0] job_block;
  logic [1:0][OwnerWidth-1:0] job_owner;
  logic [1:0][LevelWidth-1:0] job_level;
  logic [OwnerWidth-1:0] job_result_owner;
  logic [LevelWidth-1:0] job_result_level;
  logic [MacWidth-1:0] job_result_tag;
  logic crypto_busy, any_event, block_changed, walk_stale, init_release;
  logic [WalkIdxWidth-1:0] walk_stale_idx;
  logic [1:0] mac_alloc_victim_valid;
  meta_id_t [1:0] mac_alloc_victim_line;
  logic [OwnerWidth-1:0] restore_owner;
  logic [DataWidth-1:0] restore_data;
  pipe_op_t pipe_take_op;

  ang_tree_park u_park (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .free_o(park_free),
    .free_idx_o(park_free_idx),
    .take_i(park_take),
    .take_op_i(pipe_take_op),
    .update_i(park_update),
    .walk_active_i(walk_active),
    .walk_done_i(walk_done),
    .walk_fault_i(walk_fault),
    .walk_page_i(walk_pages),
    .mshr_valid_i(mshr_valid),
    .mshr_walk_owned_i(mshr_walk_owned),
    .fill_done_i(fill_done),
    .fill_done_idx_i(fill_done_idx),
    .fill_fault_i(fill_fault),
    .ctx_free_i(sweep_done_valid_i || block_changed || init_release),
    .any_i(any_event),
    .mshr_avail_i(fill_alloc_ready),
    .mshr_free_count_i(mshr_free_count),
    .fill_open_o(fill_open),
    .reserve_park_o(reserve_park),
    .turns_o(turns),
    .walk_hold_i(walk_hold),
    .mshr_hold_i(mshr_hold),
    .walk_blocked_o(walk_blocked),
    .mshr_blocked_o(mshr_blocked),
    .hold_waits_o(hold_waits),
    .replay_valid_o(replay_valid),
    .replay_ready_i(replay_ready),
    .replay_o(replay_op),
    .busy_o(park_busy)
  );

  ang_tree_pipe #(
    .Sets(Sets)
  ) u_pipe (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .top_level_i(top_level),
    .page_mask_i(page_mask),
    .ctr_req_valid_i(ctr_req_valid_i && started_q),
    .ctr_req_ready_o(ctr_req_room),
    .ctr_req_i(ctr_req_i),
    .park_free_i(park_free),
    .park_free_idx_i(park_free_idx),
    .park_take_o(park_take),
    .park_take_op_o(pipe_take_op),
    .mac_store_valid_i(mac_store_valid_i && started_q),
    .mac_store_ready_o(mac_store_room),
    .mac_store_i(mac_store_i),
    .replay_valid_i(replay_valid),
    .replay_ready_o(replay_ready),
    .replay_i(replay_op),
    .walk_op_valid_i(walk_op_valid),
    .walk_op_ready_o(walk_op_ready),
    .walk_op_i(walk_op),
    .wb_op_valid_i(wb_op_valid),
    .wb_op_ready_o(wb_op_ready),
    .wb_op_i(wb_op),
    .evict_valid_i(evict_valid),
    .evict_ready_o(evict_ready),
    .evict_i(evict_op),
    .ctr_rsp_valid_o(ctr_rsp_valid_o),
    .ctr_rsp_o(ctr_rsp_o),
    .park_o(park_update),
    .result_o(result),
    .parent_result_o(parent_result),
    .wb_alloc_o(wb_alloc),
    .wb_data_o(wb_data),
    .walk_alloc_o(walk_start),
    .walk_kind_o(walk_kind),
    .walk_page_o(walk_page),
    .pressure_o(pressure),
    .block_changed_o(block_changed),
    .stale_o(walk_stale),
    .restore_owner_o(restore_owner),
    .restore_data_i(restore_data),
    .fwb_find_line_o(fwb_find_line[1]),
    .fwb_find_hit_i(fwb_find_hit[1]),
    .fwb_find_idx_i(fwb_find_idx[1]),
    .fwb_read_idx_o(fwb_pipe_idx),
    .fwb_data_i(fwb_pipe_data),
    .fwb_fields_i(fwb_pipe_fields),
    .fwb_mac_push_o(fwb_mac_push),
    .fwb_mac_push_line_o(fwb_mac_push_line),
    .fwb_mac_push_data_o(fwb_mac_push_data),
    .fwb_mac_push_fields_o(fwb_mac_push_fields),
    .fwb_free_o(fwb_free),
    .fwb_free_idx_o(fwb_free_idx),
    .stale_walk_o(walk_stale_idx),
    .mac_alloc_victim_valid_o(mac_alloc_victim_valid),
    .mac_alloc_victim_line_o(mac_alloc_victim_line),
    .mshr_read_busy_o(pipe_mshr_busy),
    .busy_o(pipe_busy),
    .walk_active_i(walk_active),
    .walk_init_first_i(walk_init_first),
    .walk_init_drop_i(walk_init_drop),
    .walk_page_i(walk_pages),
    .walk_mac_fetch_i(walk_mac_fetch),
    .walk_mac_stale_i(walk_mac_stale),
    .install_wait_i(install_wait),
    .walk_free_i(walk_free),
    .walk_free_idx_i(walk_free_idx),
    .wb_active_i(wb_active),
    .wb_line_i(wb_line),
    .tree_wb_free_i(tree_wb_free),
    .mac_wb_free_i(mac_wb_free),
    .wb_room_i(wb_room),
    .wb_try_o(wb_try),
    .mac_room_i(mac_room),
    .mac_try_o(mac_try),
    .ctx_i(ctx),
    .source_i(source),
    .root_i(root),
    .source_take_o(source_take),
    .root_write_o(root_write),
    .root_idx_o(root_idx),
    .ctx_alloc_o(ctx_alloc),
    .ctx_mark_o(ctx_mark),
    .ctx_idx_o(ctx_idx),
    .ctx_new_o(ctx_new),
    .ctx_line_o(ctx_line),
    .init_release_o(init_release),
    .tree_tag_read_o(tree_tag_read),
    .tree_tag_read_set_o(tree_tag_read_set),
    .tree_tags_i(tree_tags),
    .tree_tag_write_o(tree_tag_write),
    .tree_tag_write_set_o(tree_tag_write_set),
    .tree_tag_write_row_o(tree_tag_write_row),
    .tree_data_read_o(tree_data_read),
    .tree_data_read_set_o(tree_data_read_set),
    .tree_data_read_way_o(tree_data_read_way),
    .tree_data_i(tree_data),
    .tree_data_write_o(tree_data_write),
    .tree_data_write_set_o(tree_data_write_set),
    .tree_data_write_way_o(tree_data_write_way),
    .tree_data_write_data_o(tree_data_write_data),
    .tree_state_i(tree_state),
    .tree_victim_ptr_i(tree_victim_ptr),
    .tree_line_write_o(tree_line_write),
    .tree_line_set_o(tree_line_set),
    .tree_line_way_o(tree_line_way),
    .tree_line_state_o(tree_line_state),
    .tree_line_children_o(tree_line_children),
    .tree_line_install_o(tree_line_install),
    .tree_child_inc_o(tree_child_inc),
    .tree_child_inc_set_o(tree_child_inc_set),
    .tree_child_inc_way_o(tree_child_inc_way),
    .tree_child_dec_o(tree_child_dec),
    .tree_child_dec_set_o(tree_child_dec_set),
    .tree_child_dec_way_o(tree_child_dec_way),
    .mac_tag_read_o(mac_tag_read),
    .mac_tag_read_set_o(mac_tag_read_set),
    .mac_tags_i(mac_tags),
    .mac_tag_write_o(mac_tag_write),
    .mac_tag_write_set_o(mac_tag_write_set),
    .mac_tag_write_row_o(mac_tag_write_row),
    .mac_data_read_o(mac_data_read),
    .mac_data_read_set_o(mac_data_read_set),
    .mac_data_read_way_o(mac_data_read_way),
    .mac_data_i(mac_data),
    .mac_data_write_o(mac_data_write),
    .mac_data_write_set_o(mac_data_write_set),
    .mac_data_write_way_o(mac_data_write_way),
    .mac_data_write_data_o(mac_data_write_data),
    .mac_state_i(mac_state),
    .mac_victim_ptr_i(mac_victim_ptr),
    .mac_line_write_o(mac_line_write),
    .mac_line_set_o(mac_line_set),
    .mac_line_way_o(mac_line_way),
    .mac_line_state_o(mac_line_state),
    .mac_line_install_o(mac_line_install),
    .fill_alloc_o(fill_alloc),
    .fill_alloc_line_o(fill_alloc_line),
    .fill_alloc_ready_i(fill_alloc_ready),
    .fill_open_i(fill_open),
    .fill_room_i(walk_fill_room),
    .reserve_park_i(reserve_park),
    .turns_i(turns),
    .fill_alloc_idx_i(fill_alloc_idx),
    .mshr_find_line_o(mshr_find_line),
    .mshr_find_hit_i(mshr_find_hit),
    .mshr_find_idx_i(mshr_find_idx),
    .mshr_walk_owned_i(mshr_walk_owned),
    .mshr_walk_i(mshr_walk),
    .mshr_read_o(pipe_mshr_read),
    .mshr_read_idx_o(pipe_mshr_read_idx),
    .mshr_read_data_i(mshr_read_data),
    .tree_held1_i(tree_held[0]),
    .mac_held1_i(mac_held[0]),
    .tree_held3_i(tree_held[1]),
    .mac_held3_i(mac_held[1]),
    .fill_install_o(fill_install),
    .fill_install_mshr_o(fill_install_mshr),
    .fill_install_set_o(fill_install_set),
    .fill_install_way_o(fill_install_way),
    .fill_block_o(fill_block),
    .fill_block_kept_o(fill_block_kept),
    .fill_block_mshr_o(fill_block_mshr),
    .fill_block_set_o(fill_block_set),
    .fill_block_way_o(fill_block_way)
  );

  ang_tree_hold #(
    .Sets(Sets)
  ) u_hold (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .walk_hold_i(walk_hold_active),
    .walk_page_i(walk_pages),
    .walk_way_i(walk_hold_way),
    .fill_block_i(fill_block),
    .fill_block_kept_i(fill_block_kept),
    .fill_block_mshr_i(fill_block_mshr),
    .fill_block_set_i(fill_block_set),
    .fill_block_way_i(fill_block_way),
    .fill_install_i(fill_install),
    .fill_mshr_i(fill_install_mshr),
    .fill_set_i(fill_install_set),
    .fill_way_i(fill_install_way),
    .mshr_valid_i(mshr_valid),
    .mshr_blocked_i(mshr_blocked),
    .mshr_hold_o(mshr_hold),
    .install_wait_i(install_wait),
    .tree_set_i({clean_set, tree_line_set, tree_data_read_set}),
    .tree_held_o(tree_held),
    .mac_set_i({mac_line_set, mac_data_read_set}),
    .mac_held_o(mac_held)
  );

  ang_tree_walk u_walk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .top_level_i(top_level),
    .bases_i(bases),
    .root_i(root),
    .start_i(walk_start),
    .start_kind_i(walk_kind),
    .start_page_i(walk_page),
    .stale_i(walk_stale),
    .stale_walk_i(walk_stale_idx),
    .active_o(walk_active),
    .init_first_o(walk_init_first),
    .init_drop_o(walk_init_drop),
    .page_o(walk_pages),
    .mac_fetch_o(walk_mac_fetch),
    .mac_stale_o(walk_mac_stale),
    .install_wait_o(install_wait),
    .free_o(walk_free),
    .free_idx_o(walk_free_idx),
    .done_o(walk_done),
    .fault_o(walk_fault),
    .blocked_i(walk_blocked),
    .hold_waits_i(hold_waits),
    .fill_room_o(walk_fill_room),
    .hold_o(walk_hold),
    .hold_active_o(walk_hold_active),
    .hold_way_o(walk_hold_way),
    .op_valid_o(walk_op_valid),
    .op_ready_i(walk_op_ready),
    .op_o(walk_op),
    .result_i(result),
    .mshr_free_count_i(mshr_free_count),
    .mshr_alloc_o(walk_alloc),
    .mshr_alloc_walk_o(walk_alloc_walk),
    .mshr_alloc_need_o(walk_alloc_need),
    .mshr_alloc_zero_o(walk_alloc_zero),
    .mshr_alloc_line_o(walk_alloc_line),
    .mshr_alloc_ready_i(walk_alloc_ready),
    .mshr_alloc_idx_i(walk_alloc_idx),
    .mshr_valid_i(mshr_valid),
    .mshr_done_i(mshr_done),
    .mshr_failed_i(mshr_failed),
    .mshr_walk_owned_i(mshr_walk_owned),
    .mshr_line_i(mshr_line),
    .fill_valid_i(fill_valid),
    .fill_idx_i(fill_idx),
    .fill_data_i(fill_data),
    .fill_err_i(fill_err),
    .mshr_free_walk_o(mshr_free_walk),
    .mshr_free_walk_idx_o(mshr_free_walk_idx),
    .mshr_free_one_o(mshr_free_one),
    .mshr_free_one_idx_o(mshr_free_one_idx),
    .mshr_read_busy_i(pipe_mshr_busy),
    .mshr_read_o(walk_mshr_read),
    .mshr_read_idx_o(walk_mshr_read_idx),
    .mshr_read_data_i(mshr_read_data),
    .fill_done_o(fill_done),
    .fill_done_idx_o(fill_done_idx),
    .fill_fault_o(fill_fault),
    .wb_active_i(wb_active),
    .wb_line_i(wb_line),
    .wb_start_i(wb_alloc.valid),
    .wb_start_line_i('{is_mac: wb_alloc.is_mac, id: wb_alloc.id}),
    .mac_victim_valid_i(mac_alloc_victim_valid),
    .mac_victim_line_i(mac_alloc_victim_line),
    .job_valid_o(job_valid[0]),
    .job_ready_i(job_ready[0]),
    .job_data_o(job_data[0]),
    .job_block_o(job_block[0]),
    .job_owner_o(job_owner[0]),
    .job_level_o(job_level[0]),
    .job_result_valid_i(job_result_valid[0]),
    .job_result_owner_i(job_result_owner),
    .job_result_level_i(job_result_level),
    .job_result_tag_i(job_result_tag),
    .retry_pass_o(verify_retry_pass),
    .busy_o(walk_busy)
  );

  assign job_level[1] = '0;

  // write-back slot turn
  ang_tree_owner #(
    .Num(NumWalkSlots)
  ) u_wb_turn (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i('0),
    .active_i(walk_active),
    .update_valid_i(wb_try.valid),
    .update_idx_i(wb_try.walk),
    .update_need_i(wb_try.need),
    .valid_o(wb_turn_valid),
    .owner_o(wb_turn_owner)
  );

  always_comb begin
    wb_room = '0;
    wb_room.valid = wb_turn_valid;
    wb_room.owner = wb_turn_owner;
    wb_room.tree_two = tree_wb_free_two;
  end

  // mac-line write-back slot claim
  // The store buffer retries its head until the head is written, so it never
  // leaves. The fill unit leaves when no fetched line waits for it.
  always_comb begin
    mac_claim_active = '1;
    mac_claim_active[NumWalkSlots-1:0] = walk_active;
    mac_claim_active[MacClaimFill] = (mshr_valid & mshr_done & ~mshr_walk_owned) != '0;
    mac_claim_active[MacClaimWb+:NumTreeWb] = wb_active[NumTreeWb-1:0];
  end

  ang_tree_owner #(
    .Num(NumMacClaimers),
    .Wait(MacClaimWait)
  ) u_mac_claim (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i('0),
    .active_i(mac_claim_active),
    .update_valid_i(mac_try.valid),
    .update_idx_i(mac_try.claimer),
    .update_need_i(mac_try.need),
    .valid_o(mac_claim_valid),
    .owner_o(mac_claim_owner)
  );

  always_comb begin
    mac_room = '0;
    mac_room.valid = mac_claim_valid;
    mac_room.owner = mac_claim_owner;
    mac_room.mac_two = mac_wb_free_two;
  end

  assign mshr_reading = mshr_valid & ~mshr_done & ~mshr_failed;

  ang_tree_wb #(
    .Sets(Sets)
  ) u_wb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .top_level_i(top_level),
    .bases_i(bases),
    .alloc_i(wb_alloc),
    .alloc_data_i(wb_data),
    .tree_free_o(tree_wb_free),
    .mac_free_o(mac_wb_free),
    .mac_free_two_o(mac_wb_free_two),
    .tree_free_two_o(tree_wb_free_two),
    .active_o(wb_active),
    .line_o(wb_line),
    .op_valid_o(wb_op_valid),
    .op_ready_i(wb_op_ready),
    .op_o(wb_op),
    .result_i(result),
    .parent_result_i(parent_result),
    .job_valid_o(job_valid[1]),
    .job_ready_i(job_ready[1]),
    .job_data_o(job_data[1]),
    .job_block_o(job_block[1]),
    .job_owner_o(job_owner[1]),
    .job_result_valid_i(job_result_valid[1]),
    .job_result_owner_i(job_result_owner),
    .job_result_tag_i(job_result_tag),
    .meta_wr_req_valid_o(meta_wr_req_valid_o),
    .meta_wr_req_ready_i(meta_wr_req_ready_i),
    .meta_wr_req_o(meta_wr_req_o),
    .meta_wr_rsp_valid_i(meta_wr_rsp_valid_i),
    .meta_wr_rsp_i(meta_wr_rsp_i),
    .release_o(tree_release),
    .release_set_o(tree_release_set),
    .release_way_o(tree_release_way),
    .restore_owner_i(restore_owner),
    .restore_data_o(restore_data),
    .fwb_push_o(fwb_push),
    .fwb_line_o(fwb_push_line),
    .fwb_data_o(fwb_push_data),
    .fwb_retry_i(fwb_retry),
    .fwb_retry_data_i(fwb_retry_data),
    .fwb_retry_live_i(fwb_retry_live),
    .fwb_retry_take_o(fwb_retry_take),
    .fwb_retry_done_o(fwb_retry_done),
    .mshr_valid_i(mshr_valid),
    .mshr_line_i(mshr_line),
    .mshr_reading_i(mshr_reading),
    .err_event_valid_o(err_event_valid_o),
    .err_event_ready_i(err_event_ready_i),
    .err_event_o(err_event_o),
    .busy_o(wb_busy)
  );

  ang_tree_crypto u_crypto (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_i(job_valid),
    .req_ready_o(job_ready),
    .req_data_i(job_data),
    .req_block_i(job_block),
    .req_owner_i(job_owner),
    .req_level_i(job_level),
    .result_valid_o(job_result_valid),
    .result_owner_o(job_result_owner),
    .result_level_o(job_result_level),
    .result_tag_o(job_result_tag),
    .pad_req_valid_o(pad_req_valid_o),
    .pad_req_ready_i(pad_req_ready_i),
    .pad_req_o(pad_req_o),
    .pad_rsp_valid_i(pad_rsp_valid_i),
    .pad_rsp_i(pad_rsp_i),
    .mac_req_valid_o(mac_req_valid_o),
    .mac_req_ready_i(mac_req_ready_i),
    .mac_req_o(mac_req_o),
    .mac_rsp_valid_i(mac_rsp_valid_i),
    .mac_rsp_i(mac_rsp_i),
    .busy_o(crypto_busy)
  );

  // retry passes, wake-up events and idle
  ang_tree_status u_status (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .fetch_retry_pass_i(fetch_retry_pass),
    .verify_retry_pass_i(verify_retry_pass),
    .retry_pass_o(retry_pass_o),
    .walk_done_i(walk_done),
    .fill_done_i(fill_done),
    .wb_active_i(wb_active),
    .sweep_done_i(sweep_done_valid_i),
    .any_event_o(any_event),
    .pipe_busy_i(pipe_busy),
    .park_busy_i(park_busy),
    .walk_busy_i(walk_busy),
    .wb_busy_i(wb_busy),
    .crypto_busy_i(crypto_busy),
    .fetch_busy_i(meta_rd_req_valid_o),
    .mshr_valid_i(mshr_valid),
    .sweep_start_i(sweep_start_valid_o),
    .ctx_valid_i({ctx[1].valid, ctx[0].valid}),
    .idle_o(idle_o)
  );

  // an install that found no way in its set makes one leaf leave the cache
  ang_tree_evict #(
    .Sets(Sets)
  ) u_evict (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pressure_i(pressure),
    .tree_state_i(tree_state),
    .held_i(tree_held[2]),
    .set_o(clean_set),
    .evict_valid_o(evict_valid),
    .evict_ready_i(evict_ready),
    .evict_o(evict_op)
  );

  logic unused;
  assign unused = ^{mshr_done, mshr_failed, job_level[1], fwb_dropped, fwb_mac_dropped, fwb_busy};

  `ANG_ASSERT_KNOWN(tree_rsp_valid_known, ctr_rsp_valid_o)

endmodule
