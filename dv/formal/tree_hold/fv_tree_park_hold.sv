module fv_tree_park_hold
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              take_i,
    input pipe_op_t                                          take_op_i,
    input park_update_t                                      update_i,
    input logic         [NumWalkSlots-1:0]                   walk_active_i,
    input logic         [NumWalkSlots-1:0]                   walk_done_i,
    input err_type_e    [NumWalkSlots-1:0]                   walk_fault_i,
    input logic         [    NumMshrs-1:0]                   mshr_valid_i,
    input logic         [    NumMshrs-1:0]                   mshr_walk_owned_i,
    input logic         [NumWalkSlots-1:0][PageRelWidth-1:0] walk_page_i,
    input logic                                              fill_done_i,
    input logic         [MshrIdxWidth-1:0]                   fill_done_idx_i,
    input err_type_e                                         fill_fault_i,
    input logic                                              ctx_free_i,
    input logic                                              any_i,
    input logic                                              mshr_avail_i,
    input logic         [  MshrIdxWidth:0]                   mshr_free_count_i,
    input logic         [NumWalkSlots-1:0]                   walk_hold_i,
    input logic         [    NumMshrs-1:0]                   mshr_hold_i,
    input logic                                              replay_ready_i,
    input logic         [ParkIdxWidth-1:0]                   watch_i
);

  logic free;
  logic [ParkIdxWidth-1:0] free_idx;
  logic [NumWalkSlots-1:0] walk_blocked;
  logic [NumMshrs-1:0] mshr_blocked;
  logic replay_valid;
  pipe_op_t replay;
  logic busy;
  logic fill_open;
  logic [ParkIdxWidth-1:0] reserve_park;
  turns_t turns;

  ang_tree_park u_park (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_o         (free),
      .free_idx_o     (free_idx),
      .take_i         (take_i),
      .take_op_i      (take_op_i),
      .update_i       (update_i),
      .walk_active_i  (walk_active_i),
      .walk_done_i    (walk_done_i),
      .walk_fault_i   (walk_fault_i),
      .mshr_valid_i   (mshr_valid_i),
      .mshr_walk_owned_i(mshr_walk_owned_i),
      .walk_page_i    (walk_page_i),
      .fill_done_i    (fill_done_i),
      .fill_done_idx_i(fill_done_idx_i),
      .fill_fault_i   (fill_fault_i),
      .ctx_free_i     (ctx_free_i),
      .any_i          (any_i),
      .mshr_avail_i   (mshr_avail_i),
      .mshr_free_count_i(mshr_free_count_i),
      .fill_open_o    (fill_open),
      .reserve_park_o (reserve_park),
      .turns_o        (turns),
      .walk_hold_i    (walk_hold_i),
      .mshr_hold_i    (mshr_hold_i),
      .walk_blocked_o (walk_blocked),
      .mshr_blocked_o (mshr_blocked),
      .hold_waits_o   (),
      .replay_valid_o (replay_valid),
      .replay_ready_i (replay_ready_i),
      .replay_o       (replay),
      .busy_o         (busy)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // wake-ups as the unit contract states them. A walk or fill that starts in
  // the cycle an operation parks is not yet seen as active
  function automatic logic woken(input wait_e kind, input logic [MshrIdxWidth-1:0] id,
                                 input logic fresh);
    logic [WalkIdxWidth-1:0] walk;
    walk = id[WalkIdxWidth-1:0];
    unique case (kind)
      WaitWalk: return walk_done_i[walk] || (!fresh && !walk_active_i[walk]);
      WaitMshr: return (fill_done_i && fill_done_idx_i == id) || (!fresh && !mshr_valid_i[id]);
      WaitContext: return ctx_free_i;
      default: return any_i;
    endcase
  endfunction

  // every entry: held, in the pipeline (taken or replayed, until its update)
  logic [ParkDepth-1:0] held_q, flight_q;
  logic replay_take;
  assign replay_take = replay_valid && replay_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      flight_q <= '0;
    end else begin
      for (int i = 0; i < ParkDepth; i++) begin
        if (replay_take && replay.park == ParkIdxWidth'(i)) flight_q[i] <= 1'b1;
        if (update_i.valid && update_i.park == ParkIdxWidth'(i)) begin
          flight_q[i] <= 1'b0;
          if (update_i.done) held_q[i] <= 1'b0;
        end
        if (take_i && free_idx == ParkIdxWidth'(i)) begin
          held_q[i]   <= 1'b1;
          flight_q[i] <= 1'b1;
        end
      end
    end
  end

  // the pipeline takes a free entry, and sends one update for each operation
  // in flight, parking it only on a wait that it names
  always_comb begin
    if (rst_ni) begin
      if (take_i) assume (free);
      if (update_i.valid) begin
        assume (held_q[update_i.park] && flight_q[update_i.park]);
        assume (!(take_i && free_idx == update_i.park));
        if (!update_i.done) assume (update_i.wait_kind != WaitNone);
        if (update_i.keep_hold) assume (!update_i.done && update_i.wait_kind == WaitAny);
        if (update_i.want_mshr) assume (!update_i.done && update_i.wait_kind == WaitAny);
        if (update_i.want_walk) assume (!update_i.done && update_i.wait_kind == WaitAny);
        if (update_i.want_ctx) assume (!update_i.done && update_i.wait_kind == WaitContext);
      end
    end
  end

  // the watched entry: what it waits for, and the line held for it
  logic [ParkIdxWidth-1:0] watch_q;
  logic waiting_q, walk_mark_q, mshr_mark_q;
  wait_e wait_kind_q;
  logic [MshrIdxWidth-1:0] wait_id_q;
  logic [WalkIdxWidth-1:0] walk_mark_id_q;
  logic [MshrIdxWidth-1:0] mshr_mark_id_q;
  logic watch_update, watch_take, wake_now, wake_fresh;
  logic want_q, need_q, owner, owner_q, owner_end_q, grant_other;
  logic want_walk_q, want_ctx_q, walk_owner, ctx_owner;
  logic [ParkIdxWidth:0] walk_passed_q, ctx_passed_q;
  assign walk_owner = u_park.walk_turn && (u_park.walk_owner == watch_q);
  assign ctx_owner = u_park.ctx_turn && (u_park.ctx_owner == watch_q);
  logic [ParkIdxWidth:0] passed_q;

  // the reservation is read from the unit; its owner is also woken by a free mshr
  assign owner = u_park.reserve_valid_q && (u_park.reserve_idx_q == watch_q);
  assign grant_other = !u_park.reserve_valid_q && u_park.reserve_take
      && (u_park.reserve_grant_idx != watch_q);

  assign watch_update = update_i.valid && update_i.park == watch_i;
  assign watch_take = take_i && free_idx == watch_i;
  assign wake_now = waiting_q && (woken(wait_kind_q, wait_id_q, 1'b0)
      || (owner && (wait_kind_q == WaitAny) && need_q && mshr_avail_i)
      || (u_park.walk_owner_wake && (u_park.walk_owner == watch_q)));
  assign wake_fresh = watch_update && !update_i.done && woken(
      update_i.wait_kind, update_i.wait_id, update_i.fresh
  );

  always_ff @(posedge clk_i) watch_q <= watch_i;
  always_comb if (!initial_q) assume (watch_i == watch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      walk_mark_q <= 1'b0;
      mshr_mark_q <= 1'b0;
      wait_kind_q <= WaitNone;
      wait_id_q <= '0;
      walk_mark_id_q <= '0;
      mshr_mark_id_q <= '0;
      want_q <= 1'b0;
      need_q <= 1'b0;
      owner_q <= 1'b0;
      owner_end_q <= 1'b0;
      passed_q <= '0;
      want_walk_q <= 1'b0;
      want_ctx_q <= 1'b0;
      walk_passed_q <= '0;
      ctx_passed_q <= '0;
    end else begin
      owner_q <= owner;
      owner_end_q <= watch_update && (update_i.done || (update_i.wait_kind == WaitMshr));
      if (walk_owner || !want_walk_q) walk_passed_q <= '0;
      else if (u_park.u_walk_turn.take && (u_park.u_walk_turn.grant_idx != watch_q)) begin
        walk_passed_q <= walk_passed_q + 1'b1;
      end
      if (ctx_owner || !want_ctx_q) ctx_passed_q <= '0;
      else if (u_park.u_ctx_turn.take && (u_park.u_ctx_turn.grant_idx != watch_q)) begin
        ctx_passed_q <= ctx_passed_q + 1'b1;
      end
      if (watch_update) begin
        want_walk_q <= update_i.want_walk;
        want_ctx_q  <= !update_i.done && (update_i.want_ctx || want_ctx_q);
      end
      if (watch_take) begin
        want_walk_q <= 1'b0;
        want_ctx_q  <= 1'b0;
      end
      if (owner || !want_q) passed_q <= '0;
      else if (grant_other) passed_q <= passed_q + 1'b1;
      // an ask survives replays that do not finish or wait on a fill
      if (watch_update) begin
        want_q <= !update_i.done && (update_i.want_mshr || (want_q && update_i.wait_kind != WaitMshr));
        need_q <= update_i.want_mshr;
      end
      if (watch_take) begin
        want_q <= 1'b0;
        need_q <= 1'b0;
      end
      if (wake_now) begin
        waiting_q <= 1'b0;
        if (wait_kind_q == WaitWalk && walk_hold_i[wait_id_q[WalkIdxWidth-1:0]]) begin
          walk_mark_q <= 1'b1;
          walk_mark_id_q <= wait_id_q[WalkIdxWidth-1:0];
        end
        if (wait_kind_q == WaitMshr && mshr_hold_i[wait_id_q]) begin
          mshr_mark_q <= 1'b1;
          mshr_mark_id_q <= wait_id_q;
        end
      end
      if (watch_update) begin
        // a read that keeps its walk's hold keeps the mark
        walk_mark_q <= walk_mark_q && update_i.keep_hold
            && ((mshr_valid_i & mshr_walk_owned_i) != '1);
        mshr_mark_q <= 1'b0;
        waiting_q   <= !update_i.done && !wake_fresh;
        wait_kind_q <= update_i.wait_kind;
        wait_id_q   <= update_i.wait_id;
        if (wake_fresh && update_i.wait_kind == WaitWalk
            && walk_hold_i[update_i.wait_id[WalkIdxWidth-1:0]]) begin
          walk_mark_q <= 1'b1;
          walk_mark_id_q <= update_i.wait_id[WalkIdxWidth-1:0];
        end
        if (wake_fresh && update_i.wait_kind == WaitMshr && mshr_hold_i[update_i.wait_id]) begin
          mshr_mark_q <= 1'b1;
          mshr_mark_id_q <= update_i.wait_id;
        end
      end
      if (watch_take) begin
        waiting_q   <= 1'b0;
        walk_mark_q <= 1'b0;
        mshr_mark_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      // a walk or fill that held the line when it woke the operation stays
      // blocked until the operation's replay has come back
      if (walk_mark_q) assert (walk_blocked[walk_mark_id_q]);
      if (mshr_mark_q) assert (mshr_blocked[mshr_mark_id_q]);

      // an mshr that an operation waits for is not given out again either
      if (waiting_q && wait_kind_q == WaitMshr) assert (mshr_blocked[wait_id_q]);

      // the replay says which lines it will find held
      if (replay_valid && replay.park == watch_q) begin
        assert (replay.hold_mac == mshr_mark_q);
        if (replay.hold_tree) assert (walk_mark_q);
      end

      // nothing is blocked once no operation is parked
      if (held_q == '0) assert (walk_blocked == '0 && mshr_blocked == '0);

      // state that makes the proof inductive
      assert (u_park.valid_q == held_q);
      if (held_q[watch_q]) begin
        assert (u_park.walk_mark_q[watch_q] == walk_mark_q);
        assert (u_park.mac_mark_q[watch_q] == mshr_mark_q);
        assert ((u_park.wait_q[watch_q] != WaitNone) == waiting_q);
      end

      // the mshr reservation: its owner is a parked read that asked for it,
      // keeps it until its own update, and a read that asks is granted it
      // after at most ParkDepth - 1 grants to others
      if (owner) assert (held_q[watch_q] && want_q);
      if (owner_q && !owner_end_q) assert (owner);
      assert (passed_q <= (ParkIdxWidth + 1)'(ParkDepth - 1));
      assert (fill_open == (!u_park.reserve_valid_q || mshr_free_count_i >= 2));
      if (u_park.reserve_valid_q) assert (reserve_park == u_park.reserve_idx_q);
      if (held_q[watch_q]) begin
        assert (u_park.want_mshr_q[watch_q] == want_q);
        assert (u_park.need_mshr_q[watch_q] == need_q);
      end
      if (u_park.reserve_valid_q) assert (held_q[u_park.reserve_idx_q]);

      // the walk-slot and context turns follow the same rule
      if (walk_owner) assert (held_q[watch_q] && want_walk_q);
      if (ctx_owner) assert (held_q[watch_q] && want_ctx_q);
      assert (walk_passed_q <= (ParkIdxWidth + 1)'(ParkDepth - 1));
      assert (ctx_passed_q <= (ParkIdxWidth + 1)'(ParkDepth - 1));
      if (held_q[watch_q]) begin
        assert (u_park.want_walk_q[watch_q] == want_walk_q);
        assert (u_park.want_ctx_q[watch_q] == want_ctx_q);
      end
      if (u_park.walk_turn) assert (held_q[u_park.walk_owner]);
      if (u_park.ctx_turn) assert (held_q[u_park.ctx_owner]);
      assert (turns.walk_open == (!u_park.walk_turn || u_park.walk_idle_count >= 2));

      cover (walk_mark_q && replay_valid && replay.park == watch_q && replay.hold_tree);
      cover (owner && wake_now && wait_kind_q == WaitAny && !any_i);
      cover (passed_q == (ParkIdxWidth + 1)'(2));
      cover (walk_passed_q == (ParkIdxWidth + 1)'(2));
      cover (walk_owner && wake_now && !any_i);
      cover (mshr_mark_q && watch_update && update_i.done);
    end
  end

endmodule
