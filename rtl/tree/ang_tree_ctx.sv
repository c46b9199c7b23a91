`include "ang_assert.svh"

module ang_tree_ctx
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [PageIdxWidth-1:0] range_page_i,

  // counter source, root counters and contexts as the pipeline changes them
  input  logic                                                     source_take_i,
  input  logic                                                     root_write_i,
  input  logic       [        SlotWidth-1:0]                       root_idx_i,
  input  logic                                                     ctx_alloc_i,
  input  logic                                                     ctx_mark_i,
  input  logic       [    SweepCtxWidth-1:0]                       ctx_idx_i,
  input  sweep_ctx_t                                               ctx_new_i,
  input  logic       [LinesPerPageWidth-1:0]                       ctx_line_i,
  input  logic                                                     sweep_done_valid_i,
  input  logic       [    SweepCtxWidth-1:0]                       sweep_done_ctx_i,
  output logic       [       MajorWidth-1:0]                       source_o,
  output logic       [          NumRoot-1:0][NodeCounterWidth-1:0] root_o,
  output sweep_ctx_t [      NumSweepCtx-1:0]                       ctx_o,

  // sweeps as the sweep unit and the command engine see them
  output logic                                             sweep_start_valid_o,
  input  logic                                             sweep_start_ready_i,
  output sweep_start_t                                     sweep_start_o,
  output sweep_swept_t                                     sweep_swept_o,
  output logic         [NumSweepCtx-1:0]                   sweep_busy_o,
  output logic         [NumSweepCtx-1:0][PageIdxWidth-1:0] sweep_page_o,
  output logic         [NumSweepCtx-1:0][  KeyIdWidth-1:0] sweep_key_id_o,
  output logic         [NumSweepCtx-1:0]                   sweep_keyed_o
);

  logic [MajorWidth-1:0] source_q;
  logic [NumRoot-1:0][NodeCounterWidth-1:0] root_q;
  sweep_ctx_t [NumSweepCtx-1:0] ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= MajorWidth'(1);
      root_q <= '0;
      ctx_q <= '0;
    end else begin
      if (source_take_i) source_q <= source_q + 1'b1;
      if (root_write_i) root_q[root_idx_i] <= source_q[NodeCounterWidth-1:0];
      if (sweep_done_valid_i) ctx_q[sweep_done_ctx_i].valid <= 1'b0;
      if (ctx_alloc_i) ctx_q[ctx_idx_i] <= ctx_new_i;
      if (ctx_mark_i) ctx_q[ctx_idx_i].swept[ctx_line_i] <= 1'b1;
    end
  end

  assign source_o = source_q;
  assign root_o = root_q;
  assign ctx_o = ctx_q;

  // swept bits leave from a register of their own
  sweep_swept_t swept_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumSweepCtx; c++) swept_q[c] <= ctx_q[c].swept;
    end
  end
  assign sweep_swept_o = swept_q;

  // contexts as the command engine sees them, from the cycle of the overflow
  for (genvar c = 0; c < NumSweepCtx; c++) begin : gen_ctx_out
    assign sweep_busy_o[c]   = ctx_q[c].valid;
    assign sweep_page_o[c]   = range_page_i | PageIdxWidth'(ctx_q[c].page);
    assign sweep_key_id_o[c] = ctx_q[c].key.key_id;
    assign sweep_keyed_o[c]  = ctx_q[c].valid && ctx_q[c].key.keyed;
  end

  logic sweep_push, sweep_room;
  logic [SweepCtxWidth:0] sweep_count;
  sweep_start_t sweep_entry;
  assign sweep_push = ctx_alloc_i;
  assign sweep_entry.ctx = ctx_idx_i;
  assign sweep_entry.page = range_page_i | PageIdxWidth'(ctx_new_i.page);
  assign sweep_entry.key = ctx_new_i.key;

  ang_fifo #(
    .Width($bits(sweep_start_t)),
    .Depth(NumSweepCtx)
  ) u_sweep_start (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(1'b0),
    .push_valid_i(sweep_push),
    .push_ready_o(sweep_room),
    .push_data_i(sweep_entry),
    .pop_valid_o(sweep_start_valid_o),
    .pop_ready_i(sweep_start_ready_i),
    .pop_data_o(sweep_start_o),
    .count_o(sweep_count)
  );

  `ANG_ASSERT(tree_sweep_room, sweep_push |-> sweep_room)
  `ANG_ASSERT(tree_sweep_bound, sweep_count <= (SweepCtxWidth + 1)'(NumSweepCtx))
  `ANG_ASSERT(tree_sweep_done_busy, sweep_done_valid_i |-> ctx_q[sweep_done_ctx_i].valid)

endmodule
