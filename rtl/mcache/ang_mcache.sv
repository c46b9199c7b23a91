`include "ang_assert.svh"

module ang_mcache
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned McacheKiB = 32,
  localparam int unsigned Sets = McacheKiB,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // counter blocks and nodes
  input  logic                                         tree_tag_read_i,
  input  logic        [ SetWidth-1:0]                  tree_tag_read_set_i,
  output logic        [     Ways-1:0][MetaIdWidth-1:0] tree_tags_o,
  input  logic                                         tree_tag_write_i,
  input  logic        [ SetWidth-1:0]                  tree_tag_write_set_i,
  input  logic        [     Ways-1:0][MetaIdWidth-1:0] tree_tag_write_row_i,
  input  logic                                         tree_data_read_i,
  input  logic        [ SetWidth-1:0]                  tree_data_read_set_i,
  input  logic        [ WayWidth-1:0]                  tree_data_read_way_i,
  output logic        [DataWidth-1:0]                  tree_data_o,
  input  logic                                         tree_data_write_i,
  input  logic        [ SetWidth-1:0]                  tree_data_write_set_i,
  input  logic        [ WayWidth-1:0]                  tree_data_write_way_i,
  input  logic        [DataWidth-1:0]                  tree_data_write_data_i,
  output tree_state_t [     Sets-1:0][       Ways-1:0] tree_state_o,
  output logic        [     Sets-1:0][   WayWidth-1:0] tree_victim_ptr_o,
  input  logic                                         tree_line_write_i,
  input  logic        [ SetWidth-1:0]                  tree_line_set_i,
  input  logic        [ WayWidth-1:0]                  tree_line_way_i,
  input  tree_state_t                                  tree_line_state_i,
  input  logic                                         tree_line_children_i,
  input  logic                                         tree_line_install_i,
  input  logic                                         tree_child_inc_i,
  input  logic        [ SetWidth-1:0]                  tree_child_inc_set_i,
  input  logic        [ WayWidth-1:0]                  tree_child_inc_way_i,
  input  logic                                         tree_child_dec_i,
  input  logic        [ SetWidth-1:0]                  tree_child_dec_set_i,
  input  logic        [ WayWidth-1:0]                  tree_child_dec_way_i,
  input  logic                                         tree_release_i,
  input  logic        [ SetWidth-1:0]                  tree_release_set_i,
  input  logic        [ WayWidth-1:0]                  tree_release_way_i,

  // mac lines
  input  logic                                        mac_tag_read_i,
  input  logic       [ SetWidth-1:0]                  mac_tag_read_set_i,
  output logic       [     Ways-1:0][MetaIdWidth-1:0] mac_tags_o,
  input  logic                                        mac_tag_write_i,
  input  logic       [ SetWidth-1:0]                  mac_tag_write_set_i,
  input  logic       [     Ways-1:0][MetaIdWidth-1:0] mac_tag_write_row_i,
  input  logic                                        mac_data_read_i,
  input  logic       [ SetWidth-1:0]                  mac_data_read_set_i,
  input  logic       [ WayWidth-1:0]                  mac_data_read_way_i,
  output logic       [DataWidth-1:0]                  mac_data_o,
  input  logic                                        mac_data_write_i,
  input  logic       [ SetWidth-1:0]                  mac_data_write_set_i,
  input  logic       [ WayWidth-1:0]                  mac_data_write_way_i,
  input  logic       [DataWidth-1:0]                  mac_data_write_data_i,
  output mac_state_t [     Sets-1:0][       Ways-1:0] mac_state_o,
  output logic       [     Sets-1:0][   WayWidth-1:0] mac_victim_ptr_o,
  input  logic                                        mac_line_write_i,
  input  logic       [ SetWidth-1:0]                  mac_line_set_i,
  input  logic       [ WayWidth-1:0]                  mac_line_way_i,
  input  mac_state_t                                  mac_line_state_i,
  input  logic                                        mac_line_install_i,

  // miss status holding registers
  input  logic                                          fill_alloc_i,
  input  meta_id_t                                      fill_alloc_line_i,
  output logic                                          fill_alloc_ready_o,
  output logic     [MshrIdxWidth-1:0]                   fill_alloc_idx_o,
  input  logic                                          walk_alloc_i,
  input  logic     [WalkIdxWidth-1:0]                   walk_alloc_walk_i,
  input  logic     [   WalkLines-1:0]                   walk_alloc_need_i,
  input  logic     [   WalkLines-1:0]                   walk_alloc_zero_i,
  input  meta_id_t [   WalkLines-1:0]                   walk_alloc_line_i,
  output logic                                          walk_alloc_ready_o,
  output logic     [   WalkLines-1:0][MshrIdxWidth-1:0] walk_alloc_idx_o,
  output logic     [  MshrIdxWidth:0]                   mshr_free_count_o,
  input  logic     [    NumMshrs-1:0]                   mshr_blocked_i,
  input  meta_id_t [NumFindPorts-1:0]                   mshr_find_line_i,
  output logic     [NumFindPorts-1:0]                   mshr_find_hit_o,
  output logic     [NumFindPorts-1:0][MshrIdxWidth-1:0] mshr_find_idx_o,
  output logic                                          mshr_issue_valid_o,
  input  logic                                          mshr_issue_ready_i,
  output meta_id_t                                      mshr_issue_line_o,
  output logic     [MshrIdxWidth-1:0]                   mshr_issue_idx_o,
  input  logic                                          mshr_fill_valid_i,
  input  logic     [MshrIdxWidth-1:0]                   mshr_fill_idx_i,
  input  logic     [   DataWidth-1:0]                   mshr_fill_data_i,
  input  logic                                          mshr_fill_err_i,
  output logic     [    NumMshrs-1:0]                   mshr_valid_o,
  output logic     [    NumMshrs-1:0]                   mshr_done_o,
  output logic     [    NumMshrs-1:0]                   mshr_failed_o,
  output logic     [    NumMshrs-1:0]                   mshr_walk_owned_o,
  output logic     [    NumMshrs-1:0][WalkIdxWidth-1:0] mshr_walk_o,
  output meta_id_t [    NumMshrs-1:0]                   mshr_line_o,
  input  logic                                          mshr_free_walk_i,
  input  logic     [WalkIdxWidth-1:0]                   mshr_free_walk_idx_i,
  input  logic                                          mshr_free_one_i,
  input  logic     [MshrIdxWidth-1:0]                   mshr_free_one_idx_i,
  input  logic                                          mshr_read_i,
  input  logic     [MshrIdxWidth-1:0]                   mshr_read_idx_i,
  output logic     [   DataWidth-1:0]                   mshr_read_data_o,

  // failed-write-back buffer
  input  logic                                        fwb_push_i,
  input  meta_id_t                                    fwb_push_line_i,
  input  logic     [  DataWidth-1:0]                  fwb_push_data_i,
  output logic                                        fwb_dropped_o,
  input  logic                                        fwb_mac_push_i,
  input  meta_id_t                                    fwb_mac_push_line_i,
  input  logic     [  DataWidth-1:0]                  fwb_mac_push_data_i,
  input  logic     [  NumFields-1:0]                  fwb_mac_push_fields_i,
  output logic                                        fwb_mac_dropped_o,
  input  meta_id_t [            1:0]                  fwb_find_line_i,
  output logic     [            1:0]                  fwb_find_hit_o,
  output logic     [            1:0][FwbIdxWidth-1:0] fwb_find_idx_o,
  input  logic     [FwbIdxWidth-1:0]                  fwb_read_idx_i,
  output logic     [  DataWidth-1:0]                  fwb_read_data_o,
  input  logic     [FwbIdxWidth-1:0]                  fwb_pipe_read_idx_i,
  output logic     [  DataWidth-1:0]                  fwb_pipe_read_data_o,
  output logic     [  NumFields-1:0]                  fwb_pipe_read_fields_o,
  input  logic                                        fwb_free_i,
  input  logic     [FwbIdxWidth-1:0]                  fwb_free_idx_i,
  output fwb_retry_t                                  fwb_retry_o,
  output logic     [  DataWidth-1:0]                  fwb_retry_data_o,
  output logic     [     NumFwb-1:0]                  fwb_retry_live_o,
  input  logic                                        fwb_retry_take_i,
  input  fwb_retry_done_t                             fwb_retry_done_i,
  output logic                                        fwb_busy_o,
  output logic                                        mshr_retry_pass_o
);

  ang_mcache_bank #(
    .Sets(Sets)
  ) u_tree_bank (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tag_read_i(tree_tag_read_i),
    .tag_read_set_i(tree_tag_read_set_i),
    .tags_o(tree_tags_o),
    .tag_write_i(tree_tag_write_i),
    .tag_write_set_i(tree_tag_write_set_i),
    .tag_write_row_i(tree_tag_write_row_i),
    .data_read_i(tree_data_read_i),
    .data_read_set_i(tree_data_read_set_i),
    .data_read_way_i(tree_data_read_way_i),
    .data_o(tree_data_o),
    .data_write_i(tree_data_write_i),
    .data_write_set_i(tree_data_write_set_i),
    .data_write_way_i(tree_data_write_way_i),
    .data_write_data_i(tree_data_write_data_i)
  );

  ang_mcache_tree_state #(
    .Sets(Sets)
  ) u_tree_state (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_o(tree_state_o),
    .victim_ptr_o(tree_victim_ptr_o),
    .line_write_i(tree_line_write_i),
    .line_set_i(tree_line_set_i),
    .line_way_i(tree_line_way_i),
    .line_state_i(tree_line_state_i),
    .line_children_i(tree_line_children_i),
    .line_install_i(tree_line_install_i),
    .child_inc_i(tree_child_inc_i),
    .child_inc_set_i(tree_child_inc_set_i),
    .child_inc_way_i(tree_child_inc_way_i),
    .child_dec_i(tree_child_dec_i),
    .child_dec_set_i(tree_child_dec_set_i),
    .child_dec_way_i(tree_child_dec_way_i),
    .release_i(tree_release_i),
    .release_set_i(tree_release_set_i),
    .release_way_i(tree_release_way_i)
  );

  ang_mcache_bank #(
    .Sets(Sets)
  ) u_mac_bank (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tag_read_i(mac_tag_read_i),
    .tag_read_set_i(mac_tag_read_set_i),
    .tags_o(mac_tags_o),
    .tag_write_i(mac_tag_write_i),
    .tag_write_set_i(mac_tag_write_set_i),
    .tag_write_row_i(mac_tag_write_row_i),
    .data_read_i(mac_data_read_i),
    .data_read_set_i(mac_data_read_set_i),
    .data_read_way_i(mac_data_read_way_i),
    .data_o(mac_data_o),
    .data_write_i(mac_data_write_i),
    .data_write_set_i(mac_data_write_set_i),
    .data_write_way_i(mac_data_write_way_i),
    .data_write_data_i(mac_data_write_data_i)
  );

  ang_mcache_mac_state #(
    .Sets(Sets)
  ) u_mac_state (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state_o(mac_state_o),
    .victim_ptr_o(mac_victim_ptr_o),
    .line_write_i(mac_line_write_i),
    .line_set_i(mac_line_set_i),
    .line_way_i(mac_line_way_i),
    .line_state_i(mac_line_state_i),
    .line_install_i(mac_line_install_i)
  );

  ang_mcache_mshr u_mshr (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .fill_alloc_i(fill_alloc_i),
    .fill_alloc_line_i(fill_alloc_line_i),
    .fill_alloc_ready_o(fill_alloc_ready_o),
    .fill_alloc_idx_o(fill_alloc_idx_o),
    .walk_alloc_i(walk_alloc_i),
    .walk_alloc_walk_i(walk_alloc_walk_i),
    .walk_alloc_need_i(walk_alloc_need_i),
    .walk_alloc_zero_i(walk_alloc_zero_i),
    .walk_alloc_line_i(walk_alloc_line_i),
    .walk_alloc_ready_o(walk_alloc_ready_o),
    .walk_alloc_idx_o(walk_alloc_idx_o),
    .free_count_o(mshr_free_count_o),
    .blocked_i(mshr_blocked_i),
    .find_line_i(mshr_find_line_i),
    .find_hit_o(mshr_find_hit_o),
    .find_idx_o(mshr_find_idx_o),
    .issue_valid_o(mshr_issue_valid_o),
    .issue_ready_i(mshr_issue_ready_i),
    .issue_line_o(mshr_issue_line_o),
    .issue_idx_o(mshr_issue_idx_o),
    .fill_valid_i(mshr_fill_valid_i),
    .fill_idx_i(mshr_fill_idx_i),
    .fill_data_i(mshr_fill_data_i),
    .fill_err_i(mshr_fill_err_i),
    .valid_o(mshr_valid_o),
    .done_o(mshr_done_o),
    .failed_o(mshr_failed_o),
    .walk_owned_o(mshr_walk_owned_o),
    .walk_o(mshr_walk_o),
    .line_o(mshr_line_o),
    .free_walk_i(mshr_free_walk_i),
    .free_walk_idx_i(mshr_free_walk_idx_i),
    .free_one_i(mshr_free_one_i),
    .free_one_idx_i(mshr_free_one_idx_i),
    .read_i(mshr_read_i),
    .read_idx_i(mshr_read_idx_i),
    .read_data_o(mshr_read_data_o),
    .retry_pass_o(mshr_retry_pass_o)
  );

  ang_mcache_fwb u_fwb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(fwb_push_i),
    .push_line_i(fwb_push_line_i),
    .push_data_i(fwb_push_data_i),
    .dropped_o(fwb_dropped_o),
    .mac_push_i(fwb_mac_push_i),
    .mac_push_line_i(fwb_mac_push_line_i),
    .mac_push_data_i(fwb_mac_push_data_i),
    .mac_push_fields_i(fwb_mac_push_fields_i),
    .mac_dropped_o(fwb_mac_dropped_o),
    .find_line_i(fwb_find_line_i),
    .find_hit_o(fwb_find_hit_o),
    .find_idx_o(fwb_find_idx_o),
    .read_idx_i(fwb_read_idx_i),
    .read_data_o(fwb_read_data_o),
    .pipe_read_idx_i(fwb_pipe_read_idx_i),
    .pipe_read_data_o(fwb_pipe_read_data_o),
    .pipe_read_fields_o(fwb_pipe_read_fields_o),
    .free_i(fwb_free_i),
    .free_idx_i(fwb_free_idx_i),
    .retry_o(fwb_retry_o),
    .retry_data_o(fwb_retry_data_o),
    .retry_live_o(fwb_retry_live_o),
    .retry_take_i(fwb_retry_take_i),
    .retry_done_i(fwb_retry_done_i),
    .busy_o(fwb_busy_o)
  );

  // an install writes a line's state at once and its tag row a cycle later,
  // and the tree pipeline compares the tag row it read with the live state one
  // and three cycles after the read. a read of a set in the cycle of an install
  // of that set, or in the two cycles before, would pair the replaced line's
  // tag with the new line's state and give a false hit
`ifndef ANG_SYNTHESIS
  logic tree_install, mac_install, tree_read_near, mac_read_near;
  logic [1:0] tree_read_q, mac_read_q;
  logic [1:0][SetWidth-1:0] tree_read_set_q, mac_read_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_read_q <= '0;
      mac_read_q <= '0;
      tree_read_set_q <= '0;
      mac_read_set_q <= '0;
    end else begin
      tree_read_q <= {tree_read_q[0], tree_tag_read_i};
      mac_read_q <= {mac_read_q[0], mac_tag_read_i};
      tree_read_set_q <= {tree_read_set_q[0], tree_tag_read_set_i};
      mac_read_set_q <= {mac_read_set_q[0], mac_tag_read_set_i};
    end
  end

  always_comb begin
    tree_install = tree_line_write_i && tree_line_install_i;
    mac_install = mac_line_write_i && mac_line_install_i;
    tree_read_near = tree_tag_read_i && (tree_tag_read_set_i == tree_line_set_i);
    mac_read_near = mac_tag_read_i && (mac_tag_read_set_i == mac_line_set_i);
    for (int unsigned age = 0; age < 2; age++) begin
      if (tree_read_q[age] && (tree_read_set_q[age] == tree_line_set_i)) tree_read_near = 1'b1;
      if (mac_read_q[age] && (mac_read_set_q[age] == mac_line_set_i)) mac_read_near = 1'b1;
    end
  end

  `ANG_ASSERT(mcache_tree_no_read_near_install, tree_install |-> !tree_read_near)
  `ANG_ASSERT(mcache_mac_no_read_near_install, mac_install |-> !mac_read_near)
  `ANG_ASSERT(mcache_tree_tag_follows_install,
              tree_install |=> tree_tag_write_i && (tree_tag_write_set_i == $past(tree_line_set_i)))
  `ANG_ASSERT(mcache_mac_tag_follows_install,
              mac_install |=> mac_tag_write_i && (mac_tag_write_set_i == $past(mac_line_set_i)))
  `ANG_ASSERT(mcache_tree_tag_only_after_install, tree_tag_write_i |-> $past(tree_install))
  `ANG_ASSERT(mcache_mac_tag_only_after_install, mac_tag_write_i |-> $past(mac_install))
`endif

  `ANG_ASSERT(mcache_walk_alloc_ready, walk_alloc_i |-> walk_alloc_ready_o)
  `ANG_ASSERT(mcache_fill_alloc_ready, fill_alloc_i |-> fill_alloc_ready_o)
  `ANG_ASSERT(mcache_fill_and_walk_apart, !(fill_alloc_i && walk_alloc_i))
  `ANG_ASSERT_INIT(mcache_size_legal, (McacheKiB >= 1) && ((McacheKiB & (McacheKiB - 1)) == 0))

endmodule
