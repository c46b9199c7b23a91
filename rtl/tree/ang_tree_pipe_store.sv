`include "ang_assert.svh"

module ang_tree_pipe_store
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  localparam int unsigned StoreCountWidth = $clog2(NumStoreBuf + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                  push_i,
  input logic [MacIdWidth-1:0] push_line_i,
  input logic [FieldWidth-1:0] push_field_i,
  input logic [  MacWidth-1:0] push_mac_i,
  input logic                  pop_i,

  // head, replayed first
  output logic                       head_valid_o,
  output logic [     MacIdWidth-1:0] head_line_o,
  output logic [     FieldWidth-1:0] head_field_o,
  output logic [       MacWidth-1:0] head_mac_o,
  output logic [StoreCountWidth-1:0] count_o,
  output logic                       busy_o,

  // lookup by the stage-3 operation
  input  logic [MacIdWidth-1:0] find_line_i,
  input  logic [FieldWidth-1:0] find_field_i,
  output logic                  line_hit_o,
  output logic                  field_hit_o,
  output logic [  MacWidth-1:0] value_o
);

  logic [NumStoreBuf-1:0] store_valid_q;
  logic [NumStoreBuf-1:0][MacIdWidth-1:0] store_line_q;
  logic [NumStoreBuf-1:0][FieldWidth-1:0] store_field_q;
  logic [NumStoreBuf-1:0][MacWidth-1:0] store_mac_q;

  // stores that missed, replayed in order from the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_q <= '0;
      store_line_q  <= '0;
      store_field_q <= '0;
      store_mac_q   <= '0;
    end else begin
      logic [NumStoreBuf-1:0] valid_next;
      logic [NumStoreBuf-1:0][MacIdWidth-1:0] line_next;
      logic [NumStoreBuf-1:0][FieldWidth-1:0] field_next;
      logic [NumStoreBuf-1:0][MacWidth-1:0] mac_next;
      valid_next = store_valid_q;
      line_next  = store_line_q;
      field_next = store_field_q;
      mac_next   = store_mac_q;
      if (pop_i) begin
        valid_next = valid_next >> 1;
        line_next  = line_next >> MacIdWidth;
        field_next = field_next >> FieldWidth;
        mac_next   = mac_next >> MacWidth;
      end
      if (push_i) begin
        for (int e = NumStoreBuf - 1; e >= 0; e--) begin
          if (!valid_next[e]) begin
            line_next[e]  = push_line_i;
            field_next[e] = push_field_i;
            mac_next[e]   = push_mac_i;
          end
        end
        valid_next = (valid_next << 1) | NumStoreBuf'(1);
      end
      store_valid_q <= valid_next;
      store_line_q  <= line_next;
      store_field_q <= field_next;
      store_mac_q   <= mac_next;
    end
  end

  always_comb begin
    count_o = '0;
    for (int unsigned e = 0; e < NumStoreBuf; e++) count_o += StoreCountWidth'(store_valid_q[e]);
  end

  assign head_valid_o = store_valid_q[0];
  assign head_line_o = store_line_q[0];
  assign head_field_o = store_field_q[0];
  assign head_mac_o = store_mac_q[0];
  assign busy_o = (store_valid_q != '0);

  // a held store of the looked-up line, and its value for the field
  always_comb begin
    line_hit_o = 1'b0;
    field_hit_o = 1'b0;
    value_o = '0;
    for (int unsigned e = 0; e < NumStoreBuf; e++) begin
      if (store_valid_q[e] && (store_line_q[e] == find_line_i)) begin
        line_hit_o = 1'b1;
        if (store_field_q[e] == find_field_i) begin
          field_hit_o = 1'b1;
          value_o = store_mac_q[e];
        end
      end
    end
  end

  `ANG_ASSERT(store_room, push_i |-> (count_o < StoreCountWidth'(NumStoreBuf)) || pop_i)
  `ANG_ASSERT_KNOWN(store_valid_known, store_valid_q)

endmodule
