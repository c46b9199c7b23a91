module tb_mem_id_pool;

  import ang_pkg::*;

  localparam int unsigned IdxWidth = $clog2(NumMemWriteIds);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;

  always #5 clk = ~clk;

  logic head_valid, alloc, free;
  logic [IdxWidth-1:0] head, free_idx;
  logic [EngineTagWidth-1:0] alloc_tag, free_tag;

  ang_mem_id_pool u_pool (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .head_valid_o(head_valid),
      .head_o      (head),
      .alloc_i     (alloc),
      .alloc_tag_i (alloc_tag),
      .free_i      (free),
      .free_idx_i  (free_idx),
      .free_tag_o  (free_tag)
  );

  // ids out, as the client sees them
  logic [NumMemWriteIds-1:0] busy_q, returned_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      returned_q <= '0;
    end else begin
      for (int i = 0; i < NumMemWriteIds; i++) begin
        if (alloc && head == IdxWidth'(i)) busy_q[i] <= 1'b1;
        else if (free && free_idx == IdxWidth'(i)) busy_q[i] <= 1'b0;
        returned_q[i] <= free && free_idx == IdxWidth'(i);
      end
    end
  end

  // the memory returns a random outstanding id, and alternating phases fill
  // the pool or drain it
  int unsigned alloc_percent, free_percent, empty_cycles, allocs;
  int unsigned alloc_roll, free_roll, pick;

  always_ff @(posedge clk) begin
    alloc_roll <= $urandom_range(99, 0);
    free_roll <= $urandom_range(99, 0);
    pick <= $urandom_range(NumMemWriteIds - 1, 0);
    alloc_tag <= EngineTagWidth'($urandom);
  end

  always_comb begin
    alloc = rst_n && head_valid && (alloc_roll < alloc_percent);
    free = rst_n && busy_q != '0 && (free_roll < free_percent);
    free_idx = '0;
    for (int i = NumMemWriteIds - 1; i >= 0; i--) begin
      if (busy_q[(pick+i)%NumMemWriteIds]) free_idx = IdxWidth'((pick + i) % NumMemWriteIds);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_percent <= 90;
      free_percent <= 10;
      empty_cycles <= 0;
      allocs <= 0;
    end else begin
      if ($urandom_range(299, 0) == 0) begin
        alloc_percent <= $urandom_range(100, 0);
        free_percent  <= $urandom_range(100, 0);
      end
      empty_cycles <= empty_cycles + !head_valid;
      allocs <= allocs + alloc;
    end
  end

  pool_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({head_valid, head}));

  pool_no_double_allocation :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> 32'(head) < NumMemWriteIds && !busy_q[head]);

  pool_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    (~busy_q & ~returned_q) != '0 |-> head_valid);

  pool_returns_to_head :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid && free |=> ##1 head_valid);

  property tag_kept;
    logic [IdxWidth-1:0] id;
    logic [EngineTagWidth-1:0] tag;
    (alloc, id = head, tag = alloc_tag) |=> (free && free_idx == id) [-> 1] ##0 free_tag == tag;
  endproperty

  pool_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tag_kept);

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (empty_cycles < 10 || allocs < 5000) begin
      $error("stimulus too weak: %0d cycles with the pool empty, %0d allocations", empty_cycles,
             allocs);
    end else begin
      $display("TEST PASSED mem_id_pool");
    end
    $finish;
  end

endmodule
