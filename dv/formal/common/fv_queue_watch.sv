module fv_queue_watch #(
    parameter int unsigned Width = 2,
    parameter int unsigned AheadWidth = 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  take_i,
    input  logic [     Width-1:0] data_i,
    input  logic [AheadWidth-1:0] ahead_i,
    input  logic                  pop_i,
    output logic                  watching_o,
    output logic [     Width-1:0] data_o,
    output logic [AheadWidth-1:0] ahead_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_o <= 1'b0;
      ahead_o <= '0;
    end else if (clear_i) begin
      watching_o <= 1'b0;
    end else if (take_i) begin
      watching_o <= 1'b1;
      data_o <= data_i;
      ahead_o <= ahead_i;
    end else if (watching_o && pop_i) begin
      if (ahead_o == 0) watching_o <= 1'b0;
      else ahead_o <= ahead_o - 1'b1;
    end
  end

endmodule
