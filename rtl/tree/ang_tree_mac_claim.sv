`include "ang_assert.svh"

// one claim on the MAC-line write-back slots, granted in round robin to the
// allocators that have waited MacClaimWait cycles for a slot
module ang_tree_mac_claim
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input mac_try_t                  try_i,
  input logic [NumMacClaimers-1:0] active_i,

  output logic                       valid_o,
  output logic [MacClaimerWidth-1:0] owner_o
);

  localparam int unsigned WaitWidth = $clog2(MacClaimWait + 1);
  localparam int unsigned GrantWidth = $clog2(NumMacClaimers);

  logic [NumMacClaimers-1:0] need_d, need_q, ask;
  logic [NumMacClaimers-1:0][WaitWidth-1:0] wait_q;

  // an allocator needs a slot from a try that found none until its next try
  // that needs none, or until it leaves
  always_comb begin
    need_d = need_q & active_i;
    for (int unsigned c = 0; c < NumMacClaimers; c++) begin
      if (try_i.valid && (try_i.claimer == MacClaimerWidth'(c))) begin
        need_d[c] = try_i.need && active_i[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
      wait_q <= '0;
    end else begin
      need_q <= need_d;
      for (int unsigned c = 0; c < NumMacClaimers; c++) begin
        if (!need_d[c]) begin
          wait_q[c] <= '0;
        end else if (need_q[c] && (wait_q[c] != WaitWidth'(MacClaimWait))) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumMacClaimers; c++) begin : gen_ask
    assign ask[c] = need_q[c] && (wait_q[c] == WaitWidth'(MacClaimWait));
  end

  logic [NumMacClaimers-1:0] grant;
  logic [GrantWidth-1:0] grant_idx;
  logic grant_valid, take, release_claim;
  logic unused_grant;
  assign unused_grant = ^grant;

  // an allocator whose need ends in this cycle is not granted
  assign take = grant_valid && !valid_o && need_d[grant_idx];
  assign release_claim = valid_o && !need_d[owner_o];

  ang_rr_arb #(
    .Num(NumMacClaimers)
  ) u_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(ask),
    .accept_i(take),
    .grant_o(grant),
    .grant_idx_o(grant_idx),
    .grant_valid_o(grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      owner_o <= '0;
    end else if (release_claim) begin
      valid_o <= 1'b0;
    end else if (take) begin
      valid_o <= 1'b1;
      owner_o <= MacClaimerWidth'(grant_idx);
    end
  end

  // an allocator that keeps asking sees at most NumMacClaimers - 1 claims go
  // to others
`ifndef ANG_SYNTHESIS
  logic [NumMacClaimers-1:0][MacClaimerWidth-1:0] passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumMacClaimers; c++) begin
        if (!ask[c] || (valid_o && (owner_o == MacClaimerWidth'(c)))) begin
          passed_q[c] <= '0;
        end else if (take && (grant_idx != GrantWidth'(c))) begin
          passed_q[c] <= passed_q[c] + 1'b1;
        end
      end
    end
  end
  for (genvar c = 0; c < NumMacClaimers; c++) begin : gen_check
    `ANG_ASSERT(mac_claim_bound, passed_q[c] <= MacClaimerWidth'(NumMacClaimers - 1))
  end
`endif
  `ANG_ASSERT(mac_claim_owner_needs, valid_o |-> need_q[owner_o])
  `ANG_ASSERT(mac_claim_owner_waited, valid_o |-> (wait_q[owner_o] == WaitWidth'(MacClaimWait)))
  `ANG_ASSERT(mac_claim_owner_known, valid_o |-> (owner_o < MacClaimerWidth'(NumMacClaimers)))
  `ANG_COVER(mac_claim_taken, take)

endmodule
