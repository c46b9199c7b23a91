`include "ang_assert.svh"

module ang_mcache_tree_state
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  output tree_state_t [Sets-1:0][    Ways-1:0] state_o,
  output logic        [Sets-1:0][WayWidth-1:0] victim_ptr_o,

  input logic                       line_write_i,
  input logic        [SetWidth-1:0] line_set_i,
  input logic        [WayWidth-1:0] line_way_i,
  input tree_state_t                line_state_i,
  input logic                       line_children_i,
  input logic                       line_install_i,

  input logic                child_inc_i,
  input logic [SetWidth-1:0] child_inc_set_i,
  input logic [WayWidth-1:0] child_inc_way_i,
  input logic                child_dec_i,
  input logic [SetWidth-1:0] child_dec_set_i,
  input logic [WayWidth-1:0] child_dec_way_i,
  input logic                release_i,
  input logic [SetWidth-1:0] release_set_i,
  input logic [WayWidth-1:0] release_way_i
);

  tree_state_t [Sets-1:0][Ways-1:0] state_d, state_q;
  logic [Sets-1:0][WayWidth-1:0] victim_ptr_d, victim_ptr_q;

  // children counts take every delta of the cycle on top of a line write
  always_comb begin
    state_d = state_q;
    victim_ptr_d = victim_ptr_q;
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        logic hit_line, hit_inc, hit_dec, hit_release;
        logic [ChildWidth-1:0] children;
        hit_line = line_write_i && (line_set_i == SetWidth'(set)) && (line_way_i == WayWidth'(way));
        hit_inc = child_inc_i && (child_inc_set_i == SetWidth'(set))
            && (child_inc_way_i == WayWidth'(way));
        hit_dec = child_dec_i && (child_dec_set_i == SetWidth'(set))
            && (child_dec_way_i == WayWidth'(way));
        hit_release = release_i && (release_set_i == SetWidth'(set))
            && (release_way_i == WayWidth'(way));
        children = state_q[set][way].children;
        if (hit_line) begin
          state_d[set][way] = line_state_i;
          if (line_children_i) children = line_state_i.children;
        end
        children = children + ChildWidth'(hit_inc) - ChildWidth'(hit_dec)
            - ChildWidth'(hit_release);
        state_d[set][way].children = children;
      end
    end
    if (line_write_i && line_install_i) victim_ptr_d[line_set_i] = line_way_i + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      victim_ptr_q <= '0;
    end else begin
      state_q <= state_d;
      victim_ptr_q <= victim_ptr_d;
    end
  end

  assign state_o = state_q;
  assign victim_ptr_o = victim_ptr_q;

  // counts never wrap, and a line with children is never dropped
  for (genvar set = 0; set < Sets; set++) begin : gen_check_set
    for (genvar way = 0; way < Ways; way++) begin : gen_check_way
      `ANG_ASSERT(tree_children_bound, state_q[set][way].children <= ChildWidth'(Ways + 1))
      `ANG_ASSERT(tree_children_only_valid,
                  !state_q[set][way].valid |-> state_q[set][way].children == '0)
      `ANG_ASSERT(tree_dirty_only_valid, state_q[set][way].dirty |-> state_q[set][way].valid)
    end
  end

  `ANG_ASSERT(tree_inc_valid_line, child_inc_i |-> state_q[child_inc_set_i][child_inc_way_i].valid)
  `ANG_ASSERT(tree_dec_nonzero,
              child_dec_i |-> state_q[child_dec_set_i][child_dec_way_i].children != '0)
  `ANG_ASSERT(tree_release_nonzero,
              release_i |-> state_q[release_set_i][release_way_i].children != '0)

endmodule
