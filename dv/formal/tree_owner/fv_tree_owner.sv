module fv_tree_owner #(
    parameter int unsigned Num = 4,
    parameter bit TrackNeed = 1'b1,
    parameter int unsigned Wait = 0,
    parameter bit GrantUpdated = 1'b1,
    localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1,
    localparam int unsigned HeldWidth = $clog2(Wait + 2),
    // with a wait, a released owner asks again too late to see every other
    // requester granted, and the proof at Wait 3 and Num 3 holds at Num - 2
    localparam int unsigned CoverPassed = (Wait > 0) ? Num - 2 : Num - 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [     Num-1:0] request_i,
    input logic [     Num-1:0] active_i,
    input logic                update_valid_i,
    input logic [IdxWidth-1:0] update_idx_i,
    input logic                update_need_i
);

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
      .request_i     (request_i),
      .active_i      (active_i),
      .update_valid_i(update_valid_i),
      .update_idx_i  (update_idx_i),
      .update_need_i (update_need_i),
      .valid_o       (valid),
      .owner_o       (owner)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // needs and asks as the users see them. A need lasts from an update that
  // needs until one that does not or until its requester is inactive, and
  // asks once it has lasted Wait cycles after its first
  logic [Num-1:0] need_q, updated, stays, ask;
  logic [Num-1:0][HeldWidth-1:0] held_q;

  always_comb begin
    for (int unsigned i = 0; i < Num; i++) begin
      updated[i] = update_valid_i && (update_idx_i == IdxWidth'(i));
      stays[i] = updated[i] ? (update_need_i && active_i[i])
                            : ((need_q[i] || !TrackNeed) && active_i[i]);
      ask[i] = TrackNeed ? (need_q[i] && (held_q[i] == HeldWidth'(Wait))) : request_i[i];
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

  // an ask from outside lasts until an update that ends it
  logic [Num-1:0] request_kept_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) request_kept_q <= '0;
    else request_kept_q <= request_i & stays;
  end
  always_comb begin
    for (int unsigned i = 0; i < Num; i++) begin
      if (!TrackNeed && request_kept_q[i]) assume (request_i[i]);
    end
  end

  // reference round robin, which looks first at the requester after the
  // last one granted
  logic [IdxWidth-1:0] next_q, expect_idx;
  logic expect_take;

  always_comb begin
    expect_idx = '0;
    for (int k = Num - 1; k >= 0; k--) begin
      if (ask[(int'(next_q)+k)%Num]) expect_idx = IdxWidth'((int'(next_q) + k) % Num);
    end
    expect_take = !valid && (ask != '0) && stays[expect_idx]
        && (GrantUpdated || !updated[expect_idx]);
  end

  // history of the previous cycle and grants to others while a requester asks
  logic prev_q, prev_valid_q, prev_stays_q, prev_take_q;
  logic [IdxWidth-1:0] prev_owner_q, prev_expect_q;
  logic [Num-1:0] prev_ask_q, prev_updated_q, prev_stays_all_q;
  logic [Num-1:0][IdxWidth:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q   <= '0;
      prev_q   <= 1'b0;
      passed_q <= '0;
    end else begin
      if (expect_take) next_q <= (int'(expect_idx) == Num - 1) ? '0 : expect_idx + 1'b1;
      prev_q <= 1'b1;
      for (int unsigned i = 0; i < Num; i++) begin
        if (!ask[i] || (valid && (owner == IdxWidth'(i)))) passed_q[i] <= '0;
        else if (expect_take && (expect_idx != IdxWidth'(i))) passed_q[i] <= passed_q[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    prev_valid_q <= valid;
    prev_owner_q <= owner;
    prev_stays_q <= stays[owner];
    prev_take_q <= expect_take;
    prev_expect_q <= expect_idx;
    prev_ask_q <= ask;
    prev_updated_q <= updated;
    prev_stays_all_q <= stays;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      // one owner, which keeps the turn until its need ends
      if (prev_q && prev_valid_q) begin
        assert (valid == prev_stays_q);
        if (prev_stays_q) assert (owner == prev_owner_q);
      end

      // the owner asks and was granted by the round robin in the cycle
      // before, and a due grant is never skipped
      if (valid) begin
        assert (ask[owner]);
        assert ({1'b0, owner} < (IdxWidth + 1)'(Num));
      end
      if (prev_q && !prev_valid_q) begin
        assert (valid == prev_take_q);
        if (valid) begin
          assert (owner == prev_expect_q);
          assert (prev_ask_q[owner] && prev_stays_all_q[owner]);
          assert (GrantUpdated || !prev_updated_q[owner]);
        end
      end

      // a requester that keeps asking sees at most Num - 1 grants to others
      for (int unsigned i = 0; i < Num; i++) begin
        assert (passed_q[i] <= (IdxWidth + 1)'(Num - 1));
      end
    end
  end

  // covers
  for (genvar i = 0; i < Num; i++) begin : gen_cover
    always_ff @(posedge clk_i) begin
      if (rst_ni && !initial_q) begin
        cover (passed_q[i] == (IdxWidth + 1)'(CoverPassed) && expect_take
               && expect_idx == IdxWidth'(i));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      cover (valid && !stays[owner] && updated[owner]);
      cover (valid && !stays[owner] && !active_i[owner]);
      cover (!valid && (ask != '0) && updated[expect_idx] && !expect_take);
    end
  end

  if (Wait > 0) begin : gen_wait_cover
    always_ff @(posedge clk_i) begin
      if (rst_ni && !initial_q) cover (expect_take && held_q[expect_idx] == HeldWidth'(Wait));
    end
  end

endmodule
