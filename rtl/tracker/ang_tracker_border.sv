`include "ang_assert.svh"

module ang_tracker_border
  import ang_pkg::*;
#(
    parameter  int unsigned NumDone  = 2,
    localparam int unsigned IdxWidth = $clog2(BOrderDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // one line of a burst at acceptance
    input  logic                   line_valid_i,
    output logic                   line_ready_o,
    input  logic                   line_first_i,
    input  logic                   line_last_i,
    input  logic [SIdMaxWidth-1:0] line_id_i,
    input  logic                   line_epoch_i,
    output logic [   IdxWidth-1:0] line_burst_o,

    // lines that got their memory response or were dropped
    input logic [NumDone-1:0]               done_valid_i,
    input logic [NumDone-1:0][IdxWidth-1:0] done_burst_i,
    input logic [NumDone-1:0]               done_err_i,

    output logic    prot_b_valid_o,
    input  logic    prot_b_ready_i,
    output prot_b_t prot_b_o,

    output logic [1:0] epoch_busy_o
);

  localparam int unsigned CountWidth = BeatCountWidth + 1;

  logic [BOrderDepth-1:0] valid_q, closed_q, err_q, epoch_q;
  logic [BOrderDepth-1:0] blocked_q, sending_q, tail_q;
  logic [CountWidth-1:0] count_q[BOrderDepth];
  logic [SIdMaxWidth-1:0] id_q[BOrderDepth];
  logic [IdxWidth-1:0] prev_q[BOrderDepth];
  logic [IdxWidth-1:0] current_q;
  logic head_valid, push, line_accept;
  logic [IdxWidth-1:0] head_idx;

  logic out_valid_q, out_free, send;
  logic [IdxWidth-1:0] out_idx_q;
  prot_b_t out_q;

  logic [BOrderDepth-1:0] eligible;
  logic pick_valid, pick_take;
  logic [IdxWidth-1:0] pick_idx;

  // burst entries
  /* verilator lint_off PINCONNECTEMPTY */
  ang_tracker_alloc #(
      .Num(BOrderDepth),
      .NumRelease(1)
  ) u_free (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_valid_o(head_valid),
      .head_idx_o(head_idx),
      .alloc_i(push),
      .release_valid_i(send),
      .release_idx_i(out_idx_q),
      .free_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign line_ready_o = !line_first_i || head_valid;
  assign line_accept = line_valid_i && line_ready_o;
  assign push = line_accept && line_first_i;
  assign line_burst_o = line_first_i ? head_idx : current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) current_q <= '0;
    else if (push) current_q <= head_idx;
  end

  // per-id chain, linked the cycle after the first line. A burst waits only
  // for the youngest older burst of its id that is not yet in the output
  // register, since the output register itself keeps the order after that
  logic link_valid_q;
  logic [IdxWidth-1:0] link_idx_q;
  logic [SIdMaxWidth-1:0] link_id_q;
  logic [BOrderDepth-1:0] tail_match;
  logic link_found, link_pred_leaving;
  logic [IdxWidth-1:0] link_pred;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_idx_q <= '0;
      link_id_q <= '0;
    end else begin
      link_valid_q <= push;
      if (push) begin
        link_idx_q <= head_idx;
        link_id_q  <= line_id_i;
      end
    end
  end

  always_comb begin
    tail_match = '0;
    for (int unsigned entry = 0; entry < BOrderDepth; entry++) begin
      tail_match[entry] = valid_q[entry] && tail_q[entry] && !sending_q[entry]
                          && (id_q[entry] == link_id_q) && (IdxWidth'(entry) != link_idx_q);
    end
  end

  always_comb begin
    link_found = 1'b0;
    link_pred  = '0;
    for (int unsigned entry = 0; entry < BOrderDepth; entry++) begin
      if (tail_match[entry]) begin
        link_found = 1'b1;
        link_pred  = IdxWidth'(entry);
      end
    end
  end

  assign link_pred_leaving = pick_take && (pick_idx == link_pred);

  // response pick, round robin over finished bursts that no older burst of
  // their id holds back
  always_comb begin
    for (int unsigned entry = 0; entry < BOrderDepth; entry++) begin
      eligible[entry] = valid_q[entry] && closed_q[entry] && (count_q[entry] == '0)
                        && !blocked_q[entry] && !sending_q[entry];
    end
  end

  ang_tracker_arb #(
      .Num(BOrderDepth)
  ) u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(eligible),
      .accept_i(pick_take),
      .grant_idx_o(pick_idx),
      .grant_valid_o(pick_valid)
  );

  assign out_free  = !out_valid_q || prot_b_ready_i;
  assign pick_take = out_free && pick_valid;
  assign send = out_valid_q && prot_b_ready_i;

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_idx_q <= '0;
    end else if (out_free) begin
      out_valid_q <= pick_take;
      if (pick_take) out_idx_q <= pick_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_take) out_q <= '{id: id_q[pick_idx], resp: err_q[pick_idx] ? RespSlvErr : RespOkay};
  end

  assign prot_b_valid_o = out_valid_q;
  assign prot_b_o = out_q;

  // completions count a cycle late, which keeps the memory response ports
  // away from the counters
  logic [NumDone-1:0] done_valid_q, done_err_q;
  logic [NumDone-1:0][IdxWidth-1:0] done_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
      done_err_q   <= '0;
      done_burst_q <= '0;
    end else begin
      done_valid_q <= done_valid_i;
      done_err_q   <= done_err_i;
      done_burst_q <= done_burst_i;
    end
  end

  // per-burst state
  for (genvar entry = 0; entry < BOrderDepth; entry++) begin : gen_entry
    logic add, close, open, linked_here, is_pred, picked, unblock;
    logic [1:0] done_count;
    logic done_err;

    assign open  = push && (head_idx == IdxWidth'(entry));
    assign add   = line_accept && (line_burst_o == IdxWidth'(entry));
    assign close = add && line_last_i;
    assign linked_here = link_valid_q && (link_idx_q == IdxWidth'(entry));
    assign is_pred = link_valid_q && link_found && (link_pred == IdxWidth'(entry))
                     && !link_pred_leaving;
    assign picked = pick_take && (pick_idx == IdxWidth'(entry));
    assign unblock = pick_take && (pick_idx == prev_q[entry]);

    always_comb begin
      done_count = '0;
      done_err   = 1'b0;
      for (int unsigned port = 0; port < NumDone; port++) begin
        if (done_valid_q[port] && done_burst_q[port] == IdxWidth'(entry)) begin
          done_count = done_count + 1'b1;
          done_err   = done_err | done_err_q[port];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry] <= 1'b0;
        closed_q[entry] <= 1'b0;
        err_q[entry] <= 1'b0;
        epoch_q[entry] <= 1'b0;
        blocked_q[entry] <= 1'b0;
        sending_q[entry] <= 1'b0;
        tail_q[entry] <= 1'b0;
        prev_q[entry] <= '0;
        count_q[entry] <= '0;
      end else begin
        if (open) begin
          valid_q[entry] <= 1'b1;
          closed_q[entry] <= line_last_i;
          err_q[entry] <= 1'b0;
          epoch_q[entry] <= line_epoch_i;
          blocked_q[entry] <= 1'b1;
          sending_q[entry] <= 1'b0;
          tail_q[entry] <= 1'b0;
          count_q[entry] <= CountWidth'(1);
        end else begin
          if (send && out_idx_q == IdxWidth'(entry)) valid_q[entry] <= 1'b0;
          if (picked) sending_q[entry] <= 1'b1;
          if (close) closed_q[entry] <= 1'b1;
          if (done_err) err_q[entry] <= 1'b1;
          count_q[entry] <= count_q[entry] + CountWidth'(add) - CountWidth'(done_count);
          if (linked_here) begin
            tail_q[entry] <= 1'b1;
            blocked_q[entry] <= link_found && !link_pred_leaving;
            prev_q[entry] <= link_pred;
          end else if (unblock) begin
            blocked_q[entry] <= 1'b0;
          end
          if (is_pred) tail_q[entry] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (open) id_q[entry] <= line_id_i;
    end

    `ANG_ASSERT(border_done_of_open, done_count != '0 |-> valid_q[entry] && !sending_q[entry])
    `ANG_ASSERT(border_count_no_underflow,
                valid_q[entry] && !add |-> count_q[entry] >= CountWidth'(done_count))
    `ANG_ASSERT(border_blocked_by_live_pred,
                valid_q[entry] && blocked_q[entry] && !linked_here
                |-> valid_q[prev_q[entry]] && !sending_q[prev_q[entry]]
                    && id_q[prev_q[entry]] == id_q[entry])
  end

  always_comb begin
    epoch_busy_o = '0;
    for (int unsigned entry = 0; entry < BOrderDepth; entry++) begin
      if (valid_q[entry]) epoch_busy_o[epoch_q[entry]] = 1'b1;
    end
  end

  `ANG_ASSERT_HANDSHAKE(border_prot_b, prot_b_valid_o, prot_b_ready_i, prot_b_o)
  `ANG_ASSERT(border_line_to_open,
              line_accept && !line_first_i |-> valid_q[current_q] && !closed_q[current_q])
  `ANG_ASSERT(border_open_unused, push |-> !valid_q[head_idx])
  `ANG_ASSERT(border_send_of_picked, send |-> valid_q[out_idx_q] && sending_q[out_idx_q])
  `ANG_ASSERT_ONEHOT0(border_one_tail_per_id, tail_match)

`ifndef ANG_SYNTHESIS
  // every entry is in use, free, or released in the last cycle, so no burst
  // is lost, and an entry in use is never opened again, so none is answered
  // twice
  logic sent_q;
  logic [IdxWidth-1:0] sent_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
      sent_idx_q <= '0;
    end else begin
      sent_q <= send;
      sent_idx_q <= out_idx_q;
    end
  end

  for (genvar entry = 0; entry < BOrderDepth; entry++) begin : gen_accounted
    `ANG_ASSERT(border_entry_accounted,
                valid_q[entry] || u_free.free_o[entry]
                || (sent_q && sent_idx_q == IdxWidth'(entry)))
  end

  // per-id order, checked against acceptance stamps rather than the chain. A
  // burst leaves for the output register only when no older burst of its id
  // is still waiting for it
  longint unsigned stamp_next_q;
  longint unsigned stamp_q[BOrderDepth];
  logic older_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stamp_next_q <= '0;
    else if (push) stamp_next_q <= stamp_next_q + 1;
  end

  always_ff @(posedge clk_i) begin
    if (push) stamp_q[head_idx] <= stamp_next_q;
  end

  always_comb begin
    older_waiting = 1'b0;
    for (int unsigned entry = 0; entry < BOrderDepth; entry++) begin
      if (valid_q[entry] && !sending_q[entry] && IdxWidth'(entry) != pick_idx
          && id_q[entry] == id_q[pick_idx] && stamp_q[entry] < stamp_q[pick_idx]) begin
        older_waiting = 1'b1;
      end
    end
  end

  `ANG_ASSERT(border_id_order, pick_take |-> !older_waiting)

  // a finished burst is picked before the round robin has passed every
  // other entry once
  localparam int unsigned PickWaitMax = BOrderDepth - 1;

  for (genvar entry = 0; entry < BOrderDepth; entry++) begin : gen_pick_wait
    int unsigned passed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) passed_q <= 0;
      else if (!eligible[entry]) passed_q <= 0;
      else if (pick_take && pick_idx != IdxWidth'(entry)) passed_q <= passed_q + 1;
    end

    `ANG_ASSERT(border_pick_wait_bounded, passed_q <= PickWaitMax)
    `ANG_ASSERT(border_eligible_until_picked,
                eligible[entry] && !(pick_take && pick_idx == IdxWidth'(entry))
                |=> eligible[entry])
  end
`endif

endmodule
