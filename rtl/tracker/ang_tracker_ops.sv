`include "ang_assert.svh"

module ang_tracker_ops
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter bit EnableTree = 1'b1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input cfg_t               cfg_i,
    input logic [NumKeys-1:0] contained_i,

    // tracker taken at acceptance, and the operation leaving its holding
    // register with its line lock
    input logic   claim_valid_i,
    input claim_t claim_i,
    input logic   init_valid_i,
    input start_t init_i,

    input  logic     wr_beat_valid_i,
    output logic     wr_beat_ready_o,
    input  wr_beat_t wr_beat_i,
    output logic     buffer_busy_o,

    output logic        data_rd_req_valid_o,
    input  logic        data_rd_req_ready_i,
    output mem_rd_req_t data_rd_req_o,
    input  logic        data_rd_rsp_valid_i,
    output logic        data_rd_rsp_ready_o,
    input  mem_rd_rsp_t data_rd_rsp_i,
    output logic        reenc_rd_req_valid_o,
    input  logic        reenc_rd_req_ready_i,
    output mem_rd_req_t reenc_rd_req_o,

    // tag of the data class alone, for the lane key
    input logic [EngineTagWidth-1:0] lane_rd_tag_i,

    output logic     pol_req_valid_o,
    input  logic     pol_req_ready_i,
    output pol_req_t pol_req_o,
    input  logic     pol_rsp_valid_i,
    input  pol_rsp_t pol_rsp_i,

    output logic        meta_rd_req_valid_o,
    input  logic        meta_rd_req_ready_i,
    output mem_rd_req_t meta_rd_req_o,
    input  logic        meta_rd_rsp_valid_i,
    output logic        meta_rd_rsp_ready_o,
    input  mem_rd_rsp_t meta_rd_rsp_i,

    input  logic          keys_ready_i,
    output logic          lane_issue_valid_o,
    input  logic          lane_issue_ready_i,
    output lane_issue_t   lane_issue_o,
    output lane_payload_t lane_payload_o,
    input  logic          lane_result_valid_i,
    input  lane_result_t  lane_result_i,

    output logic     tweak_valid_o,
    input  logic     tweak_ready_i,
    output pad_req_t tweak_o,
    input  logic     pad_rsp_valid_i,
    input  pad_rsp_t pad_rsp_i,

    // counters and tags of the tree
    output logic                          ctr_req_valid_o,
    input  logic                          ctr_req_ready_i,
    output ctr_req_t                      ctr_req_o,
    input  logic                          ctr_rsp_valid_i,
    input  ctr_rsp_t                      ctr_rsp_i,
    output logic                          ctr_crowded_o,
    output logic                          ctr_mac_valid_o,
    input  logic                          ctr_mac_ready_i,
    output mac_req_t                      ctr_mac_o,
    input  logic                          ctr_mac_rsp_valid_i,
    input  mac_rsp_t                      mac_rsp_i,
    output logic                          store_valid_o,
    input  logic                          store_ready_i,
    output mac_store_t                    store_o,
    output logic       [LockIdxWidth-1:0] store_lock_o,

    output logic     check_valid_o,
    output mac_req_t check_o,
    input  logic     check_room_i,
    input  logic     commit_room_i,
    input  logic     commit_spare_i,
    output logic     commit_launch_o,

    output logic [               2:0]                   release_valid_o,
    output logic [               2:0][LockIdxWidth-1:0] release_entry_o,
    input  logic [NumLockRelease-1:0]                   grant_valid_i,
    input  logic [NumLockRelease-1:0][LockIdxWidth-1:0] grant_entry_i,

    output logic [NumFree-1:0]                      free_valid_o,
    output logic [NumFree-1:0][TrackerIdxWidth-1:0] free_idx_o,

    output slot_t                   slot_o,
    output logic  [  DataWidth-1:0] slot_data_o,
    output logic                    slot_lane_o,
    output logic  [  DataWidth-1:0] slot_held_data_o,
    output logic                    slot_internal_o,
    output logic                    rob_next_valid_o,
    output logic  [RobIdxWidth-1:0] rob_next_idx_o,

    output logic       err_valid_o,
    output err_event_t err_o,
    input  logic       err_room_i,

    input  logic       write_retry_pass_i,
    output logic       retry_pass_o,
    output logic [1:0] epoch_busy_o
);

  localparam int unsigned Num = NumTrackers;

  // entry state seen here
  logic [Num-1:0] valid, short, table_line, drop, check_retry, ml_retry, contain, internal_busy;
  logic [Num-1:0] check_pass;
  logic [Num-1:0] sweep, read_retry;
  logic [Num-1:0] entry_epoch;
  logic [Num-1:0][LineIdxWidth-1:0] line;
  logic [Num-1:0][KeyIdWidth-1:0] key;
  logic [Num-1:0][MacWidth-1:0] mac_expected;
  logic [Num-1:0] pol_request, rd_request, ml_request, tweak_request;
  logic [Num-1:0] port_lane_ok, port_plain_ok, port_ctr_ok, act_request;
  logic [Num-1:0] keystream_due, short_lane;
  logic [Num-1:0] pad_counter, ctr_request, ctr_retry, plain, keyed;
  ctr_op_e [Num-1:0] ctr_op;
  logic [Num-1:0][MajorWidth-1:0] major;
  logic [Num-1:0][MinorWidth-1:0] minor;
  action_e [Num-1:0] act_kind;
  slot_t [Num-1:0] entry_slot;
  logic [StrbWidth-1:0] entry_strb[Num];

  // timeline
  logic lanes_up, short_free, long_free, long_open, plain_free, short_place_free, plain_gap;

  // channel pickers
  logic pol_from_hold, pol_fire;
  logic [TrackerIdxWidth-1:0] pol_idx;
  logic rd_from_hold, rd_fire;
  logic [TrackerIdxWidth-1:0] rd_idx;
  logic [Num-1:0] pol_stuck, stuck;
  logic sweep_rd_load;
  logic [TrackerIdxWidth-1:0] sweep_rd_idx;
  logic ml_fire, ml_early_sent;
  logic [TrackerIdxWidth-1:0] ml_idx;
  logic [TrackerIdxWidth-1:0] tweak_idx;
  logic act_go, act_short;
  logic [TrackerIdxWidth-1:0] act_idx;
  logic [Num-1:0] act_select;
  action_e act;
  logic keystream_go, keystream_open, keystream_short, lanes_held;
  logic [TrackerIdxWidth-1:0] keystream_idx;

  // port
  logic [TrackerIdxWidth-1:0] port_idx;
  logic port_drop, port_err, port_lane, port_plain, port_ctr, port_park;

  // counter mode
  logic ctr_fire, ctr_room, ctr_want, ctr_insert, ctr_free;
  logic [TrackerIdxWidth-1:0] ctr_idx;
  logic keystream_write, result_valid, result_match, act_ctr_start, pad_ctr_rsp;
  logic [TrackerIdxWidth-1:0] keystream_write_idx, result_idx;
  slot_t ctr_slot;
  logic [DataWidth-1:0] ctr_data, port_data_q, buffer_read_data;
  logic ctr_release_valid;
  logic [LockIdxWidth-1:0] ctr_release_entry;

  // lanes and stores
  logic [DataWidth-1:0] park_read_data;
  logic park_read, act_lane, act_plain;

  // check stage
  logic check_stage_q;
  logic [TrackerIdxWidth-1:0] check_idx_q;

  // write beat order
  logic beat_take;
  logic [BufferIdxWidth-1:0] beat_buffer;

  logic [TrackerIdxWidth-1:0] pad_idx, meta_idx;
  logic pad_tweak_rsp, pad_check_rsp;

  // check pad, registered
  logic check_pad_valid_q;
  logic [TrackerIdxWidth-1:0] check_pad_idx_q;
  logic [MacWidth-1:0] check_pad_mac_q;

  // trackers

  // lock grants reach the waiting trackers a cycle late, which keeps the
  // lock table's reader counts off the trackers' wait bits. the lock table
  // itself clears the entry's wait at once, so an operation that joins it
  // does not wait
  logic [NumLockRelease-1:0] grant_valid_q;
  logic [NumLockRelease-1:0][LockIdxWidth-1:0] grant_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) grant_valid_q <= '0;
    else grant_valid_q <= grant_valid_i;
  end

  always_ff @(posedge clk_i) begin
    grant_entry_q <= grant_entry_i;
  end

  logic [2:0] meta_k;

  assign meta_k = line[meta_idx][2:0];

  for (genvar i = 0; i < Num; i++) begin : gen_entry
    ang_tracker_entry #(
        .Idx(i),
        .EnableTree(EnableTree)
    ) u_entry (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .contained_i(contained_i),
        .claim_valid_i(claim_valid_i),
        .claim_i(claim_i),
        .init_valid_i(init_valid_i),
        .init_i(init_i),
        .init_pol_sent_i(pol_fire && pol_from_hold),
        .init_rd_sent_i(rd_fire && rd_from_hold),
        .init_ml_sent_i(ml_early_sent),
        .pol_sent_i(pol_fire && !pol_from_hold),
        .pol_idx_i(pol_idx),
        .pol_stuck_i(pol_stuck[i]),
        .stuck_i(stuck[i]),
        .pol_rsp_valid_i(pol_rsp_valid_i),
        .pol_rsp_i(pol_rsp_i),
        .rd_sent_i((rd_fire && !rd_from_hold) || sweep_rd_load),
        .rd_idx_i(sweep_rd_load ? sweep_rd_idx : rd_idx),
        .port_valid_i(data_rd_rsp_valid_i),
        .port_idx_i(port_idx),
        .port_err_i(data_rd_rsp_i.err),
        .port_park_i(port_park),
        .port_done_i(port_lane || port_plain),
        .tweak_sent_i(tweak_valid_o && tweak_ready_i),
        .tweak_idx_i(tweak_idx),
        .pad_tweak_rsp_i(pad_tweak_rsp),
        .pad_check_rsp_i(check_pad_valid_q),
        .pad_check_idx_i(check_pad_idx_q),
        .pad_mac_i(check_pad_mac_q),
        .pad_idx_i(pad_idx),
        .pad_ctr_rsp_i(pad_ctr_rsp),
        .ctr_sent_i(ctr_fire),
        .ctr_idx_i(ctr_idx),
        .ctr_rsp_valid_i(ctr_rsp_valid_i),
        .ctr_rsp_i(ctr_rsp_i),
        .keystream_write_i(keystream_write),
        .keystream_write_idx_i(keystream_write_idx),
        .port_ctr_i(port_ctr),
        .result_valid_i(result_valid),
        .result_idx_i(result_idx),
        .result_match_i(result_match),
        .ml_sent_i(ml_fire),
        .ml_idx_i(ml_idx),
        .meta_valid_i(meta_rd_rsp_valid_i),
        .meta_idx_i(meta_idx),
        .meta_err_i(meta_rd_rsp_i.err),
        .meta_mac_i(meta_rd_rsp_i.data[MacWidth*meta_k+:MacWidth]),
        .meta_own_flag_i(meta_rd_rsp_i.data[8*(FlagByte+32'(meta_k))]),
        .act_go_i(act_go),
        .act_self_i(act_select[i]),
        .act_i(act),
        .keystream_go_i(keystream_go),
        .keystream_idx_i(keystream_idx),
        .merge_done_i(buffer_busy_o),
        .merge_idx_i(slot_o.tracker),
        .beat_take_i(beat_take),
        .beat_buffer_i(beat_buffer),
        .beat_strb_i(wr_beat_i.strb),
        .beat_last_i(wr_beat_i.last),
        .grant_valid_i(grant_valid_q),
        .grant_entry_i(grant_entry_q),
        .lanes_up_i(lanes_up),
        .short_free_i(short_free),
        .long_free_i(long_open),
        .plain_free_i(plain_free),
        .commit_room_i(commit_room_i),
        .err_room_i(err_room_i),
        .check_room_i(check_room_i),
        .ctr_room_i(ctr_room),
        .valid_o(valid[i]),
        .line_o(line[i]),
        .key_o(key[i]),
        .short_o(short[i]),
        .table_o(table_line[i]),
        .mac_expected_o(mac_expected[i]),
        .drop_o(drop[i]),
        .check_retry_o(check_retry[i]),
        .check_pass_o(check_pass[i]),
        .ml_retry_o(ml_retry[i]),
        .pol_request_o(pol_request[i]),
        .rd_request_o(rd_request[i]),
        .ml_request_o(ml_request[i]),
        .tweak_request_o(tweak_request[i]),
        .pad_counter_o(pad_counter[i]),
        .ctr_request_o(ctr_request[i]),
        .ctr_op_o(ctr_op[i]),
        .ctr_retry_o(ctr_retry[i]),
        .major_o(major[i]),
        .minor_o(minor[i]),
        .plain_o(plain[i]),
        .port_lane_ok_o(port_lane_ok[i]),
        .port_plain_ok_o(port_plain_ok[i]),
        .port_ctr_ok_o(port_ctr_ok[i]),
        .act_kind_o(act_kind[i]),
        .act_request_o(act_request[i]),
        .keystream_due_o(keystream_due[i]),
        .short_lane_o(short_lane[i]),
        .slot_o(entry_slot[i]),
        .strb_o(entry_strb[i]),
        .contain_o(contain[i]),
        .internal_busy_o(internal_busy[i]),
        .sweep_o(sweep[i]),
        .read_retry_o(read_retry[i]),
        .epoch_o(entry_epoch[i])
    );

    assign keyed[i] = entry_slot[i].key_valid;
  end

  // returning line data

  assign data_rd_rsp_ready_o = 1'b1;
  assign port_idx = TrackerIdxWidth'(data_rd_rsp_i.tag);
  assign port_drop = drop[port_idx];
  assign port_err = data_rd_rsp_i.err && !port_drop;
  assign port_lane = data_rd_rsp_valid_i && !port_drop && !port_err && !act_lane && !keystream_go
                     && !lanes_held && port_lane_ok[port_idx];
  assign port_plain = data_rd_rsp_valid_i && !port_drop && !port_err && !port_lane && !act_plain
                      && port_plain_ok[port_idx];
  // a counter-mode line goes to its tag check unless a launch holds the stores
  assign port_ctr = data_rd_rsp_valid_i && !port_drop && !port_err && !act_ctr_start
                    && port_ctr_ok[port_idx];
  assign port_park = data_rd_rsp_valid_i && !port_drop && !port_err && !port_lane && !port_plain
                     && !port_ctr;

  // policy, line reads, mac lines and tweaks

  ang_tracker_requests #(
      .EnableTree(EnableTree)
  ) u_requests (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .claim_valid_i(claim_valid_i),
      .claim_i(claim_i),
      .init_valid_i(init_valid_i),
      .init_i(init_i),
      .pol_request_i(pol_request),
      .rd_request_i(rd_request),
      .ml_request_i(ml_request),
      .tweak_request_i(tweak_request),
      .ctr_request_i(ctr_request),
      .sweep_i(sweep),
      .line_i(line),
      .key_i(key),
      .keyed_i(keyed),
      .short_i(short),
      .contain_i(contain),
      .ctr_op_i(ctr_op),
      .ctr_retry_i(ctr_retry),
      .pad_counter_i(pad_counter),
      .plain_i(plain),
      .major_i(major),
      .minor_i(minor),
      .pol_req_valid_o(pol_req_valid_o),
      .pol_req_ready_i(pol_req_ready_i),
      .pol_req_o(pol_req_o),
      .pol_rsp_valid_i(pol_rsp_valid_i),
      .pol_rsp_i(pol_rsp_i),
      .data_rd_req_valid_o(data_rd_req_valid_o),
      .data_rd_req_ready_i(data_rd_req_ready_i),
      .data_rd_req_o(data_rd_req_o),
      .reenc_rd_req_valid_o(reenc_rd_req_valid_o),
      .reenc_rd_req_ready_i(reenc_rd_req_ready_i),
      .reenc_rd_req_o(reenc_rd_req_o),
      .meta_rd_req_valid_o(meta_rd_req_valid_o),
      .meta_rd_req_ready_i(meta_rd_req_ready_i),
      .meta_rd_req_o(meta_rd_req_o),
      .ctr_req_valid_o(ctr_req_valid_o),
      .ctr_req_ready_i(ctr_req_ready_i),
      .ctr_req_o(ctr_req_o),
      .tweak_valid_o(tweak_valid_o),
      .tweak_ready_i(tweak_ready_i),
      .tweak_o(tweak_o),
      .pol_fire_o(pol_fire),
      .pol_from_hold_o(pol_from_hold),
      .pol_idx_o(pol_idx),
      .pol_stuck_o(pol_stuck),
      .stuck_o(stuck),
      .rd_fire_o(rd_fire),
      .rd_from_hold_o(rd_from_hold),
      .rd_idx_o(rd_idx),
      .sweep_rd_load_o(sweep_rd_load),
      .sweep_rd_idx_o(sweep_rd_idx),
      .ml_fire_o(ml_fire),
      .ml_early_sent_o(ml_early_sent),
      .ml_idx_o(ml_idx),
      .ctr_fire_o(ctr_fire),
      .ctr_rsp_valid_i(ctr_rsp_valid_i),
      .ctr_rsp_idx_i(TrackerIdxWidth'(ctr_rsp_i.tag)),
      .ctr_crowded_o(ctr_crowded_o),
      .ctr_idx_o(ctr_idx),
      .tweak_idx_o(tweak_idx)
  );

  assign meta_rd_rsp_ready_o = 1'b1;
  assign meta_idx = TrackerIdxWidth'(meta_rd_rsp_i.tag);

  assign pad_idx = TrackerIdxWidth'(pad_rsp_i.tag);
  assign pad_tweak_rsp = pad_rsp_valid_i && (pad_rsp_i.tag[PadTagWidth-1-:2] == PadKindTweak);
  assign pad_check_rsp = pad_rsp_valid_i && (pad_rsp_i.tag[PadTagWidth-1-:2] == PadKindCheck);
  assign pad_ctr_rsp = pad_rsp_valid_i && (pad_rsp_i.tag[PadTagWidth-1-:2] == PadKindCounter);

  // a check pad reaches the entries a cycle late. the response arrives at
  // mid-cycle, which leaves too little for its spread to every entry, the
  // mac compares, the state update and the retry count behind them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_pad_valid_q <= 1'b0;
    else check_pad_valid_q <= pad_check_rsp;
  end

  always_ff @(posedge clk_i) begin
    check_pad_idx_q <= pad_idx;
    check_pad_mac_q <= trunc56(pad_rsp_i.block);
  end

  // one step launch per cycle into the lanes, the timeline or the mac

  ang_tracker_launch u_launch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .act_request_i(act_request),
      .act_kind_i(act_kind),
      .short_i(short),
      .short_lane_i(short_lane),
      .keystream_due_i(keystream_due),
      .lanes_up_i(lanes_up),
      .short_free_i(short_free),
      .long_free_i(long_free),
      .plain_free_i(plain_free),
      .short_place_free_i(short_place_free),
      .commit_room_i(commit_room_i),
      .commit_spare_i(commit_spare_i),
      .err_room_i(err_room_i),
      .check_room_i(check_room_i),
      .ctr_room_i(ctr_room),
      .ctr_want_i(ctr_want),
      .ctr_insert_i(ctr_insert),
      .port_lane_i(port_lane),
      .port_short_i(short[port_idx]),
      .act_go_o(act_go),
      .act_idx_o(act_idx),
      .act_select_o(act_select),
      .act_o(act),
      .act_short_o(act_short),
      .act_lane_o(act_lane),
      .act_plain_o(act_plain),
      .act_ctr_start_o(act_ctr_start),
      .park_read_o(park_read),
      .commit_launch_o(commit_launch_o),
      .keystream_go_o(keystream_go),
      .keystream_open_o(keystream_open),
      .keystream_idx_o(keystream_idx),
      .keystream_short_o(keystream_short),
      .lanes_held_o(lanes_held),
      .long_open_o(long_open),
      .plain_gap_o(plain_gap)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_stage_q <= 1'b0;
      check_idx_q   <= '0;
    end else begin
      check_stage_q <= (act == ActCheck);
      if (act == ActCheck) check_idx_q <= act_idx;
    end
  end

  // mac check of a parked line, the cycle after its parking-store read
  logic [BlockWidth-1:0] check_mask;

  assign check_mask = bound_block(
      line[check_idx_q],
      table_line[check_idx_q],
      EnableTree ? major[check_idx_q] : '0,
      EnableTree ? minor[check_idx_q] : '0
  );
  assign check_valid_o = check_stage_q;
  assign check_o = '{
          line: park_read_data,
          mask: check_mask,
          expected: mac_expected[check_idx_q],
          tag: {MacKindCheck, (MacTagWidth - 2)'(check_idx_q)}
      };

  // fields of the launching entry, read through the one-hot pick

  slot_t act_entry;
  logic [KeyIdWidth-1:0] act_key;
  logic [LineIdxWidth-1:0] act_line;
  logic act_entry_table, act_entry_contain;

  ang_tracker_select #(
      .Num  (Num),
      .Width($bits(slot_t))
  ) u_act_slot (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .select_i(act_select),
      .data_i(entry_slot),
      .data_o(act_entry)
  );

  ang_tracker_select #(
      .Num  (Num),
      .Width(KeyIdWidth)
  ) u_act_key (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .select_i(act_select),
      .data_i(key),
      .data_o(act_key)
  );

  ang_tracker_select #(
      .Num  (Num),
      .Width(LineIdxWidth)
  ) u_act_line (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .select_i(act_select),
      .data_i(line),
      .data_o(act_line)
  );

  assign act_entry_table   = |(act_select & table_line);
  assign act_entry_contain = |(act_select & contain);

  // timeline entries


  slot_t port_slot, act_slot;
  logic port_internal, act_internal, act_is_write;

  assign port_internal = (entry_slot[port_idx].client != ClientUser);
  always_comb begin
    port_slot = entry_slot[port_idx];
    port_slot.kind = port_internal ? EvIntRead : EvRead;
    port_slot.source = port_lane ? SrcLane : SrcPort;
  end

  assign act_internal = (act_entry.client != ClientUser);
  assign act_is_write = (act_idx >= TrackerIdxWidth'(FirstWrite));

  always_comb begin
    act_slot = act_entry;
    unique case (act)
      ActDeliverLane: begin
        act_slot.kind   = act_internal ? EvIntRead : EvRead;
        act_slot.source = SrcLane;
      end
      ActDeliverPlain: begin
        act_slot.kind   = act_internal ? EvIntRead : EvRead;
        act_slot.source = SrcPark;
      end
      ActFail: act_slot.kind = act_is_write ? EvDrop : (act_internal ? EvIntRead : EvRead);
      ActMergeLane: begin
        act_slot.kind   = EvMerge;
        act_slot.source = SrcLane;
      end
      ActMergePlain: begin
        act_slot.kind   = EvMerge;
        act_slot.source = SrcPark;
      end
      ActCommitLane: begin
        act_slot.kind   = EvCommit;
        act_slot.source = SrcLane;
      end
      ActCommitPlain: begin
        act_slot.kind   = EvCommit;
        act_slot.source = SrcBuffer;
      end
      ActCtrCheck: begin
        act_slot.kind   = act_is_write ? EvMerge : (act_internal ? EvIntRead : EvRead);
        act_slot.source = SrcCtr;
      end
      ActCommitCtr: begin
        act_slot.kind   = EvCommit;
        act_slot.source = SrcCtr;
      end
      default: act_slot.kind = EvNone;
    endcase
  end

  // lanes, parking store, line buffers and the completion timeline

  ang_tracker_lanes u_lanes (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .port_valid_i(data_rd_rsp_valid_i),
      .port_data_i(data_rd_rsp_i.data),
      .port_idx_i(port_idx),
      .port_lane_i(port_lane),
      .port_plain_i(port_plain),
      .port_park_i(port_park),
      .port_short_i(short[port_idx]),
      .port_slot_i(port_slot),
      .act_idx_i(act_idx),
      .act_lane_i(act_lane),
      .act_plain_i(act_plain),
      .act_short_i(act_short),
      .act_encrypt_i(act == ActCommitLane),
      .keystream_i(keystream_go),
      .keystream_open_i(keystream_open),
      .keystream_idx_i(keystream_idx),
      .keystream_short_i(keystream_short),
      .keystream_input_i(keystream_input(
          line[keystream_idx], major[keystream_idx], minor[keystream_idx]
      )),
      .keystream_key_i(key[keystream_idx]),
      .act_park_read_i(park_read),
      .act_buffer_read_i(act inside {ActCommitLane, ActCommitPlain, ActCommitCtr}),
      .act_slot_i(act_slot),
      .port_key_i(key[TrackerIdxWidth'(lane_rd_tag_i)]),
      .act_key_i(act_key),
      .short_free_o(short_free),
      .long_free_o(long_free),
      .plain_free_o(plain_free),
      .short_place_free_o(short_place_free),
      .plain_gap_i(plain_gap),
      .lanes_up_o(lanes_up),
      .keys_ready_i(keys_ready_i),
      .lane_issue_valid_o(lane_issue_valid_o),
      .lane_issue_ready_i(lane_issue_ready_i),
      .lane_issue_o(lane_issue_o),
      .lane_payload_o(lane_payload_o),
      .lane_result_valid_i(lane_result_valid_i),
      .lane_result_i(lane_result_i),
      .tweak_write_i(pad_tweak_rsp),
      .tweak_write_idx_i(pad_idx),
      .tweak_write_data_i(pad_rsp_i.block),
      .park_read_data_o(park_read_data),
      .buffer_read_data_o(buffer_read_data),
      .port_data_o(port_data_q),
      .keystream_write_o(keystream_write),
      .keystream_write_idx_o(keystream_write_idx),
      .ctr_want_i(ctr_want),
      .ctr_insert_i(ctr_insert),
      .ctr_slot_i(ctr_slot),
      .ctr_data_i(ctr_data),
      .ctr_free_o(ctr_free),
      .claim_valid_i(claim_valid_i),
      .claim_i(claim_i),
      .wr_beat_valid_i(wr_beat_valid_i),
      .wr_beat_ready_o(wr_beat_ready_o),
      .wr_beat_i(wr_beat_i),
      .beat_take_o(beat_take),
      .beat_buffer_o(beat_buffer),
      .merge_strb_i(entry_strb[slot_o.tracker]),
      .buffer_busy_o(buffer_busy_o),
      .slot_o(slot_o),
      .slot_data_o(slot_data_o),
      .slot_lane_o(slot_lane_o),
      .slot_held_data_o(slot_held_data_o),
      .slot_internal_o(slot_internal_o),
      .rob_next_valid_o(rob_next_valid_o),
      .rob_next_idx_o(rob_next_idx_o)
  );

  // carter-wegman checks and commits

  slot_t ctr_start_slot, port_ctr_slot;
  logic ctr_start;
  logic [TrackerIdxWidth-1:0] ctr_start_idx;
  logic [1:0] ctr_epoch_busy;

  always_comb begin
    port_ctr_slot = entry_slot[port_idx];
    port_ctr_slot.kind = (port_idx >= TrackerIdxWidth'(FirstWrite)) ? EvMerge
                       : (port_internal ? EvIntRead : EvRead);
    port_ctr_slot.source = SrcCtr;
  end

  // the port's and the launch's entries are read side by side, so the late
  // port decision only selects between them
  assign ctr_start = port_ctr || act_ctr_start;
  assign ctr_start_idx = port_ctr ? port_idx : act_idx;
  assign ctr_start_slot = port_ctr ? port_ctr_slot : act_slot;

  if (EnableTree) begin : gen_ctr
    logic [MacWidth-1:0] act_expected;
    logic act_entry_plain;

    ang_tracker_select #(
        .Num  (Num),
        .Width(MacWidth)
    ) u_act_expected (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .select_i(act_select),
        .data_i(mac_expected),
        .data_o(act_expected)
    );

    assign act_entry_plain = |(act_select & plain);

    ang_tracker_ctr u_ctr (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .keystream_write_i(keystream_write),
        .keystream_write_idx_i(keystream_write_idx),
        .keystream_write_data_i(lane_result_i.data),
        .pad_write_i(pad_ctr_rsp),
        .pad_write_idx_i(pad_idx),
        .pad_write_data_i(pad_rsp_i.block),
        .room_o(ctr_room),
        .start_valid_i(ctr_start),
        .start_idx_i(ctr_start_idx),
        .start_source_i(port_ctr ? SrcPort : (act == ActCommitCtr ? SrcBuffer : SrcPark)),
        .start_commit_i(!port_ctr && act == ActCommitCtr),
        .start_plain_i(port_ctr ? plain[port_idx] : act_entry_plain),
        .start_expected_i(port_ctr ? mac_expected[port_idx] : act_expected),
        .start_slot_i(ctr_start_slot),
        .port_data_i(port_data_q),
        .park_data_i(park_read_data),
        .buffer_data_i(buffer_read_data),
        .mac_valid_o(ctr_mac_valid_o),
        .mac_ready_i(ctr_mac_ready_i),
        .mac_req_o(ctr_mac_o),
        .mac_rsp_valid_i(ctr_mac_rsp_valid_i),
        .mac_rsp_i(mac_rsp_i),
        .result_valid_o(result_valid),
        .result_idx_o(result_idx),
        .result_match_o(result_match),
        .release_valid_o(ctr_release_valid),
        .release_entry_o(ctr_release_entry),
        .slot_free_i(ctr_free),
        .slot_want_o(ctr_want),
        .insert_valid_o(ctr_insert),
        .insert_slot_o(ctr_slot),
        .data_o(ctr_data),
        .store_valid_o(store_valid_o),
        .store_ready_i(store_ready_i),
        .store_o(store_o),
        .store_lock_o(store_lock_o),
        .epoch_busy_o(ctr_epoch_busy)
    );
  end else begin : gen_no_ctr
    // the minimal build has no counters, and its lines never start a check here
    assign ctr_room = 1'b0;
    assign ctr_mac_valid_o = 1'b0;
    assign ctr_mac_o = '0;
    assign result_valid = 1'b0;
    assign result_idx = '0;
    assign result_match = 1'b0;
    assign ctr_release_valid = 1'b0;
    assign ctr_release_entry = '0;
    assign ctr_want = 1'b0;
    assign ctr_insert = 1'b0;
    assign ctr_slot = '0;
    assign ctr_data = '0;
    assign store_valid_o = 1'b0;
    assign store_o = '0;
    assign store_lock_o = '0;
    assign ctr_epoch_busy = '0;

    logic unused_ctr;
    assign unused_ctr = ^{ctr_free, port_data_q, buffer_read_data, ctr_mac_ready_i,
                          ctr_mac_rsp_valid_i, mac_rsp_i, store_ready_i, ctr_start_slot,
                          ctr_start_idx};
  end

  // lock releases, tracker frees and failure log

  logic port_done, act_done, act_release;

  assign port_done = port_lane || port_plain;
  assign act_release = act inside {ActDeliverLane, ActDeliverPlain, ActFail};
  assign act_done = act_release || (act inside {ActCommitLane, ActCommitPlain, ActCommitCtr});

  // the port's, the launch's and the counter-mode check's releases reach the
  // lock table a cycle late, which keeps the response tag decode, the
  // launch's index and the mac match off the lock table's reader counts, its
  // line compare and the grants. the tracker itself is freed at once
  logic port_release_q, act_release_q, ctr_release_q;
  logic [LockIdxWidth-1:0] port_release_entry_q, act_release_entry_q, ctr_release_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_release_q <= 1'b0;
      act_release_q  <= 1'b0;
      ctr_release_q  <= 1'b0;
    end else begin
      port_release_q <= port_done;
      act_release_q  <= act_release;
      ctr_release_q  <= ctr_release_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    port_release_entry_q <= entry_slot[port_idx].lock;
    act_release_entry_q  <= act_entry.lock;
    ctr_release_entry_q  <= ctr_release_entry;
  end

  assign release_valid_o = {ctr_release_q, act_release_q, port_release_q};
  assign release_entry_o = {ctr_release_entry_q, act_release_entry_q, port_release_entry_q};
  assign free_valid_o = {ctr_release_valid, act_done, port_done};
  assign free_idx_o = {result_idx, act_idx, port_idx};

  // a walk's failure is logged on the user line that waits for it, as type
  // 13. a command logs only integrity and memory failures and contains nothing
  err_type_e act_fault;
  client_e act_client;
  logic act_logged;

  assign act_fault = act_entry.fault;
  assign act_client = act_entry.client;
  assign act_logged = (act_client == ClientUser) || (act_client == ClientSweep)
                      || (act_client == ClientCmd && command_logged(
      act_fault
  ));

  assign err_valid_o = (act == ActFail) && (act_fault != ErrNone) && act_logged;
  assign err_o = '{
          err_type: logged_type(act_fault, act_entry_table),
          write: act_is_write,
          addr: line_addr(act_line),
          key_valid: act_entry.key_valid,
          key_id: act_key,
          contain: contains(act_fault) && act_entry_contain && (act_client != ClientCmd)
      };

  // passes on a retry, up to five a cycle and rare, so they leave one a cycle
  localparam int unsigned RetryCountWidth = 4;
  logic retry_check_pass, retry_meta_pass, retry_ctr_pass, retry_read_pass;
  logic [RetryCountWidth-1:0] retry_pending_q, retry_pending;

  assign retry_check_pass = |check_pass;
  assign retry_meta_pass = meta_rd_rsp_valid_i && !meta_rd_rsp_i.err && ml_retry[meta_idx];
  assign retry_ctr_pass = result_valid && result_match && check_retry[result_idx];
  assign retry_read_pass = data_rd_rsp_valid_i && !port_drop && !data_rd_rsp_i.err
                           && read_retry[port_idx];
  assign retry_pending = retry_pending_q + RetryCountWidth'(retry_check_pass)
                         + RetryCountWidth'(retry_meta_pass) + RetryCountWidth'(retry_ctr_pass)
                         + RetryCountWidth'(retry_read_pass) + RetryCountWidth'(write_retry_pass_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_pass_o <= 1'b0;
      retry_pending_q <= '0;
    end else begin
      retry_pass_o <= (retry_pending != '0);
      retry_pending_q <= retry_pending - RetryCountWidth'(retry_pending != '0);
    end
  end

  always_comb begin
    epoch_busy_o = ctr_epoch_busy;
    for (int unsigned i = 0; i < Num; i++) begin
      if (internal_busy[i]) epoch_busy_o[entry_epoch[i]] = 1'b1;
    end
  end

  `ANG_ASSERT(ops_port_to_tracker, data_rd_rsp_valid_i |-> valid[port_idx])
  `ANG_ASSERT(ops_lane_rd_tag, port_lane |-> lane_rd_tag_i == data_rd_rsp_i.tag)
  `ANG_ASSERT(ops_meta_to_tracker, meta_rd_rsp_valid_i |-> valid[meta_idx])
  `ANG_ASSERT(ops_ctr_rsp_to_tracker, ctr_rsp_valid_i |-> valid[TrackerIdxWidth'(ctr_rsp_i.tag)])
  `ANG_ASSERT(ops_ctr_start_one, !(port_ctr && act_ctr_start))
  `ANG_ASSERT(ops_check_pad_to_tracker, check_pad_valid_q |-> valid[check_pad_idx_q])
  `ANG_ASSERT(ops_check_pass_one, $onehot0(check_pass))
  `ANG_ASSERT(ops_retry_count_range, retry_pending_q < RetryCountWidth'(12))
  `ANG_ASSERT(ops_tree_idle_minimal, EnableTree || (!ctr_req_valid_o && !ctr_start))
  `ANG_ASSERT_KNOWN(ops_rsp_valid_known, {data_rd_rsp_valid_i, pol_rsp_valid_i,
                                          meta_rd_rsp_valid_i, pad_rsp_valid_i})

endmodule
