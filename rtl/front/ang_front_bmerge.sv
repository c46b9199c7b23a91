`include "ang_assert.svh"

// b merge of protected, bypass and refused write responses
module ang_front_bmerge
  import ang_pkg::*;
  import ang_front_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      prot_b_valid_i,
  output logic                      prot_b_ready_o,
  input  prot_b_t                   prot_b_i,
  input  logic                      byp_b_valid_i,
  output logic                      byp_b_ready_o,
  input  axi_b_t                    byp_b_i,
  input  logic                      refused_valid_i,
  output logic                      refused_ready_o,
  input  axi_b_t                    refused_i,
  output logic                      s_b_valid_o,
  input  logic                      s_b_ready_i,
  output axi_b_t                    s_b_o,
  output logic                      release_valid_o,
  output logic    [SIdMaxWidth-1:0] release_id_o
);

  localparam int unsigned SourceProt = 0;
  localparam int unsigned SourceBypass = 1;
  localparam int unsigned SourceRefused = 2;
  localparam int unsigned NumSources = 3;

  // input slices
  logic prot_valid, prot_take, bypass_valid, bypass_take;
  prot_b_t prot;
  axi_b_t  bypass;

  ang_skid #(
    .Width($bits(prot_b_t))
  ) u_prot_skid (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(prot_b_valid_i),
    .in_ready_o(prot_b_ready_o),
    .in_data_i(prot_b_i),
    .out_valid_o(prot_valid),
    .out_ready_i(prot_take),
    .out_data_o(prot)
  );

  ang_skid #(
    .Width($bits(axi_b_t))
  ) u_bypass_skid (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(byp_b_valid_i),
    .in_ready_o(byp_b_ready_o),
    .in_data_i(byp_b_i),
    .out_valid_o(bypass_valid),
    .out_ready_i(bypass_take),
    .out_data_o(bypass)
  );

  // arbitration
  logic out_valid_q, out_free;
  axi_b_t out_q;
  logic [NumSources-1:0] request, grant;

  assign out_free = !out_valid_q || s_b_ready_i;
  assign request[SourceProt] = prot_valid;
  assign request[SourceBypass] = bypass_valid;
  assign request[SourceRefused] = refused_valid_i;

  ang_rr_arb #(
    .Num(NumSources)
  ) u_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(request),
    .accept_i(out_free),
    .grant_o(grant),
    /* verilator lint_off PINCONNECTEMPTY */
    .grant_idx_o(),
    .grant_valid_o()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign prot_take = out_free && grant[SourceProt];
  assign bypass_take = out_free && grant[SourceBypass];
  assign refused_ready_o = out_free && grant[SourceRefused];

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= 1'b0;
    else if (out_free) out_valid_q <= |request;
  end

  always_ff @(posedge clk_i) begin
    if (prot_take) out_q <= '{id: prot.id, resp: prot.resp};
    else if (bypass_take) out_q <= bypass;
    else if (refused_ready_o) out_q <= refused_i;
  end

  assign s_b_valid_o = out_valid_q;
  assign s_b_o = out_q;

  assign release_valid_o = s_b_valid_o && s_b_ready_i;
  assign release_id_o = out_q.id;

  `ANG_ASSERT_HANDSHAKE(bmerge_s_b, s_b_valid_o, s_b_ready_i, s_b_o)
  `ANG_ASSERT_HANDSHAKE(bmerge_prot_b, prot_b_valid_i, prot_b_ready_o, prot_b_i)
  `ANG_ASSERT_HANDSHAKE(bmerge_byp_b, byp_b_valid_i, byp_b_ready_o, byp_b_i)
  `ANG_ASSERT_ONEHOT0(bmerge_one_source, {prot_take, bypass_take, refused_ready_o})

endmodule
