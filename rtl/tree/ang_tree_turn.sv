`include "ang_assert.svh"

// one reservation of a shared resource, granted in round robin to the park
// entries that asked for it and held until the owner's next update
module ang_tree_turn
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [ParkDepth-1:0] request_i,
  input logic                 update_i,
  input logic [ParkIdxWidth-1:0] update_park_i,
  input logic                 update_keeps_i,

  output logic                    valid_o,
  output logic [ParkIdxWidth-1:0] owner_o
);

  logic [ParkDepth-1:0] grant;
  logic [ParkIdxWidth-1:0] grant_idx;
  logic grant_valid, take, release_turn;
  logic unused_grant;
  assign unused_grant = ^grant;

  // an entry being updated in this cycle is not granted, so that a turn never
  // goes to an operation that has just finished
  assign take = grant_valid && !valid_o && !(update_i && (update_park_i == grant_idx));
  assign release_turn = valid_o && update_i && (update_park_i == owner_o) && !update_keeps_i;

  ang_rr_arb #(
    .Num(ParkDepth)
  ) u_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(request_i),
    .accept_i(take),
    .grant_o(grant),
    .grant_idx_o(grant_idx),
    .grant_valid_o(grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      owner_o <= '0;
    end else if (release_turn) begin
      valid_o <= 1'b0;
    end else if (take) begin
      valid_o <= 1'b1;
      owner_o <= grant_idx;
    end
  end

  // an entry that keeps asking sees at most ParkDepth - 1 turns go to others
`ifndef ANG_SYNTHESIS
  logic [ParkDepth-1:0][ParkIdxWidth:0] passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ParkDepth; i++) begin
        if (!request_i[i] || (valid_o && (owner_o == ParkIdxWidth'(i)))) begin
          passed_q[i] <= '0;
        end else if (take && (grant_idx != ParkIdxWidth'(i))) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end
  for (genvar i = 0; i < ParkDepth; i++) begin : gen_check
    `ANG_ASSERT(turn_bound, passed_q[i] <= (ParkIdxWidth + 1)'(ParkDepth - 1))
  end
`endif
  `ANG_ASSERT(turn_owner_asked, valid_o |-> request_i[owner_o])

endmodule
