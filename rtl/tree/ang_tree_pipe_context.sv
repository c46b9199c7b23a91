`include "ang_assert.svh"

module ang_tree_pipe_context
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // the operations of stages 2 and 3 and the victims they see
  input logic                       valid2_i,
  input logic                       valid3_i,
  // the lines, pages and kinds of the operations are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input pipe_op_t                   op2_i,
  input pipe_op_t                   op3_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic     [MetaIdWidth-1:0] victim2_i,
  input logic     [MetaIdWidth-1:0] victim3_i,
  input logic     [MetaIdWidth-1:0] mac_victim2_i,
  input logic     [MetaIdWidth-1:0] mac_victim3_i,

  // write-backs, mshrs and the failed-write-back buffer, looked up in stage 2
  input  logic     [       NumWb-1:0]                   wb_active_i,
  input  meta_id_t [       NumWb-1:0]                   wb_line_i,
  output meta_id_t [NumFindPorts-1:0]                   mshr_find_line_o,
  input  logic     [NumFindPorts-1:0]                   mshr_find_hit_i,
  input  logic     [NumFindPorts-1:0][MshrIdxWidth-1:0] mshr_find_idx_i,
  input  logic     [    NumMshrs-1:0]                   mshr_walk_owned_i,
  input  logic     [    NumMshrs-1:0][WalkIdxWidth-1:0] mshr_walk_i,
  output logic                                          mshr_read_o,
  output logic     [MshrIdxWidth-1:0]                   mshr_read_idx_o,
  output meta_id_t                                      fwb_find_line_o,
  input  logic                                          fwb_find_hit_i,
  input  logic     [ FwbIdxWidth-1:0]                   fwb_find_idx_i,
  input  logic                                          fwb_free_i,
  input  logic     [ FwbIdxWidth-1:0]                   fwb_free_idx_i,
  input  logic                                          fill_alloc_i,
  input  logic     [MshrIdxWidth-1:0]                   fill_alloc_idx_i,

  // the same, registered for stage 3
  output logic                    tree_mshr_hit_o,
  output logic                    tree_mshr_walk_o,
  output logic [WalkIdxWidth-1:0] tree_mshr_owner_o,
  output logic                    mac_mshr_hit_o,
  output logic [MshrIdxWidth-1:0] mac_mshr_idx_o,
  output logic                    tree_in_wb_o,
  output logic                    mac_in_wb_o,
  output logic                    victim_mshr_hit_o,
  output logic                    mac_victim_fetch_o,
  output logic [WalkIdxWidth-1:0] stale_walk_o,
  output logic                    fwb_hit_o,
  output logic [ FwbIdxWidth-1:0] fwb_idx_o,

  // walks on the page of stage 3
  input  logic [NumWalkSlots-1:0]                   walk_active_i,
  input  logic [NumWalkSlots-1:0]                   walk_init_first_i,
  input  logic [NumWalkSlots-1:0]                   walk_init_drop_i,
  input  logic [NumWalkSlots-1:0][PageRelWidth-1:0] walk_page_i,
  input  logic [NumWalkSlots-1:0]                   walk_mac_fetch_i,
  output logic                                      walk_page_hit_o,
  output logic [WalkIdxWidth-1:0]                   walk_page_idx_o,
  output logic                                      walk_group_hit_o,
  output logic [WalkIdxWidth-1:0]                   walk_group_idx_o,
  output logic                                      victim_held_o,

  // mac-line victims of the allocations in stages 2 and 3
  output logic     [1:0] mac_alloc_victim_valid_o,
  output meta_id_t [1:0] mac_alloc_victim_line_o,

  // first initialization waiting for a sweep of its group
  input  logic                              init_first_i,
  input  logic                              init_park_i,
  output logic                              init_wait_o,
  output logic [PageRelWidth-SlotWidth-1:0] init_group_o,
  output logic                              init_release_o
);

  // lines in flight, looked up in stage 2
  logic tree_in_wb2, mac_in_wb2;

  assign mshr_find_line_o[0] = '{is_mac: 1'b0, id: op2_i.tree_id};
  assign mshr_find_line_o[1] = '{is_mac: 1'b1, id: MetaIdWidth'(op2_i.mac_id)};
  assign fwb_find_line_o = (op2_i.kind inside {PipeMacFill, PipeMacWrite, PipeStore, PipeProbe}) ?
    '{is_mac: 1'b1, id: MetaIdWidth'(op2_i.mac_id)} :
    '{is_mac: 1'b0, id: op2_i.tree_id};
  assign mshr_find_line_o[2] = '{is_mac: 1'b0, id: victim2_i};
  assign mshr_find_line_o[3] = '{is_mac: 1'b1, id: mac_victim2_i};

  always_comb begin
    tree_in_wb2 = 1'b0;
    mac_in_wb2  = 1'b0;
    for (int unsigned slot = 0; slot < NumWb; slot++) begin
      if (wb_active_i[slot] && (wb_line_i[slot] == mshr_find_line_o[0])) tree_in_wb2 = 1'b1;
      if (wb_active_i[slot] && (wb_line_i[slot] == mshr_find_line_o[1])) mac_in_wb2 = 1'b1;
    end
  end

  assign mshr_read_o = valid2_i && (((op2_i.kind == PipeInstall) && !op2_i.zero)
      || (op2_i.kind == PipeMacFill));
  assign mshr_read_idx_o = op2_i.mshr;

  // the stage-2 lookup does not see the fill allocated beside it, so a read of
  // the same MAC line one cycle behind would start a second fill
  logic mac_fill_follows;
  assign mac_fill_follows = fill_alloc_i && valid2_i && (op2_i.mac_id == op3_i.mac_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_mshr_hit_o <= 1'b0;
      victim_mshr_hit_o <= 1'b0;
      mac_victim_fetch_o <= 1'b0;
      fwb_hit_o <= 1'b0;
      fwb_idx_o <= '0;
      stale_walk_o <= '0;
      tree_mshr_walk_o <= 1'b0;
      tree_mshr_owner_o <= '0;
      mac_mshr_hit_o <= 1'b0;
      mac_mshr_idx_o <= '0;
      tree_in_wb_o <= 1'b0;
      mac_in_wb_o <= 1'b0;
    end else begin
      tree_mshr_hit_o <= mshr_find_hit_i[0];
      fwb_hit_o <= fwb_find_hit_i && !(fwb_free_i && (fwb_free_idx_i == fwb_find_idx_i));
      fwb_idx_o <= fwb_find_idx_i;
      victim_mshr_hit_o <= mshr_find_hit_i[2] && mshr_walk_owned_i[mshr_find_idx_i[2]];
      stale_walk_o <= mshr_walk_i[mshr_find_idx_i[2]];
      mac_victim_fetch_o <= mshr_find_hit_i[3] && mshr_walk_owned_i[mshr_find_idx_i[3]]
          && walk_mac_fetch_i[mshr_walk_i[mshr_find_idx_i[3]]];
      tree_mshr_walk_o <= mshr_walk_owned_i[mshr_find_idx_i[0]];
      tree_mshr_owner_o <= mshr_walk_i[mshr_find_idx_i[0]];
      mac_mshr_hit_o <= mshr_find_hit_i[1] || mac_fill_follows;
      mac_mshr_idx_o <= mac_fill_follows ? fill_alloc_idx_i : mshr_find_idx_i[1];
      tree_in_wb_o <= tree_in_wb2;
      mac_in_wb_o <= mac_in_wb2;
    end
  end

  // a dirty mac-line victim that a walk is fetching is never evicted, because
  // the walk's fill would install older fields. the stage-2 lookup misses a
  // walk admitted in its own cycle or the next, so such a walk waits instead
  assign mac_alloc_victim_valid_o[0] = mac_allocates(valid2_i, op2_i.kind, op2_i.reserve);
  assign mac_alloc_victim_line_o[0]  = '{is_mac: 1'b1, id: mac_victim2_i};
  assign mac_alloc_victim_valid_o[1] = mac_allocates(valid3_i, op3_i.kind, op3_i.reserve);
  assign mac_alloc_victim_line_o[1]  = '{is_mac: 1'b1, id: mac_victim3_i};

  // walks on the page of stage 3
  always_comb begin
    walk_page_hit_o  = 1'b0;
    walk_page_idx_o  = '0;
    walk_group_hit_o = 1'b0;
    walk_group_idx_o = '0;
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      // a first initialization also holds the pages under its level-1 node
      if (walk_active_i[w] && ((walk_page_i[w] == op3_i.page)
          || (walk_init_first_i[w] && ((walk_page_i[w] >> 3) == (op3_i.page >> 3))))) begin
        walk_page_hit_o = 1'b1;
        walk_page_idx_o = WalkIdxWidth'(w);
      end
      if (walk_active_i[w] && walk_init_first_i[w] && ((walk_page_i[w] >> 3) == (op3_i.page >> 3))) begin
        walk_group_hit_o = 1'b1;
        walk_group_idx_o = WalkIdxWidth'(w);
      end
    end
  end

  // from its first drop to its end a first initialization holds the install
  // token, and none of its blocks, its level-1 node or the level-2 node above
  // is evicted meanwhile. a node is then never written back with a counter
  // for a dropped block, and the level-2 node, not pinned between the drop of
  // the level-1 node and its new install, never goes out with a counter for
  // the dropped image
  always_comb begin
    tree_id_t victim;
    victim = victim3_i;
    victim_held_o = 1'b0;
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      if (walk_init_drop_i[w]
          && (((victim.level == 3'd1) && (victim.index == (walk_page_i[w] >> 3)))
              || ((victim.level == 3'd0) && ((victim.index >> 3) == (walk_page_i[w] >> 3))))) begin
        victim_held_o = 1'b1;
      end
      if (walk_init_drop_i[w] && (victim.level == 3'd2) && (victim.index == (walk_page_i[w] >> 6))) begin
        victim_held_o = 1'b1;
      end
    end
  end

  // the one first initialization in the unit, while it waits for a sweep of
  // its group. operations parked behind it are woken when it moves on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_wait_o  <= 1'b0;
      init_group_o <= '0;
    end else if (init_first_i) begin
      init_wait_o  <= init_park_i;
      init_group_o <= op3_i.page[PageRelWidth-1:SlotWidth];
    end
  end

  assign init_release_o = init_wait_o && init_first_i && !init_park_i;

  `ANG_ASSERT(context_walk_page_active, walk_page_hit_o |-> walk_active_i[walk_page_idx_o])
  `ANG_ASSERT(context_walk_group_page, walk_group_hit_o |-> walk_page_hit_o)
  `ANG_ASSERT(context_init_release_waiting, init_release_o |-> init_wait_o)

endmodule
