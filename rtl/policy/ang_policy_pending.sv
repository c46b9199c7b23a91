`include "ang_assert.svh"

module ang_policy_pending
  import ang_pkg::*;
  import ang_policy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                              miss_valid_i,
  input pend_state_e                       miss_state_i,
  input logic        [ PolicyTagWidth-1:0] miss_tag_i,
  input logic        [OffsetPageWidth-1:0] miss_page_i,
  input page_entry_t                       miss_entry_i,

  input slot_state_e [NumWalks-1:0]                 slot_state_i,
  input walk_kind_e  [NumWalks-1:0]                 slot_kind_i,
  input logic        [NumWalks-1:0][GroupWidth-1:0] slot_id_i,
  input logic        [NumWalks-1:0]                 slot_fault_i,

  output logic                          alloc_valid_o,
  output logic       [WalkIdxWidth-1:0] alloc_slot_o,
  output walk_kind_e                    alloc_kind_o,
  output logic       [  GroupWidth-1:0] alloc_id_o,
  output logic       [    NumWalks-1:0] hold_o,

  input  logic                              claim_i,
  output logic                              replay_valid_o,
  output logic        [ PolicyTagWidth-1:0] replay_tag_o,
  output logic        [OffsetPageWidth-1:0] replay_page_o,
  output page_entry_t                       replay_entry_o,
  output logic        [   WalkIdxWidth-1:0] replay_slot_o,
  output walk_kind_e                        replay_kind_o,
  output logic                              replay_fault_o,
  output logic                              replay_more_o,

  output logic [PendingCountWidth-1:0] count_o
);

  localparam int unsigned Num = NumPending;

  logic [Num-1:0] valid_q;
  pend_state_e state_q[Num];
  logic [PolicyTagWidth-1:0] tag_q[Num];
  logic [OffsetPageWidth-1:0] page_q[Num];
  page_entry_t entry_q[Num];
  logic [WalkIdxWidth-1:0] slot_q[Num];

  // a walk for one waiting lookup at a time, joined to a walk of the same line
  logic [Num-1:0] need, need_grant;
  logic [PendingIdxWidth-1:0] need_idx;
  logic need_valid;
  walk_kind_e need_kind;
  logic [GroupWidth-1:0] need_id;
  logic [NumWalks-1:0] same_line, slot_free;
  logic [WalkIdxWidth-1:0] same_slot, free_slot;
  logic attach;
  logic [WalkIdxWidth-1:0] attach_slot;

  for (genvar i = 0; i < Num; i++) begin : gen_need
    assign need[i] = valid_q[i] && (state_q[i] != PendWait);
  end

  ang_rr_arb #(
    .Num(Num)
  ) u_need_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(need),
    .accept_i(need_valid),
    .grant_o(need_grant),
    .grant_idx_o(need_idx),
    .grant_valid_o(need_valid)
  );

  always_comb begin
    if (state_q[need_idx] == PendNeedPolicy) begin
      need_kind = WalkPolicy;
      need_id   = GroupWidth'(entry_q[need_idx].key_id[KeyIdWidth-1:PolicySlotWidth]);
    end else begin
      need_kind = WalkPage;
      need_id   = page_q[need_idx][EntryIdxWidth+:GroupWidth];
    end
  end

  always_comb begin
    same_slot = '0;
    free_slot = '0;
    for (int w = NumWalks - 1; w >= 0; w--) begin
      same_line[w] = need_valid && (slot_state_i[w] != SlotFree)
          && (slot_kind_i[w] == need_kind) && (slot_id_i[w] == need_id);
      slot_free[w] = (slot_state_i[w] == SlotFree);
      if (same_line[w]) same_slot = WalkIdxWidth'(w);
      if (slot_free[w]) free_slot = WalkIdxWidth'(w);
    end
  end

  assign alloc_valid_o = need_valid && (same_line == '0) && (slot_free != '0);
  assign alloc_slot_o = free_slot;
  assign alloc_kind_o = need_kind;
  assign alloc_id_o = need_id;
  assign attach = need_valid && ((same_line != '0) || (slot_free != '0));
  assign attach_slot = (same_line != '0) ? same_slot : free_slot;

  // replays of lookups whose walk has returned
  logic [Num-1:0] ready, replay_grant;
  logic [PendingIdxWidth-1:0] replay_idx;
  logic replay_any;

  for (genvar i = 0; i < Num; i++) begin : gen_ready
    assign ready[i] = valid_q[i] && (state_q[i] == PendWait)
        && (slot_state_i[slot_q[i]] == SlotServe);
  end

  ang_rr_arb #(
    .Num(Num)
  ) u_replay_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(ready),
    .accept_i(claim_i),
    .grant_o(replay_grant),
    .grant_idx_o(replay_idx),
    .grant_valid_o(replay_any)
  );

  assign replay_valid_o = claim_i && replay_any;
  assign replay_tag_o   = tag_q[replay_idx];
  assign replay_page_o  = page_q[replay_idx];
  assign replay_entry_o = entry_q[replay_idx];
  assign replay_slot_o  = slot_q[replay_idx];
  assign replay_kind_o  = slot_kind_i[slot_q[replay_idx]];
  assign replay_fault_o = slot_fault_i[slot_q[replay_idx]];
  assign replay_more_o  = ((ready & ~(replay_valid_o ? replay_grant : '0)) != '0);

  // walks still needed by an attached lookup or by one attaching now
  always_comb begin
    hold_o = '0;
    for (int unsigned i = 0; i < Num; i++) begin
      if (valid_q[i] && (state_q[i] == PendWait)) hold_o[slot_q[i]] = 1'b1;
    end
    if (attach) hold_o[attach_slot] = 1'b1;
  end

  // entry of a new miss
  logic [  PendingIdxWidth-1:0] free_idx;
  logic [PendingCountWidth-1:0] count;

  always_comb begin
    free_idx = '0;
    count = '0;
    for (int i = Num - 1; i >= 0; i--) begin
      if (!valid_q[i]) free_idx = PendingIdxWidth'(i);
      count += PendingCountWidth'(valid_q[i]);
    end
  end

  assign count_o = count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned i = 0; i < Num; i++) begin
        state_q[i] <= PendNeedPage;
        slot_q[i]  <= '0;
      end
    end else begin
      if (attach) begin
        state_q[need_idx] <= PendWait;
        slot_q[need_idx]  <= attach_slot;
      end
      if (replay_valid_o) valid_q[replay_idx] <= 1'b0;
      if (miss_valid_i) begin
        valid_q[free_idx] <= 1'b1;
        state_q[free_idx] <= miss_state_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (miss_valid_i) begin
      tag_q[free_idx]   <= miss_tag_i;
      page_q[free_idx]  <= miss_page_i;
      entry_q[free_idx] <= miss_entry_i;
    end
  end

  `ANG_ASSERT(pending_room, miss_valid_i |-> (valid_q != '1))
  `ANG_ASSERT(pending_one_walk_per_line, $onehot0(same_line))
  `ANG_ASSERT(pending_miss_state, miss_valid_i |-> (miss_state_i != PendWait))
  `ANG_ASSERT(pending_need_grant, need_valid |-> need_grant[need_idx])
  `ANG_ASSERT(pending_replay_waits, replay_valid_o |-> (state_q[replay_idx] == PendWait))
  `ANG_ASSERT_KNOWN(pending_control_known, {miss_valid_i, claim_i})

endmodule
