`include "ang_assert.svh"

module ang_mem_rsp_queue #(
  parameter int unsigned Width = 8,
  parameter int unsigned Depth = 2,
  parameter bit FallThrough = 1'b0,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  output logic             room_o,
  output logic             spare_o,
  input  logic             in_valid_i,
  input  logic [Width-1:0] in_data_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [Width-1:0] out_data_o
);

  logic push, stored_valid;
  logic [Width-1:0] stored_data;
  logic [CountWidth-1:0] count;

  // an arriving entry skips the fifo only when it is empty and the client takes it now
  if (FallThrough) begin : gen_fall_through
    assign push = in_valid_i && (stored_valid || !out_ready_i);
    assign out_valid_o = stored_valid || in_valid_i;
    assign out_data_o = stored_valid ? stored_data : in_data_i;
  end else begin : gen_registered
    assign push = in_valid_i;
    assign out_valid_o = stored_valid;
    assign out_data_o = stored_data;
  end

  ang_fifo #(
    .Width(Width),
    .Depth(Depth)
  ) u_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(1'b0),
    .push_valid_i(push),
    .push_ready_o(room_o),
    .push_data_i(in_data_i),
    .pop_valid_o(stored_valid),
    .pop_ready_i(out_ready_i),
    .pop_data_o(stored_data),
    .count_o(count)
  );

  // room for two entries
  assign spare_o = 32'(count) + 2 <= Depth;

  `ANG_ASSERT(rsp_queue_room, in_valid_i |-> room_o)
  `ANG_ASSERT_HANDSHAKE(rsp_queue_out, out_valid_o, out_ready_i, out_data_o)
  `ANG_ASSERT_KNOWN(rsp_queue_in_valid_known, in_valid_i)

endmodule
