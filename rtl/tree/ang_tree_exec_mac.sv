`include "ang_assert.svh"

module ang_tree_exec_mac
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic     valid_i,
  // the lines, field, value and mshr of a store or fill are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input pipe_op_t op_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // the looked-up mac line and the victim
  input logic                                        mac_hit_i,
  input mac_state_t                                  mac_hit_state_i,
  input logic       [ WayWidth-1:0]                  mac_way_i,
  input logic       [ WayWidth-1:0]                  mac_victim_i,
  input logic       [NumFields-1:0]                  mac_victim_fields_i,
  input logic                                        mac_victim_dirty_i,
  input logic                                        mac_room_i,
  input logic       [     Ways-1:0][MetaIdWidth-1:0] mac_tags_i,
  input logic       [DataWidth-1:0]                  mac_data_i,

  // fetched, restored and buffered lines
  input logic                 mac_mshr_hit_i,
  input logic [DataWidth-1:0] mshr_data_i,
  input logic [DataWidth-1:0] restore_data_i,
  input logic                 store_line_hit_i,
  input logic                 fwb_hit_i,
  input logic [DataWidth-1:0] fwb_data_i,
  input logic [NumFields-1:0] fwb_fields_i,
  // a walk's fetched line that a write has overtaken
  input logic                 stale_i,

  output logic                                        ok_o,
  output logic                                        result_valid_o,
  output logic                                        store_pop_o,
  output logic                                        store_push_o,
  output logic                                        mac_write_o,
  output logic       [DataWidth-1:0]                  mac_write_data_o,
  output logic       [ WayWidth-1:0]                  mac_write_way_o,
  output logic                                        mac_tag_write_o,
  output logic       [     Ways-1:0][MetaIdWidth-1:0] mac_tag_row_o,
  output logic                                        mac_line_write_o,
  output logic       [ WayWidth-1:0]                  mac_line_way_o,
  output mac_state_t                                  mac_line_state_o,
  output logic                                        mac_line_install_o,
  output wb_alloc_t                                   wb_alloc_o,
  output logic       [DataWidth-1:0]                  wb_data_o,
  output logic                                        fwb_free_o,
  output logic                                        fwb_mac_push_o,
  output logic                                        fill_install_o,
  output logic       [ WayWidth-1:0]                  fill_way_o
);

  always_comb begin
    logic [DataWidth-1:0] merged, fresh;

    ok_o = 1'b0;
    result_valid_o = 1'b0;
    store_pop_o = 1'b0;
    store_push_o = 1'b0;
    mac_write_o = 1'b0;
    mac_write_data_o = mac_data_i;
    mac_write_way_o = mac_way_i;
    mac_tag_write_o = 1'b0;
    mac_tag_row_o = mac_tags_i;
    mac_line_write_o = 1'b0;
    mac_line_way_o = mac_way_i;
    mac_line_state_o = mac_hit_state_i;
    mac_line_install_o = 1'b0;
    wb_alloc_o = '0;
    wb_data_o = mac_data_i;
    fwb_free_o = 1'b0;
    fwb_mac_push_o = 1'b0;
    fill_install_o = 1'b0;
    fill_way_o = mac_way_i;
    merged = mac_data_i;
    fresh = mshr_data_i;

    if (valid_i) begin
      unique case (op_i.kind)
        PipeStore, PipeMacWrite: begin
          // a store behind a buffered store of its line keeps its order
          if (mac_hit_i && !(store_line_hit_i && (op_i.kind == PipeStore))) begin
            mac_write_o = 1'b1;
            mac_write_data_o[MacWidth*op_i.field+:MacWidth] = op_i.mac;
            mac_line_write_o = 1'b1;
            mac_line_state_o.fields[op_i.field] = 1'b1;
            mac_line_state_o.dirty[op_i.field] = 1'b1;
            // the first change of a line that a fill took from the failed-write-back
            // buffer moves the buffered fields into the cache, dirty
            if (fwb_hit_i) begin
              mac_line_state_o.dirty = mac_line_state_o.dirty | fwb_fields_i;
              fwb_free_o = 1'b1;
            end
            ok_o = 1'b1;
          end else if ((op_i.kind == PipeMacWrite) && mac_room_i) begin
            if (mac_victim_dirty_i) begin
              wb_alloc_o.valid = 1'b1;
              wb_alloc_o.is_mac = 1'b1;
              wb_alloc_o.id = mac_tags_i[mac_victim_i];
              wb_alloc_o.fields = mac_victim_fields_i;
              wb_data_o = mac_data_i;
            end
            // a line in the failed-write-back buffer comes back with its failed fields
            mac_write_o = 1'b1;
            mac_write_way_o = mac_victim_i;
            mac_write_data_o = fwb_hit_i ? fwb_data_i : '0;
            mac_write_data_o[MacWidth*op_i.field+:MacWidth] = op_i.mac;
            mac_tag_write_o = 1'b1;
            mac_tag_row_o[mac_victim_i] = MetaIdWidth'(op_i.mac_id);
            mac_line_write_o = 1'b1;
            mac_line_way_o = mac_victim_i;
            mac_line_install_o = 1'b1;
            mac_line_state_o = '0;
            mac_line_state_o.valid = 1'b1;
            mac_line_state_o.filling = mac_mshr_hit_i;
            mac_line_state_o.fields = fwb_hit_i ? fwb_fields_i : '0;
            mac_line_state_o.dirty = fwb_hit_i ? fwb_fields_i : '0;
            mac_line_state_o.fields[op_i.field] = 1'b1;
            mac_line_state_o.dirty[op_i.field] = 1'b1;
            fwb_free_o = fwb_hit_i;
            ok_o = 1'b1;
          end else if (op_i.kind == PipeStore) begin
            store_push_o = 1'b1;
          end
          // block macs of write-backs carry reserve, buffered stores do not
          result_valid_o = (op_i.kind == PipeMacWrite) && op_i.reserve;
          store_pop_o = ok_o && (op_i.kind == PipeMacWrite) && !op_i.reserve;
        end

        PipeMacFill: begin
          result_valid_o = 1'b1;
          for (int unsigned f = 0; f < NumFields; f++) begin
            if (!mac_hit_state_i.dirty[f]) begin
              merged[MacWidth*f+:MacWidth] = mshr_data_i[MacWidth*f+:MacWidth];
            end
          end
          merged[DataWidth-1:MacWidth*NumFields] = mshr_data_i[DataWidth-1:MacWidth*NumFields];
          fresh = mshr_data_i;
          for (int unsigned f = 0; f < NumFields; f++) begin
            // a mac line back from a failed write-back keeps any newer store
            if (op_i.reserve && op_i.mac[f] && !(mac_hit_i && mac_hit_state_i.dirty[f])) begin
              merged[MacWidth*f+:MacWidth] = restore_data_i[MacWidth*f+:MacWidth];
            end
            // a fill takes the fields that the failed-write-back buffer holds
            if (!op_i.reserve && fwb_hit_i && fwb_fields_i[f]) begin
              fresh[MacWidth*f+:MacWidth] = fwb_data_i[MacWidth*f+:MacWidth];
              if (!(mac_hit_i && mac_hit_state_i.dirty[f])) begin
                merged[MacWidth*f+:MacWidth] = fwb_data_i[MacWidth*f+:MacWidth];
              end
            end
          end
          if (stale_i && !op_i.reserve) begin
            // memory holds newer fields than the walk fetched, so only the
            // mark of a fill in flight is taken off a cached line
            ok_o = 1'b1;
            mac_line_write_o = mac_hit_i;
            mac_line_state_o.filling = 1'b0;
          end else if (op_i.reserve) begin
            // a line that is not cached waits in the failed-write-back buffer
            // and takes no way, so that fills of its set go on
            ok_o = 1'b1;
            if (mac_hit_i) begin
              mac_write_o = 1'b1;
              mac_write_data_o = merged;
              mac_line_write_o = 1'b1;
              mac_line_state_o.fields = mac_hit_state_i.fields | NumFields'(op_i.mac);
              mac_line_state_o.dirty = mac_hit_state_i.dirty | NumFields'(op_i.mac);
            end else begin
              fwb_mac_push_o = 1'b1;
            end
          end else if (mac_hit_i) begin
            mac_write_o = 1'b1;
            mac_write_data_o = merged;
            mac_line_write_o = 1'b1;
            mac_line_state_o.fields = '1;
            mac_line_state_o.dirty = mac_hit_state_i.dirty | (fwb_hit_i ? fwb_fields_i : '0);
            mac_line_state_o.filling = 1'b0;
            fwb_free_o = fwb_hit_i;
            ok_o = 1'b1;
            fill_install_o = 1'b1;
          end else if (mac_room_i) begin
            if (mac_victim_dirty_i) begin
              wb_alloc_o.valid = 1'b1;
              wb_alloc_o.is_mac = 1'b1;
              wb_alloc_o.id = mac_tags_i[mac_victim_i];
              wb_alloc_o.fields = mac_victim_fields_i;
              wb_data_o = mac_data_i;
            end
            mac_write_o = 1'b1;
            mac_write_way_o = mac_victim_i;
            mac_write_data_o = fresh;
            mac_tag_write_o = 1'b1;
            mac_tag_row_o[mac_victim_i] = MetaIdWidth'(op_i.mac_id);
            mac_line_write_o = 1'b1;
            mac_line_way_o = mac_victim_i;
            mac_line_install_o = 1'b1;
            mac_line_state_o = '0;
            mac_line_state_o.valid = 1'b1;
            // a line in the failed-write-back buffer is installed clean, and the
            // buffer keeps serving its fields until the line changes
            mac_line_state_o.fields = '1;
            ok_o = 1'b1;
            fill_install_o = 1'b1;
            fill_way_o = mac_victim_i;
          end
        end
        default: begin
        end
      endcase
    end
  end

  `ANG_ASSERT(exec_mac_stale_untaken,
              valid_i && (op_i.kind == PipeMacFill) && !op_i.reserve && stale_i
              |-> !mac_write_o && !mac_tag_write_o && !fill_install_o && !fwb_free_o)
  `ANG_ASSERT(exec_mac_fwb_free_one, !(fwb_free_o && fwb_mac_push_o))
  `ANG_ASSERT(exec_mac_store_not_lost,
              valid_i && (op_i.kind == PipeStore) && !mac_write_o |-> store_push_o)

endmodule
