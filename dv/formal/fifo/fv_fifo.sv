module fv_fifo #(
    parameter int unsigned Width = 2,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear_i,
    input logic             push_valid_i,
    input logic [Width-1:0] push_data_i,
    input logic             pop_ready_i,
    input logic             pick_first_i,
    input logic             pick_second_i
);

  logic push_ready, pop_valid;
  logic [     Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  ang_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  logic push, pop;
  assign push = push_valid_i && push_ready && !clear_i;
  assign pop  = pop_valid && pop_ready_i && !clear_i;

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // entries held, as the producer and consumer see them
  logic [CountWidth:0] held_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else if (clear_i) held_q <= '0;
    else held_q <= held_q + push - pop;
  end

  // two tracked entries, the second pushed after the first, each with its
  // data and the number of entries ahead of it
  logic first_q, second_q;
  logic [Width-1:0] first_data_q, second_data_q;
  logic [CountWidth:0] first_ahead_q, second_ahead_q;
  logic take_first, take_second;

  assign take_first  = pick_first_i && push && !first_q && !second_q;
  assign take_second = pick_second_i && push && first_q && !second_q;

  fv_queue_watch #(
      .Width(Width),
      .AheadWidth(CountWidth + 1)
  ) u_first (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .take_i    (take_first),
      .data_i    (push_data_i),
      .ahead_i   (held_q - pop),
      .pop_i     (pop),
      .watching_o(first_q),
      .data_o    (first_data_q),
      .ahead_o   (first_ahead_q)
  );

  fv_queue_watch #(
      .Width(Width),
      .AheadWidth(CountWidth + 1)
  ) u_second (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .take_i    (take_second),
      .data_i    (push_data_i),
      .ahead_i   (held_q - pop),
      .pop_i     (pop),
      .watching_o(second_q),
      .data_o    (second_data_q),
      .ahead_o   (second_ahead_q)
  );

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      // no overflow or underflow
      assert (count == held_q[CountWidth-1:0] && held_q <= Depth);
      assert (push_ready == (held_q != Depth));
      assert (pop_valid == (held_q != 0));

      // tracked entries leave in order, with their data, exactly once
      if (pop && first_q && first_ahead_q == 0) assert (pop_data == first_data_q);
      if (pop && second_q && second_ahead_q == 0) assert (pop_data == second_data_q);
      if (first_q && second_q) assert (second_ahead_q > first_ahead_q);
      if (first_q) assert (first_ahead_q < held_q);
      if (second_q) assert (second_ahead_q < held_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      cover (second_q && second_ahead_q == 0 && pop && held_q == 1);
      cover (held_q == Depth && push_valid_i && pop_ready_i);
    end
  end

endmodule
