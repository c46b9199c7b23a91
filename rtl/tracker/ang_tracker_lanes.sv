`include "ang_assert.svh"

module ang_tracker_lanes
  import ang_pkg::*;
  import ang_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // returning line data
    input logic                        port_valid_i,
    input logic  [      DataWidth-1:0] port_data_i,
    input logic  [TrackerIdxWidth-1:0] port_idx_i,
    input logic                        port_lane_i,
    input logic                        port_plain_i,
    input logic                        port_park_i,
    input logic                        port_short_i,
    input slot_t                       port_slot_i,
    input logic  [     KeyIdWidth-1:0] port_key_i,

    // launch of one tracker step
    input logic  [TrackerIdxWidth-1:0] act_idx_i,
    input logic                        act_lane_i,
    input logic                        act_plain_i,
    input logic                        act_short_i,
    input logic                        act_encrypt_i,
    input logic                        act_park_read_i,
    input logic                        act_buffer_read_i,
    input slot_t                       act_slot_i,
    input logic  [     KeyIdWidth-1:0] act_key_i,

    // keystream launch, beside the step above
    input logic                       keystream_i,
    input logic                       keystream_open_i,
    input logic [TrackerIdxWidth-1:0] keystream_idx_i,
    input logic                       keystream_short_i,
    input logic [      DataWidth-1:0] keystream_input_i,
    input logic [     KeyIdWidth-1:0] keystream_key_i,

    output logic short_free_o,
    output logic long_free_o,
    output logic plain_free_o,
    output logic short_place_free_o,
    input  logic plain_gap_i,
    output logic lanes_up_o,
    input  logic keys_ready_i,

    output logic          lane_issue_valid_o,
    input  logic          lane_issue_ready_i,
    output lane_issue_t   lane_issue_o,
    output lane_payload_t lane_payload_o,
    input  logic          lane_result_valid_i,
    input  lane_result_t  lane_result_i,

    input  logic                       tweak_write_i,
    input  logic [TrackerIdxWidth-1:0] tweak_write_idx_i,
    input  logic [     BlockWidth-1:0] tweak_write_data_i,
    output logic [      DataWidth-1:0] park_read_data_o,
    output logic [      DataWidth-1:0] buffer_read_data_o,
    output logic [      DataWidth-1:0] port_data_o,

    // keystream results, and counter-mode completions
    output logic                        keystream_write_o,
    output logic  [TrackerIdxWidth-1:0] keystream_write_idx_o,
    input  logic                        ctr_want_i,
    input  logic                        ctr_insert_i,
    input  slot_t                       ctr_slot_i,
    input  logic  [      DataWidth-1:0] ctr_data_i,
    output logic                        ctr_free_o,

    // write data into the line buffers
    input  logic                          claim_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  claim_t                        claim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          wr_beat_valid_i,
    output logic                          wr_beat_ready_o,
    input  wr_beat_t                      wr_beat_i,
    output logic                          beat_take_o,
    output logic     [BufferIdxWidth-1:0] beat_buffer_o,
    input  logic     [     StrbWidth-1:0] merge_strb_i,
    output logic                          buffer_busy_o,

    output slot_t                   slot_o,
    output logic  [  DataWidth-1:0] slot_data_o,
    output logic                    slot_lane_o,
    output logic  [  DataWidth-1:0] slot_held_data_o,
    output logic                    slot_internal_o,
    output logic                    rob_next_valid_o,
    output logic  [RobIdxWidth-1:0] rob_next_idx_o
);

  localparam int unsigned ShortSlot = lane_latency(1'b0);
  localparam int unsigned LongSlot = lane_latency(1'b1);

  function automatic logic [DataWidth-1:0] byte_mask(input logic [StrbWidth-1:0] strb);
    logic [DataWidth-1:0] mask;
    for (int unsigned b = 0; b < StrbWidth; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  slot_t slot_q[SlotDepth];
  slot_t slot_d[SlotDepth];
  logic lanes_up_q;
  logic [DataWidth-1:0] port_data_q, buffer_read_data;
  logic [BlockWidth-1:0] tweak_read_data;
  logic payload_buffer_q, payload_park_q;
  logic [DataWidth-1:0] payload_data_q;
  logic [LaneTagWidth-1:0] payload_tag_q;
  logic [TrackerIdxWidth-1:0] lane_idx;
  logic slot_lane_q;

  // keystream results take a lane result cycle but no completion
  logic [SlotDepth-1:0] keystream_valid_q, keystream_valid_d;
  logic [TrackerIdxWidth-1:0] keystream_idx_q[SlotDepth];
  logic [TrackerIdxWidth-1:0] keystream_idx_d[SlotDepth];

  // timeline slots free for a new completion, counter-mode checks first but
  // in a plain step's gap
  assign short_free_o = (slot_q[ShortSlot].kind == EvNone) && !keystream_valid_q[ShortSlot];
  assign long_free_o = (slot_q[LongSlot].kind == EvNone) && !keystream_valid_q[LongSlot];
  assign short_place_free_o = (slot_q[ShortSlot].kind == EvNone);
  assign ctr_free_o = (slot_q[1].kind == EvNone) && !plain_gap_i;
  assign plain_free_o = (slot_q[1].kind == EvNone) && (!ctr_want_i || plain_gap_i);

  // the lanes wait for the key-slot sweep after reset, then never stall a
  // request whose result slot is free. The flag follows the cipher's sweep
  // register rather than the lane ready, because that ready depends on the key
  // of the issue and would close a loop through the cipher unit in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lanes_up_q <= 1'b0;
    else if (keys_ready_i) lanes_up_q <= 1'b1;
  end
  assign lanes_up_o = lanes_up_q;

  // parking store and tweaks

  always_ff @(posedge clk_i) begin
    if (port_valid_i) port_data_q <= port_data_i;
  end

  ang_ram_1r1w #(
      .Depth(NumTrackers),
      .Width(DataWidth)
  ) u_park (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_en_i(act_park_read_i),
      .read_addr_i(act_idx_i),
      .read_data_o(park_read_data_o),
      .write_en_i(port_park_i),
      .write_addr_i(port_idx_i),
      .write_data_i(port_data_i),
      .write_mask_i('1)
  );

  ang_ram_1r1w #(
      .Depth(NumTrackers),
      .Width(BlockWidth)
  ) u_tweak (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_en_i(lane_issue_valid_o),
      .read_addr_i(lane_idx),
      .read_data_o(tweak_read_data),
      .write_en_i(tweak_write_i),
      .write_addr_i(tweak_write_idx_i),
      .write_data_i(tweak_write_data_i),
      .write_mask_i('1)
  );

  // data lanes, the port first

  assign lane_idx = port_lane_i ? port_idx_i : act_idx_i;
  assign lane_issue_valid_o = port_lane_i || act_lane_i || keystream_i;
  // the port's issue is the default, chosen by the launches that exclude it,
  // so the returning tag reaches the lanes through its key read alone. a
  // keystream that is open issues unless the step takes the lanes, so the
  // step's launch is the only late select
  always_comb begin
    if (act_lane_i) lane_issue_o.key_id = act_key_i;
    else if (keystream_open_i) lane_issue_o.key_id = keystream_key_i;
    else lane_issue_o.key_id = port_key_i;
    if (act_lane_i) lane_issue_o.op = act_encrypt_i ? LaneXtsEncrypt : LaneXtsDecrypt;
    else if (keystream_open_i) lane_issue_o.op = LaneEcbEncrypt;
    else lane_issue_o.op = LaneXtsDecrypt;
  end

  // the payload is one and-or level over the write buffer, the line park and
  // a register that takes the port data or the keystream input, because the
  // read data has a tenth of the period in this unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_buffer_q <= 1'b0;
      payload_park_q <= 1'b0;
      payload_tag_q <= '0;
    end else if (lane_issue_valid_o) begin
      payload_buffer_q <= act_lane_i && act_encrypt_i;
      payload_park_q   <= act_lane_i && !act_encrypt_i;
      if (port_lane_i) payload_tag_q <= LaneTagWidth'(port_idx_i);
      else if (keystream_i) payload_tag_q <= LaneTagWidth'(keystream_idx_i);
      else if (act_encrypt_i) payload_tag_q <= {1'b1, act_slot_i.lock};
      else payload_tag_q <= LaneTagWidth'(act_idx_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (keystream_i) payload_data_q <= keystream_input_i;
    else if (port_valid_i) payload_data_q <= port_data_i;
  end

  always_comb begin
    lane_payload_o.tweak = tweak_read_data;
    lane_payload_o.tag = payload_tag_q;
    lane_payload_o.data = ({DataWidth{payload_buffer_q}} & buffer_read_data)
                          | ({DataWidth{payload_park_q}} & park_read_data_o)
                          | ({DataWidth{!payload_buffer_q && !payload_park_q}} & payload_data_q);
  end

  // completion timeline

  always_comb begin
    for (int unsigned s = 0; s < SlotDepth - 1; s++) slot_d[s] = slot_q[s+1];
    slot_d[SlotDepth-1] = '0;

    if (port_lane_i) begin
      if (port_short_i) slot_d[ShortSlot-1] = port_slot_i;
      else slot_d[LongSlot-1] = port_slot_i;
    end else if (port_plain_i) begin
      slot_d[0] = port_slot_i;
    end

    if (act_lane_i) begin
      if (act_short_i) slot_d[ShortSlot-1] = act_slot_i;
      else slot_d[LongSlot-1] = act_slot_i;
    end else if (act_plain_i) begin
      slot_d[0] = act_slot_i;
    end

    if (ctr_insert_i) slot_d[0] = ctr_slot_i;
  end

  always_comb begin
    keystream_valid_d = {1'b0, keystream_valid_q[SlotDepth-1:1]};
    for (int unsigned s = 0; s < SlotDepth - 1; s++) keystream_idx_d[s] = keystream_idx_q[s+1];
    keystream_idx_d[SlotDepth-1] = '0;
    if (keystream_i) begin
      if (keystream_short_i) begin
        keystream_valid_d[ShortSlot-1] = 1'b1;
        keystream_idx_d[ShortSlot-1]   = keystream_idx_i;
      end else begin
        keystream_valid_d[LongSlot-1] = 1'b1;
        keystream_idx_d[LongSlot-1]   = keystream_idx_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) keystream_valid_q <= '0;
    else keystream_valid_q <= keystream_valid_d;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < SlotDepth; s++) keystream_idx_q[s] <= keystream_idx_d[s];
  end

  assign keystream_write_o = keystream_valid_q[0];
  assign keystream_write_idx_o = keystream_idx_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < SlotDepth; s++) slot_q[s] <= '0;
    end else begin
      for (int unsigned s = 0; s < SlotDepth; s++) slot_q[s] <= slot_d[s];
    end
  end

  assign slot_o = slot_q[0];
  assign port_data_o = port_data_q;
  assign buffer_read_data_o = buffer_read_data;

  // the lane result passes one select on its way to the read data, apart
  // from the data held in the unit
  always_comb begin
    unique case (slot_q[0].source)
      SrcPark:   slot_held_data_o = park_read_data_o;
      SrcBuffer: slot_held_data_o = buffer_read_data;
      SrcPort:   slot_held_data_o = port_data_q;
      SrcCtr:    slot_held_data_o = ctr_data_i;
      default:   slot_held_data_o = '0;
    endcase
  end

  assign slot_data_o = (slot_q[0].source == SrcLane) ? lane_result_i.data : slot_held_data_o;

  // the reorder buffer's select of the lane result, in a register of its own
  // so that it shares no gate with the slot data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_lane_q <= 1'b0;
    else slot_lane_q <= (slot_d[0].source == SrcLane);
  end
  assign slot_lane_o = slot_lane_q;

  assign slot_internal_o = (slot_q[0].kind == EvIntRead)
                           || (slot_q[0].kind == EvDrop && slot_q[0].client != ClientUser);
  // lane results and counter-mode lines are announced a cycle early, other
  // plain completions go through the data store
  assign rob_next_valid_o = (slot_q[1].kind == EvRead)
                            || (ctr_insert_i && ctr_slot_i.kind == EvRead);
  assign rob_next_idx_o = (slot_q[1].kind == EvRead) ? slot_q[1].rob : ctr_slot_i.rob;

  // line buffers, merges ahead of internal data ahead of beats

  logic order_valid;
  logic buffer_write;
  logic [BufferIdxWidth-1:0] buffer_write_addr;
  logic [DataWidth-1:0] buffer_write_data, buffer_write_mask;

  assign buffer_busy_o = (slot_q[0].kind == EvMerge);

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width(BufferIdxWidth),
      .Depth(NumUserWrites)
  ) u_beat_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(claim_valid_i && claim_i.user_write),
      .push_ready_o(),
      .push_data_i(BufferIdxWidth'(claim_i.idx - TrackerIdxWidth'(FirstWrite))),
      .pop_valid_o(order_valid),
      .pop_ready_i(beat_take_o && wr_beat_i.last),
      .pop_data_o(beat_buffer_o),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wr_beat_ready_o = order_valid && !buffer_busy_o && !claim_i.int_write;
  assign beat_take_o = wr_beat_valid_i && wr_beat_ready_o;

  always_comb begin
    buffer_write = 1'b0;
    buffer_write_addr = beat_buffer_o;
    buffer_write_data = wr_beat_i.data;
    buffer_write_mask = byte_mask(wr_beat_i.strb);
    if (buffer_busy_o) begin
      buffer_write = 1'b1;
      buffer_write_addr = BufferIdxWidth'(slot_q[0].tracker - TrackerIdxWidth'(FirstWrite));
      buffer_write_data = slot_data_o;
      buffer_write_mask = ~byte_mask(merge_strb_i);
    end else if (claim_valid_i && claim_i.int_write) begin
      buffer_write = 1'b1;
      buffer_write_addr = BufferIdxWidth'(claim_i.idx - TrackerIdxWidth'(FirstWrite));
      buffer_write_data = claim_i.data;
      buffer_write_mask = byte_mask(claim_i.strb);
    end else if (beat_take_o) begin
      buffer_write = 1'b1;
    end
  end

  ang_ram_1r1w #(
      .Depth(NumWriteTrackers),
      .Width(DataWidth)
  ) u_buffer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_en_i(act_buffer_read_i),
      .read_addr_i(BufferIdxWidth'(act_idx_i - TrackerIdxWidth'(FirstWrite))),
      .read_data_o(buffer_read_data),
      .write_en_i(buffer_write),
      .write_addr_i(buffer_write_addr),
      .write_data_i(buffer_write_data),
      .write_mask_i(buffer_write_mask)
  );

  `ANG_ASSERT(lanes_issue_taken, lane_issue_valid_o |-> lane_issue_ready_i)
  `ANG_ASSERT(lanes_one_issue, $onehot0({port_lane_i, act_lane_i, keystream_i}))
  `ANG_ASSERT(lanes_keystream_open, keystream_i == (keystream_open_i && !act_lane_i))
  `ANG_ASSERT(lanes_one_plain, !(port_plain_i && act_plain_i))
  logic slot_lane_result;
  assign slot_lane_result = (slot_q[0].kind != EvNone) && (slot_q[0].source == SrcLane);
  `ANG_ASSERT(lanes_result_expected,
              lane_result_valid_i == (slot_lane_result || keystream_valid_q[0]))
  `ANG_ASSERT(lanes_one_result, !(keystream_valid_q[0] && slot_lane_result))
  `ANG_ASSERT(lanes_slot_lane_copy, slot_lane_o == (slot_q[0].source == SrcLane))
  `ANG_ASSERT(
      lanes_tag_expected,
      lane_result_valid_i && !keystream_valid_q[0] |-> lane_result_i.tag == ((slot_q[0].kind == EvCommit) ? {1'b1, slot_q[0].lock} : LaneTagWidth'(slot_q[0].tracker)))
  `ANG_ASSERT(lanes_keystream_tag,
              keystream_valid_q[0] |-> lane_result_i.tag == LaneTagWidth'(keystream_idx_q[0]))
  `ANG_ASSERT(lanes_ctr_slot_free, ctr_insert_i |-> ctr_free_o && !port_plain_i && !act_plain_i)
  `ANG_ASSERT(
      lanes_short_slot_free,
      (port_lane_i && port_short_i) || (act_lane_i && act_short_i) || (keystream_i && keystream_short_i) |-> short_free_o)
  `ANG_ASSERT(
      lanes_long_slot_free,
      (port_lane_i && !port_short_i) || (act_lane_i && !act_short_i) || (keystream_i && !keystream_short_i) |-> long_free_o)
  `ANG_ASSERT(lanes_plain_slot_free, port_plain_i || act_plain_i |-> plain_free_o)
  `ANG_ASSERT(lanes_plain_gap_slot, plain_gap_i |-> slot_q[1].kind == EvNone)
  `ANG_ASSERT(lanes_beat_merge_apart, !(buffer_busy_o && beat_take_o))

endmodule
