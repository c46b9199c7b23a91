module tree_owner_bench #(
    parameter int unsigned Num = 4,
    parameter bit TrackNeed = 1'b1,
    parameter int unsigned Wait = 0,
    parameter bit GrantUpdated = 1'b1,
    // share in thousandths of the owner's updates, and of other updates,
    // that end a need
    parameter int unsigned EndPerMille = 200,
    parameter int unsigned StrayEndPerMille = 100,
    // chance in ten thousand per cycle that a tracked requester is inactive
    parameter int unsigned InactivePer10k = 10,
    localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1,
    localparam int unsigned HeldWidth = $clog2(Wait + 2),
    // a need kept from updates rarely comes back in time for its owner to see
    // every other requester granted, so those benches count one grant fewer
    localparam int unsigned FullPassed = TrackNeed ? Num - 2 : Num - 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   grants_o,
    output int   full_waits_o,
    output int   blocked_o
);

  logic [Num-1:0] request, active;
  logic update_valid, update_need;
  logic [IdxWidth-1:0] update_idx;
  logic valid;
  logic [IdxWidth-1:0] owner;

  ang_tree_owner #(
      .Num         (Num),
      .TrackNeed   (TrackNeed),
      .Wait        (Wait),
      .GrantUpdated(GrantUpdated)
  ) u_owner (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .request_i     (request),
      .active_i      (active),
      .update_valid_i(update_valid),
      .update_idx_i  (update_idx),
      .update_need_i (update_need),
      .valid_o       (valid),
      .owner_o       (owner)
  );

  // needs and asks as the users see them
  logic [Num-1:0] need_q, updated, stays, ask;
  logic [Num-1:0][HeldWidth-1:0] held_q;

  always_comb begin
    for (int unsigned i = 0; i < Num; i++) begin
      updated[i] = update_valid && (update_idx == IdxWidth'(i));
      stays[i] = updated[i] ? (update_need && active[i]) : ((need_q[i] || !TrackNeed) && active[i]);
      ask[i] = TrackNeed ? (need_q[i] && (held_q[i] == HeldWidth'(Wait))) : request[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
      held_q <= '0;
    end else begin
      need_q <= stays;
      for (int unsigned i = 0; i < Num; i++) begin
        if (!(stays[i] && need_q[i])) held_q[i] <= '0;
        else if (held_q[i] != HeldWidth'(Wait)) held_q[i] <= held_q[i] + 1'b1;
      end
    end
  end

  // reference round robin, which looks first after the last one granted
  logic [IdxWidth-1:0] next_q, expect_idx;
  logic expect_take;

  always_comb begin
    expect_idx = '0;
    for (int k = Num - 1; k >= 0; k--) begin
      if (ask[(int'(next_q) + k) % Num]) expect_idx = IdxWidth'((int'(next_q) + k) % Num);
    end
    expect_take = !valid && (ask != '0) && stays[expect_idx]
        && (GrantUpdated || !updated[expect_idx]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) next_q <= '0;
    else if (expect_take) next_q <= (int'(expect_idx) == Num - 1) ? '0 : expect_idx + 1'b1;
  end

  // stimulus. An outside ask lasts until an update ends it, and most
  // updates go to the owner, so that turns pass often
  always @(negedge clk_i) begin
    int unsigned pick;
    update_valid = 1'b0;
    update_idx = '0;
    update_need = 1'b0;
    for (int unsigned i = 0; i < Num; i++) begin
      active[i] = !TrackNeed || ($urandom_range(9999, 0) >= InactivePer10k);
    end
    if (rst_ni) begin
      if (valid && ($urandom_range(99, 0) < 60)) begin
        update_valid = 1'b1;
        update_idx = owner;
        update_need = ($urandom_range(999, 0) >= EndPerMille);
      end else if ($urandom_range(99, 0) < 40) begin
        pick = $urandom_range(Num - 1, 0);
        update_valid = 1'b1;
        update_idx = IdxWidth'(pick);
        update_need = ($urandom_range(999, 0) >= StrayEndPerMille);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request <= '0;
    end else begin
      for (int unsigned i = 0; i < Num; i++) begin
        request[i] <= (request[i] && stays[i]) || ($urandom_range(99, 0) < 30);
      end
    end
  end

  // the owner keeps its turn until its need ends
  owner_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid && stays[owner] |=> valid && owner == $past(owner));

  owner_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid && !stays[owner] |=> !valid);

  owner_asks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> ask[owner]);

  // a grant goes to the requester that the round robin picks, and only then
  property owner_granted;
    logic [IdxWidth-1:0] idx;
    @(posedge clk_i) disable iff (!rst_ni) (expect_take, idx = expect_idx) |=> valid && owner == idx;
  endproperty
  owner_granted_check :
  assert property (owner_granted);

  owner_none_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid && !expect_take |=> !valid);

  for (genvar i = 0; i < Num; i++) begin : gen_requester
    // a requester that keeps asking sees at most Num - 1 grants to others
    owner_bounded_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      not strong((ask[i] && !(valid && owner == IdxWidth'(i)))
                 throughout (expect_take && expect_idx != IdxWidth'(i)) [-> Num]));
  end

  // how far the stimulus got
  logic [Num-1:0][IdxWidth:0] passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
      grants_o <= 0;
      full_waits_o <= 0;
      blocked_o <= 0;
    end else begin
      grants_o <= grants_o + int'(expect_take);
      blocked_o <= blocked_o + int'(!valid && (ask != '0) && !expect_take);
      for (int unsigned i = 0; i < Num; i++) begin
        if (!ask[i] || (valid && (owner == IdxWidth'(i)))) passed_q[i] <= '0;
        else if (expect_take && (expect_idx != IdxWidth'(i))) passed_q[i] <= passed_q[i] + 1'b1;
        if (expect_take && expect_idx == IdxWidth'(i) && passed_q[i] == (IdxWidth + 1)'(FullPassed)) begin
          full_waits_o <= full_waits_o + 1;
        end
      end
    end
  end

endmodule

module tb_tree_owner;
  import ang_tree_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;
  int grants[3], full_waits[3], blocked[3];

  always #5 clk = ~clk;

  // the walk-slot and context turns, the write-back slot turn and the
  // MAC-line slot claim, at their shipped sizes
  tree_owner_bench #(
      .Num         (ParkDepth),
      .TrackNeed   (1'b0),
      .GrantUpdated(1'b0),
      .EndPerMille (300)
  ) u_turn (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .grants_o    (grants[0]),
      .full_waits_o(full_waits[0]),
      .blocked_o   (blocked[0])
  );

  tree_owner_bench #(
      .Num(NumWalkSlots)
  ) u_wb_turn (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .grants_o    (grants[1]),
      .full_waits_o(full_waits[1]),
      .blocked_o   (blocked[1])
  );

  tree_owner_bench #(
      .Num       (NumMacClaimers),
      .Wait           (MacClaimWait),
      .EndPerMille     (4),
      .StrayEndPerMille(2),
      .InactivePer10k  (1)
  ) u_mac_claim (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .grants_o    (grants[2]),
      .full_waits_o(full_waits[2]),
      .blocked_o   (blocked[2])
  );

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (grants[0] < 1000 || grants[1] < 1000 || grants[2] < 50 || full_waits[0] < 20
        || full_waits[1] < 20 || full_waits[2] < 10 || blocked[0] < 20) begin
      $display("grants %0d %0d %0d, full waits %0d %0d %0d, blocked %0d",
               grants[0], grants[1], grants[2], full_waits[0], full_waits[1], full_waits[2],
               blocked[0]);
      $error("stimulus too weak");
    end else begin
      $display("TEST PASSED tree_owner (grants %0d %0d %0d, full waits %0d %0d %0d)",
               grants[0], grants[1], grants[2], full_waits[0], full_waits[1], full_waits[2]);
    end
    $finish;
  end

endmodule
