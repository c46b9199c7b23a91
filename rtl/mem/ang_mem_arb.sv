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
  localparam logic [NumClasses-1:0] MetaBit = NumClasses'(1) << ClassMeta;

  logic [HistoryWidth-1:0] history_d, history_q;
  logic [CapWidth-1:0] recent_meta, share;
  logic others_waiting, meta_capped, granted;
  logic [NumClasses-1:0] eligible;
  logic [$clog2(NumClasses)-1:0] grant_idx_unused;
  logic grant_valid_unused;

  // metadata cap. history_q marks which of the last 15 grants went to metadata
  // while another class was requesting. metadata is held back while another
  // class requests and the marks reach the share, so any 16 consecutive grants
  // hold at most share such metadata grants. a share of 0 is taken as 1.
  // round robin bounds the wait of every other class to 3 grants, and of
  // metadata to 18 (15 to clear the history, then 3).
  always_comb begin
    recent_meta = '0;
    for (int unsigned i = 0; i < HistoryWidth; i++) begin
      recent_meta = recent_meta + CapWidth'(history_q[i]);
    end
  end

  assign share = (meta_cap_i == '0) ? CapWidth'(1) : meta_cap_i;
  assign others_waiting = (request_i & ~MetaBit) != '0;
  assign meta_capped = recent_meta >= share;
  assign eligible = (meta_capped && others_waiting) ? (request_i & ~MetaBit) : request_i;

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
  assign history_d = {history_q[HistoryWidth-2:0], grant_o[ClassMeta] && others_waiting};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (granted) begin
      history_q <= history_d;
    end
  end

  `ANG_ASSERT(arb_share_kept,
              granted && grant_o[ClassMeta] && others_waiting |-> recent_meta < share)
  `ANG_ASSERT(arb_work_conserving, (request_i != '0) |-> (grant_o != '0))
  `ANG_ASSERT(arb_grant_from_request, (grant_o & ~request_i) == '0)

`ifndef ANG_SYNTHESIS
  // grants given to other classes while a class keeps requesting
  localparam int unsigned WaitWidth = 5;
  localparam int unsigned FairWait = NumClasses - 1;
  localparam int unsigned CappedWait = HistoryWidth + FairWait;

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
    if (c == ClassMeta) begin : gen_meta
      `ANG_ASSERT(arb_meta_wait_bounded, wait_q[c] <= WaitWidth'(CappedWait))
    end else begin : gen_other
      `ANG_ASSERT(arb_wait_bounded, wait_q[c] <= WaitWidth'(FairWait))
    end
  end
`endif

endmodule
