`include "ang_assert.svh"

module ang_aes
  import ang_pkg::*;
#(
  parameter bit EnableAes256 = 1'b1
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  key_load_valid_i,
  output logic                                  key_load_ready_o,
  input  key_load_t                             key_load_i,
  input  logic                                  key_zero_valid_i,
  output logic                                  key_zero_ready_o,
  input  logic          [       KeyIdWidth-1:0] key_zero_id_i,
  input  logic                                  integrity_key_valid_i,
  output logic                                  integrity_key_ready_o,
  input  logic          [IntegrityKeyWidth-1:0] integrity_key_i,
  output logic                                  keys_ready_o,
  output logic                                  hash_key_valid_o,
  output logic          [       BlockWidth-1:0] hash_key_o,
  input  logic                                  lane_issue_valid_i,
  output logic                                  lane_issue_ready_o,
  input  lane_issue_t                           lane_issue_i,
  input  lane_payload_t                         lane_payload_i,
  output logic                                  lane_result_valid_o,
  output lane_result_t                          lane_result_o,
  input  logic                                  pad_req_valid_i,
  output logic                                  pad_req_ready_o,
  input  pad_req_t                              pad_req_i,
  output logic                                  pad_rsp_valid_o,
  output pad_rsp_t                              pad_rsp_o
);

  localparam int unsigned KeyBits = 2 * BlockWidth;
  localparam int unsigned ExitGap = Aes256Rounds - Aes128Rounds;
  localparam int unsigned PadLaneTagWidth = PadTagWidth + 1;
  localparam lane_op_e LaneOpReserved = lane_op_e'(2'd3);

  logic lane_fire, pad_fire, hash_issue, integrity_fire, lane_start_long;
  logic [NumKeys-1:0] key_long;
  logic [KeyBits-1:0] data_key, decrypt_key, tweak_key;
  logic [KeyBits-1:0] integrity_key;

  // key store
  ang_aes_keys #(
    .EnableAes256(EnableAes256)
  ) u_keys (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .key_load_valid_i(key_load_valid_i),
    .key_load_ready_o(key_load_ready_o),
    .key_load_i(key_load_i),
    .key_zero_valid_i(key_zero_valid_i),
    .key_zero_ready_o(key_zero_ready_o),
    .key_zero_id_i(key_zero_id_i),
    .integrity_key_write_i(integrity_fire),
    .integrity_key_i(integrity_key_i),
    .sweep_done_o(keys_ready_o),
    .key_long_o(key_long),
    // the key ram reads on valid alone, so the result-cycle check stays off the
    // port-cycle path into the macro; only an accepted issue uses the word
    .data_read_i(lane_issue_valid_i && keys_ready_o),
    .data_read_id_i(lane_issue_i.key_id),
    .data_key_o(data_key),
    .decrypt_key_o(decrypt_key),
    .data_long_o(lane_start_long),
    .tweak_read_i(pad_fire && (pad_req_i.key_sel == PadKeyTweak)),
    .tweak_read_id_i(pad_req_i.key_id),
    .tweak_key_o(tweak_key),
    .integrity_key_o(integrity_key)
  );

  // issue rules, with the size gated by valid to keep ready known when idle
  logic lane_long, lane_conflict, pad_long, pad_conflict, hash_blocked;

  assign lane_long = EnableAes256 && lane_issue_valid_i && key_long[lane_issue_i.key_id];
  assign pad_long = EnableAes256 && pad_req_valid_i && (pad_req_i.key_sel == PadKeyTweak)
                    && key_long[pad_req_i.key_id];

  // an aes-128 issue exactly ExitGap cycles after an aes-256 issue would leave
  // in the same cycle, so it waits
  if (EnableAes256) begin : gen_exit_check
    logic [ExitGap-1:0] lane_long_history_q, pad_long_history_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_long_history_q <= '0;
        pad_long_history_q  <= '0;
      end else begin
        lane_long_history_q <= {lane_long_history_q[ExitGap-2:0], lane_fire && lane_long};
        pad_long_history_q  <= {pad_long_history_q[ExitGap-2:0], pad_fire && pad_long};
      end
    end

    assign lane_conflict = !lane_long && lane_long_history_q[ExitGap-1];
    assign pad_conflict  = !pad_long && pad_long_history_q[ExitGap-1];
    assign hash_blocked  = pad_long_history_q[ExitGap-1];
  end else begin : gen_no_exit_check
    assign lane_conflict = 1'b0;
    assign pad_conflict  = 1'b0;
    assign hash_blocked  = 1'b0;
  end

  // data lanes
  logic lane_start_q, lane_inverse_q, lane_ecb_q;
  logic [KeyBits-1:0] lane_start_key;
  logic [BlockWidth-1:0] lane_start_tweak;

  // the issuer keeps result cycles apart, so ready comes from registers only
  assign lane_issue_ready_o = keys_ready_o;
  assign lane_fire = lane_issue_valid_i && lane_issue_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lane_start_q <= 1'b0;
    else lane_start_q <= lane_fire;
  end

  always_ff @(posedge clk_i) begin
    if (lane_fire) begin
      lane_inverse_q <= lane_issue_i.op == LaneXtsDecrypt;
      lane_ecb_q <= lane_issue_i.op == LaneEcbEncrypt;
    end
  end

  assign lane_start_key   = lane_inverse_q ? decrypt_key : data_key;
  assign lane_start_tweak = lane_ecb_q ? '0 : lane_payload_i.tweak;

  ang_aes_pipeline #(
    .NumBlocks(BlocksPerLine),
    .TagWidth(LaneTagWidth),
    .EnableInverse(1'b1),
    .EnableTweak(1'b1),
    .EnableAes256(EnableAes256)
  ) u_lanes (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_valid_i(lane_start_q),
    .start_inverse_i(lane_inverse_q),
    .start_aes256_i(lane_start_long),
    .start_key_i(lane_start_key),
    .start_blocks_i(lane_payload_i.data),
    .start_tweak_i(lane_start_tweak),
    .start_tag_i(lane_payload_i.tag),
    .done_valid_o(lane_result_valid_o),
    .done_blocks_o(lane_result_o.data),
    .done_tag_o(lane_result_o.tag)
  );

  // pad lane, hash key first
  logic hash_pending_q, hash_busy_q;
  logic pad_start_q, pad_integrity_q, pad_long_q;
  logic [BlockWidth-1:0] pad_block_q;
  logic [PadLaneTagWidth-1:0] pad_tag_q;
  logic [KeyBits-1:0] pad_start_key;
  logic pad_done_valid, pad_out_valid_q;
  logic [BlockWidth-1:0] pad_done_block, pad_out_block_q;
  logic [PadLaneTagWidth-1:0] pad_done_tag, pad_out_tag_q;
  logic pad_out_hash;

  assign integrity_key_ready_o = keys_ready_o && !hash_busy_q;
  assign integrity_fire = integrity_key_valid_i && integrity_key_ready_o;
  assign hash_issue = hash_pending_q && !hash_blocked;

  assign pad_req_ready_o = keys_ready_o && !hash_pending_q && !pad_conflict;
  assign pad_fire = pad_req_valid_i && pad_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_pending_q <= 1'b0;
      hash_busy_q <= 1'b0;
      pad_start_q <= 1'b0;
    end else begin
      if (integrity_fire) hash_pending_q <= 1'b1;
      else if (hash_issue) hash_pending_q <= 1'b0;
      if (integrity_fire) hash_busy_q <= 1'b1;
      else if (hash_key_valid_o) hash_busy_q <= 1'b0;
      pad_start_q <= pad_fire || hash_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hash_issue) begin
      pad_block_q <= '0;
      pad_tag_q <= {1'b1, {PadTagWidth{1'b0}}};
      pad_integrity_q <= 1'b1;
      pad_long_q <= 1'b0;
    end else if (pad_fire) begin
      pad_block_q <= pad_req_i.block;
      pad_tag_q <= {1'b0, pad_req_i.tag};
      pad_integrity_q <= pad_req_i.key_sel == PadKeyIntegrity;
      pad_long_q <= pad_long;
    end
  end

  assign pad_start_key = pad_integrity_q ? integrity_key : tweak_key;

  ang_aes_pipeline #(
    .NumBlocks(1),
    .TagWidth(PadLaneTagWidth),
    .EnableInverse(1'b0),
    .EnableTweak(1'b0),
    .EnableAes256(EnableAes256)
  ) u_pad_lane (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_valid_i(pad_start_q),
    .start_inverse_i(1'b0),
    .start_aes256_i(pad_long_q),
    .start_key_i(pad_start_key),
    .start_blocks_i(pad_block_q),
    .start_tweak_i('0),
    .start_tag_i(pad_tag_q),
    .done_valid_o(pad_done_valid),
    .done_blocks_o(pad_done_block),
    .done_tag_o(pad_done_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pad_out_valid_q <= 1'b0;
    else pad_out_valid_q <= pad_done_valid;
  end

  always_ff @(posedge clk_i) begin
    if (pad_done_valid) begin
      pad_out_block_q <= pad_done_block;
      pad_out_tag_q   <= pad_done_tag;
    end
  end

  assign pad_out_hash = pad_out_tag_q[PadTagWidth];
  assign pad_rsp_valid_o = pad_out_valid_q && !pad_out_hash;
  assign pad_rsp_o.block = pad_out_block_q;
  assign pad_rsp_o.tag = pad_out_tag_q[PadTagWidth-1:0];
  assign hash_key_valid_o = pad_out_valid_q && pad_out_hash;
  assign hash_key_o = pad_out_block_q;

  // handshakes
  `ANG_ASSERT_HANDSHAKE(lane_issue, lane_issue_valid_i, lane_issue_ready_o, lane_issue_i)
  `ANG_ASSERT_HANDSHAKE(pad_req, pad_req_valid_i, pad_req_ready_o, pad_req_i)
  `ANG_ASSERT_HANDSHAKE(integrity_key, integrity_key_valid_i, integrity_key_ready_o,
                        integrity_key_i)
  `ANG_ASSERT(lane_result_cycle_free, lane_issue_valid_i |-> !lane_conflict)
  `ANG_ASSERT(lane_op_legal, lane_issue_valid_i |-> lane_issue_i.op != LaneOpReserved)
  `ANG_ASSERT(lane_payload_known, lane_start_q |-> !$isunknown({lane_payload_i.data,
                                                                lane_payload_i.tag}))
  `ANG_ASSERT(lane_tweak_known, lane_start_q && !lane_ecb_q |-> !$isunknown(lane_payload_i.tweak))
  `ANG_ASSERT_KNOWN(ready_known, {key_load_ready_o, key_zero_ready_o, integrity_key_ready_o,
                                  keys_ready_o, lane_issue_ready_o, pad_req_ready_o})
  `ANG_ASSERT_KNOWN(result_valid_known, {lane_result_valid_o, pad_rsp_valid_o, hash_key_valid_o})

  // nothing before the sweep
  `ANG_ASSERT(lane_after_sweep, lane_fire |-> keys_ready_o)
  `ANG_ASSERT(pad_after_sweep, pad_fire |-> keys_ready_o)
  `ANG_ASSERT(integrity_after_sweep, integrity_fire |-> keys_ready_o)
  `ANG_ASSERT(hash_not_with_request, hash_issue |-> !pad_fire)

  // results leave at their fixed latency, one per cycle
