`include "ang_assert.svh"

// w beats in aw order, and bypass aws offered from the head of the queue
// only, when their beats are next on s_axi w
module ang_front_wroute
  import ang_pkg::*;
  import ang_front_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         push_valid_i,
  output logic         push_ready_o,
  input  route_entry_t push_i,
  input  logic         w_valid_i,
  output logic         w_ready_o,
  input  axi_w_t       w_i,
  output logic         byp_aw_valid_o,
  input  logic         byp_aw_ready_i,
  output axi_ax_t      byp_aw_o,
  output logic         byp_w_valid_o,
  input  logic         byp_w_ready_i,
  output axi_w_t       byp_w_o,
  output logic         beat_valid_o,
  input  logic         beat_ready_i,
  output wr_beat_t     beat_o,
  output logic         refused_valid_o,
  input  logic         refused_ready_i,
  output axi_b_t       refused_o
);

  localparam int unsigned PtrWidth = $clog2(RouteDepth);

  route_entry_t entry_q[RouteDepth];
  logic [PtrWidth:0] tail_q, head_q;

  logic head_valid;
  route_entry_t head;

  assign head_valid = (tail_q != head_q);
  assign head = entry_q[head_q[PtrWidth-1:0]];
  assign push_ready_o = (tail_q[PtrWidth-1:0] != head_q[PtrWidth-1:0]) ||
      (tail_q[PtrWidth] == head_q[PtrWidth]);

  // beat position in the head burst
  logic [AxiLenWidth-1:0] beat_q;
  logic [LineOffsetWidth-1:0] offset_q, offset, beat_mask, advance_mask;
  logic [LineOffsetWidth-1:0] beat_step;
  logic [AxiSizeWidth-1:0] size;
  logic [LineOffsetWidth-1:0] lane_low, lane_high;
  logic [StrbWidth-1:0] lanes;
  logic started_q, fixed, last_beat, line_end;

  assign size = (head.ax.size > AxiSizeWidth'(LineOffsetWidth)) ?
      AxiSizeWidth'(LineOffsetWidth) : head.ax.size;
  assign fixed = (head.ax.burst == BurstFixed);
  assign beat_mask = ~({LineOffsetWidth{1'b1}} << size);
  assign beat_step = LineOffsetWidth'(LineBeatsWidth'(1) << size);
  assign offset = started_q ? offset_q : (head.ax.addr[LineOffsetWidth-1:0] & ~beat_mask);
  assign last_beat = (beat_q == head.ax.len);
  assign line_end = last_beat || (head.line_breaks && ((offset | beat_mask) == '1));

  // offset bits that move from beat to beat, which wrap inside a window
  // smaller than a line and stay put for a fixed burst
  always_comb begin
    unique case (head.ax.burst)
      BurstIncr: advance_mask = '1;
      BurstWrap: advance_mask = (LineOffsetWidth'(head.ax.len) << size) | beat_mask;
      default:   advance_mask = '0;
    endcase
  end

  // active byte lanes
  // only the first beat of an incr burst and every beat of a fixed burst
  // start at the unaligned address
  assign lane_low = (!started_q || fixed) ? head.ax.addr[LineOffsetWidth-1:0] : offset;
  assign lane_high = offset | beat_mask;
  assign lanes = ({StrbWidth{1'b1}} << lane_low) & ({StrbWidth{1'b1}} >> (~lane_high));

  // routing
  logic w_take, head_done, refused_push_ready, aw_sent_q;

  assign byp_w_valid_o = w_valid_i && head_valid && (head.path == PathBypass);
  assign byp_w_o = w_i;
  assign beat_valid_o = w_valid_i && head_valid && (head.path == PathProtected);
  assign beat_o = '{data: w_i.data, strb: w_i.strb & lanes, last: line_end};

  always_comb begin
    w_ready_o = 1'b0;
    if (head_valid) begin
      unique case (head.path)
        PathBypass: w_ready_o = byp_w_ready_i;
        PathProtected: w_ready_o = beat_ready_i;
        default: w_ready_o = !last_beat || refused_push_ready;
      endcase
    end
  end

  assign w_take = w_valid_i && w_ready_o;
  assign head_done = w_take && last_beat;

  // refused bursts answer once their last beat is gone
  axi_b_t refused_b;

  assign refused_b = '{id: head.ax.id, resp: head.refuse_resp};

  ang_fifo #(
    .Width($bits(axi_b_t)),
    .Depth(RefuseDepth)
  ) u_refused (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(1'b0),
    .push_valid_i(w_valid_i && head_valid && (head.path == PathRefused) && last_beat),
    .push_ready_o(refused_push_ready),
    .push_data_i(refused_b),
    .pop_valid_o(refused_valid_o),
    .pop_ready_i(refused_ready_i),
    .pop_data_o(refused_o),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // bypass aw
  // the memory port takes the aw together with its first beat
  assign byp_aw_valid_o = head_valid && (head.path == PathBypass) && !aw_sent_q;
  assign byp_aw_o = head.ax;

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      head_q <= '0;
      aw_sent_q <= 1'b0;
      beat_q <= '0;
      started_q <= 1'b0;
    end else begin
      if (push_valid_i && push_ready_o) tail_q <= tail_q + 1'b1;
      if (head_done) begin
        head_q <= head_q + 1'b1;
        beat_q <= '0;
        started_q <= 1'b0;
        aw_sent_q <= 1'b0;
      end else if (w_take) begin
        beat_q <= beat_q + 1'b1;
        started_q <= 1'b1;
      end
      if (byp_aw_valid_o && byp_aw_ready_i && !head_done) aw_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i && push_ready_o) entry_q[tail_q[PtrWidth-1:0]] <= push_i;
    if (w_take) offset_q <= (offset & ~advance_mask) | ((offset + beat_step) & advance_mask);
  end

  `ANG_ASSERT_HANDSHAKE(route_byp_aw, byp_aw_valid_o, byp_aw_ready_i, byp_aw_o)
  `ANG_ASSERT_HANDSHAKE(route_byp_w, byp_w_valid_o, byp_w_ready_i, byp_w_o)
  `ANG_ASSERT_HANDSHAKE(route_beat, beat_valid_o, beat_ready_i, beat_o)
  `ANG_ASSERT(route_no_overflow, (tail_q - head_q) <= (PtrWidth + 1)'(RouteDepth))
  `ANG_ASSERT(route_bypass_aw_first, byp_w_valid_o && byp_w_ready_i |-> aw_sent_q || byp_aw_ready_i)
  `ANG_ASSERT(route_bypass_aw_with_first_beat, byp_aw_valid_o |-> beat_q == '0)
  `ANG_ASSERT(route_wlast_matches, w_take |-> w_i.last == last_beat)
  `ANG_ASSERT(route_head_known, head_valid |-> !$isunknown(head.path))

endmodule
