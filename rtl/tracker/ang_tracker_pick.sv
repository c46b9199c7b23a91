`include "ang_assert.svh"

// a request shown without a handshake is shown again until taken, so the
// channel payload stays put while the candidates change underneath
module ang_tracker_pick #(
    parameter int unsigned Num = 16,
    localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [     Num-1:0] request_i,
    input  logic                hold_valid_i,
    input  logic [IdxWidth-1:0] hold_idx_i,
    input  logic                ready_i,
    output logic                valid_o,
    output logic [IdxWidth-1:0] idx_o,
    output logic                from_hold_o,
    output logic                fire_o,
    output logic                stuck_valid_o,
    output logic [IdxWidth-1:0] stuck_idx_o,
    output logic [     Num-1:0] stuck_onehot_o
);

  logic stuck_q;
  logic [IdxWidth-1:0] stuck_idx_q;
  logic [Num-1:0] stuck_onehot_q;
  logic grant_valid;
  logic [IdxWidth-1:0] grant_idx;

  ang_tracker_arb #(
      .Num(Num)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(request_i),
      .accept_i(!stuck_q && grant_valid),
      .grant_idx_o(grant_idx),
      .grant_valid_o(grant_valid)
  );

  always_comb begin
    valid_o = 1'b1;
    from_hold_o = 1'b0;
    idx_o = stuck_idx_q;
    if (!stuck_q) begin
      if (grant_valid) begin
        idx_o = grant_idx;
      end else begin
        valid_o = hold_valid_i;
        from_hold_o = hold_valid_i;
        idx_o = hold_idx_i;
      end
    end
  end

  assign fire_o = valid_o && ready_i;
  assign stuck_valid_o = stuck_q;
  assign stuck_idx_o = stuck_idx_q;
  assign stuck_onehot_o = stuck_onehot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_q <= 1'b0;
      stuck_idx_q <= '0;
      stuck_onehot_q <= '0;
    end else begin
      stuck_q <= valid_o && !ready_i;
      if (valid_o && !ready_i) stuck_idx_q <= idx_o;
      stuck_onehot_q <= (valid_o && !ready_i) ? (Num'(1) << idx_o) : '0;
    end
  end

  `ANG_ASSERT(pick_stuck_holds, stuck_q |-> valid_o && idx_o == stuck_idx_q)
  `ANG_ASSERT(pick_stuck_onehot, stuck_onehot_q == (stuck_q ? (Num'(1) << stuck_idx_q) : '0))
  `ANG_ASSERT_KNOWN(pick_valid_known, valid_o)

endmodule
