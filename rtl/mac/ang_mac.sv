`include "ang_assert.svh"

module ang_mac
  import ang_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      hash_key_valid_i,
  input  logic     [BlockWidth-1:0] hash_key_i,
  output logic                      hash_key_ready_o,
  input  logic                      req_valid_i,
  output logic                      req_ready_o,
  input  mac_req_t                  req_i,
  output logic                      rsp_valid_o,
  output mac_rsp_t                  rsp_o
);

  localparam int unsigned ProductWidth = 2 * BlockWidth - 1;
  localparam int unsigned FoldWidth = BlockWidth + 7;
  localparam int unsigned NumPowers = BlocksPerLine;
  localparam int unsigned PowerIdxWidth = $clog2(NumPowers);
  localparam int unsigned LastPass = NumPowers - 2;
  localparam int unsigned SetupCycles = 2 * (NumPowers - 1);

  typedef logic [BlockWidth-1:0] gf_elem_t;
  typedef logic [ProductWidth-1:0] gf_product_t;

  typedef enum logic [1:0] {
    PowerIdle,
    PowerIssue,
    PowerWait,
    PowerReady
  } power_state_e;

  // gcm keeps the x^0 coefficient in the top bit of byte 0
  function automatic gf_elem_t reflect(input gf_elem_t value);
    gf_elem_t result;
    for (int unsigned i = 0; i < BlockWidth; i++) begin
      result[i] = value[i^7];
    end
    return result;
  endfunction

  // the partial products are summed as a balanced tree, not a chain
  function automatic gf_product_t clmul(input gf_elem_t a, input gf_elem_t b);
    gf_product_t terms[BlockWidth];
    for (int unsigned i = 0; i < BlockWidth; i++) begin
      terms[i] = {{(ProductWidth - BlockWidth) {1'b0}}, a & {BlockWidth{b[i]}}} << i;
    end
    for (int unsigned span = 1; span < BlockWidth; span = span * 2) begin
      for (int unsigned i = 0; i < BlockWidth; i = i + 2 * span) begin
        terms[i] = terms[i] ^ terms[i+span];
      end
    end
    return terms[0];
  endfunction

  // fold twice by x^128 = x^7 + x^2 + x + 1
  function automatic gf_elem_t reduce(input gf_product_t product);
    logic [FoldWidth-1:0] high;
    logic [FoldWidth-1:0] folded;
    high = FoldWidth'(product[ProductWidth-1:BlockWidth]);
    folded = FoldWidth'(product[BlockWidth-1:0]) ^ high ^ (high << 1) ^ (high << 2) ^ (high << 7);
    high = FoldWidth'(folded[FoldWidth-1:BlockWidth]);
    folded = folded ^ high ^ (high << 1) ^ (high << 2) ^ (high << 7);
    return folded[BlockWidth-1:0];
  endfunction

  power_state_e state_d, state_q;
  logic [PowerIdxWidth-1:0] pass_d, pass_q;
  logic [PowerIdxWidth-1:0] power_index;
  logic powers_ready;
  logic setup_issue;
  logic power_write;
  logic req_fire;

  gf_elem_t power_q[NumPowers];
  gf_elem_t [BlocksPerLine-1:0] operand;
  gf_elem_t [BlocksPerLine-1:0] multiplier;
  gf_product_t product_sum;

  logic s1_valid_q;
  gf_product_t product_q;
  gf_elem_t mask_q;
  logic [MacWidth-1:0] compare_q;
  logic [MacTagWidth-1:0] tag_q;

  gf_elem_t hash_poly;
  gf_elem_t hash;
  gf_elem_t value;
  logic rsp_valid_q;
  mac_rsp_t rsp_q;

  assign powers_ready = (state_q == PowerReady);
  assign req_ready_o = powers_ready;
  assign hash_key_ready_o = powers_ready;
  assign req_fire = req_valid_i && req_ready_o;
  assign setup_issue = (state_q == PowerIssue);
  assign power_write = (state_q == PowerWait);
  assign power_index = pass_q + 1'b1;

  // power setup
  always_comb begin
    state_d = state_q;
    pass_d = pass_q;
    unique case (state_q)
      PowerIssue: state_d = PowerWait;
      PowerWait: begin
        if (pass_q == PowerIdxWidth'(LastPass)) begin
          state_d = PowerReady;
        end else begin
          pass_d = pass_q + 1'b1;
          state_d = PowerIssue;
        end
      end
      default: ;
    endcase

    if (hash_key_valid_i) begin
      state_d = PowerIssue;
      pass_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PowerIdle;
      pass_q <= '0;
    end else begin
      state_q <= state_d;
      pass_q <= pass_d;
    end
  end

  // power_q[k] holds H^(k+1), written by setup pass k-1. A pass still in flight when a
  // new key arrives writes a stale power, which the restarted setup overwrites before use.
  always_ff @(posedge clk_i) begin
    if (hash_key_valid_i) begin
      power_q[0] <= reflect(hash_key_i);
    end
    if (power_write) begin
      power_q[power_index] <= hash_poly;
    end
  end

  // stage 1 multipliers
  // the other multipliers see zero until the powers are ready, so a setup pass sums one product
  always_comb begin
    for (int unsigned j = 0; j < BlocksPerLine; j++) begin
      operand[j] = reflect(req_i.line[j*BlockWidth+:BlockWidth]);
      multiplier[j] = powers_ready ? power_q[NumPowers-1-j] : '0;
    end

    // setup squares through the last block, whose multiplier is H itself
    multiplier[BlocksPerLine-1] = power_q[0];
    if (setup_issue) begin
      operand[BlocksPerLine-1] = power_q[pass_q];
    end

    product_sum = '0;
    for (int unsigned j = 0; j < BlocksPerLine; j++) begin
      product_sum = product_sum ^ clmul(operand[j], multiplier[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_fire;
    end
  end

  // fold the mask into the expected tag to keep it off the compare path
  always_ff @(posedge clk_i) begin
    if (req_fire || setup_issue) begin
      product_q <= product_sum;
    end
    if (req_fire) begin
      mask_q <= req_i.mask;
      compare_q <= req_i.expected ^ trunc56(req_i.mask);
      tag_q <= req_i.tag;
    end
  end

  // stage 2 reduce and check
  assign hash_poly = reduce(product_q);
  assign hash = reflect(hash_poly);
  assign value = hash ^ mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      rsp_q.value <= value;
      rsp_q.tag56 <= trunc56(value);
      rsp_q.match <= (trunc56(hash) == compare_q);
      rsp_q.tag <= tag_q;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // interface checks
  `ANG_ASSERT_HANDSHAKE(mac_req, req_valid_i, req_ready_o, req_i)
  `ANG_ASSERT_KNOWN(mac_hash_key_valid_known, hash_key_valid_i)
  `ANG_ASSERT_KNOWN(mac_req_ready_known, req_ready_o)
  `ANG_ASSERT_KNOWN(mac_hash_key_ready_known, hash_key_ready_o)
  `ANG_ASSERT_KNOWN(mac_rsp_valid_known, rsp_valid_o)
  `ANG_ASSERT(mac_hash_key_known, hash_key_valid_i |-> !$isunknown(hash_key_i))
  `ANG_ASSERT(mac_req_payload_known, req_fire |-> !$isunknown(req_i))
  `ANG_ASSERT(mac_rsp_known, rsp_valid_o |-> !$isunknown(rsp_o))

  // powers
  `ANG_ASSERT(mac_req_after_powers, req_fire |-> hash_key_ready_o)
  `ANG_ASSERT(mac_key_stalls_requests, hash_key_valid_i |=> !req_ready_o [* SetupCycles])
  `ANG_ASSERT(mac_setup_bounded,
              hash_key_valid_i ##1 !hash_key_valid_i [* SetupCycles] |=> hash_key_ready_o)
  `ANG_ASSERT(mac_stage2_single_use, !(s1_valid_q && state_q == PowerWait))

  // fixed latency
  `ANG_ASSERT(mac_rsp_after_req, req_fire |-> ##MacLatency rsp_valid_o)
  `ANG_ASSERT(mac_rsp_from_req, rsp_valid_o |-> $past(req_fire, MacLatency))
  `ANG_ASSERT(mac_rsp_tag, rsp_valid_o |-> rsp_o.tag == $past(req_i.tag, MacLatency))
  `ANG_ASSERT(mac_rsp_tag56, rsp_valid_o |-> rsp_o.tag56 == trunc56(rsp_o.value))

  `ANG_COVER(mac_rekey_under_traffic, hash_key_valid_i && (s1_valid_q || rsp_valid_q))
  `ANG_COVER(mac_rekey_during_setup, hash_key_valid_i && (state_q inside {PowerIssue, PowerWait}))
  `ANG_COVER(mac_back_to_back, req_fire && s1_valid_q && rsp_valid_q)

endmodule
