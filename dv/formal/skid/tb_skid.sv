module tb_skid;

  localparam int unsigned Width = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;

  always #5 clk = ~clk;

  logic in_valid, in_ready, out_valid, out_ready;
  logic [Width-1:0] in_data, out_data;

  ang_skid #(
      .Width(Width)
  ) u_skid (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  // the producer keeps its offer until it is taken, as the rules require
  int unsigned push_percent, pop_percent, phase_cycles, full_cycles, pops;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_data <= '0;
      out_ready <= 1'b0;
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
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99, 0) < push_percent);
        in_data  <= Width'($urandom);
      end
      out_ready <= ($urandom_range(99, 0) < pop_percent);
    end
  end

  logic push, pop;
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  int unsigned push_total_q, pop_total_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_total_q <= 0;
      pop_total_q <= 0;
      full_cycles <= 0;
      pops <= 0;
    end else begin
      push_total_q <= push_total_q + push;
      pop_total_q <= pop_total_q + pop;
      full_cycles <= full_cycles + (in_valid && !in_ready);
      pops <= pops + pop;
    end
  end

  // every entry leaves once, in order, with its data
  property entry_kept;
    logic [Width-1:0] data;
    int unsigned ticket;
    (push, data = in_data, ticket = push_total_q)
    |=> (pop && pop_total_q == ticket) [-> 1] ##0 (out_data == data);
  endproperty

  skid_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n) entry_kept);

  skid_two_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_total_q - pop_total_q <= 2 && out_valid == (push_total_q != pop_total_q)
    && in_ready == (push_total_q - pop_total_q != 2));

  property offer_held;
    out_valid && !out_ready |=> out_valid && $stable(out_data);
  endproperty

  skid_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) offer_held);

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (pops < 1000 || full_cycles < 100) begin
      $error("stimulus too weak: %0d pops, %0d cycles full", pops, full_cycles);
    end else begin
      $display("TEST PASSED skid");
    end
    $finish;
  end

endmodule
