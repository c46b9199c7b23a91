module fv_skid #(
    parameter int unsigned Width = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             pick_first_i,
    input logic             pick_second_i
);

  logic in_ready, out_valid;
  logic [Width-1:0] out_data;

  ang_skid #(
      .Width(Width)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  logic push, pop;
  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // entries held, and the output as last offered
  logic [1:0] held_q;
  logic stalled_q;
  logic [Width-1:0] stalled_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      stalled_q <= 1'b0;
    end else begin
      held_q <= held_q + push - pop;
      stalled_q <= out_valid && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) stalled_data_q <= out_data;

  // two tracked entries, the second pushed after the first, each with its
  // data and the number of entries ahead of it
  logic first_q, second_q;
  logic [Width-1:0] first_data_q, second_data_q;
  logic [1:0] first_ahead_q, second_ahead_q;
  logic take_first, take_second;

  assign take_first  = pick_first_i && push && !first_q && !second_q;
  assign take_second = pick_second_i && push && first_q && !second_q;

  fv_queue_watch #(
      .Width(Width),
      .AheadWidth(2)
  ) u_first (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .take_i    (take_first),
      .data_i    (in_data_i),
      .ahead_i   (held_q - pop),
      .pop_i     (pop),
      .watching_o(first_q),
      .data_o    (first_data_q),
      .ahead_o   (first_ahead_q)
  );

  fv_queue_watch #(
      .Width(Width),
      .AheadWidth(2)
  ) u_second (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .take_i    (take_second),
      .data_i    (in_data_i),
      .ahead_i   (held_q - pop),
      .pop_i     (pop),
      .watching_o(second_q),
      .data_o    (second_data_q),
      .ahead_o   (second_ahead_q)
  );

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      // two entries at most, ready while one is free, valid while one is
      // held, and an offer held until taken
      assert (held_q <= 2);
      assert (out_valid == (held_q != 0));
      assert (in_ready == (held_q != 2));
      if (stalled_q) assert (out_valid && out_data == stalled_data_q);

      // tracked entries leave in order, with their data, exactly once
      if (pop && first_q && first_ahead_q == 0) assert (out_data == first_data_q);
      if (pop && second_q && second_ahead_q == 0) assert (out_data == second_data_q);
      if (first_q && second_q) assert (second_ahead_q > first_ahead_q);
      if (first_q) assert (first_ahead_q < held_q);
      if (second_q) assert (second_ahead_q < held_q);

      cover (second_q && second_ahead_q == 0 && pop && held_q == 2);
      cover (held_q == 2 && in_valid_i && out_ready_i);
    end
  end

endmodule
