`include "ang_assert.svh"

module ang_tree_park
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  output logic                        free_o,
  output logic     [ParkIdxWidth-1:0] free_idx_o,
  input  logic                        take_i,
  // a new operation keeps its user fields only
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_op_t                    take_op_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input park_update_t update_i,

  input logic      [NumWalkSlots-1:0]                   walk_active_i,
  input logic      [NumWalkSlots-1:0]                   walk_done_i,
  input err_type_e [NumWalkSlots-1:0]                   walk_fault_i,
  input logic      [    NumMshrs-1:0]                   mshr_valid_i,
  input logic      [    NumMshrs-1:0]                   mshr_walk_owned_i,
  input logic      [NumWalkSlots-1:0][PageRelWidth-1:0] walk_page_i,
  input logic                                           fill_done_i,
  input logic      [MshrIdxWidth-1:0]                   fill_done_idx_i,
  input err_type_e                                      fill_fault_i,
  input logic                                           ctx_free_i,
  input logic                                           any_i,

  // the mshr kept for one read that found none for its mac-line fill
  input  logic                    mshr_avail_i,
  input  logic [  MshrIdxWidth:0] mshr_free_count_i,
  output logic                    fill_open_o,
  output logic [ParkIdxWidth-1:0] reserve_park_o,
  output turns_t                  turns_o,

  // lines held for woken operations until they replay
  input  logic [NumWalkSlots-1:0] walk_hold_i,
  input  logic [    NumMshrs-1:0] mshr_hold_i,
  output logic [NumWalkSlots-1:0] walk_blocked_o,
  output logic [    NumMshrs-1:0] mshr_blocked_o,
  output logic                    hold_waits_o,

  output logic     replay_valid_o,
  input  logic     replay_ready_i,
  output pipe_op_t replay_o,

  output logic busy_o
);

  // the part of an operation that never changes while it is parked
  typedef struct packed {
    ctr_op_e ctr_op;
    logic [TrackerTagWidth-1:0] tag;
    sweep_key_t key;
    logic [PageRelWidth-1:0] page;
    logic [LinesPerPageWidth-1:0] line;
  } stored_t;

  localparam int unsigned StoredWidth = $bits(stored_t);

  logic [ParkDepth-1:0] valid_q, ready_q, retry_q, second_q;
  wait_e [ParkDepth-1:0] wait_q;
  logic [ParkDepth-1:0][MshrIdxWidth-1:0] wait_id_q;
  err_type_e [ParkDepth-1:0] fault_q;
  logic [ParkDepth-1:0] walk_mark_q, mac_mark_q;
  logic [ParkDepth-1:0][ WalkIdxWidth-1:0] walk_mark_id_q;
  logic [ParkDepth-1:0][ MshrIdxWidth-1:0] mac_mark_id_q;
  logic [ParkDepth-1:0][ParkMissWidth-1:0] miss_q;
  logic walks_own_mshrs;
  logic [ParkDepth-1:0] want_mshr_q, need_mshr_q;
  logic reserve_valid_q;
  logic [ParkIdxWidth-1:0] reserve_idx_q;
  logic reserve_grant_valid, reserve_take, reserve_end, owner_wake;
  logic [ParkIdxWidth-1:0] reserve_grant_idx;
  logic [ParkDepth-1:0] reserve_grant;
  logic [ParkDepth-1:0] want_walk_q, want_ctx_q;
  logic walk_turn, ctx_turn, walk_owner_wake;
  logic [ParkIdxWidth-1:0] walk_owner, ctx_owner;

  // lowest free entry
  always_comb begin
    free_idx_o = '0;
    for (int i = ParkDepth - 1; i >= 0; i--) begin
      if (!valid_q[i]) free_idx_o = ParkIdxWidth'(i);
    end
  end
  assign free_o = (valid_q != '1);

  // replay selection, round robin over the ready entries
  logic [ParkDepth-1:0] select_grant;
  logic [ParkIdxWidth-1:0] select_idx;
  logic select_valid, select;
  logic unused_grant;
  assign unused_grant = ^{select_grant, reserve_grant};
  logic out_valid_q;
  logic [ParkIdxWidth-1:0] out_idx_q;
  logic out_retry_q, out_second_q, out_hold_tree_q, out_hold_mac_q;
  logic [WalkIdxWidth-1:0] out_hold_walk_q;
  err_type_e out_fault_q;
  stored_t out_stored;

  assign select = select_valid && (!out_valid_q || replay_ready_i);

  ang_rr_arb #(
    .Num(ParkDepth)
  ) u_select (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(ready_q),
    .accept_i(select),
    .grant_o(select_grant),
    .grant_idx_o(select_idx),
    .grant_valid_o(select_valid)
  );

  ang_ram_1r1w #(
    .Depth(ParkDepth),
    .Width(StoredWidth)
  ) u_ops (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .read_en_i(select),
    .read_addr_i(select_idx),
    .read_data_o(out_stored),
    .write_en_i(take_i),
    .write_addr_i(free_idx_o),
    .write_data_i({take_op_i.ctr_op, take_op_i.tag, take_op_i.key, take_op_i.page, take_op_i.line}),
    .write_mask_i('1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_idx_q <= '0;
      out_retry_q <= 1'b0;
      out_second_q <= 1'b0;
      out_hold_tree_q <= 1'b0;
      out_hold_mac_q <= 1'b0;
      out_hold_walk_q <= '0;
      out_fault_q <= ErrNone;
    end else if (!out_valid_q || replay_ready_i) begin
      out_valid_q <= select_valid;
      out_idx_q <= select_idx;
      out_retry_q <= retry_q[select_idx];
      out_second_q <= second_q[select_idx];
      out_hold_tree_q <= walk_mark_q[select_idx];
      out_hold_mac_q <= mac_mark_q[select_idx];
      out_hold_walk_q <= walk_mark_id_q[select_idx];
      out_fault_q <= fault_q[select_idx];
    end
  end

  always_comb begin
    replay_o = '0;
    replay_o.kind = PipeUser;
    replay_o.ctr_op = out_stored.ctr_op;
    replay_o.retry = out_retry_q;
    replay_o.second = out_second_q;
    // the walk slot keeps its page until its marked operations replay; a walk
    // of a first initialization also wakes the other pages of its group
    replay_o.hold_tree = out_hold_tree_q && (walk_page_i[out_hold_walk_q] == out_stored.page);
    replay_o.hold_mac = out_hold_mac_q;
    replay_o.tag = out_stored.tag;
    replay_o.key = out_stored.key;
    replay_o.park = out_idx_q;
    replay_o.fault = out_fault_q;
    replay_o.page = out_stored.page;
    replay_o.line = out_stored.line;
    replay_o.tree_id = path_id(out_stored.page, '0);
    replay_o.mac_id = MacIdWidth'({out_stored.page, out_stored.line} >> MacGroupShift);
  end
  assign replay_valid_o = out_valid_q;

  // wake-ups, including the ones that land in the cycle an operation parks; a
  // walk or fill started by that operation shows as active only a cycle later
  function automatic logic woken(input wait_e kind, input logic [MshrIdxWidth-1:0] id,
                                 input logic fresh);
    logic wake;
    wake = any_i;
    unique case (kind)
      WaitWalk: begin
        wake = walk_done_i[id[WalkIdxWidth-1:0]] || (!fresh && !walk_active_i[id[WalkIdxWidth-1:0]]);
      end
      WaitMshr: wake = (fill_done_i && (fill_done_idx_i == id)) || (!fresh && !mshr_valid_i[id]);
      WaitContext: wake = ctx_free_i;
      default: begin
      end
    endcase
    return wake;
  endfunction

  // a wake from a walk or fill that holds the line for this operation
  logic update_held;
  assign update_held = ((update_i.wait_kind == WaitWalk)
      && walk_hold_i[update_i.wait_id[WalkIdxWidth-1:0]])
      || ((update_i.wait_kind == WaitMshr) && mshr_hold_i[update_i.wait_id]);

  function automatic err_type_e wake_fault(input wait_e kind, input logic [MshrIdxWidth-1:0] id);
    err_type_e fault;
    fault = ErrNone;
    if ((kind == WaitWalk) && walk_done_i[id[WalkIdxWidth-1:0]]) begin
      fault = walk_fault_i[id[WalkIdxWidth-1:0]];
    end
    if ((kind == WaitMshr) && fill_done_i && (fill_done_idx_i == id)) fault = fill_fault_i;
    return fault;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
      retry_q <= '0;
      second_q <= '0;
      wait_q <= '0;
      wait_id_q <= '0;
      fault_q <= '0;
      walk_mark_q <= '0;
      walk_mark_id_q <= '0;
      mac_mark_q <= '0;
      mac_mark_id_q <= '0;
      miss_q <= '0;
      want_mshr_q <= '0;
      need_mshr_q <= '0;
      want_walk_q <= '0;
      want_ctx_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ParkDepth; i++) begin
        if (ready_q[i] && select && (select_idx == ParkIdxWidth'(i))) ready_q[i] <= 1'b0;
        if ((wait_q[i] != WaitNone) && (woken(wait_q[i], wait_id_q[i], 1'b0)
            || (owner_wake && (reserve_idx_q == ParkIdxWidth'(i)))
            || (walk_owner_wake && (walk_owner == ParkIdxWidth'(i))))) begin
          ready_q[i] <= 1'b1;
          wait_q[i]  <= WaitNone;
          if (wake_fault(wait_q[i], wait_id_q[i]) != ErrNone) begin
            fault_q[i] <= wake_fault(wait_q[i], wait_id_q[i]);
          end
          if ((wait_q[i] == WaitWalk) && walk_hold_i[wait_id_q[i][WalkIdxWidth-1:0]]) begin
            walk_mark_q[i] <= 1'b1;
            walk_mark_id_q[i] <= wait_id_q[i][WalkIdxWidth-1:0];
          end
          if ((wait_q[i] == WaitMshr) && mshr_hold_i[wait_id_q[i]]) begin
            mac_mark_q[i] <= 1'b1;
            mac_mark_id_q[i] <= wait_id_q[i];
          end
        end
        if (update_i.valid && (update_i.park == ParkIdxWidth'(i))) begin
          walk_mark_q[i] <= walk_mark_q[i] && update_i.keep_hold && !walks_own_mshrs;
          mac_mark_q[i] <= 1'b0;
          miss_q[i] <= '0;
          if (!update_i.done && (update_i.wait_kind inside {WaitWalk, WaitMshr})) begin
            miss_q[i] <= (miss_q[i] == '1) ? miss_q[i] : miss_q[i] + 1'b1;
          end
          if (update_i.done) begin
            valid_q[i] <= 1'b0;
            wait_q[i]  <= WaitNone;
          end else if (woken(update_i.wait_kind, update_i.wait_id, update_i.fresh)) begin
            ready_q[i] <= 1'b1;
            wait_q[i]  <= WaitNone;
            fault_q[i] <= wake_fault(update_i.wait_kind, update_i.wait_id);
            if (update_held && (update_i.wait_kind == WaitWalk)) begin
              walk_mark_q[i] <= 1'b1;
              walk_mark_id_q[i] <= update_i.wait_id[WalkIdxWidth-1:0];
            end
            if (update_held && (update_i.wait_kind == WaitMshr)) begin
              mac_mark_q[i] <= 1'b1;
              mac_mark_id_q[i] <= update_i.wait_id;
            end
          end else begin
            wait_q[i] <= update_i.wait_kind;
            wait_id_q[i] <= update_i.wait_id;
          end
          if (update_i.clear_retry) retry_q[i] <= 1'b0;
          if (update_i.set_second) second_q[i] <= 1'b1;
          // An ask for the mshr reservation or the context turn is kept
          // across replays that park for anything else, such as a walk of a
          // counter block evicted meanwhile, so that the owner does not lose
          // its turn to a miss and others do not restart their count.
          want_mshr_q[i] <= !update_i.done && (update_i.want_mshr
              || (want_mshr_q[i] && (update_i.wait_kind != WaitMshr)));
          need_mshr_q[i] <= update_i.want_mshr && !update_i.done;
          want_walk_q[i] <= update_i.want_walk && !update_i.done;
          want_ctx_q[i] <= !update_i.done && (update_i.want_ctx || want_ctx_q[i]);
        end
        if (take_i && (free_idx_o == ParkIdxWidth'(i))) begin
          valid_q[i] <= 1'b1;
          ready_q[i] <= 1'b0;
          wait_q[i] <= WaitNone;
          fault_q[i] <= ErrNone;
          retry_q[i] <= take_op_i.retry;
          second_q[i] <= 1'b0;
          walk_mark_q[i] <= 1'b0;
          mac_mark_q[i] <= 1'b0;
          miss_q[i] <= '0;
          want_mshr_q[i] <= 1'b0;
          need_mshr_q[i] <= 1'b0;
          want_walk_q[i] <= 1'b0;
          want_ctx_q[i] <= 1'b0;
        end
      end
    end
  end

  // mshr reservation. Reads that found no mshr for their mac-line fill take
  // turns at one reservation. Its owner is woken as soon as an mshr is free,
  // and until its replay every other fill and walk leaves one mshr free, so
  // the owner takes the next mshr that frees.
  ang_rr_arb #(
    .Num(ParkDepth)
  ) u_reserve (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(want_mshr_q & valid_q),
    .accept_i(reserve_take),
    .grant_o(reserve_grant),
    .grant_idx_o(reserve_grant_idx),
    .grant_valid_o(reserve_grant_valid)
  );

  assign reserve_end = reserve_valid_q && update_i.valid && (update_i.park == reserve_idx_q)
      && (update_i.done || (update_i.wait_kind == WaitMshr));
  assign reserve_take = reserve_grant_valid && !reserve_valid_q
      && !(update_i.valid && (update_i.park == reserve_grant_idx));
  assign owner_wake = reserve_valid_q && mshr_avail_i && (wait_q[reserve_idx_q] == WaitAny)
      && need_mshr_q[reserve_idx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_valid_q <= 1'b0;
      reserve_idx_q   <= '0;
    end else if (reserve_end) begin
      reserve_valid_q <= 1'b0;
    end else if (reserve_take) begin
      reserve_valid_q <= 1'b1;
      reserve_idx_q   <= reserve_grant_idx;
    end
  end

  assign fill_open_o = !reserve_valid_q || (mshr_free_count_i >= (MshrIdxWidth + 1)'(2));
  assign reserve_park_o = reserve_idx_q;

  // Operations that found no walk slot, and overflows that found no sweep
  // context, take turns the same way. The owner of the walk turn is woken
  // when a slot is free, and other operations start a walk only while two
  // are. The owner of the context turn is woken with the other overflows when
  // a context frees, and the others take a context only when both are free.
  logic [NumWalkSlots-1:0] walk_idle;
  logic [WalkIdxWidth:0] walk_idle_count;
  always_comb begin
    walk_idle = ~walk_active_i & ~walk_blocked_o;
    walk_idle_count = '0;
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      walk_idle_count += (WalkIdxWidth + 1)'(walk_idle[w]);
    end
  end

  // An entry being updated in this cycle is not granted, so that a turn never
  // goes to an operation that has just finished.
  ang_tree_owner #(
    .Num(ParkDepth),
    .TrackNeed(1'b0),
    .GrantUpdated(1'b0)
  ) u_walk_turn (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(want_walk_q & valid_q),
    .active_i('1),
    .update_valid_i(update_i.valid),
    .update_idx_i(update_i.park),
    .update_need_i(update_i.want_walk && !update_i.done),
    .valid_o(walk_turn),
    .owner_o(walk_owner)
  );

  ang_tree_owner #(
    .Num(ParkDepth),
    .TrackNeed(1'b0),
    .GrantUpdated(1'b0)
  ) u_ctx_turn (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(want_ctx_q & valid_q),
    .active_i('1),
    .update_valid_i(update_i.valid),
    .update_idx_i(update_i.park),
    .update_need_i(!update_i.done),
    .valid_o(ctx_turn),
    .owner_o(ctx_owner)
  );

  assign walk_owner_wake = walk_turn && (walk_idle != '0) && (wait_q[walk_owner] == WaitAny);
  assign turns_o.walk_open = !walk_turn || (walk_idle_count >= (WalkIdxWidth + 1)'(2));
  assign turns_o.walk_owner = walk_owner;
  assign turns_o.ctx_taken = ctx_turn;
  assign turns_o.ctx_owner = ctx_owner;

  // walk slots and mshrs that still hold a line for a parked operation are
  // not given out again
  always_comb begin
    walk_blocked_o = '0;
    mshr_blocked_o = '0;
    for (int unsigned i = 0; i < ParkDepth; i++) begin
      if (valid_q[i] && walk_mark_q[i]) walk_blocked_o[walk_mark_id_q[i]] = 1'b1;
      if (valid_q[i] && mac_mark_q[i]) mshr_blocked_o[mac_mark_id_q[i]] = 1'b1;
      if (valid_q[i] && (wait_q[i] == WaitMshr)) mshr_blocked_o[wait_id_q[i]] = 1'b1;
    end
  end

  assign busy_o = (valid_q != '0);

  // a read keeps its walk's hold only while some mshr serves a fill or is
  // free, because walks that own them all may wait for the held block's way
  assign walks_own_mshrs = ((mshr_valid_i & mshr_walk_owned_i) == '1);

  always_comb begin
    hold_waits_o = 1'b0;
    for (int unsigned i = 0; i < ParkDepth; i++) begin
      if (valid_q[i] && walk_mark_q[i] && (wait_q[i] == WaitAny)) hold_waits_o = 1'b1;
    end
    if (reserve_valid_q) hold_waits_o = 1'b1;
  end

  `ANG_ASSERT_HANDSHAKE(park_replay, replay_valid_o, replay_ready_i, replay_o)
  `ANG_ASSERT(park_take_free, take_i |-> free_o)
  `ANG_ASSERT(park_update_valid_entry, update_i.valid |-> valid_q[update_i.park])
  `ANG_ASSERT(park_ready_only_valid, (ready_q & ~valid_q) == '0)
  // an operation woken by the install of its line finds it at its replay, so
  // it never waits for more than a walk of its group's first initialization,
  // its own walk and one mac-line fill in a row
  for (genvar i = 0; i < ParkDepth; i++) begin : gen_check_entry
    `ANG_ASSERT(park_miss_bound, miss_q[i] <= ParkMissWidth'(ParkMissMax))
  end

  // the reserved mshr stays free until its owner replays, and a read that
  // waits for an mshr sees at most ParkDepth - 1 other reads served first
  `ANG_ASSERT(park_reserve_owner_valid, reserve_valid_q |-> valid_q[reserve_idx_q])
  logic owner_update;
  assign owner_update = update_i.valid && (update_i.park == reserve_idx_q);
  `ANG_ASSERT(park_reserve_kept, reserve_valid_q && mshr_avail_i && !owner_update |=> mshr_avail_i)
  // an owner that misses its counter block keeps the reservation or the
  // context turn through the walk
  `ANG_ASSERT(park_reserve_kept_over_walk,
              reserve_valid_q && owner_update && !update_i.done && (update_i.wait_kind == WaitWalk)
              |=> reserve_valid_q && (reserve_idx_q == $past(reserve_idx_q)))
  `ANG_ASSERT(park_ctx_turn_kept_over_walk,
              ctx_turn && update_i.valid && (update_i.park == ctx_owner) && !update_i.done
              |=> ctx_turn && (ctx_owner == $past(ctx_owner)))
`ifndef ANG_SYNTHESIS
  logic [ParkDepth-1:0][ParkIdxWidth:0] passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ParkDepth; i++) begin
        if (!(valid_q[i] && want_mshr_q[i])
            || (reserve_valid_q && (reserve_idx_q == ParkIdxWidth'(i)))) begin
          passed_q[i] <= '0;
        end else if (reserve_take && (reserve_grant_idx != ParkIdxWidth'(i))) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end
  for (genvar i = 0; i < ParkDepth; i++) begin : gen_check_reserve
    `ANG_ASSERT(park_mshr_turn_bound, passed_q[i] <= (ParkIdxWidth + 1)'(ParkDepth - 1))
  end
`endif

  `ANG_ASSERT(park_wait_kind_set,
              update_i.valid && !update_i.done |-> update_i.wait_kind != WaitNone)

endmodule
