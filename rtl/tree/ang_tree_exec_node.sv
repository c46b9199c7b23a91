`include "ang_assert.svh"

module ang_tree_exec_node
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                      valid_i,
  // the park index, the tag and the counter operation are read elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  input pipe_op_t                  op_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic     [LevelWidth-1:0] top_level_i,
  input logic     [  SetWidth-1:0] tree_set_i,

  // counter blocks and nodes
  input logic                                         tree_hit_i,
  input logic        [ WayWidth-1:0]                  tree_way_i,
  input logic        [ WayWidth-1:0]                  tree_victim_i,
  input logic        [     Ways-1:0][MetaIdWidth-1:0] tree_tags_i,
  input logic        [DataWidth-1:0]                  tree_data_i,
  input tree_state_t [     Sets-1:0][       Ways-1:0] tree_state_i,
  input logic        [     Ways-1:0]                  tree_held_i,
  input logic                                         hold_closed_i,

  // the block mac of a probe
  input logic                 mac_block_hit_i,
  input logic [DataWidth-1:0] mac_data_i,

  // lines in flight
  input logic [   DataWidth-1:0] mshr_data_i,
  input logic                    tree_mshr_hit_i,
  input logic                    tree_mshr_walk_i,
  input logic [WalkIdxWidth-1:0] tree_mshr_owner_i,
  input logic                    mac_mshr_hit_i,
  input logic                    tree_in_wb_i,
  input logic                    mac_in_wb_i,
  input logic                    victim_mshr_hit_i,
  input logic                    victim_held_i,
  input logic                    fwb_hit_i,
  input logic [   DataWidth-1:0] fwb_data_i,
  input logic [   NumFields-1:0] fwb_fields_i,
  input logic                    tree_wb_free_i,
  input logic                    advance_pending_i,

  // counters
  input logic [NodeCounterWidth-1:0]                       fresh_counter_i,
  input logic [         NumRoot-1:0][NodeCounterWidth-1:0] root_i,

  // results
  output pipe_result_t                                  result_o,
  output logic                                          parent_result_o,
  output logic                                          stale_o,
  output logic                                          tree_write_o,
  output logic         [DataWidth-1:0]                  tree_write_data_o,
  output logic         [ WayWidth-1:0]                  tree_write_way_o,
  output logic                                          tree_tag_write_o,
  output logic         [     Ways-1:0][MetaIdWidth-1:0] tree_tag_row_o,
  output logic                                          tree_line_write_o,
  output logic         [ WayWidth-1:0]                  tree_line_way_o,
  output tree_state_t                                   tree_line_state_o,
  output logic                                          tree_line_children_o,
  output logic                                          tree_line_install_o,
  output logic                                          child_inc_o,
  output logic         [ SetWidth-1:0]                  child_inc_set_o,
  output logic         [ WayWidth-1:0]                  child_inc_way_o,
  output logic                                          child_dec_o,
  output logic         [ SetWidth-1:0]                  child_dec_set_o,
  output logic         [ WayWidth-1:0]                  child_dec_way_o,
  output wb_alloc_t                                     wb_alloc_o,
  output logic         [DataWidth-1:0]                  wb_data_o,
  output logic                                          fwb_free_o,
  output logic                                          advance_push_o,
  output advance_t                                      advance_o,
  output logic                                          source_take_o,
  output logic                                          root_write_o,
  output logic                                          pressure_o
);

  function automatic logic [SetWidth-1:0] set_of(input tree_id_t id);
    return (Sets > 1) ? SetWidth'(tree_set_hash(id)) : '0;
  endfunction

  // the looked-up line and the victim as they stand now
  tree_state_t hit_state, victim_state;
  logic tree_hit;
  tree_id_t victim_id, parent, victim_parent;

  assign hit_state = tree_state_i[tree_set_i][tree_way_i];
  assign victim_state = tree_state_i[tree_set_i][tree_victim_i];
  assign tree_hit = tree_hit_i && hit_state.valid;
  assign victim_id = tree_tags_i[tree_victim_i];
  assign parent = parent_id(op_i.tree_id);
  assign victim_parent = parent_id(victim_id);

  // victim choice for an install, checked again against the present state
  logic tree_victim_free, tree_victim_clean, tree_victim_dirty;
  assign tree_victim_free = !victim_state.valid;
  assign tree_victim_clean = victim_state.valid && (victim_state.children == '0)
      && !victim_state.dirty && !victim_held_i && !tree_held_i[tree_victim_i];
  assign tree_victim_dirty = victim_state.valid && (victim_state.children == '0)
      && victim_state.dirty && tree_wb_free_i && !advance_pending_i && !victim_held_i
      && !tree_held_i[tree_victim_i];
  // a walk that also holds the leaving line has a copy that may now be stale
  assign stale_o = valid_i && (op_i.kind inside {PipeInstall, PipeEvict}) && victim_mshr_hit_i
      && (tree_victim_clean || tree_victim_dirty)
      && ((op_i.kind == PipeEvict) || !tree_hit_i || !hit_state.valid);

  always_comb begin
    result_o = '0;
    result_o.kind = op_i.kind;
    result_o.owner = op_i.owner;
    result_o.level = op_i.level;
    parent_result_o = 1'b0;

    tree_write_o = 1'b0;
    tree_write_data_o = tree_data_i;
    tree_write_way_o = tree_way_i;
    tree_tag_write_o = 1'b0;
    tree_tag_row_o = tree_tags_i;
    tree_line_write_o = 1'b0;
    tree_line_way_o = tree_way_i;
    tree_line_state_o = hit_state;
    tree_line_children_o = 1'b0;
    tree_line_install_o = 1'b0;
    child_inc_o = 1'b0;
    child_inc_set_o = tree_set_i;
    child_inc_way_o = tree_way_i;
    child_dec_o = 1'b0;
    child_dec_set_o = set_of(parent);
    child_dec_way_o = op_i.way;

    wb_alloc_o = '0;
    wb_data_o = tree_data_i;
    fwb_free_o = 1'b0;
    advance_push_o = 1'b0;
    advance_o = '0;
    source_take_o = 1'b0;
    root_write_o = 1'b0;
    pressure_o = 1'b0;

    if (valid_i) begin
      unique case (op_i.kind)
        PipeProbe: begin
          result_o.valid = 1'b1;
          result_o.ok = 1'b1;
          result_o.hit = tree_hit;
          result_o.way = tree_way_i;
          result_o.counter = node_counter(tree_data_i, op_i.slot);
          // a walk that finds its block cached would hold it, so it tries
          // again later while the install token holder waits for a way
          result_o.conflict = tree_in_wb_i
              || (tree_mshr_hit_i && !(tree_mshr_walk_i && (tree_mshr_owner_i == op_i.owner[WalkIdxWidth-1:0])))
              || (hold_closed_i && tree_hit && (op_i.level == '0));
          result_o.mac_hit = mac_block_hit_i;
          result_o.mac = mac_field(mac_data_i, FieldWidth'(BlockField));
          // a block mac whose write-back failed is taken from the buffer, not memory
          if (!result_o.mac_hit && fwb_hit_i && fwb_fields_i[BlockField]) begin
            result_o.mac_hit = 1'b1;
            result_o.mac = mac_field(fwb_data_i, FieldWidth'(BlockField));
          end
          result_o.mac_conflict = mac_in_wb_i || mac_mshr_hit_i;
          // the walk keeps its topmost parent until the install
          if (tree_hit && op_i.reserve && !result_o.conflict) begin
            child_inc_o = 1'b1;
          end
        end

        PipeInstall: begin
          result_o.valid = 1'b1;
          if (tree_hit) begin
            result_o.ok  = 1'b1;
            result_o.way = tree_way_i;
            child_inc_o  = op_i.reserve;
            child_dec_o  = !op_i.root;
          end else if (tree_victim_free || tree_victim_clean || tree_victim_dirty) begin
            result_o.ok  = 1'b1;
            result_o.way = tree_victim_i;
            if (tree_victim_clean || tree_victim_dirty) begin
              if (victim_id.level != top_level_i) begin
                child_dec_o = tree_victim_clean;
                child_dec_set_o = set_of(victim_parent);
                child_dec_way_o = victim_state.parent_way;
              end
            end
            if (tree_victim_dirty) begin
              wb_alloc_o.valid = 1'b1;
              wb_alloc_o.id = victim_id;
              wb_alloc_o.parent_way = victim_state.parent_way;
              wb_data_o = tree_data_i;
            end
            tree_write_o = 1'b1;
            tree_write_way_o = tree_victim_i;
            tree_write_data_o = op_i.zero ? '0 : mshr_data_i;
            tree_tag_write_o = 1'b1;
            tree_tag_row_o[tree_victim_i] = op_i.tree_id;
            tree_line_write_o = 1'b1;
            tree_line_way_o = tree_victim_i;
            tree_line_install_o = 1'b1;
            tree_line_children_o = 1'b1;
            tree_line_state_o = '0;
            tree_line_state_o.valid = 1'b1;
            tree_line_state_o.children = ChildWidth'(op_i.reserve);
            tree_line_state_o.parent_way = op_i.way;
            // a line back from the failed-write-back buffer is dirty again under a
            // fresh parent counter, because its content already went out on the bus
            if (fwb_hit_i) begin
              fwb_free_o = 1'b1;
              tree_line_state_o.dirty = 1'b1;
              advance_push_o = 1'b1;
              advance_o.root = op_i.root;
              advance_o.id = parent;
              advance_o.way = op_i.way;
              advance_o.slot = op_i.root ? op_i.tree_id.index[SlotWidth-1:0] :
                child_slot(op_i.tree_id);
            end
          end else begin
            pressure_o = 1'b1;
          end
        end

        PipeDrop: begin
          result_o.valid = 1'b1;
          fwb_free_o = fwb_hit_i;
          if (!tree_hit) begin
            result_o.ok = 1'b1;
          end else if ((hit_state.children == '0) && !tree_held_i[tree_way_i]) begin
            result_o.ok = 1'b1;
            tree_line_write_o = 1'b1;
            tree_line_children_o = 1'b1;
            tree_line_state_o = '0;
            child_dec_o = (op_i.tree_id.level != top_level_i);
            child_dec_way_o = hit_state.parent_way;
          end
        end

        PipeUnpin: begin
          result_o.valid = 1'b1;
          result_o.ok = 1'b1;
          child_dec_o = 1'b1;
          child_dec_set_o = tree_set_i;
          child_dec_way_o = op_i.way;
        end

        PipeEvict: begin
          if (tree_victim_clean || tree_victim_dirty) begin
            tree_line_write_o = 1'b1;
            tree_line_way_o = tree_victim_i;
            tree_line_children_o = 1'b1;
            tree_line_state_o = '0;
            if (victim_id.level != top_level_i) begin
              child_dec_o = tree_victim_clean;
              child_dec_set_o = set_of(victim_parent);
              child_dec_way_o = victim_state.parent_way;
            end
            if (tree_victim_dirty) begin
              wb_alloc_o.valid = 1'b1;
              wb_alloc_o.id = victim_id;
              wb_alloc_o.parent_way = victim_state.parent_way;
              wb_data_o = tree_data_i;
            end
          end
        end

        PipeAdvance: begin
          source_take_o = 1'b1;
          if (op_i.root) begin
            root_write_o = 1'b1;
          end else begin
            tree_write_o = 1'b1;
            tree_write_way_o = op_i.way;
            tree_write_data_o[NodeCounterWidth*op_i.slot+:NodeCounterWidth] = fresh_counter_i;
            tree_line_write_o = 1'b1;
            tree_line_way_o = op_i.way;
            tree_line_state_o = tree_state_i[tree_set_i][op_i.way];
            tree_line_state_o.dirty = 1'b1;
            advance_push_o = !tree_state_i[tree_set_i][op_i.way].dirty;
            advance_o.root = (op_i.tree_id.level == top_level_i);
            advance_o.id = parent;
            advance_o.way = tree_state_i[tree_set_i][op_i.way].parent_way;
            advance_o.slot = (op_i.tree_id.level == top_level_i) ? op_i.tree_id.index[SlotWidth-1:0]
                : child_slot(op_i.tree_id);
          end
        end

        PipeParentRead: begin
          parent_result_o  = 1'b1;
          result_o.owner   = op_i.owner;
          result_o.counter = op_i.root ? root_i[op_i.slot] : node_counter(tree_data_i, op_i.slot);
        end

        default: begin
        end
      endcase
    end
  end

  `ANG_ASSERT(
    exec_advance_known_line,
    valid_i && (op_i.kind == PipeAdvance) && !op_i.root |-> tree_state_i[tree_set_i][op_i.way].valid)

endmodule
