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

  logic [HistoryWidth-1:0] history_d, history_q;
  logic [CapWidth-1:0] recent_meta, share_q;
  logic others_waiting, meta_capped, granted, capped_grant;
  logic [NumClasses-1:0] eligible;
  logic [$clog2(NumClasses)-1:0] grant_idx_unused;
  logic grant_valid_unused;

  // metadata cap. history_q marks which of the last 15 grants went to the
  // metadata or re-encryption class while a bypass or data request waited.
  // both are held back while such a request waits and the marks reach the
  // share, so any 16 consecutive grants hold at most share such grants. a
  // share of 0 is taken as 1. round robin bounds the wait of the bypass and
  // data classes to 3 grants, and of each capped class to 35.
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
  assign eligible = (meta_capped && others_waiting) ? (request_i & ~CappedBits) : request_i;

  ang_rr_arb #(
    .Num(NumClasses)
  ) u_rr (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(eligible),
    .accept_i(accept_i),
    .grant_o(grant_o),
    .grant_idx_o(grant_idx_unused),
    .grant_valid_o(grant_valid_unused)
  );

  // grant history
  assign granted = accept_i && (grant_o != '0);
  assign capped_grant = (grant_o & CappedBits) != '0;
  assign history_d = {history_q[HistoryWidth-2:0], capped_grant && others_waiting};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (granted) begin
      history_q <= history_d;
    end
  end

  `ANG_ASSERT(arb_share_kept, granted && capped_grant && others_waiting |-> recent_meta < share_q)
  `ANG_ASSERT(arb_work_conserving, (request_i != '0) |-> (grant_o != '0))
  `ANG_ASSERT(arb_grant_from_request, (grant_o & ~request_i) == '0)

`ifndef ANG_SYNTHESIS
  // grants given to other classes while a class keeps requesting
  localparam int unsigned WaitWidth = 6;
  localparam int unsigned FairWait = NumClasses - 1;
  // a capped class can lose the slot that the history frees to the other
  // capped class once, and then comes first of the two
  localparam int unsigned CappedWait = 2 * (HistoryWidth + FairWait) - 1;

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
      `ANG_ASSERT(arb_meta_wait_bounded, wait_q[c] <= WaitWidth'(CappedWait))
    end else begin : gen_other
      `ANG_ASSERT(arb_wait_bounded, wait_q[c] <= WaitWidth'(FairWait))
    end
  end
`endif

endmodule
