`include "ang_assert.svh"

module ang_tracker_sweep_store
  import ang_pkg::*;
  import ang_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // committed sweep lines
    input logic                    push_i,
    input logic [LockIdxWidth-1:0] push_lock_i,
    input logic [LineIdxWidth-1:0] push_line_i,
    input logic                    push_need_store_i,
    input logic [   DataWidth-1:0] push_data_i,
    input logic [    NumLocks-1:0] stored_i,

    // write responses of the commit records
    input  logic                    rsp_take_i,
    input  logic                    rsp_sweep_i,
    input  logic                    rsp_err_i,
    input  logic                    rsp_last_i,
    input  logic [LockIdxWidth-1:0] rsp_lock_i,
    output logic                    rsp_retry_o,
    output logic                    rsp_retry_pass_o,

    output logic        reenc_wr_req_valid_o,
    input  logic        reenc_wr_req_ready_i,
    output mem_wr_req_t reenc_wr_req_o
);

  localparam int unsigned SlotIdxWidth = $clog2(SweepQueueDepth);

  logic [SweepQueueDepth-1:0] busy_q, due_q, retried_q, need_store_q, ready, rsp_match;
  logic [LockIdxWidth-1:0] lock_q[SweepQueueDepth];
  logic [LineIdxWidth-1:0] line_q[SweepQueueDepth];
  logic [SlotIdxWidth-1:0] free_slot, pick_slot, rsp_slot, out_slot_q;
  logic free_any, pick_valid, pick, out_valid_q;
  logic [DataWidth-1:0] out_data;

  always_comb begin
    free_slot = '0;
    free_any  = 1'b0;
    rsp_slot  = '0;
    for (int slot = SweepQueueDepth - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_slot = SlotIdxWidth'(slot);
        free_any  = 1'b1;
      end
      if (rsp_match[slot]) rsp_slot = SlotIdxWidth'(slot);
    end
  end

  // a line goes out once its tag is in the tree
  for (genvar slot = 0; slot < SweepQueueDepth; slot++) begin : gen_slot_state
    assign ready[slot] = due_q[slot] && (!need_store_q[slot] || stored_i[lock_q[slot]]);
    assign rsp_match[slot] = busy_q[slot] && (lock_q[slot] == rsp_lock_i);
  end

  // the memory port's ready only enables the pointer of this arbiter, because
  // the common arbiter's wrap test sat behind it and left the port little of
  // its share
  ang_tracker_arb #(
      .Num(SweepQueueDepth)
  ) u_sweep_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(ready),
      .accept_i(pick),
      .grant_idx_o(pick_slot),
      .grant_valid_o(pick_valid)
  );

  assign pick = pick_valid && (!out_valid_q || reenc_wr_req_ready_i);

  // the first error b of a sweep line sends it again instead of ending it
  assign rsp_retry_o = rsp_take_i && rsp_sweep_i && rsp_err_i && !retried_q[rsp_slot];
  assign rsp_retry_pass_o = rsp_last_i && rsp_sweep_i && !rsp_err_i && retried_q[rsp_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      due_q <= '0;
      retried_q <= '0;
      need_store_q <= '0;
      out_valid_q <= 1'b0;
      out_slot_q <= '0;
    end else begin
      if (pick) begin
        due_q[pick_slot] <= 1'b0;
        out_slot_q <= pick_slot;
      end
      if (!out_valid_q || reenc_wr_req_ready_i) out_valid_q <= pick;
      if (rsp_retry_o) begin
        due_q[rsp_slot] <= 1'b1;
        retried_q[rsp_slot] <= 1'b1;
      end
      if (rsp_last_i && rsp_sweep_i) busy_q[rsp_slot] <= 1'b0;
      if (push_i) begin
        busy_q[free_slot] <= 1'b1;
        due_q[free_slot] <= 1'b1;
        retried_q[free_slot] <= 1'b0;
        need_store_q[free_slot] <= push_need_store_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      lock_q[free_slot] <= push_lock_i;
      line_q[free_slot] <= push_line_i;
    end
  end

  ang_ram_1r1w #(
      .Depth(SweepQueueDepth),
      .Width(DataWidth)
  ) u_sweep_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_en_i(pick),
      .read_addr_i(pick_slot),
      .read_data_o(out_data),
      .write_en_i(push_i),
      .write_addr_i(free_slot),
      .write_data_i(push_data_i),
      .write_mask_i('1)
  );

  assign reenc_wr_req_valid_o = out_valid_q;
  assign reenc_wr_req_o = '{
          tag: EngineTagWidth'(lock_q[out_slot_q]),
          line: line_q[out_slot_q],
          data: out_data,
          strb: '1
      };

  `ANG_ASSERT(crypto_sweep_slot_free, push_i |-> free_any)
  `ANG_ASSERT(crypto_sweep_b_known, rsp_take_i && rsp_sweep_i |-> rsp_match != '0)
  `ANG_ASSERT(crypto_sweep_one_slot, $onehot0(rsp_match))
  `ANG_ASSERT(crypto_sweep_not_twice, pick |-> busy_q[pick_slot])

endmodule
