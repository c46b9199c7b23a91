module fifo_bench #(
    parameter int unsigned Width = 2,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   pops_o,
    output int   full_cycles_o
);

  logic clear, push_valid, push_ready, pop_valid, pop_ready;
  logic [Width-1:0] push_data, pop_data;
  logic [CountWidth-1:0] count;

  ang_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // stimulus in phases that fill, drain or mix
  int unsigned push_percent, pop_percent;
  int unsigned phase_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear <= 1'b0;
      push_valid <= 1'b0;
      push_data <= '0;
      pop_ready <= 1'b0;
      push_percent <= 50;
      pop_percent <= 50;
      phase_cycles <= 0;
    end else begin
      if (phase_cycles == 0) begin
        phase_cycles <= $urandom_range(40, 5);
        push_percent <= $urandom_range(100, 0);
        pop_percent  <= $urandom_range(100, 0);
      end else begin
        phase_cycles <= phase_cycles - 1;
      end
      clear <= ($urandom_range(199, 0) == 0);
      push_valid <= ($urandom_range(99, 0) < push_percent);
      push_data <= Width'($urandom);
      pop_ready <= ($urandom_range(99, 0) < pop_percent);
    end
  end

  logic push, pop;
  assign push = push_valid && push_ready && !clear;
  assign pop  = pop_valid && pop_ready && !clear;

  // running totals, which a clear evens out
  int unsigned push_total_q, pop_total_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_total_q <= 0;
      pop_total_q  <= 0;
    end else if (clear) begin
      push_total_q <= push_total_q;
      pop_total_q  <= push_total_q;
    end else begin
      push_total_q <= push_total_q + push;
      pop_total_q  <= pop_total_q + pop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pops_o <= 0;
      full_cycles_o <= 0;
    end else begin
      pops_o <= pops_o + pop;
      full_cycles_o <= full_cycles_o + (push_valid && !push_ready);
    end
  end

  // every entry leaves once, in push order, with its data
  property entry_kept;
    logic [Width-1:0] data;
    int unsigned ticket;
    (push, data = push_data, ticket = push_total_q)
    |=> (pop && pop_total_q == ticket) [-> 1] ##0 (pop_data == data);
  endproperty

  fifo_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear) entry_kept);

  fifo_count_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count) == push_total_q - pop_total_q && count <= Depth);

  fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready == (count != Depth));

  fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid == (count != 0));

  property push_counted;
    push && !pop |=> count == $past(count) + 1;
  endproperty

  fifo_push_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear) push_counted);

endmodule

module tb_fifo;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int pops_depth4, pops_depth3, full_depth4, full_depth3;
  int unsigned cycles;

  always #5 clk = ~clk;

  fifo_bench #(
      .Depth(4)
  ) u_depth4 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pops_o       (pops_depth4),
      .full_cycles_o(full_depth4)
  );

  fifo_bench #(
      .Depth(3)
  ) u_depth3 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pops_o       (pops_depth3),
      .full_cycles_o(full_depth3)
  );

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (pops_depth4 < 1000 || pops_depth3 < 1000 || full_depth4 == 0 || full_depth3 == 0) begin
      $error("stimulus too weak: pops %0d %0d, full cycles %0d %0d", pops_depth4, pops_depth3,
             full_depth4, full_depth3);
    end else begin
      $display("TEST PASSED fifo");
    end
    $finish;
  end

endmodule
