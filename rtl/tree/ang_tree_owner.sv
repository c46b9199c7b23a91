`include "ang_assert.svh"

// one owner of a shared resource at a time, granted in round robin to the
// requesters that ask and held until the owner's ask ends
module ang_tree_owner #(
    parameter int unsigned Num = 4,
    // asks are needs kept from updates, rather than request_i
    parameter bit TrackNeed = 1'b1,
    // cycles a kept need lasts before it asks
    parameter int unsigned Wait = 0,
    // a requester updated in this cycle may be granted
    parameter bit GrantUpdated = 1'b1,
    localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [     Num-1:0] request_i,
    input logic [     Num-1:0] active_i,
    input logic                update_valid_i,
    input logic [IdxWidth-1:0] update_idx_i,
    input logic                update_need_i,

    output logic                valid_o,
    output logic [IdxWidth-1:0] owner_o
);

  logic [Num-1:0] need, ask;

  if (TrackNeed) begin : gen_need
    logic [Num-1:0] need_d, need_q;

    // a need lasts from an update that needs until the next update that
    // does not, or until its requester is no longer active
    always_comb begin
      need_d = need_q & active_i;
      for (int unsigned i = 0; i < Num; i++) begin
        if (update_valid_i && (update_idx_i == IdxWidth'(i))) begin
          need_d[i] = update_need_i && active_i[i];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        need_q <= '0;
      end else begin
        need_q <= need_d;
      end
    end
    assign need = need_q;

    if (Wait > 0) begin : gen_wait
      localparam int unsigned WaitWidth = $clog2(Wait + 1);
      logic [Num-1:0][WaitWidth-1:0] wait_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q <= '0;
        end else begin
          for (int unsigned i = 0; i < Num; i++) begin
            if (!need_d[i]) begin
              wait_q[i] <= '0;
            end else if (need_q[i] && (wait_q[i] != WaitWidth'(Wait))) begin
              wait_q[i] <= wait_q[i] + 1'b1;
            end
          end
        end
      end

      for (genvar i = 0; i < Num; i++) begin : gen_ask
        assign ask[i] = need_q[i] && (wait_q[i] == WaitWidth'(Wait));
      end

      `ANG_ASSERT(owner_waited, valid_o |-> (wait_q[owner_o] == WaitWidth'(Wait)))
    end else begin : gen_no_wait
      assign ask = need_q;
    end

    logic unused_request;
    assign unused_request = ^request_i;
  end else begin : gen_request
    // an outside ask ends only at an update that does not keep it
    assign need = '1;
    assign ask = request_i;
  end

  logic [Num-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;
  logic grant_valid, take, release_owner;
  logic grant_updated, grant_needs, owner_needs;
  logic unused_grant;
  assign unused_grant = ^grant;

  // The need after this cycle's update is taken at the grant and at the owner
  // by a compare, not from a decoded vector, because the park's turns have 64
  // requesters. The vectors are padded with zeros to a power of two, so that
  // no index reads past their end.
  localparam int unsigned Span = 2 ** IdxWidth;
  logic [Span-1:0] active_span, kept_span;
  assign active_span = Span'(active_i);
  assign kept_span = Span'(need & active_i);

  assign grant_updated = update_valid_i && (update_idx_i == grant_idx);
  assign grant_needs = grant_updated ? (update_need_i && active_span[grant_idx])
                                     : kept_span[grant_idx];
  assign owner_needs = (update_valid_i && (update_idx_i == owner_o))
                       ? (update_need_i && active_span[owner_o]) : kept_span[owner_o];

  // a requester whose need ends in this cycle is not granted
  assign take = grant_valid && !valid_o && grant_needs && (GrantUpdated || !grant_updated);
  assign release_owner = valid_o && !owner_needs;

  ang_rr_arb #(
      .Num(Num)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (ask),
      .accept_i     (take),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      owner_o <= '0;
    end else if (release_owner) begin
      valid_o <= 1'b0;
    end else if (take) begin
      valid_o <= 1'b1;
      owner_o <= grant_idx;
    end
  end

  // a requester that keeps asking sees at most Num - 1 grants go to others
`ifndef ANG_SYNTHESIS
  logic [Num-1:0][IdxWidth:0] passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Num; i++) begin
        if (!ask[i] || (valid_o && (owner_o == IdxWidth'(i)))) begin
          passed_q[i] <= '0;
        end else if (take && (grant_idx != IdxWidth'(i))) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end
  for (genvar i = 0; i < Num; i++) begin : gen_check
    `ANG_ASSERT(owner_grant_bound, passed_q[i] <= (IdxWidth + 1)'(Num - 1))
  end
`endif
  `ANG_ASSERT(owner_asked, valid_o |-> ask[owner_o])
  `ANG_ASSERT(owner_known, valid_o |-> ({1'b0, owner_o} < (IdxWidth + 1)'(Num)))
  `ANG_COVER(owner_taken, take)
  `ANG_ASSERT_INIT(owner_wait_tracked, TrackNeed || (Wait == 0))

endmodule
