`include "ang_assert.svh"

module ang_policy_walker
  import ang_pkg::*;
  import ang_policy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [LineIdxWidth-1:0] page_table_line_i,
  input logic [LineIdxWidth-1:0] policy_table_line_i,

  input logic                          alloc_valid_i,
  input logic       [WalkIdxWidth-1:0] alloc_slot_i,
  input walk_kind_e                    alloc_kind_i,
  input logic       [  GroupWidth-1:0] alloc_id_i,
  input logic       [    NumWalks-1:0] hold_i,

  input logic                    install_done_i,
  input logic [WalkIdxWidth-1:0] install_slot_i,

  input logic                       inval_valid_i,
  input logic                       inval_pages_i,
  input logic                       inval_all_i,
  input logic [     GroupWidth-1:0] inval_group_i,
  input logic [PolicyLineWidth-1:0] inval_policy_line_i,

  output logic     walk_req_valid_o,
  input  logic     walk_req_ready_i,
  output int_req_t walk_req_o,
  input  logic     walk_rsp_valid_i,
  input  int_rsp_t walk_rsp_i,

  output slot_state_e [NumWalks-1:0]                 slot_state_o,
  output walk_kind_e  [NumWalks-1:0]                 slot_kind_o,
  output logic        [NumWalks-1:0][GroupWidth-1:0] slot_id_o,
  output logic        [NumWalks-1:0]                 slot_fault_o,
  output logic        [NumWalks-1:0]                 install_request_o,
  output logic        [NumWalks-1:0]                 covered_o,
  output logic        [NumWalks-1:0][ DataWidth-1:0] slot_line_o
);

  slot_state_e [NumWalks-1:0] state_d, state_q;
  walk_kind_e [NumWalks-1:0] kind_q;
  logic [NumWalks-1:0][GroupWidth-1:0] id_q;
  logic [NumWalks-1:0] stale_d, stale_q;
  logic [NumWalks-1:0] fault_d, fault_q;
  logic [NumWalks-1:0] install_d, install_q;
  logic [NumWalks-1:0][DataWidth-1:0] line_q;

  assign slot_state_o = state_q;
  assign slot_kind_o = kind_q;
  assign slot_id_o = id_q;
  assign slot_fault_o = fault_q;
  assign slot_line_o = line_q;

  for (genvar w = 0; w < NumWalks; w++) begin : gen_install_request
    assign install_request_o[w] = (state_q[w] == SlotServe) && install_q[w];
  end

  // invalidations that reach a walk
  logic [NumWalks-1:0] covered;

  assign covered_o = covered;

  always_comb begin
    for (int unsigned w = 0; w < NumWalks; w++) begin
      if (inval_pages_i) begin
        covered[w] = (kind_q[w] == WalkPage) && (inval_all_i || (id_q[w] == inval_group_i));
      end else begin
        covered[w] = (kind_q[w] == WalkPolicy)
            && (inval_all_i || (id_q[w][PolicyLineWidth-1:0] == inval_policy_line_i));
      end
      covered[w] = covered[w] && inval_valid_i && (state_q[w] != SlotFree);
    end
  end

  // request register
  logic req_valid_q;
  logic [LineIdxWidth-1:0] req_line_q, next_line;
  logic [WalkIdxWidth-1:0] req_slot_q, issue_slot;
  logic req_load, issue_any;

  always_comb begin
    issue_any  = 1'b0;
    issue_slot = '0;
    for (int w = NumWalks - 1; w >= 0; w--) begin
      if (state_q[w] == SlotIssue) begin
        issue_any  = 1'b1;
        issue_slot = WalkIdxWidth'(w);
      end
    end
  end

  always_comb begin
    if (kind_q[issue_slot] == WalkPolicy) begin
      next_line = policy_table_line_i + LineIdxWidth'(id_q[issue_slot][PolicyLineWidth-1:0]);
    end else begin
      next_line = page_table_line_i + LineIdxWidth'(id_q[issue_slot]);
    end
  end

  assign req_load = !req_valid_q || walk_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_line_q  <= '0;
      req_slot_q  <= '0;
    end else if (req_load) begin
      req_valid_q <= issue_any;
      if (issue_any) begin
        req_line_q <= next_line;
        req_slot_q <= issue_slot;
      end
    end
  end

  assign walk_req_valid_o = req_valid_q;
  assign walk_req_o = '{
          op: IntRead,
          table_line: 1'b1,
          line: req_line_q,
          data: '0,
          strb: '0,
          key: '0,
          tag: IntTagWidth'(req_slot_q)
      };

  // slot states
  logic [WalkIdxWidth-1:0] rsp_slot;
  logic rsp_failed;

  assign rsp_slot   = walk_rsp_i.tag[WalkIdxWidth-1:0];
  assign rsp_failed = (walk_rsp_i.fault != ErrNone);

  always_comb begin
    state_d   = state_q;
    stale_d   = stale_q;
    fault_d   = fault_q;
    install_d = install_q;

    for (int unsigned w = 0; w < NumWalks; w++) begin
      logic rsp_here;
      rsp_here = walk_rsp_valid_i && (rsp_slot == WalkIdxWidth'(w));

      unique case (state_q[w])
        SlotFree: begin
          if (alloc_valid_i && (alloc_slot_i == WalkIdxWidth'(w))) begin
            state_d[w]   = SlotIssue;
            stale_d[w]   = 1'b0;
            fault_d[w]   = 1'b0;
            install_d[w] = 1'b0;
          end
        end

        SlotIssue: begin
          if (req_load && issue_any && (issue_slot == WalkIdxWidth'(w))) state_d[w] = SlotSent;
        end

        // a line that an invalidation covered is read again
        SlotSent: begin
          if (rsp_here) begin
            if (stale_q[w] || covered[w]) begin
              state_d[w] = SlotIssue;
              stale_d[w] = 1'b0;
            end else begin
              state_d[w]   = SlotServe;
              fault_d[w]   = rsp_failed;
              install_d[w] = (kind_q[w] == WalkPage) && !rsp_failed;
            end
          end else if (covered[w]) begin
            stale_d[w] = 1'b1;
          end
        end

        SlotServe: begin
          if (covered[w]) begin
            state_d[w]   = hold_i[w] ? SlotIssue : SlotFree;
            fault_d[w]   = 1'b0;
            install_d[w] = 1'b0;
          end else begin
            if (install_done_i && (install_slot_i == WalkIdxWidth'(w))) install_d[w] = 1'b0;
            if (!install_q[w] && !hold_i[w]) state_d[w] = SlotFree;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWalks; w++) begin
        state_q[w] <= SlotFree;
        kind_q[w]  <= WalkPage;
      end
      id_q <= '0;
      stale_q <= '0;
      fault_q <= '0;
      install_q <= '0;
    end else begin
      state_q   <= state_d;
      stale_q   <= stale_d;
      fault_q   <= fault_d;
      install_q <= install_d;
      if (alloc_valid_i) begin
        kind_q[alloc_slot_i] <= alloc_kind_i;
        id_q[alloc_slot_i]   <= alloc_id_i;
      end
    end
  end

  // returned lines are read only in the serve state
  always_ff @(posedge clk_i) begin
    if (walk_rsp_valid_i) line_q[rsp_slot] <= walk_rsp_i.data;
  end

`ifndef ANG_SYNTHESIS
  logic [WalkIdxWidth:0] walks_out_q;
  logic [  NumWalks-1:0] policy_kind;

  for (genvar w = 0; w < NumWalks; w++) begin : gen_policy_kind
    assign policy_kind[w] = (kind_q[w] == WalkPolicy);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walks_out_q <= '0;
    end else begin
      walks_out_q <= walks_out_q + (WalkIdxWidth + 1)'(walk_req_valid_o && walk_req_ready_i)
          - (WalkIdxWidth + 1)'(walk_rsp_valid_i);
    end
  end

`endif

  `ANG_ASSERT_HANDSHAKE(walk_req, walk_req_valid_o, walk_req_ready_i, walk_req_o)
  `ANG_ASSERT(walk_limit, walks_out_q <= (WalkIdxWidth + 1)'(NumWalks))
  `ANG_ASSERT(walk_rsp_expected, walk_rsp_valid_i |-> (state_q[rsp_slot] == SlotSent))
  `ANG_ASSERT(walk_rsp_after_request,
              walk_rsp_valid_i |-> !(walk_req_valid_o && (req_slot_q == rsp_slot)))
  `ANG_ASSERT(walk_rsp_tag_range, walk_rsp_valid_i |-> (walk_rsp_i.tag >> WalkIdxWidth) == '0)
  `ANG_ASSERT(walk_alloc_free, alloc_valid_i |-> (state_q[alloc_slot_i] == SlotFree))
  `ANG_ASSERT(walk_install_page_only, (install_q & policy_kind) == '0)
  `ANG_ASSERT_KNOWN(walk_rsp_valid_known, walk_rsp_valid_i)

endmodule
