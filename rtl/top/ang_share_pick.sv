`include "ang_assert.svh"

// two-client round robin whose choice holds while the granted request waits
module ang_share_pick (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic first_valid_i,
  input  logic second_valid_i,
  input  logic ready_i,
  output logic pick_second_o
);

  logic second_first_q, hold_q, hold_second_q;
  logic out_valid;

  always_comb begin
    if (hold_q) pick_second_o = hold_second_q;
    else if (first_valid_i && second_valid_i) pick_second_o = second_first_q;
    else pick_second_o = second_valid_i;
  end

  assign out_valid = pick_second_o ? second_valid_i : first_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_first_q <= 1'b0;
      hold_q <= 1'b0;
      hold_second_q <= 1'b0;
    end else begin
      hold_q <= out_valid && !ready_i;
      hold_second_q <= pick_second_o;
      if (out_valid && ready_i) second_first_q <= !pick_second_o;
    end
  end

  `ANG_ASSERT(pick_held, hold_q |-> pick_second_o == hold_second_q)

endmodule
