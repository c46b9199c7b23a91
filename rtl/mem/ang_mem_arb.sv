`include "ang_assert.svh"

module ang_mem_arb
  import ang_pkg::*;
#(
  localparam int unsigned NumClasses = 4,
  localparam int unsigned CapWidth   = 4
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [  CapWidth-1:0] meta_cap_i,
  input  logic [NumClasses-1:0] request_i,
  input  logic                  accept_i,
  output logic [NumClasses-1:0] grant_o
);

  localparam int unsigned WindowGrants = 2 ** CapWidth;
  localparam int unsigned HistoryWidth = WindowGrants - 1;
  // metadata and re-encryption requests share the cap
  localparam logic [NumClasses-1:0] CappedBits = (NumClasses'(1) << ClassMeta)
                                                 | (NumClasses'(1) << ClassReenc);

  // round-robin slots, with both capped classes in the last
  localparam int unsigned NumSlots = 3;
  localparam int unsigned SlotBypass = 0;
  localparam int unsigned SlotData = 1;
  localparam int unsigned SlotCapped = 2;

  logic [HistoryWidth-1:0] history_d, history_q;
  logic [CapWidth-1:0] recent_meta, share_q;
  logic others_waiting, meta_capped, granted, capped_grant;
  logic reenc_turn_d, reenc_turn_q, pick_reenc;
  logic [NumSlots-1:0] slot_request, slot_grant;
  logic [$clog2(NumSlots)-1:0] slot_idx_unused;
  logic slot_valid_unused;

  // metadata cap. history_q marks which of the last 15 grants went to a
  // capped class while a bypass or data request waited, and both capped
  // classes are held back while such a request waits and the marks reach
  // the share. a share of 0 is taken as 1
  always_comb begin
    recent_meta = '0;
    for (int unsigned i = 0; i < HistoryWidth; i++) begin
      recent_meta = recent_meta + CapWidth'(history_q[i]);
    end
  end

  // the cap is taken a cycle after a configuration write, so no request
  // ready depends on the configuration port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) share_q <= CapWidth'(1);
    else share_q <= (meta_cap_i == '0) ? CapWidth'(1) : meta_cap_i;
  end

  assign others_waiting = (request_i & ~CappedBits) != '0;
  assign meta_capped = recent_meta >= share_q;

  // the capped classes share one slot of the round robin and take turns in
  // it, so grants to the other classes never decide which of them goes next
  assign slot_request[SlotBypass] = request_i[ClassBypass];
  assign slot_request[SlotData] = request_i[ClassData];
  assign slot_request[SlotCapped] = ((request_i & CappedBits) != '0)
                                    && !(meta_capped && others_waiting);
  assign pick_reenc = request_i[ClassReenc] && (reenc_turn_q || !request_i[ClassMeta]);

  ang_rr_arb #(
    .Num(NumSlots)
  ) u_rr (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(slot_request),
    .accept_i(accept_i),
    .grant_o(slot_grant),
    .grant_idx_o(slot_idx_unused),
    .grant_valid_o(slot_valid_unused)
  );

  always_comb begin
    grant_o = '0;
    grant_o[ClassBypass] = slot_grant[SlotBypass];
    grant_o[ClassData] = slot_grant[SlotData];
    grant_o[ClassMeta] = slot_grant[SlotCapped] && !pick_reenc;
    grant_o[ClassReenc] = slot_grant[SlotCapped] && pick_reenc;
  end

  // grant history and turn
  assign granted = accept_i && (grant_o != '0);
  assign capped_grant = (grant_o & CappedBits) != '0;
  assign history_d = {history_q[HistoryWidth-2:0], capped_grant && others_waiting};
  assign reenc_turn_d = grant_o[ClassMeta];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      reenc_turn_q <= 1'b0;
    end else if (granted) begin
      history_q <= history_d;
      if (capped_grant) reenc_turn_q <= reenc_turn_d;
    end
  end

  `ANG_ASSERT(arb_share_kept, granted && capped_grant && others_waiting |-> recent_meta < share_q)
  `ANG_ASSERT(arb_work_conserving, (request_i != '0) |-> (grant_o != '0))
  `ANG_ASSERT(arb_grant_from_request, (grant_o & ~request_i) == '0)
  `ANG_ASSERT_ONEHOT0(arb_grant_onehot, grant_o)

`ifndef ANG_SYNTHESIS
  // grants given to other classes while a class keeps requesting. the cap
  // holds the capped slot back for at most 15 grants, after which the round
  // robin passes it over at most once. a capped class that has lost its turn
  // waits for that twice, around one grant to the other capped class
  localparam int unsigned WaitWidth = 6;
  localparam int unsigned FairWait = NumSlots - 1;
  localparam int unsigned CappedWait = 2 * (HistoryWidth + 1) + 1;

  logic [NumClasses-1:0][WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (!request_i[c] || (granted && grant_o[c])) wait_q[c] <= '0;
        else if (granted && wait_q[c] != '1) wait_q[c] <= wait_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : gen_wait_check
    if (CappedBits[c]) begin : gen_capped
      // grants to the other capped class while this one keeps requesting
      logic [1:0] partner_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) partner_q <= '0;
        else if (!request_i[c] || (granted && grant_o[c])) partner_q <= '0;
        else if (granted && capped_grant && partner_q != '1) partner_q <= partner_q + 1'b1;
      end

      `ANG_ASSERT(arb_meta_wait_bounded, wait_q[c] <= WaitWidth'(CappedWait))
      `ANG_ASSERT(arb_capped_turns, partner_q <= 2'd1)
    end else begin : gen_other
      `ANG_ASSERT(arb_wait_bounded, wait_q[c] <= WaitWidth'(FairWait))
    end
  end
`endif

endmodule
