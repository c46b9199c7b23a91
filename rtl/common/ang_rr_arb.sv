`include "ang_assert.svh"

// round-robin arbiter; the grant is combinational, the pointer moves on accept
module ang_rr_arb #(
  parameter int unsigned Num = 4,
  localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [Num-1:0]      request_i,
  input  logic                accept_i,
  output logic [Num-1:0]      grant_o,
  output logic [IdxWidth-1:0] grant_idx_o,
  output logic                grant_valid_o
);

  logic [Num-1:0] mask_d, mask_q;
  logic [Num-1:0] masked_request;
  logic [Num-1:0] masked_grant, plain_grant;

  assign masked_request = request_i & mask_q;

  // lowest set bit wins inside each half of the rotation
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request_i & (~request_i + 1'b1);
  assign grant_o = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid_o = (request_i != '0);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < Num; i++) begin
      if (grant_o[i]) grant_idx_o = IdxWidth'(i);
    end
  end

  // requests above the winner go first next time
  always_comb begin
    mask_d = mask_q;
    if (accept_i && grant_valid_o) mask_d = ~((grant_o << 1) - 1'b1);
    if (accept_i && grant_valid_o && mask_d == '0) mask_d = '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mask_q <= '1;
    else mask_q <= mask_d;
  end

  `ANG_ASSERT_ONEHOT0(arb_grant_onehot, grant_o)
  `ANG_ASSERT(arb_grant_requested, (grant_o & ~request_i) == '0)

endmodule