`ifndef ANG_SYNTHESIS
  localparam int unsigned MaxLaneLatency = lane_latency(EnableAes256);
  localparam int unsigned MaxPadLatency = pad_latency(EnableAes256);

  logic [MaxLaneLatency:0] lane_due_q, lane_due_d;
  logic [MaxPadLatency:0] pad_due_q, pad_due_d;
  int unsigned lane_issue_latency, pad_issue_latency;

  assign lane_issue_latency = lane_latency(lane_long);
  assign pad_issue_latency  = pad_latency(pad_fire && pad_long);

  always_comb begin
    lane_due_d = lane_due_q >> 1;
    pad_due_d  = pad_due_q >> 1;
    if (lane_fire) lane_due_d[lane_issue_latency-1] = 1'b1;
    if (pad_fire || hash_issue) pad_due_d[pad_issue_latency-1] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_due_q <= '0;
      pad_due_q  <= '0;
    end else begin
      lane_due_q <= lane_due_d;
      pad_due_q  <= pad_due_d;
    end
  end

  logic lane_long_at_issue_q;

  always_ff @(posedge clk_i) begin
    if (lane_fire) lane_long_at_issue_q <= lane_long;
  end

  `ANG_ASSERT(lane_size_at_start, lane_start_q |-> lane_start_long == lane_long_at_issue_q)
  `ANG_ASSERT(lane_exit_unique, lane_fire |-> !lane_due_q[lane_issue_latency])
  `ANG_ASSERT(pad_exit_unique, pad_fire || hash_issue |-> !pad_due_q[pad_issue_latency])
  `ANG_ASSERT(lane_exit_on_time, lane_result_valid_o == lane_due_q[0])
  `ANG_ASSERT(pad_exit_on_time, (pad_rsp_valid_o || hash_key_valid_o) == pad_due_q[0])
`endif

endmodule
