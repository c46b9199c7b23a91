`include "ang_assert.svh"

// round-robin choice over many requesters in two levels (groups of eight, then
// a bit in the group), so its depth grows with the log of the width rather
// than with the carry chain of the common arbiter
module ang_tracker_arb #(
    parameter int unsigned Num = 112,
    localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [     Num-1:0] request_i,
    input  logic                accept_i,
    output logic [IdxWidth-1:0] grant_idx_o,
    output logic                grant_valid_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (Num + GroupSize - 1) / GroupSize;
  localparam int unsigned Padded = NumGroups * GroupSize;

  function automatic logic [IdxWidth:0] first_set(input logic [Padded-1:0] vector);
    logic [NumGroups-1:0] group_any;
    logic [IdxWidth:0] result;
    logic found;
    result = '0;
    found  = 1'b0;
    for (int unsigned g = 0; g < NumGroups; g++)
    group_any[g] = (vector[g*GroupSize+:GroupSize] != '0);
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_any[g] && !found) begin
        found = 1'b1;
        for (int b = GroupSize - 1; b >= 0; b--) begin
          if (vector[g*GroupSize+b]) result[IdxWidth-1:0] = IdxWidth'(g * GroupSize + b);
        end
      end
    end
    result[IdxWidth] = found;
    return result;
  endfunction

  logic [Padded-1:0] request, above_q;
  logic [IdxWidth:0] masked_pick, plain_pick;

  assign request = Padded'(request_i);
  assign masked_pick = first_set(request & above_q);
  assign plain_pick = first_set(request);
  assign grant_valid_o = plain_pick[IdxWidth];
  assign grant_idx_o = masked_pick[IdxWidth] ? masked_pick[IdxWidth-1:0] : plain_pick[IdxWidth-1:0];

  // requesters above the last grant go first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (accept_i && grant_valid_o) begin
      for (int unsigned i = 0; i < Padded; i++) above_q[i] <= (i > grant_idx_o);
    end
  end

  `ANG_ASSERT(arb_grant_requested, grant_valid_o |-> request_i[grant_idx_o])
  `ANG_ASSERT_KNOWN(arb_accept_known, accept_i)

endmodule
