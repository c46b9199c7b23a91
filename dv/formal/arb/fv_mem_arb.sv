module fv_mem_arb
  import ang_pkg::*;
#(
    localparam int unsigned NumClasses = 4,
    localparam int unsigned CapWidth = 4,
    localparam int unsigned HistoryWidth = 2 ** CapWidth - 1,
    localparam int unsigned WaitWidth = 6,
    localparam int unsigned FairWait = 2,
    localparam int unsigned CappedWait = 33
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [  CapWidth-1:0] meta_cap_i,
    input logic [NumClasses-1:0] request_i,
    input logic                  accept_i
);

  localparam logic [NumClasses-1:0] CappedBits = (NumClasses'(1) << ClassMeta)
                                                 | (NumClasses'(1) << ClassReenc);

  logic [NumClasses-1:0] grant;

  ang_mem_arb u_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .meta_cap_i(meta_cap_i),
      .request_i (request_i),
      .accept_i  (accept_i),
      .grant_o   (grant)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  logic granted, capped_grant, others_waiting;
  assign granted = accept_i && (grant != '0);
  assign capped_grant = (grant & CappedBits) != '0;
  assign others_waiting = (request_i & ~CappedBits) != '0;

  // share in force and capped grants among the last 15 made while others waited
  logic [CapWidth-1:0] share_q, marks;
  logic [HistoryWidth-1:0] marks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= CapWidth'(1);
      marks_q <= '0;
    end else begin
      share_q <= (meta_cap_i == '0) ? CapWidth'(1) : meta_cap_i;
      if (granted) marks_q <= {marks_q[HistoryWidth-2:0], capped_grant && others_waiting};
    end
  end

  always_comb begin
    marks = '0;
    for (int unsigned i = 0; i < HistoryWidth; i++) marks = marks + CapWidth'(marks_q[i]);
  end

  // last capped class granted, if any
  logic last_valid_q, last_reenc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_reenc_q <= 1'b0;
    end else if (granted && capped_grant) begin
      last_valid_q <= 1'b1;
      last_reenc_q <= grant[ClassReenc];
    end
  end

  // accepted grants to others, and to the other capped class, while a
  // request waits
  logic [NumClasses-1:0][WaitWidth-1:0] passed_q;
  logic [NumClasses-1:0][1:0] partner_q;

  for (genvar c = 0; c < NumClasses; c++) begin : gen_class
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[c]  <= '0;
        partner_q[c] <= '0;
      end else if (!request_i[c] || (granted && grant[c])) begin
        passed_q[c]  <= '0;
        partner_q[c] <= '0;
      end else if (granted) begin
        if (passed_q[c] != '1) passed_q[c] <= passed_q[c] + 1'b1;
        if (capped_grant && partner_q[c] != '1) partner_q[c] <= partner_q[c] + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && !initial_q) begin
        if (CappedBits[c]) begin
          assert (passed_q[c] <= WaitWidth'(CappedWait));
          assert (partner_q[c] <= 2'd1);
          cover (request_i[c] && granted && grant[c] && passed_q[c] == WaitWidth'(CappedWait));
        end else begin
          assert (passed_q[c] <= WaitWidth'(FairWait));
          cover (request_i[c] && granted && grant[c] && passed_q[c] == WaitWidth'(FairWait));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~request_i) == '0);
      assert ((grant != '0) == (request_i != '0));
      assert (!(granted && capped_grant && others_waiting) || marks < share_q);
      // a capped class granted last is passed over while the other requests
      assert (!(grant[ClassMeta] && last_valid_q && !last_reenc_q && request_i[ClassReenc]));
      assert (!(grant[ClassReenc] && last_valid_q && last_reenc_q && request_i[ClassMeta]));
      cover (granted && grant[ClassReenc] && request_i[ClassMeta] && others_waiting
             && share_q == CapWidth'(1));
    end
  end

endmodule
