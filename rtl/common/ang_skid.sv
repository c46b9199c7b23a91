`include "ang_assert.svh"

// full-throughput register slice that cuts both valid and ready paths
module ang_skid #(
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

  logic main_valid_q, spare_valid_q;
  logic [Width-1:0] main_data_q, spare_data_q;

  assign in_ready_o = !spare_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (!main_valid_q || out_ready_i) begin
        main_valid_q <= spare_valid_q || in_valid_i;
        spare_valid_q <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!main_valid_q || out_ready_i) begin
      main_data_q <= spare_valid_q ? spare_data_q : in_data_i;
    end
    if (main_valid_q && !out_ready_i && in_valid_i && in_ready_o) begin
      spare_data_q <= in_data_i;
    end
  end

  `ANG_ASSERT_HANDSHAKE(skid_out, out_valid_o, out_ready_i, out_data_o)
  `ANG_ASSERT(skid_spare_implies_main, spare_valid_q |-> main_valid_q)

endmodule
