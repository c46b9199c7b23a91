`include "ang_assert.svh"

module ang_tracker_launch
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    localparam int unsigned Num = NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,

    // entry state
    input logic    [NumTrackers-1:0] act_request_i,
    input action_e [NumTrackers-1:0] act_kind_i,
    input logic    [NumTrackers-1:0] short_i,
    input logic    [NumTrackers-1:0] short_lane_i,
    input logic    [NumTrackers-1:0] keystream_due_i,

    // room this cycle
    input logic lanes_up_i,
    input logic short_free_i,
    input logic long_free_i,
    input logic plain_free_i,
    input logic short_place_free_i,
    input logic commit_room_i,
    input logic commit_spare_i,
    input logic err_room_i,
    input logic check_room_i,
    input logic ctr_room_i,
    input logic ctr_want_i,
    input logic ctr_insert_i,

    // returning data's lane issue, for the checks of the turns
    input logic port_lane_i,
    input logic port_short_i,

    output logic                          act_go_o,
    output logic    [TrackerIdxWidth-1:0] act_idx_o,
    output logic    [            Num-1:0] act_select_o,
    output action_e                       act_o,
    output logic                          act_short_o,
    output logic                          act_lane_o,
    output logic                          act_plain_o,
    output logic                          act_ctr_start_o,
    output logic                          park_read_o,
    output logic                          commit_launch_o,
    output logic                          keystream_go_o,
    output logic                          keystream_open_o,
    output logic    [TrackerIdxWidth-1:0] keystream_idx_o,
    output logic                          keystream_short_o,
    output logic                          lanes_held_o,
    output logic                          long_open_o,
    output logic                          plain_gap_o
);

  function automatic logic [ShortWaitWidth-1:0] wait_step(logic [ShortWaitWidth-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  logic act_grant_valid, act_go, act_lane, act_plain, act_ctr_start, park_read;
  logic [TrackerIdxWidth-1:0] act_idx;
  action_e act;
  logic keystream_go, keystream_first_q, lanes_held, long_open;
  logic [TrackerIdxWidth-1:0] keystream_idx;
  logic short_grant_valid, short_owner_valid_q, short_turn_q, short_release, short_pick;
  logic short_commit_q, short_turn, commit_held, commit_reserved;
  logic [TrackerIdxWidth-1:0] next_short_owner, short_owner_q;
  logic [ShortWaitWidth-1:0] short_wait_q;
  logic claim_valid_q, claim_turn_q, claim_release, claim_return, claim_take;
  logic [TrackerIdxWidth-1:0] claim_idx_q;
  logic [ ShortWaitWidth-1:0] claim_wait_q;
  logic [Num-1:0] short_commit_lane, short_request;

  // the step is chosen a cycle ahead and launched from registers, after its
  // lane, slot or queue room is checked again. a launch owns its lane or slot,
  // and returning data that meets it is parked.
  logic [TrackerIdxWidth-1:0] next_act_idx;
  logic pick_valid_q, pick_short_q, pick_feasible, pick_plain_room;
  action_e pick_kind_q;
  logic plain_pick, plain_turn, plain_gap;
  logic [TrackerIdxWidth-1:0] plain_owner_q;

  // the pick is also kept one-hot, and compared with the owners of the turns
  // a cycle ahead, because the index fans out to every wide select of the
  // entries and a compare behind it would put that load in front of the launch
  logic [TrackerIdxWidth-1:0] act_idx_d, short_owner_d, claim_idx_d, plain_owner_d;
  logic [Num-1:0] act_select_q;
  logic pick_short_owner_q, pick_claim_owner_q, pick_plain_owner_q;

  ang_tracker_arb #(
      .Num(Num)
  ) u_act_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(act_request_i),
      .accept_i(act_grant_valid && !short_pick && !plain_pick),
      .grant_idx_o(next_act_idx),
      .grant_valid_o(act_grant_valid)
  );

  always_comb begin
    if (plain_pick) act_idx_d = plain_owner_q;
    else if (short_pick) act_idx_d = short_owner_q;
    else act_idx_d = next_act_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_kind_q  <= ActNone;
      pick_short_q <= 1'b0;
    end else if (plain_pick) begin
      pick_valid_q <= 1'b1;
      pick_kind_q  <= act_kind_i[plain_owner_q];
      pick_short_q <= short_i[plain_owner_q];
    end else if (short_pick) begin
      pick_valid_q <= 1'b1;
      pick_kind_q  <= act_kind_i[short_owner_q];
      pick_short_q <= 1'b1;
    end else begin
      // a choice of the entry launching now is dropped, it is no longer due
      pick_valid_q <= act_grant_valid && !(act_go && next_act_idx == act_idx);
      pick_kind_q  <= act_kind_i[next_act_idx];
      pick_short_q <= short_i[next_act_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_idx <= '0;
      act_select_q <= Num'(1);
      pick_short_owner_q <= 1'b1;
      pick_claim_owner_q <= 1'b1;
      pick_plain_owner_q <= 1'b1;
    end else begin
      act_idx <= act_idx_d;
      act_select_q <= Num'(1) << act_idx_d;
      pick_short_owner_q <= (act_idx_d == short_owner_d);
      pick_claim_owner_q <= (act_idx_d == claim_idx_d);
      pick_plain_owner_q <= (act_idx_d == plain_owner_d);
    end
  end

  always_comb begin
    unique case (pick_kind_q)
      ActDeliverLane, ActMergeLane: begin
        pick_feasible = lanes_up_i && !lanes_held && (pick_short_q ? short_free_i : long_open);
      end
      ActCommitLane: begin
        pick_feasible = lanes_up_i && !lanes_held && (pick_short_q ? short_free_i : long_open)
                        && commit_room_i && !commit_reserved;
      end
      ActDeliverPlain, ActMergePlain, ActCommitPlain, ActFail: begin
        pick_feasible = plain_free_i && pick_plain_room;
      end
      ActCheck: pick_feasible = check_room_i;
      ActCtrCheck: pick_feasible = ctr_room_i;
      ActCommitCtr: pick_feasible = ctr_room_i && commit_room_i && !commit_reserved;
      default: pick_feasible = 1'b0;
    endcase
  end

  always_comb begin
    unique case (pick_kind_q)
      ActDeliverPlain, ActMergePlain: pick_plain_room = 1'b1;
      ActCommitPlain: pick_plain_room = commit_room_i && !commit_reserved;
      ActFail: pick_plain_room = err_room_i;
      default: pick_plain_room = 1'b0;
    endcase
  end

  assign act_go = pick_valid_q && pick_feasible;
  assign act = act_go ? pick_kind_q : ActNone;
  assign act_lane = act inside {ActDeliverLane, ActMergeLane, ActCommitLane};
  assign act_ctr_start = act inside {ActCtrCheck, ActCommitCtr};
  assign act_plain = act inside {ActDeliverPlain, ActMergePlain, ActCommitPlain, ActFail};
  assign park_read = act inside {ActDeliverLane, ActDeliverPlain, ActMergeLane, ActMergePlain,
                                 ActCheck, ActCtrCheck};
  assign commit_launch_o = act inside {ActCommitLane, ActCommitPlain, ActCommitCtr};

  // aes-128 lane steps take turns, because an aes-256 keystream or read issued
  // in every cycle would otherwise take every result cycle they could use.
  // the turn passes on when its step launches or is no longer due. a commit
  // holds the turn only while the commit queue has room. on a full queue it
  // leaves the turn for a queue claim, the turn passes to the next aes-128
  // step, and no other commit takes the turn until the claim ends. the claim
  // takes the turn back, ahead of the round robin, once the turn is free and
  // the queue has room. a commit's wait is counted only in cycles with room
  always_comb begin
    for (int unsigned i = 0; i < Num; i++) begin
      short_commit_lane[i] = short_lane_i[i] && (act_kind_i[i] == ActCommitLane);
    end
  end

  assign commit_held = short_owner_valid_q && short_commit_q && !commit_room_i;
  assign claim_take = commit_held && !short_release;
  assign claim_release = (act_go && pick_claim_owner_q) || !short_lane_i[claim_idx_q];
  assign claim_return = claim_valid_q && !claim_release && !short_owner_valid_q && commit_room_i;
  assign short_request = claim_valid_q ? (short_lane_i & ~short_commit_lane) : short_lane_i;

  ang_tracker_arb #(
      .Num(Num)
  ) u_short_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(short_request),
      .accept_i(!short_owner_valid_q && !claim_return),
      .grant_idx_o(next_short_owner),
      .grant_valid_o(short_grant_valid)
  );

  assign short_release = (act_go && pick_short_owner_q) || !short_lane_i[short_owner_q];

  always_comb begin
    if (claim_return) short_owner_d = claim_idx_q;
    else if (!short_owner_valid_q) short_owner_d = next_short_owner;
    else short_owner_d = short_owner_q;
  end

  assign claim_idx_d = claim_take ? short_owner_q : claim_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) short_owner_q <= '0;
    else short_owner_q <= short_owner_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_owner_valid_q <= 1'b0;
      short_commit_q <= 1'b0;
      short_wait_q <= '0;
      short_turn_q <= 1'b0;
    end else if (claim_return) begin
      short_owner_valid_q <= 1'b1;
      short_commit_q <= 1'b1;
      short_wait_q <= wait_step(claim_wait_q);
      short_turn_q <= claim_turn_q || (claim_wait_q >= ShortWaitWidth'(ShortWaitLimit - 1));
    end else if (!short_owner_valid_q || short_release || claim_take) begin
      short_owner_valid_q <= !short_owner_valid_q && short_grant_valid;
      short_commit_q <= !short_owner_valid_q && short_grant_valid
                        && short_commit_lane[next_short_owner];
      short_wait_q <= '0;
      short_turn_q <= 1'b0;
    end else begin
      short_wait_q <= wait_step(short_wait_q);
      if (short_wait_q >= ShortWaitWidth'(ShortWaitLimit - 1)) short_turn_q <= 1'b1;
    end
  end

  // queue claim
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) claim_idx_q <= '0;
    else claim_idx_q <= claim_idx_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_valid_q <= 1'b0;
      claim_wait_q  <= '0;
      claim_turn_q  <= 1'b0;
    end else if (claim_take) begin
      claim_valid_q <= 1'b1;
      claim_wait_q  <= short_wait_q;
      claim_turn_q  <= short_turn_q;
    end else if (claim_release || claim_return) begin
      claim_valid_q <= 1'b0;
      claim_wait_q  <= '0;
      claim_turn_q  <= 1'b0;
    end else if (claim_valid_q && commit_room_i) begin
      claim_wait_q <= wait_step(claim_wait_q);
      if (claim_wait_q >= ShortWaitWidth'(ShortWaitLimit - 1)) claim_turn_q <= 1'b1;
    end
  end

  // once the turn's or the claim's commit is at its limit, other commits leave
  // the last place in the queue to it
  assign short_turn = short_turn_q && !commit_held;
  assign commit_reserved = !commit_spare_i
                           && ((short_turn_q && short_commit_q && !pick_short_owner_q)
                               || (claim_valid_q && claim_turn_q && !pick_claim_owner_q));

  // the turn's step is chosen whenever it could launch, and the round robin
  // choice fills the other cycles
  assign short_pick = short_turn_q && act_request_i[short_owner_q]
                      && !(act_go && pick_short_owner_q);
  assign long_open = long_free_i && !short_turn;

  // keystreams launch on a path of their own, beside the step above, because
  // every counter-mode line needs one ahead of its check or commit. they take
  // the lanes when the step leaves them free, and a pick is held until it
  // launches. a pick held for KeystreamWaitLimit cycles turns away the step's
  // lane launches and the port's lane issue until it launches, because a
  // stream of xts commits would otherwise keep a counter-mode line waiting
  // for as long as the stream lasts
  logic [TrackerIdxWidth-1:0] next_keystream_idx;
  logic keystream_grant_valid, keystream_pick_valid_q, keystream_short, keystream_load;
  logic keystream_open;
  logic [KeystreamWaitWidth-1:0] keystream_wait_q;

  ang_tracker_arb #(
      .Num(Num)
  ) u_keystream_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(keystream_due_i),
      .accept_i(keystream_load),
      .grant_idx_o(next_keystream_idx),
      .grant_valid_o(keystream_grant_valid)
  );

  assign keystream_load  = !keystream_pick_valid_q || keystream_go;
  assign keystream_short = short_i[keystream_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keystream_pick_valid_q <= 1'b0;
      keystream_idx <= '0;
    end else if (keystream_load) begin
      keystream_pick_valid_q <= keystream_grant_valid
                                && !(keystream_go
                                     && next_keystream_idx == keystream_idx);
      keystream_idx <= next_keystream_idx;
    end
  end

  // age of the held pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keystream_wait_q  <= '0;
      keystream_first_q <= 1'b0;
    end else if (keystream_load) begin
      keystream_wait_q  <= '0;
      keystream_first_q <= 1'b0;
    end else if (lanes_up_i) begin
      if (keystream_wait_q != '1) keystream_wait_q <= keystream_wait_q + 1'b1;
      if (keystream_wait_q >= KeystreamWaitWidth'(KeystreamWaitLimit - 1)) begin
        keystream_first_q <= 1'b1;
      end
    end
  end

  // the lane issue selects its key by keystream_open, which does not wait for
  // the step's launch checks
  assign keystream_open = keystream_pick_valid_q && lanes_up_i
                          && (keystream_short ? short_free_i
                                                : (long_free_i && (!short_turn || keystream_first_q)));
  assign keystream_go = keystream_open && !act_lane;

  // a completion that takes no lane (a finished counter-mode line, or a plain
  // delivery, merge, commit or failure) enters slot 0 of the timeline only
  // when slot 1 is empty, which lane issues in every cycle never leave. one
  // that has waited CompletionWaitLimit cycles holds the step's and the port's
  // lane issues off, the aes-128 turn's step included, until the aes-128
  // result place is free, so that this place comes down the timeline empty.
  // keystreams take no place and still issue. the gap goes to the kind that
  // did not have the last one when both wait. no other gap is made while one
  // travels, nor for one more travel time after a gap that carried a plain
  // step, so the turn's step loses at most one cycle in that time
  logic [CompletionWaitWidth-1:0] ctr_wait_q, plain_wait_q;
  logic [GapTravelWidth-1:0] gap_travel_q;
  logic ctr_first_q, plain_first_q, gap_plain_q, plain_last_q;
  logic completion_hold, gap_made, gap_plain;

  // oldest finished counter-mode line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_wait_q  <= '0;
      ctr_first_q <= 1'b0;
    end else if (!ctr_want_i || ctr_insert_i) begin
      ctr_wait_q  <= '0;
      ctr_first_q <= 1'b0;
    end else begin
      if (ctr_wait_q != '1) ctr_wait_q <= ctr_wait_q + 1'b1;
      if (ctr_wait_q >= CompletionWaitWidth'(CompletionWaitLimit - 1)) ctr_first_q <= 1'b1;
    end
  end

  // plain steps take a turn of their own, round robin over the trackers that
  // have one due with its queue room. a plain commit is never the commit of
  // the aes-128 turn or the claim, so it is held back while theirs is reserved
  logic [Num-1:0] plain_ready;
  logic [TrackerIdxWidth-1:0] next_plain_owner;
  logic plain_grant_valid, plain_owner_valid_q, plain_release, commit_kept;

  assign commit_kept = !commit_spare_i
                       && ((short_turn_q && short_commit_q) || (claim_valid_q && claim_turn_q));

  always_comb begin
    for (int unsigned i = 0; i < Num; i++) begin
      unique case (act_kind_i[i])
        ActDeliverPlain, ActMergePlain: plain_ready[i] = 1'b1;
        ActCommitPlain: plain_ready[i] = commit_room_i && !commit_kept;
        ActFail: plain_ready[i] = err_room_i;
        default: plain_ready[i] = 1'b0;
      endcase
    end
  end

  ang_tracker_arb #(
      .Num(Num)
  ) u_plain_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(plain_ready),
      .accept_i(!plain_owner_valid_q),
      .grant_idx_o(next_plain_owner),
      .grant_valid_o(plain_grant_valid)
  );

  assign plain_release = (act_go && pick_plain_owner_q) || !plain_ready[plain_owner_q];
  assign plain_owner_d = plain_owner_valid_q ? plain_owner_q : next_plain_owner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) plain_owner_q <= '0;
    else plain_owner_q <= plain_owner_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plain_owner_valid_q <= 1'b0;
      plain_wait_q <= '0;
      plain_first_q <= 1'b0;
    end else if (!plain_owner_valid_q || plain_release) begin
      plain_owner_valid_q <= !plain_owner_valid_q && plain_grant_valid;
      plain_wait_q <= '0;
      plain_first_q <= 1'b0;
    end else begin
      if (plain_wait_q != '1) plain_wait_q <= plain_wait_q + 1'b1;
      if (plain_wait_q >= CompletionWaitWidth'(CompletionWaitLimit - 1)) plain_first_q <= 1'b1;
    end
  end

  // completion gap
  assign completion_hold = (ctr_first_q || plain_first_q) && (gap_travel_q == '0);
  assign gap_made = completion_hold && short_place_free_i;
  assign gap_plain = plain_first_q && (!ctr_first_q || !plain_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_travel_q <= '0;
      gap_plain_q  <= 1'b0;
      plain_last_q <= 1'b0;
    end else if (gap_made) begin
      gap_travel_q <= GapTravelWidth'(GapTravel);
      gap_plain_q  <= gap_plain;
      plain_last_q <= gap_plain;
    end else if (gap_plain_q && gap_travel_q == GapTravelWidth'(1)) begin
      gap_travel_q <= GapTravelWidth'(GapTravel);
      gap_plain_q  <= 1'b0;
    end else if (gap_travel_q != '0) begin
      gap_travel_q <= gap_travel_q - 1'b1;
    end
  end

  // the plain turn's step is chosen in the cycle before its gap reaches slot
  // 1, ahead of the aes-128 turn. the counter-mode lines leave the gap to
  // plain completions whether or not the turn's step still launches, because
  // every step request hangs on it and must not wait for the launch checks
  assign plain_pick = gap_plain_q && (gap_travel_q == GapTravelWidth'(2)) && plain_owner_valid_q
                      && plain_ready[plain_owner_q] && !(act_go && pick_plain_owner_q);
  assign plain_gap = gap_plain_q && (gap_travel_q == GapTravelWidth'(1));
  assign plain_turn = plain_gap && pick_valid_q && pick_plain_room;

  assign lanes_held = keystream_first_q || completion_hold;

  assign act_go_o = act_go;
  assign act_idx_o = act_idx;
  assign act_select_o = act_select_q;
  assign act_o = act;
  assign act_short_o = pick_short_q;
  assign act_lane_o = act_lane;
  assign act_plain_o = act_plain;
  assign act_ctr_start_o = act_ctr_start;
  assign park_read_o = park_read;
  assign keystream_go_o = keystream_go;
  assign keystream_open_o = keystream_open;
  assign keystream_idx_o = keystream_idx;
  assign keystream_short_o = keystream_short;
  assign lanes_held_o = lanes_held;
  assign long_open_o = long_open;
  assign plain_gap_o = plain_gap;

  `ANG_ASSERT(ops_launch_still_due, act_go |-> act_kind_i[act_idx] == pick_kind_q)
  `ANG_ASSERT(ops_launch_select, act_select_q == (Num'(1) << act_idx))
  `ANG_ASSERT(ops_launch_short_owner, pick_short_owner_q == (act_idx == short_owner_q))
  `ANG_ASSERT(ops_launch_claim_owner, pick_claim_owner_q == (act_idx == claim_idx_q))
  `ANG_ASSERT(ops_launch_plain_owner, pick_plain_owner_q == (act_idx == plain_owner_q))
  `ANG_ASSERT(ops_keystream_still_due, keystream_go |-> keystream_due_i[keystream_idx])
  `ANG_ASSERT(ops_keystream_pick_due, keystream_pick_valid_q |-> keystream_due_i[keystream_idx])
  `ANG_ASSERT(ops_keystream_first, keystream_first_q |-> !act_lane && !port_lane_i)
  `ANG_ASSERT(ops_completion_hold, completion_hold |-> !act_lane && !port_lane_i)
  `ANG_ASSERT(ops_completion_wait_bound, ctr_wait_q <= CompletionWaitWidth'(CompletionWaitMax))
  `ANG_ASSERT(ops_plain_wait_bound, plain_wait_q <= CompletionWaitWidth'(CompletionWaitMax))
  `ANG_ASSERT(ops_plain_turn_launch, plain_turn |-> act_go && act_plain)
  `ANG_ASSERT(ops_keystream_wait_bound, keystream_wait_q <= KeystreamWaitWidth'(KeystreamWaitMax))
  `ANG_ASSERT(
      ops_short_wait_bound,
      short_owner_valid_q && !short_commit_q |-> short_wait_q <= ShortWaitWidth'(ShortWaitMax))
  `ANG_ASSERT(ops_commit_wait_bound, short_wait_q <= ShortWaitWidth'(CommitWaitMax))
  `ANG_ASSERT(ops_claim_wait_bound, claim_wait_q <= ShortWaitWidth'(CommitWaitMax))
  `ANG_ASSERT(
      ops_claim_kind,
      claim_valid_q && short_lane_i[claim_idx_q] |-> act_kind_i[claim_idx_q] == ActCommitLane)
  `ANG_ASSERT(ops_claim_apart, claim_valid_q && short_owner_valid_q |-> !short_commit_q)
  `ANG_ASSERT(
      ops_short_turn,
      short_turn |-> !(act_lane && !pick_short_q) && !(port_lane_i && !port_short_i) && !(keystream_go && !keystream_short && !keystream_first_q))
  `ANG_ASSERT(ops_short_owner_due, short_turn_q |-> short_owner_valid_q)
  `ANG_ASSERT(
      ops_short_commit_kind,
      short_owner_valid_q && short_lane_i[short_owner_q] |-> short_commit_q == (act_kind_i[short_owner_q] == ActCommitLane))
  `ANG_ASSERT(
      ops_commit_turn_reserved,
      short_turn_q && short_commit_q && commit_launch_o && (act_idx != short_owner_q) |-> commit_spare_i)
  `ANG_ASSERT(
      ops_commit_turn_room,
      short_turn_q && short_commit_q && commit_room_i && !(commit_launch_o && act_idx == short_owner_q) |=> commit_room_i)
  `ANG_ASSERT(
      ops_claim_reserved,
      claim_valid_q && claim_turn_q && commit_launch_o && (act_idx != claim_idx_q) |-> commit_spare_i)
  `ANG_ASSERT(
      ops_claim_room,
      claim_valid_q && claim_turn_q && commit_room_i && !(commit_launch_o && act_idx == claim_idx_q) |=> commit_room_i)

endmodule
