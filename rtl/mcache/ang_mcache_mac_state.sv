`include "ang_assert.svh"

module ang_mcache_mac_state
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  output mac_state_t [Sets-1:0][    Ways-1:0] state_o,
  output logic       [Sets-1:0][WayWidth-1:0] victim_ptr_o,

  input logic                      line_write_i,
  input logic       [SetWidth-1:0] line_set_i,
  input logic       [WayWidth-1:0] line_way_i,
  input mac_state_t                line_state_i,
  input logic                      line_install_i
);

  mac_state_t [Sets-1:0][Ways-1:0] state_q;
  logic [Sets-1:0][WayWidth-1:0] victim_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      victim_ptr_q <= '0;
    end else if (line_write_i) begin
      state_q[line_set_i][line_way_i] <= line_state_i;
      if (line_install_i) victim_ptr_q[line_set_i] <= line_way_i + 1'b1;
    end
  end

  assign state_o = state_q;
  assign victim_ptr_o = victim_ptr_q;

  // a field is dirty only when it holds a value
  for (genvar set = 0; set < Sets; set++) begin : gen_check_set
    for (genvar way = 0; way < Ways; way++) begin : gen_check_way
      `ANG_ASSERT(mac_dirty_in_valid_field,
                  (state_q[set][way].dirty & ~state_q[set][way].fields) == '0)
      `ANG_ASSERT(mac_fields_only_valid,
                  !state_q[set][way].valid |-> state_q[set][way].fields == '0)
    end
  end

  `ANG_ASSERT_KNOWN(mac_line_write_known, line_write_i)

endmodule
