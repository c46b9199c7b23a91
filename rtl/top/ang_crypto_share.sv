`include "ang_assert.svh"

module ang_crypto_share
  import ang_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,

  // tracker side
  input  logic     trk_pad_req_valid_i,
  output logic     trk_pad_req_ready_o,
  input  pad_req_t trk_pad_req_i,
  output logic     trk_pad_rsp_valid_o,
  input  logic     trk_mac_req_valid_i,
  output logic     trk_mac_req_ready_o,
  input  mac_req_t trk_mac_req_i,
  output logic     trk_mac_rsp_valid_o,

  // tree side, integrity key only
  input  logic     tree_pad_req_valid_i,
  output logic     tree_pad_req_ready_o,
  input  pad_req_t tree_pad_req_i,
  output logic     tree_pad_rsp_valid_o,
  input  logic     tree_mac_req_valid_i,
  output logic     tree_mac_req_ready_o,
  input  mac_req_t tree_mac_req_i,
  output logic     tree_mac_rsp_valid_o,

  // shared units
  output logic     pad_req_valid_o,
  input  logic     pad_req_ready_i,
  output pad_req_t pad_req_o,
  input  logic     pad_rsp_valid_i,
  output logic     mac_req_valid_o,
  input  logic     mac_req_ready_i,
  output mac_req_t mac_req_o,
  input  logic     mac_rsp_valid_i
);

  localparam int unsigned TreePadLatency = pad_latency(1'b0);

  // pad lane grant
  logic pad_pick_tree, pad_fire;

  ang_share_pick u_pad_pick (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .first_valid_i(trk_pad_req_valid_i),
    .second_valid_i(tree_pad_req_valid_i),
    .ready_i(pad_req_ready_i),
    .pick_second_o(pad_pick_tree)
  );

  assign pad_req_valid_o = pad_pick_tree ? tree_pad_req_valid_i : trk_pad_req_valid_i;
  assign pad_req_o = pad_pick_tree ? tree_pad_req_i : trk_pad_req_i;
  assign pad_fire = pad_req_valid_o && pad_req_ready_i;
  assign trk_pad_req_ready_o = !pad_pick_tree && pad_req_ready_i;
  assign tree_pad_req_ready_o = pad_pick_tree && pad_req_ready_i;

  // pad results of tree requests, by issue cycle
  logic [TreePadLatency-1:0] pad_tree_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pad_tree_due_q <= '0;
    else pad_tree_due_q <= {pad_tree_due_q[TreePadLatency-2:0], pad_fire && pad_pick_tree};
  end

  assign tree_pad_rsp_valid_o = pad_rsp_valid_i && pad_tree_due_q[TreePadLatency-1];
  assign trk_pad_rsp_valid_o = pad_rsp_valid_i && !pad_tree_due_q[TreePadLatency-1];

  // mac grant
  logic mac_pick_tree, mac_fire;

  ang_share_pick u_mac_pick (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .first_valid_i(trk_mac_req_valid_i),
    .second_valid_i(tree_mac_req_valid_i),
    .ready_i(mac_req_ready_i),
    .pick_second_o(mac_pick_tree)
  );

  assign mac_req_valid_o = mac_pick_tree ? tree_mac_req_valid_i : trk_mac_req_valid_i;
  assign mac_req_o = mac_pick_tree ? tree_mac_req_i : trk_mac_req_i;
  assign mac_fire = mac_req_valid_o && mac_req_ready_i;
  assign trk_mac_req_ready_o = !mac_pick_tree && mac_req_ready_i;
  assign tree_mac_req_ready_o = mac_pick_tree && mac_req_ready_i;

  logic [MacLatency-1:0] mac_tree_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mac_tree_due_q <= '0;
    else mac_tree_due_q <= {mac_tree_due_q[MacLatency-2:0], mac_fire && mac_pick_tree};
  end

  assign tree_mac_rsp_valid_o = mac_rsp_valid_i && mac_tree_due_q[MacLatency-1];
  assign trk_mac_rsp_valid_o = mac_rsp_valid_i && !mac_tree_due_q[MacLatency-1];

  `ANG_ASSERT(share_tree_pad_ki, tree_pad_req_valid_i |-> tree_pad_req_i.key_sel == PadKeyIntegrity)
  `ANG_ASSERT(share_tree_pad_due, pad_tree_due_q[TreePadLatency-1] |-> pad_rsp_valid_i)
  `ANG_ASSERT(share_tree_mac_due, mac_tree_due_q[MacLatency-1] |-> mac_rsp_valid_i)
  `ANG_ASSERT_HANDSHAKE(share_pad_req, pad_req_valid_o, pad_req_ready_i, pad_req_o)
  `ANG_ASSERT_HANDSHAKE(share_mac_req, mac_req_valid_o, mac_req_ready_i, mac_req_o)

endmodule
