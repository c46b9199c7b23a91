module fv_rr_arb #(
    parameter int unsigned Num = 4,
    localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1,
    localparam int unsigned WaitWidth = $clog2(Num + 1)
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [Num-1:0] request_i,
    input logic           accept_i
);

  logic [Num-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;
  logic grant_valid;

  ang_rr_arb #(
      .Num(Num)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .accept_i     (accept_i),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // accepted grants to others while a request waits
  logic [Num-1:0][WaitWidth-1:0] passed_q;

  for (genvar i = 0; i < Num; i++) begin : gen_requester
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) passed_q[i] <= '0;
      else if (!request_i[i] || (grant[i] && accept_i)) passed_q[i] <= '0;
      else if (accept_i && grant_valid) passed_q[i] <= passed_q[i] + 1'b1;
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && !initial_q) begin
        assert (passed_q[i] < Num);
        if (grant[i]) assert (grant_idx == IdxWidth'(i));
        cover (request_i[i] && grant[i] && accept_i && passed_q[i] == Num - 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~request_i) == '0);
      assert (grant_valid == (grant != '0));
      assert (grant_valid == (request_i != '0));
    end
  end

endmodule
