`include "ang_assert.svh"

module ang_tracker_rob
  import ang_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // allocation at acceptance
    output logic                      head_valid_o,
    output logic [   RobIdxWidth-1:0] head_idx_o,
    input  logic                      alloc_i,
    input  logic [   SIdMaxWidth-1:0] alloc_id_i,
    input  logic [BeatCountWidth-1:0] alloc_beats_i,
    input  logic                      alloc_last_i,
    input  logic                      alloc_epoch_i,

    // completion arriving in the next cycle
    input logic                   next_valid_i,
    input logic [RobIdxWidth-1:0] next_idx_i,

    // completion in this cycle, data combinational from the lanes
    input logic                        complete_valid_i,
    input logic      [RobIdxWidth-1:0] complete_idx_i,
    input axi_resp_e                   complete_resp_i,
    input logic                        complete_poison_i,
    input logic                        complete_zero_i,
    input logic      [  DataWidth-1:0] complete_data_i,
    input logic                        complete_lane_i,
    input logic      [  DataWidth-1:0] complete_lane_data_i,
    input logic      [  DataWidth-1:0] complete_held_data_i,

    output logic    prot_r_valid_o,
    input  logic    prot_r_ready_i,
    output prot_r_t prot_r_o,

    output logic [1:0] epoch_busy_o
);

  typedef enum logic [1:0] {
    SrcDirect = 2'd0,
    SrcRam = 2'd1,
    SrcZero = 2'd2
  } out_src_e;

  logic [RobDepth-1:0] valid_q, done_q, zero_q, poison_q, blocked_q, sending_q;
  logic [RobDepth-1:0] tail_q, has_next_q, epoch_q, last_q;
  axi_resp_e resp_q[RobDepth];
  logic [RobIdxWidth-1:0] next_q[RobDepth];
  logic [SIdMaxWidth-1:0] id_q[RobDepth];
  logic [BeatCountWidth-1:0] beats_q[RobDepth];

  logic alloc_fire;
  logic link_valid_q;
  logic [RobIdxWidth-1:0] link_idx_q;
  logic [SIdMaxWidth-1:0] link_id_q;
  logic [RobDepth-1:0] tail_match;
  logic link_found, link_pred_leaving;
  logic [RobIdxWidth-1:0] link_pred;

  logic out_valid_q, out_held_q, out_direct_q;
  out_src_e out_src_q;
  logic [RobIdxWidth-1:0] out_idx_q;
  axi_resp_e out_resp_q;
  logic out_poison_q;
  logic [DataWidth-1:0] hold_data_q, out_rest_data;
  logic out_lane;
  logic send, out_free;
  logic unblock_valid;
  logic [RobIdxWidth-1:0] unblock_idx;

  logic direct_take;
  logic [RobDepth-1:0] eligible;
  logic [RobIdxWidth-1:0] pick_idx;
  logic pick_take;
  logic [DataWidth-1:0] ram_read_data;

  assign alloc_fire = alloc_i;

  /* verilator lint_off PINCONNECTEMPTY */
  ang_tracker_alloc #(
      .Num(RobDepth),
      .NumRelease(1)
  ) u_free (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_valid_o(head_valid_o),
      .head_idx_o(head_idx_o),
      .alloc_i(alloc_fire),
      .release_valid_i(send),
      .release_idx_i(out_idx_q),
      .free_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // output handshake frees the entry and unblocks its successor
  assign send = out_valid_q && prot_r_ready_i;
  assign out_free = !out_valid_q || prot_r_ready_i;
  assign unblock_valid = send && has_next_q[out_idx_q];
  assign unblock_idx = next_q[out_idx_q];

  // per-id chain, linked the cycle after allocation
  always_comb begin
    tail_match = '0;
    for (int unsigned entry = 0; entry < RobDepth; entry++) begin
      tail_match[entry] = valid_q[entry] && tail_q[entry] && (id_q[entry] == link_id_q)
                          && (RobIdxWidth'(entry) != link_idx_q);
    end
  end

  always_comb begin
    link_found = 1'b0;
    link_pred  = '0;
    for (int unsigned entry = 0; entry < RobDepth; entry++) begin
      if (tail_match[entry]) begin
        link_found = 1'b1;
        link_pred  = RobIdxWidth'(entry);
      end
    end
  end

  assign link_pred_leaving = send && (out_idx_q == link_pred);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_idx_q <= '0;
      link_id_q <= '0;
    end else begin
      link_valid_q <= alloc_fire;
      if (alloc_fire) begin
        link_idx_q <= head_idx_o;
        link_id_q  <= alloc_id_i;
      end
    end
  end

  // entries ready to leave from the data store, chosen a cycle ahead so the
  // choice and the store read sit in different cycles
  logic next_pick_valid, pick_valid_q, pick_load;
  logic [RobIdxWidth-1:0] next_pick_idx, pick_idx_q;

  always_comb begin
    for (int unsigned entry = 0; entry < RobDepth; entry++) begin
      eligible[entry] = valid_q[entry] && done_q[entry] && !blocked_q[entry] && !sending_q[entry];
    end
  end

  ang_tracker_arb #(
      .Num(RobDepth)
  ) u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(eligible),
      .accept_i(pick_load),
      .grant_idx_o(next_pick_idx),
      .grant_valid_o(next_pick_valid)
  );

  // a completion due next cycle goes straight out when its id allows it
  assign direct_take = out_free && next_valid_i
                       && (!blocked_q[next_idx_i] || (unblock_valid && unblock_idx == next_idx_i));
  assign pick_take = out_free && !direct_take && pick_valid_q;
  assign pick_idx = pick_idx_q;
  assign pick_load = !pick_valid_q || pick_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
    end else if (pick_load) begin
      // the entry leaving now is still eligible this cycle and is not kept
      pick_valid_q <= next_pick_valid && !(pick_take && next_pick_idx == pick_idx_q);
      pick_idx_q   <= next_pick_idx;
    end
  end

  ang_ram_1r1w #(
      .Depth(RobDepth),
      .Width(DataWidth)
  ) u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_en_i(pick_take && !zero_q[pick_idx]),
      .read_addr_i(pick_idx),
      .read_data_o(ram_read_data),
      .write_en_i(complete_valid_i && !complete_zero_i),
      .write_addr_i(complete_idx_i),
      .write_data_i(complete_data_i),
      .write_mask_i('1)
  );

  // output register state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_held_q <= 1'b0;
      out_direct_q <= 1'b0;
      out_src_q <= SrcZero;
      out_idx_q <= '0;
      out_resp_q <= RespOkay;
      out_poison_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_held_q   <= 1'b0;
        out_valid_q  <= direct_take || pick_take;
        out_direct_q <= direct_take || (!pick_take && out_src_q == SrcDirect);
        if (direct_take) begin
          out_src_q <= SrcDirect;
          out_idx_q <= next_idx_i;
        end else if (pick_take) begin
          out_src_q <= zero_q[pick_idx] ? SrcZero : SrcRam;
          out_idx_q <= pick_idx;
          out_resp_q <= resp_q[pick_idx];
          out_poison_q <= poison_q[pick_idx];
        end
      end else if (!out_held_q) begin
        out_held_q   <= 1'b1;
        out_direct_q <= 1'b0;
        out_resp_q   <= prot_r_o.resp;
        out_poison_q <= prot_r_o.poison;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_q && !prot_r_ready_i && !out_held_q) hold_data_q <= prot_r_o.data;
  end

  // every source but the lane result
  always_comb begin
    if (out_held_q) begin
      out_rest_data = hold_data_q;
    end else begin
      unique case (out_src_q)
        SrcDirect: out_rest_data = complete_held_data_i;
        SrcRam:    out_rest_data = ram_read_data;
        default:   out_rest_data = '0;
      endcase
    end
  end

  // The lane result passes a select of its own, last, on registers alone.
  // complete_lane_i comes from a register apart from the slot data's source,
  // because on a shared select synthesis merges this choice with the slot
  // data's, which sits among the stores it feeds, far from the pins.
  assign out_lane = out_direct_q && complete_lane_i;

  always_comb begin
    prot_r_o.id = id_q[out_idx_q];
    prot_r_o.beats = beats_q[out_idx_q];
    prot_r_o.last = last_q[out_idx_q];
    prot_r_o.resp = out_direct_q ? complete_resp_i : out_resp_q;
    prot_r_o.poison = out_direct_q ? complete_poison_i : out_poison_q;
    prot_r_o.data = out_lane ? complete_lane_data_i : out_rest_data;
  end
  assign prot_r_valid_o = out_valid_q;

  // entry state
  for (genvar entry = 0; entry < RobDepth; entry++) begin : gen_entry
    logic opened, completing, leaving, linked_here, is_pred;

    assign opened = alloc_fire && (head_idx_o == RobIdxWidth'(entry));
    assign completing = complete_valid_i && (complete_idx_i == RobIdxWidth'(entry));
    assign leaving = send && (out_idx_q == RobIdxWidth'(entry));
    assign linked_here = link_valid_q && (link_idx_q == RobIdxWidth'(entry));
    assign is_pred = link_valid_q && link_found && (link_pred == RobIdxWidth'(entry))
                     && !link_pred_leaving;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry] <= 1'b0;
        done_q[entry] <= 1'b0;
        zero_q[entry] <= 1'b0;
        poison_q[entry] <= 1'b0;
        blocked_q[entry] <= 1'b0;
        sending_q[entry] <= 1'b0;
        tail_q[entry] <= 1'b0;
        has_next_q[entry] <= 1'b0;
        epoch_q[entry] <= 1'b0;
        last_q[entry] <= 1'b0;
        resp_q[entry] <= RespOkay;
        next_q[entry] <= '0;
      end else begin
        if (opened) begin
          valid_q[entry] <= 1'b1;
          done_q[entry] <= 1'b0;
          sending_q[entry] <= 1'b0;
          blocked_q[entry] <= 1'b1;
          tail_q[entry] <= 1'b0;
          has_next_q[entry] <= 1'b0;
          epoch_q[entry] <= alloc_epoch_i;
          last_q[entry] <= alloc_last_i;
        end else begin
          if (leaving) valid_q[entry] <= 1'b0;
          if (completing) begin
            done_q[entry]   <= 1'b1;
            zero_q[entry]   <= complete_zero_i;
            poison_q[entry] <= complete_poison_i;
            resp_q[entry]   <= complete_resp_i;
          end
          if ((direct_take && next_idx_i == RobIdxWidth'(entry))
              || (pick_take && pick_idx == RobIdxWidth'(entry))) begin
            sending_q[entry] <= 1'b1;
          end
          if (linked_here) begin
            tail_q[entry] <= 1'b1;
            blocked_q[entry] <= link_found && !link_pred_leaving;
          end else if (unblock_valid && unblock_idx == RobIdxWidth'(entry)) begin
            blocked_q[entry] <= 1'b0;
          end
          if (is_pred) begin
            tail_q[entry] <= 1'b0;
            has_next_q[entry] <= 1'b1;
            next_q[entry] <= link_idx_q;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (opened) begin
        id_q[entry] <= alloc_id_i;
        beats_q[entry] <= alloc_beats_i;
      end
    end

    `ANG_ASSERT(rob_complete_once, completing |-> valid_q[entry] && !done_q[entry])
  end

  always_comb begin
    epoch_busy_o = '0;
    for (int unsigned entry = 0; entry < RobDepth; entry++) begin
      if (valid_q[entry]) epoch_busy_o[epoch_q[entry]] = 1'b1;
    end
  end

  `ANG_ASSERT_HANDSHAKE(rob_prot_r, prot_r_valid_o, prot_r_ready_i, prot_r_o)
  `ANG_ASSERT(rob_alloc_has_entry, alloc_i |-> head_valid_o)
  `ANG_ASSERT(
      rob_complete_parts,
      complete_valid_i |-> complete_data_i == (complete_lane_i ? complete_lane_data_i : complete_held_data_i))
  `ANG_ASSERT(rob_direct_completes, direct_take |=> complete_valid_i && complete_idx_i == $past
                                    (next_idx_i))
  `ANG_ASSERT(rob_direct_out, out_direct_q == (out_src_q == SrcDirect && !out_held_q))
  `ANG_ASSERT_ONEHOT0(rob_one_tail_per_id, tail_match)
  `ANG_ASSERT(
      rob_pick_ready,
      pick_valid_q |-> valid_q[pick_idx_q] && done_q[pick_idx_q] && !blocked_q[pick_idx_q] && !sending_q[pick_idx_q])

endmodule
