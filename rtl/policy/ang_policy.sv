`include "ang_assert.svh"

module ang_policy
  import ang_pkg::*;
  import ang_policy_pkg::*;
#(
  parameter bit EnableTree   = 1'b1,
  parameter bit EnableAes256 = 1'b1
) (
  input logic clk_i,
  // the handshake checks sample the reset through their disable condition
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // only the range mask and the table base shape the tables, and a lookup
  // reads no further than the largest range
  /* verilator lint_off UNUSEDSIGNAL */
  input cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic     req_valid_i,
  output logic     req_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  pol_req_t req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic     rsp_valid_o,
  output pol_rsp_t rsp_o,

  output logic     walk_req_valid_o,
  input  logic     walk_req_ready_i,
  output int_req_t walk_req_o,
  input  logic     walk_rsp_valid_i,
  input  int_rsp_t walk_rsp_i,

  input  logic       inval_valid_i,
  output logic       inval_ready_o,
  // an address invalidation needs the page offset only
  /* verilator lint_off UNUSEDSIGNAL */
  input  inval_req_t inval_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic       inval_done_o,

  input logic [NumKeys-1:0] key_valid_i,
  input logic [NumKeys-1:0] key_aes256_i,
  input logic [NumKeys-1:0] key_retiring_i,
  input logic [NumKeys-1:0] contained_i
);

  typedef struct packed {
    logic replay;
    logic [PolicyTagWidth-1:0] tag;
    logic [OffsetPageWidth-1:0] page;
    page_entry_t entry;
    logic [WalkIdxWidth-1:0] slot;
    walk_kind_e kind;
    logic walk_fault;
  } lookup_t;

  // table geometry, fixed once the range is locked
  logic [OffsetPageWidth-1:0] page_mask_q;
  logic [LineIdxWidth-1:0] page_table_line_q, policy_table_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_mask_q <= '0;
      page_table_line_q <= '0;
      policy_table_line_q <= '0;
    end else begin
      page_mask_q <= cfg_i.range_mask[PageOffsetWidth+:OffsetPageWidth];
      page_table_line_q <= cfg_i.table_base[AddrWidth-1:LineOffsetWidth];
      policy_table_line_q <= page_table_line_q
          + LineIdxWidth'(page_mask_q[OffsetPageWidth-1:EntryIdxWidth]) + 1'b1;
    end
  end

  // walk slots and their waiting lookups
  slot_state_e [NumWalks-1:0] slot_state;
  walk_kind_e [NumWalks-1:0] slot_kind;
  logic [NumWalks-1:0][GroupWidth-1:0] slot_id;
  logic [NumWalks-1:0] slot_fault, slot_covered, install_request, pending_hold, walk_hold;
  logic [NumWalks-1:0][DataWidth-1:0] slot_line;
  logic alloc_valid;
  logic [WalkIdxWidth-1:0] alloc_slot;
  walk_kind_e alloc_kind;
  logic [GroupWidth-1:0] alloc_id;
  logic page_install_done, page_installed;
  logic [WalkIdxWidth-1:0] page_install_slot;

  logic miss_valid;
  pend_state_e miss_state;
  logic replay_valid, replay_more, replay_fault;
  logic [PolicyTagWidth-1:0] replay_tag;
  logic [OffsetPageWidth-1:0] replay_page;
  page_entry_t replay_entry;
  logic [WalkIdxWidth-1:0] replay_slot;
  walk_kind_e replay_kind;
  logic [PendingCountWidth-1:0] pending_count;

  // invalidation, applied in the cycle after its handshake
  inval_req_t inval_q;
  logic inval_ready_q, inval_apply_q, inval_done_q;
  logic [GroupWidth-1:0] inval_group;

  assign inval_ready_o = inval_ready_q;
  assign inval_done_o  = inval_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_q <= '0;
      inval_ready_q <= 1'b0;
      inval_apply_q <= 1'b0;
      inval_done_q <= 1'b0;
    end else begin
      inval_ready_q <= !(inval_valid_i && inval_ready_q) && !inval_apply_q;
      inval_apply_q <= inval_valid_i && inval_ready_q;
      inval_done_q  <= inval_apply_q;
      if (inval_valid_i && inval_ready_q) inval_q <= inval_i;
    end
  end

  assign inval_group = inval_q.addr[PageOffsetWidth+EntryIdxWidth+:GroupWidth]
      & page_mask_q[EntryIdxWidth+:GroupWidth];

  // admission leaves room for every lookup in flight and a slot for replays
  logic ready_q, claim_q, accept;
  logic [PendingCountWidth-1:0] outstanding_d, outstanding_q;
  logic rsp_valid_q;
  pol_rsp_t rsp_q;

  assign req_ready_o = ready_q;
  assign accept = req_valid_i && ready_q;
  assign outstanding_d = outstanding_q + PendingCountWidth'(accept)
      - PendingCountWidth'(rsp_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      claim_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      ready_q <= !replay_more && (outstanding_d < PendingCountWidth'(NumPending));
      claim_q <= replay_more;
      outstanding_q <= outstanding_d;
    end
  end

  // a new lookup reads its page-table chunk in the cycle of its handshake and
  // is decided in the next, while a replay takes that cycle to read the line
  // of its walk
  logic lookup_valid_d, lookup_valid_q;
  lookup_t lookup_d, lookup_q;

  always_comb begin
    if (claim_q) begin
      lookup_valid_d = replay_valid;
      lookup_d = '{
          replay: 1'b1,
          tag: replay_tag,
          page: replay_page,
          entry: replay_entry,
          slot: replay_slot,
          kind: replay_kind,
          walk_fault: replay_fault
      };
    end else begin
      lookup_valid_d = accept;
      lookup_d = '{
          replay: 1'b0,
          tag: req_i.tag,
          page: req_i.page[OffsetPageWidth-1:0] & page_mask_q,
          entry: '0,
          slot: '0,
          kind: WalkPage,
          walk_fault: 1'b0
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_q <= '0;
    end else begin
      lookup_valid_q <= lookup_valid_d;
      if (lookup_valid_d) lookup_q <= lookup_d;
    end
  end

  // replays read the returned walk line
  logic [DataWidth-1:0] replay_line;
  page_entry_t walk_entry;
  policy_t walk_policy;
  key_state_t replay_key;
  err_type_e walk_check;
  logic resolved;

  assign replay_line = slot_line[lookup_q.slot];
  assign walk_entry = page_entry_t'(replay_line[8*lookup_q.page[EntryIdxWidth-1:0]+:8]);
  assign walk_policy = policy_from_line(replay_line, lookup_q.entry.key_id[PolicySlotWidth-1:0]);
  assign replay_key = '{
          valid: key_valid_i[lookup_q.entry.key_id],
          retiring: key_retiring_i[lookup_q.entry.key_id],
          aes256: key_aes256_i[lookup_q.entry.key_id],
          contained: contained_i[lookup_q.entry.key_id]
      };
  assign walk_check = policy_fault(
      walk_policy, lookup_q.entry.mode, replay_key, EnableTree, EnableAes256
  );
  assign resolved = lookup_q.replay && (lookup_q.walk_fault || (lookup_q.kind == WalkPolicy));

  // a policy line from a walk fills the cache as its lookups replay
  logic install_valid_q;
  logic [KeyIdWidth-1:0] install_key_q;
  policy_t install_policy_q;
  logic [WalkIdxWidth-1:0] install_slot_q;
  logic policy_install, policy_installed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_valid_q <= 1'b0;
      install_key_q <= '0;
      install_policy_q <= '0;
      install_slot_q <= '0;
    end else begin
      install_valid_q <= lookup_valid_q && lookup_q.replay && (lookup_q.kind == WalkPolicy)
          && !lookup_q.walk_fault;
      install_key_q <= lookup_q.entry.key_id;
      install_policy_q <= walk_policy;
      install_slot_q <= lookup_q.slot;
    end
  end

  // the walk may have been invalidated since the replay read it, or now
  assign policy_install = install_valid_q && (slot_state[install_slot_q] == SlotServe)
      && !slot_covered[install_slot_q];

  // page entry, policy entry and checks
  logic cache_hit, policy_hit, policy_aes256, policy_contain, page_known, respond;
  page_entry_t cache_entry, lookup_entry;
  err_type_e policy_check;
  pol_rsp_t  rsp_d;

  always_comb begin
    lookup_entry = cache_entry;
    if (lookup_q.replay) begin
      if (lookup_q.kind == WalkPolicy) lookup_entry = lookup_q.entry;
      else if (lookup_q.walk_fault) lookup_entry = '0;
      else lookup_entry = walk_entry;
    end
  end

  assign page_known = lookup_q.replay || cache_hit;
  assign respond = lookup_valid_q && (resolved || (page_known && policy_hit));
  assign miss_valid = lookup_valid_q && !respond;
  assign miss_state = page_known ? PendNeedPolicy : PendNeedPage;

  always_comb begin
    rsp_d = '{
        mode: lookup_entry.mode,
        key_valid: 1'b1,
        key_id: lookup_entry.key_id,
        aes256: policy_aes256,
        contain: policy_contain,
        fault: policy_check,
        tag: lookup_q.tag
    };
    if (resolved) begin
      rsp_d.aes256  = !lookup_q.walk_fault && replay_key.aes256;
      rsp_d.contain = !lookup_q.walk_fault && walk_policy.contain;
      rsp_d.fault   = lookup_q.walk_fault ? ErrTableWalk : walk_check;
      // the page entry, and with it the key id, is known unless its own line failed
      rsp_d.key_valid = !(lookup_q.walk_fault && (lookup_q.kind != WalkPolicy));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= respond;
      if (respond) rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // units
  ang_policy_page_cache u_page_cache (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .read_valid_i(accept),
    .read_index_i({req_i.page[EntryIdxWidth+:SetWidth], req_i.page[ChunkByteWidth+:ChunkIdxWidth]}),
    .lookup_valid_i(lookup_valid_q && !lookup_q.replay),
    .lookup_group_i(lookup_q.page[EntryIdxWidth+:GroupWidth]),
    .lookup_byte_i(lookup_q.page[ChunkByteWidth-1:0]),
    .result_hit_o(cache_hit),
    .result_entry_o(cache_entry),
    .install_request_i(install_request),
    .install_group_i(slot_id),
    .install_line_i(slot_line),
    .install_done_o(page_install_done),
    .install_written_o(page_installed),
    .install_slot_o(page_install_slot),
    .inval_valid_i(inval_apply_q && inval_q.pages),
    .inval_all_i(inval_q.all),
    .inval_group_i(inval_group)
  );

  ang_policy_policy_cache #(
    .EnableTree  (EnableTree),
    .EnableAes256(EnableAes256)
  ) u_policy_cache (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .key_valid_i(key_valid_i),
    .key_aes256_i(key_aes256_i),
    .key_retiring_i(key_retiring_i),
    .contained_i(contained_i),
    .lookup_key_i(lookup_entry.key_id),
    .lookup_mode_i(lookup_entry.mode),
    .lookup_hit_o(policy_hit),
    .lookup_fault_o(policy_check),
    .lookup_aes256_o(policy_aes256),
    .lookup_contain_o(policy_contain),
    .install_valid_i(policy_install),
    .install_key_i(install_key_q),
    .install_policy_i(install_policy_q),
    .install_written_o(policy_installed),
    .inval_valid_i(inval_apply_q && !inval_q.pages),
    .inval_all_i(inval_q.all),
    .inval_key_i(inval_q.key_id)
  );

  always_comb begin
    walk_hold = pending_hold;
    if (lookup_valid_q && lookup_q.replay) walk_hold[lookup_q.slot] = 1'b1;
  end

  ang_policy_walker u_walker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .page_table_line_i(page_table_line_q),
    .policy_table_line_i(policy_table_line_q),
    .alloc_valid_i(alloc_valid),
    .alloc_slot_i(alloc_slot),
    .alloc_kind_i(alloc_kind),
    .alloc_id_i(alloc_id),
    .hold_i(walk_hold),
    .install_done_i(page_install_done),
    .install_slot_i(page_install_slot),
    .inval_valid_i(inval_apply_q),
    .inval_pages_i(inval_q.pages),
    .inval_all_i(inval_q.all),
    .inval_group_i(inval_group),
    .inval_policy_line_i(inval_q.key_id[KeyIdWidth-1:PolicySlotWidth]),
    .walk_req_valid_o(walk_req_valid_o),
    .walk_req_ready_i(walk_req_ready_i),
    .walk_req_o(walk_req_o),
    .walk_rsp_valid_i(walk_rsp_valid_i),
    .walk_rsp_i(walk_rsp_i),
    .slot_state_o(slot_state),
    .slot_kind_o(slot_kind),
    .slot_id_o(slot_id),
    .slot_fault_o(slot_fault),
    .install_request_o(install_request),
    .covered_o(slot_covered),
    .slot_line_o(slot_line)
  );

  ang_policy_pending u_pending (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .miss_valid_i(miss_valid),
    .miss_state_i(miss_state),
    .miss_tag_i(lookup_q.tag),
    .miss_page_i(lookup_q.page),
    .miss_entry_i(lookup_entry),
    .slot_state_i(slot_state),
    .slot_kind_i(slot_kind),
    .slot_id_i(slot_id),
    .slot_fault_i(slot_fault),
    .alloc_valid_o(alloc_valid),
    .alloc_slot_o(alloc_slot),
    .alloc_kind_o(alloc_kind),
    .alloc_id_o(alloc_id),
    .hold_o(pending_hold),
    .claim_i(claim_q),
    .replay_valid_o(replay_valid),
    .replay_tag_o(replay_tag),
    .replay_page_o(replay_page),
    .replay_entry_o(replay_entry),
    .replay_slot_o(replay_slot),
    .replay_kind_o(replay_kind),
    .replay_fault_o(replay_fault),
    .replay_more_o(replay_more),
    .count_o(pending_count)
  );

  // checks
`ifndef ANG_SYNTHESIS
  localparam int unsigned NumTags = 1 << PolicyTagWidth;

  logic [NumTags-1:0] tag_out_q;
  logic [NumWalks-1:0] walk_inval_seen_q, walk_cover;
  walk_kind_e walk_kind_q[NumWalks];
  logic [GroupWidth-1:0] walk_id_q[NumWalks];
  logic [WalkIdxWidth-1:0] issued_slot;
  logic [PendingCountWidth+1:0] occupancy;

  assign occupancy = (PendingCountWidth + 2)'(pending_count)
      + (PendingCountWidth + 2)'(lookup_valid_q) + (PendingCountWidth + 2)'(rsp_valid_q);
  assign issued_slot = walk_req_o.tag[WalkIdxWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_out_q <= '0;
    end else begin
      if (rsp_valid_o) tag_out_q[rsp_o.tag] <= 1'b0;
      if (accept) tag_out_q[req_i.tag] <= 1'b1;
    end
  end

  // walks that an invalidation reached after their request left
  always_comb begin
    for (int unsigned w = 0; w < NumWalks; w++) begin
      logic same_line;
      same_line = inval_q.pages ? (walk_id_q[w] == inval_group)
          : (walk_id_q[w] == GroupWidth'(inval_q.key_id >> PolicySlotWidth));
      walk_cover[w] = inval_apply_q && (inval_q.pages == (walk_kind_q[w] == WalkPage))
          && (inval_q.all || same_line);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_inval_seen_q <= '0;
      for (int unsigned w = 0; w < NumWalks; w++) begin
        walk_kind_q[w] <= WalkPage;
        walk_id_q[w]   <= '0;
      end
    end else begin
      walk_inval_seen_q <= walk_inval_seen_q | walk_cover;
      if (walk_req_valid_o && walk_req_ready_i) begin
        walk_inval_seen_q[issued_slot] <= 1'b0;
        walk_kind_q[issued_slot] <= slot_kind[issued_slot];
        walk_id_q[issued_slot] <= slot_id[issued_slot];
      end
    end
  end

  `ANG_ASSERT(lookup_count, (PendingCountWidth + 2)'(outstanding_q) == occupancy)
  `ANG_ASSERT(lookup_limit, outstanding_q <= PendingCountWidth'(NumPending))
  `ANG_ASSERT(lookup_tag_fresh,
              accept |-> !tag_out_q[req_i.tag] || (rsp_valid_o && (rsp_o.tag == req_i.tag)))
  `ANG_ASSERT(lookup_answered_once, rsp_valid_o |-> tag_out_q[rsp_o.tag])
  `ANG_ASSERT(replay_slot_reserved, claim_q |-> !req_ready_o)
  `ANG_ASSERT(
      page_install_after_inval,
      page_installed |-> !(walk_inval_seen_q[page_install_slot] || walk_cover[page_install_slot]))
  `ANG_ASSERT(
      policy_install_after_inval,
      policy_installed |-> !(walk_inval_seen_q[install_slot_q] || walk_cover[install_slot_q]))
  `ANG_ASSERT(inval_done_after_apply, inval_done_o |-> $past(inval_apply_q))

  reset_not_ready :
  assert property (@(posedge clk_i) !rst_ni |-> !req_ready_o && !inval_ready_o
      && !rsp_valid_o && !walk_req_valid_o)
  else $error("a port is active in reset");
`endif

  `ANG_ASSERT_HANDSHAKE(pol_req, req_valid_i, req_ready_o, req_i)
  `ANG_ASSERT_HANDSHAKE(inval, inval_valid_i, inval_ready_o, inval_i)
  `ANG_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o)
  `ANG_ASSERT(rsp_known, rsp_valid_o |-> !$isunknown(rsp_o))
  `ANG_ASSERT_KNOWN(ready_known, {req_ready_o, inval_ready_o, inval_done_o})
  `ANG_ASSERT(walk_rsp_known, walk_rsp_valid_i |-> !$isunknown(walk_rsp_i.tag))

endmodule
