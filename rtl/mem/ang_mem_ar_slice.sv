`include "ang_assert.svh"

// register slice whose input passes straight to the output while it is empty
module ang_mem_ar_slice #(
  parameter int unsigned Width = 8
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [Width-1:0] in_data_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [Width-1:0] out_data_o
);

  logic main_valid_q, spare_valid_q, pass;
  logic [Width-1:0] main_data_q, spare_data_q;

  // the readies stay registered, so the manager's ready reaches no client
  assign in_ready_o = !spare_valid_q;
  assign pass = !main_valid_q;
  assign out_valid_o = main_valid_q || in_valid_i;
  assign out_data_o = main_valid_q ? main_data_q : in_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (pass) begin
      main_valid_q <= in_valid_i && !out_ready_i;
    end else if (out_ready_i) begin
      main_valid_q <= spare_valid_q || in_valid_i;
      spare_valid_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass || out_ready_i) begin
      main_data_q <= spare_valid_q ? spare_data_q : in_data_i;
    end
    if (main_valid_q && !out_ready_i && in_valid_i && in_ready_o) begin
      spare_data_q <= in_data_i;
    end
  end

  `ANG_ASSERT_HANDSHAKE(slice_out, out_valid_o, out_ready_i, out_data_o)
  `ANG_ASSERT(slice_spare_implies_main, spare_valid_q |-> main_valid_q)

endmodule
