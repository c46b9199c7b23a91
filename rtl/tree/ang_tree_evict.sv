`include "ang_assert.svh"

module ang_tree_evict
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                                 pressure_i,
  input  tree_state_t [    Sets-1:0][Ways-1:0] tree_state_i,
  input  logic        [    Ways-1:0]           held_i,
  output logic        [SetWidth-1:0]           set_o,

  output logic     evict_valid_o,
  input  logic     evict_ready_i,
  output pipe_op_t evict_o
);

  // an install that found no way in its set makes one leaf leave the cache
  logic [3:0] clean_credit_q;
  logic [SetWidth-1:0] clean_set_q;
  logic [Ways-1:0] leaf;
  logic [WayWidth-1:0] leaf_way;
  always_comb begin
    leaf_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      leaf[way] = tree_state_i[clean_set_q][way].valid && (tree_state_i[clean_set_q][way].children == '0)
          && !held_i[way];
      if (leaf[way]) leaf_way = WayWidth'(way);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_set_q <= '0;
      clean_credit_q <= '0;
      evict_valid_o <= 1'b0;
      evict_o <= '0;
    end else begin
      if (evict_valid_o && evict_ready_i) evict_valid_o <= 1'b0;
      if (pressure_i && (clean_credit_q != '1)) clean_credit_q <= clean_credit_q + 1'b1;
      if (!evict_valid_o && (clean_credit_q != '0)) begin
        clean_set_q <= (Sets > 1) ? clean_set_q + 1'b1 : '0;
        if (leaf != '0) begin
          evict_valid_o <= 1'b1;
          evict_o <= '0;
          evict_o.kind <= PipeEvict;
          evict_o.fault <= ErrNone;
          evict_o.tree_id <= '{level: '0, index: PageRelWidth'(clean_set_q)};
          evict_o.way <= leaf_way;
          clean_credit_q <= clean_credit_q - 1'b1 + (pressure_i && (clean_credit_q != '1));
        end
      end
    end
  end

  assign set_o = clean_set_q;

  `ANG_ASSERT_HANDSHAKE(evict_op, evict_valid_o, evict_ready_i, evict_o)

endmodule
