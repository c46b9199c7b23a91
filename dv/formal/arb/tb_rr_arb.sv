module rr_arb_bench #(
    parameter int unsigned Num = 4,
    localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   full_load_o
);

  logic [Num-1:0] request, grant;
  logic [IdxWidth-1:0] grant_idx;
  logic accept, grant_valid;

  ang_rr_arb #(
      .Num(Num)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request),
      .accept_i     (accept),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  // requesters mostly hold until served, and sometimes withdraw
  int unsigned load_percent;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request <= '0;
      load_percent <= 50;
    end else begin
      if ($urandom_range(63, 0) == 0) load_percent <= $urandom_range(100, 10);
      for (int i = 0; i < Num; i++) begin
        if (grant[i] && accept) request[i] <= ($urandom_range(99, 0) < load_percent);
        else if (request[i]) request[i] <= ($urandom_range(99, 0) != 0);
        else request[i] <= ($urandom_range(99, 0) < load_percent);
      end
    end
  end

  always_ff @(posedge clk_i) accept <= ($urandom_range(3, 0) != 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) full_load_o <= 0;
    else if (request == '1 && accept) full_load_o <= full_load_o + 1;
  end

  arb_grant_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  arb_grant_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant & ~request) == '0);

  arb_work_conserving: assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_valid == (request != '0) && grant_valid == (grant != '0));

  for (genvar i = 0; i < Num; i++) begin : gen_requester
    arb_index: assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant[i] |-> grant_idx == IdxWidth'(i));

    // a held request sees at most Num - 1 other grants accepted before its own
    arb_bounded_wait: assert property (@(posedge clk_i) disable iff (!rst_ni)
      not strong((request[i] && !(grant[i] && accept)) throughout
                 (accept && grant_valid) [-> Num]));
  end

endmodule

module tb_rr_arb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int full_num4, full_num3;
  int unsigned cycles;

  always #5 clk = ~clk;

  rr_arb_bench #(
      .Num(4)
  ) u_num4 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .full_load_o(full_num4)
  );

  rr_arb_bench #(
      .Num(3)
  ) u_num3 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .full_load_o(full_num3)
  );

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (full_num4 < 100 || full_num3 < 100) begin
      $error("stimulus too weak: %0d and %0d accepts under full load", full_num4, full_num3);
    end else begin
      $display("TEST PASSED rr_arb");
    end
    $finish;
  end

endmodule
