`include "ang_assert.svh"

module ang_mcache_fwb
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // lines whose write-back failed twice; a line that finds the buffer full is dropped
  input  logic                     push_i,
  input  meta_id_t                 push_line_i,
  input  logic     [DataWidth-1:0] push_data_i,
  output logic                     dropped_o,

  // mac lines that found no copy in the cache, with their failed fields
  input  logic                     mac_push_i,
  input  meta_id_t                 mac_push_line_i,
  input  logic     [DataWidth-1:0] mac_push_data_i,
  input  logic     [NumFields-1:0] mac_push_fields_i,
  output logic                     mac_dropped_o,

  // lookups by line
  input  meta_id_t [            1:0]                  find_line_i,
  output logic     [            1:0]                  find_hit_o,
  output logic     [            1:0][FwbIdxWidth-1:0] find_idx_o,
  input  logic     [FwbIdxWidth-1:0]                  read_idx_i,
  output logic     [  DataWidth-1:0]                  read_data_o,
  input  logic     [FwbIdxWidth-1:0]                  pipe_read_idx_i,
  output logic     [  DataWidth-1:0]                  pipe_read_data_o,
  output logic     [  NumFields-1:0]                  pipe_read_fields_o,

  input logic                   free_i,
  input logic [FwbIdxWidth-1:0] free_idx_i,

  // mac lines written back again from the buffer, freed when memory answers OKAY
  output fwb_retry_t                      retry_o,
  output logic            [DataWidth-1:0] retry_data_o,
  output logic            [   NumFwb-1:0] retry_live_o,
  input  logic                            retry_take_i,
  input  fwb_retry_done_t                 retry_done_i,

  output logic busy_o
);

  logic [NumFwb-1:0] valid_q;
  meta_id_t [NumFwb-1:0] line_q;
  logic [NumFwb-1:0][DataWidth-1:0] data_q;
  logic [NumFwb-1:0][NumFields-1:0] fields_q;
  logic [NumFwb-1:0] retrying_q;
  logic retry_free;

  // a tree line takes the lowest free entry and a mac line the highest. mac
  // lines never take the lowest two entries, because a buffered mac line can
  // stay for good and a dropped node fails every page under it
  localparam int unsigned FwbTreeOnly = 2;

  logic room, mac_room;
  logic [FwbIdxWidth-1:0] room_idx, mac_room_idx;
  always_comb begin
    room_idx = '0;
    mac_room_idx = FwbIdxWidth'(NumFwb - 1);
    for (int e = NumFwb - 1; e >= 0; e--) begin
      if (!valid_q[e]) room_idx = FwbIdxWidth'(e);
    end
    for (int e = FwbTreeOnly; e < NumFwb; e++) begin
      if (!valid_q[e]) mac_room_idx = FwbIdxWidth'(e);
    end
  end
  assign room = (valid_q != '1);
  assign mac_room = (valid_q[NumFwb-1:FwbTreeOnly] != '1) && !(push_i && room && (room_idx == mac_room_idx));
  assign dropped_o = push_i && !room;
  assign mac_dropped_o = mac_push_i && !mac_room;

  // an entry that its write-back frees in this cycle is not found, so that no
  // operation in the pipeline acts on it later
  assign retry_free = retry_done_i.valid && retry_done_i.ok && valid_q[retry_done_i.idx]
      && retrying_q[retry_done_i.idx];

  for (genvar p = 0; p < 2; p++) begin : gen_find
    always_comb begin
      find_hit_o[p] = 1'b0;
      find_idx_o[p] = '0;
      for (int unsigned e = 0; e < NumFwb; e++) begin
        if (valid_q[e] && (line_q[e] == find_line_i[p])
            && !(retry_free && (retry_done_i.idx == FwbIdxWidth'(e)))) begin
          find_hit_o[p] = 1'b1;
          find_idx_o[p] = FwbIdxWidth'(e);
        end
      end
    end
  end
  // buffered mac lines not being written, in round robin after the entry
  // retried last, so that a line that keeps failing cannot hold back another
  logic [FwbIdxWidth-1:0] retry_last_q;
  always_comb begin
    retry_o = '0;
    for (int step = NumFwb; step >= 1; step--) begin
      logic [FwbIdxWidth-1:0] e;
      e = retry_last_q + FwbIdxWidth'(step);
      if (valid_q[e] && line_q[e].is_mac && !retrying_q[e]) begin
        retry_o.valid = 1'b1;
        retry_o.idx = e;
      end
    end
    retry_o.line = line_q[retry_o.idx];
    retry_o.fields = fields_q[retry_o.idx];
  end
  assign retry_data_o = data_q[retry_o.idx];
  assign retry_live_o = valid_q & retrying_q;

  assign read_data_o = data_q[read_idx_i];
  assign pipe_read_data_o = data_q[pipe_read_idx_i];
  assign pipe_read_fields_o = fields_q[pipe_read_idx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      line_q  <= '0;
      retrying_q <= '0;
      retry_last_q <= '0;
    end else begin
      if (retry_take_i) begin
        retrying_q[retry_o.idx] <= 1'b1;
        retry_last_q <= retry_o.idx;
      end
      if (retry_done_i.valid) retrying_q[retry_done_i.idx] <= 1'b0;
      if (retry_free) valid_q[retry_done_i.idx] <= 1'b0;
      if (free_i) begin
        valid_q[free_idx_i] <= 1'b0;
        retrying_q[free_idx_i] <= 1'b0;
      end
      if (push_i && room) begin
        valid_q[room_idx] <= 1'b1;
        line_q[room_idx]  <= push_line_i;
        retrying_q[room_idx] <= 1'b0;
      end
      if (mac_push_i && mac_room) begin
        valid_q[mac_room_idx] <= 1'b1;
        line_q[mac_room_idx]  <= mac_push_line_i;
        retrying_q[mac_room_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && room) begin
      data_q[room_idx]   <= push_data_i;
      fields_q[room_idx] <= '0;
    end
    if (mac_push_i && mac_room) begin
      data_q[mac_room_idx]   <= mac_push_data_i;
      fields_q[mac_room_idx] <= mac_push_fields_i;
    end
  end

  assign busy_o = (valid_q != '0);

  // a pushed line is never held already
  logic push_held, mac_push_held;
  always_comb begin
    push_held = 1'b0;
    mac_push_held = 1'b0;
    for (int unsigned e = 0; e < NumFwb; e++) begin
      if (valid_q[e] && (line_q[e] == push_line_i)) push_held = 1'b1;
      if (valid_q[e] && (line_q[e] == mac_push_line_i)) mac_push_held = 1'b1;
    end
  end

  `ANG_ASSERT(fwb_free_valid, free_i |-> valid_q[free_idx_i])
  `ANG_ASSERT(fwb_retry_take_offered, retry_take_i |-> retry_o.valid)
  `ANG_ASSERT(fwb_retry_one_at_a_time, retry_take_i |-> (retrying_q & valid_q) == '0)
  // the entry after the one retried last goes first
`ifndef ANG_SYNTHESIS
  logic [FwbIdxWidth-1:0] taken_distance;
  assign taken_distance = retry_o.idx - retry_last_q - FwbIdxWidth'(1);
  for (genvar e = 0; e < NumFwb; e++) begin : gen_check_round_robin
    logic [FwbIdxWidth-1:0] distance;
    assign distance = FwbIdxWidth'(e) - retry_last_q - FwbIdxWidth'(1);
    `ANG_ASSERT(fwb_retry_round_robin,
                retry_take_i && valid_q[e] && line_q[e].is_mac && !retrying_q[e]
                |-> (distance >= taken_distance))
  end
`endif
  for (genvar e = 0; e < NumFwb; e++) begin : gen_check_retry
    `ANG_ASSERT(fwb_retry_only_mac, valid_q[e] && retrying_q[e] |-> line_q[e].is_mac)
  end
  `ANG_ASSERT(fwb_no_duplicate, push_i |-> !push_held)
  `ANG_ASSERT(fwb_mac_no_duplicate, mac_push_i |-> !mac_push_held)
  `ANG_ASSERT(fwb_tree_push_tree_line, push_i |-> !push_line_i.is_mac)
  `ANG_ASSERT(fwb_mac_push_mac_line, mac_push_i |-> mac_push_line_i.is_mac)

endmodule
