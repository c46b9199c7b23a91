`include "ang_assert.svh"

module ang_tree_pipe_lookup
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                    valid_i,
  // the lookup reads the kind, lines, way and root of an operation
  /* verilator lint_off UNUSEDSIGNAL */
  input pipe_op_t                op_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                    tree_tag_i,
  input logic                    mac_tag_i,
  input logic     [SetWidth-1:0] tree_set_i,
  input logic     [SetWidth-1:0] mac_set_i,

  input logic        [Ways-1:0][MetaIdWidth-1:0] tree_tags_i,
  input tree_state_t [Sets-1:0][       Ways-1:0] tree_state_i,
  input logic        [Sets-1:0][   WayWidth-1:0] tree_victim_ptr_i,
  input logic        [Ways-1:0][MetaIdWidth-1:0] mac_tags_i,
  input mac_state_t  [Sets-1:0][       Ways-1:0] mac_state_i,
  input logic        [Sets-1:0][   WayWidth-1:0] mac_victim_ptr_i,

  // ways held for parked operations
  input logic [Ways-1:0] tree_held_i,
  input logic [Ways-1:0] mac_held_i,

  // the write buffer holds the line
  input logic tree_skip_i,
  input logic mac_skip_i,

  output logic [    Ways-1:0] tree_match_o,
  output logic                tree_hit_o,
  output logic [WayWidth-1:0] tree_way_o,
  output logic [WayWidth-1:0] tree_victim_o,
  output logic                tree_read_o,
  output logic [WayWidth-1:0] tree_read_way_o,
  output logic [    Ways-1:0] mac_match_o,
  output logic                mac_hit_o,
  output logic [WayWidth-1:0] mac_way_o,
  output logic [WayWidth-1:0] mac_victim_o,
  output logic                mac_read_o,
  output logic [WayWidth-1:0] mac_read_way_o
);

  // first way of a mask at or after the set's pointer, else the fallback
  function automatic logic [WayWidth-1:0] first_way(input logic [Ways-1:0] mask,
                                                    input logic [WayWidth-1:0] start,
                                                    input logic [WayWidth-1:0] fallback);
    first_way = fallback;
    for (int unsigned step = Ways; step > 0; step--) begin
      logic [WayWidth-1:0] way;
      way = start + WayWidth'(step - 1);
      if (mask[way]) first_way = way;
    end
  endfunction

  // tag compare and victim choice. a held way is never a victim
  always_comb begin
    logic [Ways-1:0] empty, clean, dirty, mac_empty, mac_clean, mac_dirty;
    logic [WayWidth-1:0] ptr, mac_ptr;
    tree_way_o = '0;
    mac_way_o  = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      tree_match_o[way] = tree_state_i[tree_set_i][way].valid
          && (tree_tags_i[way] == MetaIdWidth'(op_i.tree_id));
      mac_match_o[way] = mac_state_i[mac_set_i][way].valid
          && (mac_tags_i[way] == MetaIdWidth'(op_i.mac_id));
      if (tree_match_o[way]) tree_way_o = WayWidth'(way);
      if (mac_match_o[way]) mac_way_o = WayWidth'(way);
      empty[way] = !tree_state_i[tree_set_i][way].valid;
      clean[way] = tree_state_i[tree_set_i][way].valid && !tree_held_i[way]
          && (tree_state_i[tree_set_i][way].children == '0) && !tree_state_i[tree_set_i][way].dirty;
      dirty[way] = tree_state_i[tree_set_i][way].valid && !tree_held_i[way]
          && (tree_state_i[tree_set_i][way].children == '0) && tree_state_i[tree_set_i][way].dirty;
      mac_empty[way] = !mac_state_i[mac_set_i][way].valid;
      mac_clean[way] = mac_state_i[mac_set_i][way].valid && !mac_state_i[mac_set_i][way].filling
          && !mac_held_i[way] && (mac_state_i[mac_set_i][way].dirty == '0);
      mac_dirty[way] = mac_state_i[mac_set_i][way].valid && !mac_state_i[mac_set_i][way].filling
          && !mac_held_i[way] && (mac_state_i[mac_set_i][way].dirty != '0);
    end
    tree_hit_o = (tree_match_o != '0);
    mac_hit_o = (mac_match_o != '0);

    // rotate from the set's pointer so that installs spread over the ways
    ptr = tree_victim_ptr_i[tree_set_i];
    mac_ptr = mac_victim_ptr_i[mac_set_i];
    tree_victim_o = first_way(empty, ptr, first_way(clean, ptr, first_way(dirty, ptr, ptr)));
    mac_victim_o = first_way(mac_empty, mac_ptr,
                             first_way(mac_clean, mac_ptr, first_way(mac_dirty, mac_ptr, mac_ptr)));
    if (op_i.kind == PipeEvict) tree_victim_o = op_i.way;
  end

  // the line each stage-1 operation reads
  always_comb begin
    tree_read_o = 1'b0;
    tree_read_way_o = tree_way_o;
    mac_read_o = 1'b0;
    mac_read_way_o = mac_way_o;
    if (valid_i) begin
      unique case (op_i.kind)
        PipeUser, PipeProbe: tree_read_o = tree_hit_o && !tree_skip_i;
        PipeInstall: begin
          tree_read_o = !tree_hit_o;
          tree_read_way_o = tree_victim_o;
        end
        PipeEvict: begin
          tree_read_o = 1'b1;
          tree_read_way_o = tree_victim_o;
        end
        PipeAdvance, PipeParentRead: begin
          tree_read_o = !op_i.root;
          tree_read_way_o = op_i.way;
        end
        default: begin
        end
      endcase
      if (mac_tag_i) begin
        mac_read_o = !mac_skip_i;
        if (!mac_hit_o) mac_read_way_o = mac_victim_o;
      end
    end
  end

  `ANG_ASSERT(lookup_single_hit_tree, valid_i && tree_tag_i |-> $onehot0(tree_match_o))
  `ANG_ASSERT(lookup_single_hit_mac, valid_i && mac_tag_i |-> $onehot0(mac_match_o))

endmodule
