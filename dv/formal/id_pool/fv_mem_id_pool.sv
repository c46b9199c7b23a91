module fv_mem_id_pool
  import ang_pkg::*;
#(
    localparam int unsigned IdxWidth = $clog2(NumMemWriteIds)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      alloc_i,
    input logic [EngineTagWidth-1:0] alloc_tag_i,
    input logic                      free_i,
    input logic [      IdxWidth-1:0] free_idx_i,
    input logic [      IdxWidth-1:0] watch_i
);

  logic head_valid;
  logic [IdxWidth-1:0] head;
  logic [EngineTagWidth-1:0] free_tag;

  ang_mem_id_pool u_pool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .head_valid_o(head_valid),
      .head_o      (head),
      .alloc_i     (alloc_i),
      .alloc_tag_i (alloc_tag_i),
      .free_i      (free_i),
      .free_idx_i  (free_idx_i),
      .free_tag_o  (free_tag)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // ids handed out and not yet returned
  logic [NumMemWriteIds-1:0] busy_q, returned_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      returned_q <= '0;
    end else begin
      for (int i = 0; i < NumMemWriteIds; i++) begin
        if (alloc_i && head == IdxWidth'(i)) busy_q[i] <= 1'b1;
        else if (free_i && free_idx_i == IdxWidth'(i)) busy_q[i] <= 1'b0;
        returned_q[i] <= free_i && free_idx_i == IdxWidth'(i);
      end
    end
  end

  // the client takes the head only when it is offered, and the memory
  // returns only ids that are out
  always_comb begin
    if (rst_ni && alloc_i) assume (head_valid);
    if (rst_ni && free_i) assume (32'(free_idx_i) < NumMemWriteIds && busy_q[free_idx_i]);
  end

  // one id followed through, with the tag given at its allocation
  logic [IdxWidth-1:0] watch_q;
  logic [EngineTagWidth-1:0] watch_tag_q;
  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
    if (alloc_i && head == watch_i) watch_tag_q <= alloc_tag_i;
  end
  always_comb begin
    assume (32'(watch_i) < NumMemWriteIds);
    if (!initial_q) assume (watch_i == watch_q);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      // no id out twice
      if (head_valid) assert (32'(head) < NumMemWriteIds && !busy_q[head]);

      // nothing lost, so the head is empty only while every id is out or has
      // come back in the cycle before
      if (!head_valid) assert ((busy_q | returned_q) == '1);

      // tags come back with their id
      if (free_i && free_idx_i == watch_i) assert (free_tag == watch_tag_q);

      // pool state matches the ids out, which makes the proof inductive
      assert (u_pool.free_q == ~busy_q);
      assert (!u_pool.head_valid_q || u_pool.free_q[u_pool.head_q]);
      if (busy_q[watch_q]) assert (u_pool.tag_q[watch_q] == watch_tag_q);

      cover (alloc_i && free_i && busy_q[watch_q]);
      cover (free_i && free_idx_i == watch_i && alloc_i && returned_q != 0);
    end
  end

endmodule
