`include "ang_assert.svh"

// oldest requester by claim order. one bit per pair of trackers is stored,
// set while the lower index was claimed before the higher
module ang_tracker_age #(
    parameter int unsigned Num = 112,
    localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                claim_valid_i,
    input  logic [IdxWidth-1:0] claim_idx_i,
    input  logic [     Num-1:0] request_i,
    output logic [     Num-1:0] oldest_o,
    output logic [IdxWidth-1:0] oldest_idx_o,
    output logic                oldest_valid_o
);

  localparam int unsigned Pairs = Num * (Num - 1) / 2;

  function automatic int unsigned pair(input int unsigned row, input int unsigned column);
    return row * Num - row * (row + 1) / 2 + column - row - 1;
  endfunction

  logic [Num-1:0] claim;
  logic [Pairs-1:0] before_d, before_q;

  assign claim = claim_valid_i ? (Num'(1) << claim_idx_i) : '0;

  // a claimed tracker is younger than every other
  always_comb begin
    for (int unsigned row = 0; row < Num; row++) begin
      for (int unsigned column = row + 1; column < Num; column++) begin
        before_d[pair(row, column)] = claim[row] ? 1'b0
                                    : claim[column] ? 1'b1 : before_q[pair(row, column)];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) before_q <= '1;
    else before_q <= before_d;
  end

  // a requester is oldest when no older one requests
  always_comb begin
    for (int unsigned self = 0; self < Num; self++) begin
      logic passed;
      passed = 1'b0;
      for (int unsigned other = 0; other < Num; other++) begin
        if (other < self) passed = passed || (request_i[other] && before_q[pair(other, self)]);
        if (other > self) passed = passed || (request_i[other] && !before_q[pair(self, other)]);
      end
      oldest_o[self] = request_i[self] && !passed;
    end
  end

  always_comb begin
    oldest_idx_o = '0;
    for (int unsigned i = 0; i < Num; i++) begin
      oldest_idx_o = oldest_idx_o | (IdxWidth'(i) & {IdxWidth{oldest_o[i]}});
    end
  end

  assign oldest_valid_o = request_i != '0;

  `ANG_ASSERT_ONEHOT0(age_oldest_onehot, oldest_o)
  `ANG_ASSERT(age_oldest_found, (request_i != '0) |-> (oldest_o != '0))
  `ANG_ASSERT_KNOWN(age_claim_known, claim_valid_i)

endmodule
