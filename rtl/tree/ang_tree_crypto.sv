`include "ang_assert.svh"

module ang_tree_crypto
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // requesters: 0 verify walks, 1 write-backs
  input  logic [1:0]                 req_valid_i,
  output logic [1:0]                 req_ready_o,
  input  logic [1:0][ DataWidth-1:0] req_data_i,
  input  logic [1:0][BlockWidth-1:0] req_block_i,
  input  logic [1:0][OwnerWidth-1:0] req_owner_i,
  input  logic [1:0][LevelWidth-1:0] req_level_i,

  output logic [           1:0] result_valid_o,
  output logic [OwnerWidth-1:0] result_owner_o,
  output logic [LevelWidth-1:0] result_level_o,
  output logic [  MacWidth-1:0] result_tag_o,

  output logic     pad_req_valid_o,
  input  logic     pad_req_ready_i,
  output pad_req_t pad_req_o,
  input  logic     pad_rsp_valid_i,
  input  pad_rsp_t pad_rsp_i,
  output logic     mac_req_valid_o,
  input  logic     mac_req_ready_i,
  output mac_req_t mac_req_o,
  input  logic     mac_rsp_valid_i,
  // the hash is taken from tag56, and the match is not used
  /* verilator lint_off UNUSEDSIGNAL */
  input  mac_rsp_t mac_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic busy_o
);

  localparam int unsigned PadLatency = pad_latency(1'b0);

  logic [NumJobs-1:0] used_q;
  logic [NumJobs-1:0] src_q;
  logic [NumJobs-1:0][OwnerWidth-1:0] owner_q;
  logic [NumJobs-1:0][LevelWidth-1:0] level_q;
  logic [NumJobs-1:0][BlockWidth-1:0] block_q;
  logic [NumJobs-1:0][MacWidth-1:0] hash_q;

  // the requester and its job keep the hash port until the line is taken
  logic lock_q, lock_src_q;
  logic [JobIdxWidth-1:0] lock_job_q;
  logic job_free, src;
  logic [JobIdxWidth-1:0] job_idx, lowest_free;
  always_comb begin
    lowest_free = '0;
    for (int j = NumJobs - 1; j >= 0; j--) begin
      if (!used_q[j]) lowest_free = JobIdxWidth'(j);
    end
    if (lock_q) begin
      src = lock_src_q;
      job_idx = lock_job_q;
    end else begin
      src = !req_valid_i[0] && req_valid_i[1];
      job_idx = lowest_free;
    end
  end
  assign job_free = (used_q != '1);

  assign mac_req_valid_o = req_valid_i[src] && job_free;
  assign req_ready_o[0] = mac_req_ready_i && mac_req_valid_o && (src == 1'b0);
  assign req_ready_o[1] = mac_req_ready_i && mac_req_valid_o && (src == 1'b1);

  always_comb begin
    mac_req_o = '0;
    mac_req_o.line = req_data_i[src];
    mac_req_o.tag = MacTagWidth'(job_idx);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_src_q <= 1'b0;
      lock_job_q <= '0;
    end else begin
      lock_q <= mac_req_valid_o && !mac_req_ready_i;
      lock_src_q <= src;
      lock_job_q <= job_idx;
    end
  end

  // hashed jobs queue for the pad lane
  logic pad_push, pad_pop, pad_valid;
  logic [JobIdxWidth-1:0] pad_head;
  logic [JobIdxWidth:0] pad_count;
  logic pad_room;
  assign pad_push = mac_rsp_valid_i;
  assign pad_pop  = pad_req_valid_o && pad_req_ready_i;

  ang_fifo #(
    .Width(JobIdxWidth),
    .Depth(NumJobs)
  ) u_pad_queue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(1'b0),
    .push_valid_i(pad_push),
    .push_ready_o(pad_room),
    .push_data_i(JobIdxWidth'(mac_rsp_i.tag)),
    .pop_valid_o(pad_valid),
    .pop_ready_i(pad_pop),
    .pop_data_o(pad_head),
    .count_o(pad_count)
  );

  assign pad_req_valid_o = pad_valid;
  always_comb begin
    pad_req_o = '0;
    pad_req_o.key_sel = PadKeyIntegrity;
    pad_req_o.block = block_q[pad_head];
    pad_req_o.tag = PadTagWidth'(pad_head);
  end

  // results, from the pad register straight out
  logic [JobIdxWidth-1:0] done_idx;
  assign done_idx = JobIdxWidth'(pad_rsp_i.tag);
  assign result_valid_o[0] = pad_rsp_valid_i && !src_q[done_idx];
  assign result_valid_o[1] = pad_rsp_valid_i && src_q[done_idx];
  assign result_owner_o = owner_q[done_idx];
  assign result_level_o = level_q[done_idx];
  assign result_tag_o = hash_q[done_idx] ^ trunc56(pad_rsp_i.block);

  logic take;
  assign take = mac_req_valid_o && mac_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      src_q   <= '0;
      owner_q <= '0;
      level_q <= '0;
      block_q <= '0;
      hash_q  <= '0;
    end else begin
      if (pad_rsp_valid_i) used_q[done_idx] <= 1'b0;
      if (take) begin
        used_q[job_idx]  <= 1'b1;
        src_q[job_idx]   <= src;
        owner_q[job_idx] <= req_owner_i[src];
        level_q[job_idx] <= req_level_i[src];
        block_q[job_idx] <= req_block_i[src];
      end
      if (mac_rsp_valid_i) hash_q[JobIdxWidth'(mac_rsp_i.tag)] <= mac_rsp_i.tag56;
    end
  end

  assign busy_o = (used_q != '0);

  `ANG_ASSERT_HANDSHAKE(crypto_mac_req, mac_req_valid_o, mac_req_ready_i, mac_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_pad_req, pad_req_valid_o, pad_req_ready_i, pad_req_o)
  `ANG_ASSERT(crypto_mac_rsp_known_job, mac_rsp_valid_i |-> used_q[JobIdxWidth'(mac_rsp_i.tag)])
  `ANG_ASSERT(crypto_pad_rsp_known_job, pad_rsp_valid_i |-> used_q[done_idx])
  `ANG_ASSERT(crypto_mac_latency, mac_req_valid_o && mac_req_ready_i |-> ##2 mac_rsp_valid_i)
  `ANG_ASSERT(crypto_pad_latency,
              pad_req_valid_o && pad_req_ready_i |-> ##PadLatency pad_rsp_valid_i)
  `ANG_ASSERT(crypto_queue_room, pad_push |-> pad_room)
  `ANG_ASSERT(crypto_queue_bound, pad_count <= (JobIdxWidth + 1)'(NumJobs))

endmodule
