`include "ang_assert.svh"

// one claim on the tree-line write-back slots, granted in round robin to the
// walks whose install found its dirty victim without a slot
module ang_tree_wb_turn
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input wb_try_t                 try_i,
  input logic [NumWalkSlots-1:0] active_i,

  output logic                    valid_o,
  output logic [WalkIdxWidth-1:0] owner_o
);

  logic [NumWalkSlots-1:0] need_d, need_q;

  // a walk asks from an install that found no slot until its next install
  // that needs none, or until the walk ends
  always_comb begin
    need_d = need_q & active_i;
    if (try_i.valid) need_d[try_i.walk] = try_i.need && active_i[try_i.walk];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
    end else begin
      need_q <= need_d;
    end
  end

  logic [NumWalkSlots-1:0] grant;
  logic [WalkIdxWidth-1:0] grant_idx;
  logic grant_valid, take, release_turn;
  logic unused_grant;
  assign unused_grant = ^grant;

  // a walk whose ask ends in this cycle is not granted
  assign take = grant_valid && !valid_o && need_d[grant_idx];
  assign release_turn = valid_o && !need_d[owner_o];

  ang_rr_arb #(
    .Num(NumWalkSlots)
  ) u_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(need_q),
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

  // a walk that keeps asking sees at most NumWalkSlots - 1 turns go to others
`ifndef ANG_SYNTHESIS
  logic [NumWalkSlots-1:0][WalkIdxWidth:0] passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumWalkSlots; i++) begin
        if (!need_q[i] || (valid_o && (owner_o == WalkIdxWidth'(i)))) begin
          passed_q[i] <= '0;
        end else if (take && (grant_idx != WalkIdxWidth'(i))) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end
  for (genvar i = 0; i < NumWalkSlots; i++) begin : gen_check
    `ANG_ASSERT(wb_turn_bound, passed_q[i] <= (WalkIdxWidth + 1)'(NumWalkSlots - 1))
  end
`endif
  `ANG_ASSERT(wb_turn_owner_needs, valid_o |-> need_q[owner_o])

endmodule
