module mem_arb_bench
  import ang_pkg::*;
#(
    localparam int unsigned NumClasses = 4,
    localparam int unsigned CapWidth = 4,
    localparam int unsigned FairWait = 2,
    localparam int unsigned CappedWait = 33
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   capped_turns_o,
    output int   longest_wait_o
);

  localparam logic [NumClasses-1:0] CappedBits = (NumClasses'(1) << ClassMeta)
                                                 | (NumClasses'(1) << ClassReenc);

  logic [NumClasses-1:0] request, grant;
  logic [CapWidth-1:0] meta_cap;
  logic accept, granted, capped_grant, others_waiting;

  ang_mem_arb u_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .meta_cap_i(meta_cap),
      .request_i (request),
      .accept_i  (accept),
      .grant_o   (grant)
  );

  assign granted = accept && (grant != '0);
  assign capped_grant = (grant & CappedBits) != '0;
  assign others_waiting = (request & ~CappedBits) != '0;

  // the capped classes request most of the time and the bypass and data
  // classes often, so that the cap closes; requests mostly hold until served
  int unsigned load_percent;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request <= '0;
      load_percent <= 70;
      meta_cap <= CapWidth'(1);
    end else begin
      if ($urandom_range(255, 0) == 0) load_percent <= $urandom_range(100, 40);
      if ($urandom_range(1023, 0) == 0) meta_cap <= CapWidth'($urandom_range(3, 0));
      for (int i = 0; i < NumClasses; i++) begin
        if (grant[i] && accept) request[i] <= ($urandom_range(99, 0) < load_percent);
        else if (request[i]) request[i] <= ($urandom_range(199, 0) != 0);
        else request[i] <= ($urandom_range(99, 0) < load_percent);
      end
    end
  end

  always_ff @(posedge clk_i) accept <= ($urandom_range(3, 0) != 0);

  // share in force, one cycle after the configuration
  logic [CapWidth-1:0] share_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) share_q <= CapWidth'(1);
    else share_q <= (meta_cap == '0) ? CapWidth'(1) : meta_cap;
  end

  // stimulus reach: turns taken with both capped classes up, and waits
  int unsigned waited [NumClasses];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capped_turns_o <= 0;
      longest_wait_o <= 0;
      for (int i = 0; i < NumClasses; i++) waited[i] <= 0;
    end else begin
      if (granted && capped_grant && request[ClassMeta] && request[ClassReenc] && others_waiting) begin
        capped_turns_o <= capped_turns_o + 1;
      end
      for (int i = 0; i < NumClasses; i++) begin
        if (!request[i] || (granted && grant[i])) waited[i] <= 0;
        else if (granted) waited[i] <= waited[i] + 1;
        if (CappedBits[i] && granted && grant[i] && waited[i] > longest_wait_o) begin
          longest_wait_o <= waited[i];
        end
      end
    end
  end

  arb_grant_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  arb_grant_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant & ~request) == '0);

  arb_work_conserving: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (request != '0) == (grant != '0));

  // with a share of 1, the 15 grants after a capped grant made while others
  // waited hold no other such grant
  logic marked;
  assign marked = granted && capped_grant && others_waiting && (share_q == CapWidth'(1));

  arb_share_kept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    marked |=> !marked throughout granted [-> 15]);

  // a capped class granted last is passed over while the other one requests
  for (genvar c = ClassMeta; c <= ClassReenc; c++) begin : gen_capped
    localparam int unsigned Other = (c == ClassMeta) ? ClassReenc : ClassMeta;

    arb_capped_turns: assert property (@(posedge clk_i) disable iff (!rst_ni)
      granted && grant[c] |=> (!(granted && grant[c] && request[Other]))
                              until_with (granted && capped_grant));
  end

  for (genvar c = 0; c < NumClasses; c++) begin : gen_class
    localparam int unsigned Bound = CappedBits[c] ? CappedWait : FairWait;

    // a held request sees at most Bound other grants accepted before its own
    arb_bounded_wait: assert property (@(posedge clk_i) disable iff (!rst_ni)
      not strong((request[c] && !(granted && grant[c])) throughout granted [-> Bound + 1]));
  end

endmodule

module tb_mem_arb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int capped_turns, longest_wait;
  int unsigned cycles;

  always #5 clk = ~clk;

  mem_arb_bench u_bench (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .capped_turns_o(capped_turns),
      .longest_wait_o(longest_wait)
  );

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (capped_turns < 100 || longest_wait < 16) begin
      $error("stimulus too weak: %0d capped turns under load, longest capped wait %0d grants",
             capped_turns, longest_wait);
    end else begin
      $display("TEST PASSED mem_arb, longest capped wait %0d grants", longest_wait);
    end
    $finish;
  end

endmodule
