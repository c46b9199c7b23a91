`include "ang_assert.svh"

module ang_mem_id_pool
  import ang_pkg::*;
#(
  localparam int unsigned PoolIdxWidth = $clog2(NumMemWriteIds)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  output logic                      head_valid_o,
  output logic [  PoolIdxWidth-1:0] head_o,
  input  logic                      alloc_i,
  input  logic [EngineTagWidth-1:0] alloc_tag_i,
  input  logic                      free_i,
  input  logic [  PoolIdxWidth-1:0] free_idx_i,
  output logic [EngineTagWidth-1:0] free_tag_o
);

  logic [NumMemWriteIds-1:0] free_d, free_q;
  logic [NumMemWriteIds-1:0] candidates;
  logic [PoolIdxWidth-1:0] head_d, head_q, next_head;
  logic head_valid_d, head_valid_q, next_head_valid;
  logic [EngineTagWidth-1:0] tag_q[NumMemWriteIds];

  assign head_valid_o = head_valid_q;
  assign head_o = head_q;

  // the head is chosen a cycle ahead from the free set without the current
  // head, so an allocation only selects between two registers
  always_comb begin
    candidates = free_q;
    if (head_valid_q) candidates[head_q] = 1'b0;
  end

  always_comb begin
    next_head = '0;
    next_head_valid = 1'b0;
    for (int i = NumMemWriteIds - 1; i >= 0; i--) begin
      if (candidates[i]) begin
        next_head = PoolIdxWidth'(i);
        next_head_valid = 1'b1;
      end
    end
  end

  always_comb begin
    free_d = free_q;
    head_d = head_q;
    head_valid_d = head_valid_q;
    if (alloc_i) free_d[head_q] = 1'b0;
    if (free_i) free_d[free_idx_i] = 1'b1;
    if (alloc_i || !head_valid_q) begin
      head_d = next_head;
      head_valid_d = next_head_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      head_q <= '0;
      head_valid_q <= 1'b1;
    end else begin
      free_q <= free_d;
      head_q <= head_d;
      head_valid_q <= head_valid_d;
    end
  end

  // client tags
  always_ff @(posedge clk_i) begin
    if (alloc_i) tag_q[head_q] <= alloc_tag_i;
  end

  assign free_tag_o = (32'(free_idx_i) < NumMemWriteIds) ? tag_q[free_idx_i] : '0;

  `ANG_ASSERT(pool_alloc_from_free, alloc_i |-> head_valid_q && free_q[head_q])
  `ANG_ASSERT(pool_head_is_free, head_valid_q |-> free_q[head_q])
  `ANG_ASSERT(pool_free_in_range, free_i |-> 32'(free_idx_i) < NumMemWriteIds)
  `ANG_ASSERT(pool_free_outstanding, free_i |-> !free_q[free_idx_i])
  `ANG_ASSERT_KNOWN(pool_control_known, {alloc_i, free_i})

endmodule
