`include "ang_assert.svh"

module ang_tracker_entry
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter int unsigned Idx = 0,
    parameter bit EnableTree = 1'b1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [NumKeys-1:0] contained_i,

    // acceptance and start, where read trackers take no write data
    input logic   claim_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input claim_t claim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   init_valid_i,
    input start_t init_i,
    input logic   init_pol_sent_i,
    input logic   init_rd_sent_i,
    input logic   init_ml_sent_i,

    // requests taken and responses returned, by tracker index
    input logic                                             pol_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   pol_idx_i,
    input logic                                             pol_stuck_i,
    input logic                                             stuck_i,
    input logic                                             pol_rsp_valid_i,
    input pol_rsp_t                                         pol_rsp_i,
    input logic                                             rd_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   rd_idx_i,
    input logic                                             port_valid_i,
    input logic     [TrackerIdxWidth-1:0]                   port_idx_i,
    input logic                                             port_err_i,
    input logic                                             port_park_i,
    input logic                                             port_done_i,
    input logic                                             tweak_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   tweak_idx_i,
    input logic                                             pad_tweak_rsp_i,
    input logic                                             pad_check_rsp_i,
    input logic     [TrackerIdxWidth-1:0]                   pad_check_idx_i,
    input logic     [TrackerIdxWidth-1:0]                   pad_idx_i,
    input logic     [       MacWidth-1:0]                   pad_mac_i,
    input logic                                             pad_ctr_rsp_i,
    input logic                                             ctr_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   ctr_idx_i,
    input logic                                             ctr_rsp_valid_i,
    input ctr_rsp_t                                         ctr_rsp_i,
    input logic                                             keystream_write_i,
    input logic     [TrackerIdxWidth-1:0]                   keystream_write_idx_i,
    input logic                                             port_ctr_i,
    input logic                                             result_valid_i,
    input logic     [TrackerIdxWidth-1:0]                   result_idx_i,
    input logic                                             result_match_i,
    input logic                                             ml_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   ml_idx_i,
    input logic                                             meta_valid_i,
    input logic     [TrackerIdxWidth-1:0]                   meta_idx_i,
    input logic                                             meta_err_i,
    input logic     [       MacWidth-1:0]                   meta_mac_i,
    input logic                                             meta_own_flag_i,
    input logic                                             act_go_i,
    input logic                                             act_self_i,
    input action_e                                          act_i,
    input logic                                             keystream_go_i,
    input logic     [TrackerIdxWidth-1:0]                   keystream_idx_i,
    input logic                                             merge_done_i,
    input logic     [TrackerIdxWidth-1:0]                   merge_idx_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                             beat_take_i,
    input logic     [ BufferIdxWidth-1:0]                   beat_buffer_i,
    input logic     [      StrbWidth-1:0]                   beat_strb_i,
    input logic                                             beat_last_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [ NumLockRelease-1:0]                   grant_valid_i,
    input logic     [ NumLockRelease-1:0][LockIdxWidth-1:0] grant_entry_i,

    // shared resources free this cycle
    input logic lanes_up_i,
    input logic short_free_i,
    input logic long_free_i,
    input logic plain_free_i,
    input logic commit_room_i,
    input logic err_room_i,
    input logic check_room_i,
    input logic ctr_room_i,

    // state seen by the pickers
    output logic                       valid_o,
    output logic    [LineIdxWidth-1:0] line_o,
    output logic    [  KeyIdWidth-1:0] key_o,
    output logic                       short_o,
    output logic                       table_o,
    output logic    [    MacWidth-1:0] mac_expected_o,
    output logic                       drop_o,
    output logic                       check_retry_o,
    output logic                       check_pass_o,
    output logic                       ml_retry_o,
    output logic                       pol_request_o,
    output logic                       rd_request_o,
    output logic                       ml_request_o,
    output logic                       tweak_request_o,
    output logic                       pad_counter_o,
    output logic                       ctr_request_o,
    output ctr_op_e                    ctr_op_o,
    output logic                       ctr_retry_o,
    output logic    [  MajorWidth-1:0] major_o,
    output logic    [  MinorWidth-1:0] minor_o,
    output logic                       plain_o,
    output logic                       port_lane_ok_o,
    output logic                       port_plain_ok_o,
    output logic                       port_ctr_ok_o,
    output action_e                    act_kind_o,
    output logic                       act_request_o,
    output logic                       keystream_due_o,
    output logic                       short_lane_o,
    output slot_t                      slot_o,
    output logic    [   StrbWidth-1:0] strb_o,
    output logic                       contain_o,
    output logic                       internal_busy_o,
    output logic                       sweep_o,
    output logic                       read_retry_o,
    output logic                       epoch_o
);

  localparam bit IsWrite = (Idx >= FirstWrite);

  logic [IntTagWidth-1:0] int_tag_q;
  logic [LineIdxWidth-1:0] line_q;
  logic [RobIdxWidth-1:0] rob_q;
  logic [BurstIdxWidth-1:0] burst_q;
  logic [LockIdxWidth-1:0] lock_q;
  logic [MacWidth-1:0] mac_expected_q;
  logic written_seen_q;
  logic beats_done_q;
  logic [StrbWidth-1:0] strb;
  logic [MajorWidth-1:0] major_q;
  logic [MinorWidth-1:0] minor_q;

  entry_flags_t flags_q, flags_d;
  // the requests read only some of the flags as they stand before the launch
  /* verilator lint_off UNUSEDSIGNAL */
  entry_flags_t flags_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic launch_ends, launch_ends_q;
  logic init, meta_rsp, ctr_rsp;
  logic is_write_once, is_cw, counter_only, sweep, rmw, none, full;
  entry_state_t state, state_next;
  logic full_next, none_next, beats_done_next;
  logic pol_request_now, rd_request_now, ml_request_now, ctr_request_now;
  logic pol_request_next, rd_request_next, ml_request_next, ctr_request_next;
  logic pol_request_q, rd_request_q, ml_request_q, ctr_request_q;

  // state seen by the step choice
  assign state = '{
          live: flags_q.live,
          table_line: flags_q.table_line,
          zero_fill: flags_q.zero_fill,
          epoch: flags_q.epoch,
          client: flags_q.client,
          op: flags_q.op,
          int_tag: int_tag_q,
          line: line_q,
          rob: rob_q,
          burst: burst_q,
          lock: lock_q,
          lock_wait: flags_q.lock_wait,
          pol_pend: flags_q.pol_pend,
          pol_out: flags_q.pol_out,
          pol_done: flags_q.pol_done,
          aes256: flags_q.aes256,
          mode: flags_q.mode,
          key: flags_q.key,
          key_valid: flags_q.key_valid,
          fail: flags_q.fail,
          fault: flags_q.fault,
          rd_need: flags_q.rd_need,
          rd_out: flags_q.rd_out,
          here: flags_q.here,
          tweak_out: flags_q.tweak_out,
          tweak_done: flags_q.tweak_done,
          ml_out: flags_q.ml_out,
          ml_done: flags_q.ml_done,
          check_busy: flags_q.check_busy,
          check_done: flags_q.check_done,
          beats_done: beats_done_q,
          merge_busy: flags_q.merge_busy,
          merged: flags_q.merged,
          ctr_out: flags_q.ctr_out,
          ctr_done: flags_q.ctr_done,
          ctr_retry: flags_q.ctr_retry,
          sweep_skip: flags_q.sweep_skip,
          pad_out: flags_q.pad_out,
          pad_done: flags_q.pad_done,
          keystream_busy: flags_q.keystream_busy,
          keystream_done: flags_q.keystream_done,
          major: major_q,
          minor: minor_q,
          strb: strb,
          full: full,
          none: none
      };

  assign state_next = '{
          live: flags_held.live,
          table_line: flags_held.table_line,
          zero_fill: flags_held.zero_fill,
          epoch: flags_held.epoch,
          client: flags_held.client,
          op: flags_held.op,
          int_tag: int_tag_q,
          line: line_q,
          rob: rob_q,
          burst: burst_q,
          lock: lock_q,
          lock_wait: flags_held.lock_wait,
          pol_pend: flags_held.pol_pend,
          pol_out: flags_held.pol_out,
          pol_done: flags_held.pol_done,
          aes256: flags_held.aes256,
          mode: flags_held.mode,
          key: flags_held.key,
          key_valid: flags_held.key_valid,
          fail: flags_held.fail,
          fault: flags_held.fault,
          rd_need: flags_held.rd_need,
          rd_out: flags_held.rd_out,
          here: flags_held.here,
          tweak_out: flags_held.tweak_out,
          tweak_done: flags_held.tweak_done,
          ml_out: flags_held.ml_out,
          ml_done: flags_held.ml_done,
          check_busy: flags_held.check_busy,
          check_done: flags_held.check_done,
          beats_done: beats_done_next,
          merge_busy: flags_held.merge_busy,
          merged: flags_held.merged,
          ctr_out: flags_held.ctr_out,
          ctr_done: flags_held.ctr_done,
          ctr_retry: flags_held.ctr_retry,
          sweep_skip: flags_held.sweep_skip,
          pad_out: flags_held.pad_out,
          pad_done: flags_held.pad_done,
          keystream_busy: flags_held.keystream_busy,
          keystream_done: flags_held.keystream_done,
          major: major_q,
          minor: minor_q,
          strb: strb,
          full: full_next,
          none: none_next
      };

  ang_tracker_entry_step #(
      .Idx(Idx),
      .EnableTree(EnableTree)
  ) u_step (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .state_i(state),
      .stuck_i(stuck_i),
      .lanes_up_i(lanes_up_i),
      .short_free_i(short_free_i),
      .long_free_i(long_free_i),
      .plain_free_i(plain_free_i),
      .commit_room_i(commit_room_i),
      .err_room_i(err_room_i),
      .check_room_i(check_room_i),
      .ctr_room_i(ctr_room_i),
      .counter_only_o(counter_only),
      .sweep_o(sweep),
      .is_write_once_o(is_write_once),
      .is_cw_o(is_cw),
      .rmw_o(rmw),
      .pol_request_o(pol_request_now),
      .rd_request_o(rd_request_now),
      .ml_request_o(ml_request_now),
      .tweak_request_o(tweak_request_o),
      .pad_counter_o(pad_counter_o),
      .ctr_request_o(ctr_request_now),
      .ctr_op_o(ctr_op_o),
      .ctr_retry_o(ctr_retry_o),
      .port_lane_ok_o(port_lane_ok_o),
      .port_plain_ok_o(port_plain_ok_o),
      .port_ctr_ok_o(port_ctr_ok_o),
      .act_kind_o(act_kind_o),
      .act_request_o(act_request_o),
      .keystream_due_o(keystream_due_o),
      .short_lane_o(short_lane_o),
      .slot_o(slot_o)
  );

  // the requests of the next state, registered, so that the pickers over
  // every tracker start from flops. the state is taken before this cycle's
  // launch, and a launch that ends the requests clears them after the flops
  /* verilator lint_off PINCONNECTEMPTY */
  ang_tracker_entry_step #(
      .Idx(Idx),
      .EnableTree(EnableTree),
      .Checks(1'b0)
  ) u_step_next (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .state_i(state_next),
      .stuck_i(stuck_i),
      .lanes_up_i(lanes_up_i),
      .short_free_i(short_free_i),
      .long_free_i(long_free_i),
      .plain_free_i(plain_free_i),
      .commit_room_i(commit_room_i),
      .err_room_i(err_room_i),
      .check_room_i(check_room_i),
      .ctr_room_i(ctr_room_i),
      .counter_only_o(),
      .sweep_o(),
      .is_write_once_o(),
      .is_cw_o(),
      .rmw_o(),
      .pol_request_o(pol_request_next),
      .rd_request_o(rd_request_next),
      .ml_request_o(ml_request_next),
      .tweak_request_o(),
      .pad_counter_o(),
      .ctr_request_o(ctr_request_next),
      .ctr_op_o(),
      .ctr_retry_o(),
      .port_lane_ok_o(),
      .port_plain_ok_o(),
      .port_ctr_ok_o(),
      .act_kind_o(),
      .act_request_o(),
      .keystream_due_o(),
      .short_lane_o(),
      .slot_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pol_request_q <= 1'b0;
      rd_request_q  <= 1'b0;
      ml_request_q  <= 1'b0;
      ctr_request_q <= 1'b0;
      launch_ends_q <= 1'b0;
    end else begin
      pol_request_q <= pol_request_next;
      rd_request_q  <= rd_request_next;
      ml_request_q  <= ml_request_next;
      ctr_request_q <= ctr_request_next;
      launch_ends_q <= launch_ends;
    end
  end

  assign pol_request_o = pol_request_q && !launch_ends_q;
  assign rd_request_o = rd_request_q && !launch_ends_q;
  assign ml_request_o = ml_request_q && !launch_ends_q;
  assign ctr_request_o = ctr_request_q && !launch_ends_q;


  assign valid_o = flags_q.valid;
  assign line_o = line_q;
  assign key_o = flags_q.key;
  assign short_o = !flags_q.aes256;
  assign table_o = flags_q.table_line;
  assign mac_expected_o = mac_expected_q;
  assign drop_o = flags_q.discard || flags_q.fail;
  assign check_retry_o = flags_q.check_retry;

  // a check pad is compared where its expected mac is kept
  logic pad_match;
  assign pad_match = (pad_mac_i == mac_expected_q);
  assign check_pass_o = pad_check_rsp_i && pad_check_idx_i == TrackerIdxWidth'(Idx) && pad_match
                        && flags_q.check_retry;

  assign ml_retry_o = flags_q.ml_retry;
  assign strb_o = strb;
  // a write whose counter update failed contains its key id whatever the policy
  assign contain_o = flags_q.contain || (IsWrite && flags_q.ctr_failed);
  assign internal_busy_o = flags_q.valid && fenced(flags_q.client, flags_q.table_line);
  assign sweep_o = sweep;
  assign read_retry_o = flags_q.read_again;
  assign epoch_o = flags_q.epoch;
  assign major_o = major_q;
  assign minor_o = minor_q;
  assign plain_o = flags_q.table_line;


  // events and the next state
  ang_tracker_entry_next #(
      .Idx(Idx),
      .EnableTree(EnableTree)
  ) u_next (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .contained_i(contained_i),
      .claim_valid_i(claim_valid_i),
      .claim_i(claim_i),
      .init_valid_i(init_valid_i),
      .init_i(init_i),
      .init_pol_sent_i(init_pol_sent_i),
      .init_rd_sent_i(init_rd_sent_i),
      .init_ml_sent_i(init_ml_sent_i),
      .pol_sent_i(pol_sent_i),
      .pol_idx_i(pol_idx_i),
      .pol_stuck_i(pol_stuck_i),
      .pol_rsp_valid_i(pol_rsp_valid_i),
      .pol_rsp_i(pol_rsp_i),
      .rd_sent_i(rd_sent_i),
      .rd_idx_i(rd_idx_i),
      .port_valid_i(port_valid_i),
      .port_idx_i(port_idx_i),
      .port_err_i(port_err_i),
      .port_park_i(port_park_i),
      .port_done_i(port_done_i),
      .tweak_sent_i(tweak_sent_i),
      .tweak_idx_i(tweak_idx_i),
      .pad_tweak_rsp_i(pad_tweak_rsp_i),
      .pad_check_rsp_i(pad_check_rsp_i),
      .pad_check_idx_i(pad_check_idx_i),
      .pad_idx_i(pad_idx_i),
      .pad_check_match_i(pad_match),
      .pad_ctr_rsp_i(pad_ctr_rsp_i),
      .ctr_sent_i(ctr_sent_i),
      .ctr_idx_i(ctr_idx_i),
      .ctr_rsp_valid_i(ctr_rsp_valid_i),
      .ctr_rsp_i(ctr_rsp_i),
      .keystream_write_i(keystream_write_i),
      .keystream_write_idx_i(keystream_write_idx_i),
      .port_ctr_i(port_ctr_i),
      .result_valid_i(result_valid_i),
      .result_idx_i(result_idx_i),
      .result_match_i(result_match_i),
      .ml_sent_i(ml_sent_i),
      .ml_idx_i(ml_idx_i),
      .meta_valid_i(meta_valid_i),
      .meta_idx_i(meta_idx_i),
      .meta_err_i(meta_err_i),
      .meta_own_flag_i(meta_own_flag_i),
      .act_go_i(act_go_i),
      .act_self_i(act_self_i),
      .act_i(act_i),
      .keystream_go_i(keystream_go_i),
      .keystream_idx_i(keystream_idx_i),
      .merge_done_i(merge_done_i),
      .merge_idx_i(merge_idx_i),
      .grant_valid_i(grant_valid_i),
      .grant_entry_i(grant_entry_i),
      .flags_i(flags_q),
      .written_seen_i(written_seen_q),
      .beats_done_next_i(beats_done_next),
      .none_next_i(none_next),
      .lock_i(lock_q),
      .counter_only_i(counter_only),
      .sweep_i(sweep),
      .is_write_once_i(is_write_once),
      .is_cw_i(is_cw),
      .rmw_i(rmw),
      .keystream_due_i(keystream_due_o),
      .flags_o(flags_d),
      .flags_held_o(flags_held),
      .launch_ends_o(launch_ends),
      .init_o(init),
      .meta_rsp_o(meta_rsp),
      .ctr_rsp_o(ctr_rsp)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flags_q <= '0;
    else flags_q <= flags_d;
  end

  always_ff @(posedge clk_i) begin
    if (init) begin
      int_tag_q <= init_i.int_tag;
      line_q <= init_i.line;
      rob_q <= init_i.rob;
      burst_q <= init_i.burst;
      lock_q <= init_i.lock;
    end
    if (meta_rsp && !flags_q.ml_stale && !meta_err_i) begin
      mac_expected_q <= meta_mac_i;
      written_seen_q <= meta_own_flag_i;
    end
    if (EnableTree && ctr_rsp && ctr_rsp_i.fault == ErrNone) begin
      mac_expected_q <= ctr_rsp_i.mac;
    end
  end

  // counters of the line, only with the tree
  if (EnableTree) begin : gen_counters
    always_ff @(posedge clk_i) begin
      if (ctr_rsp && ctr_rsp_i.fault == ErrNone) begin
        major_q <= ctr_rsp_i.major;
        minor_q <= ctr_rsp_i.minor;
      end
    end
  end else begin : gen_no_counters
    assign major_q = '0;
    assign minor_q = '0;
  end

  // write data arrives in beats, in the order of acceptance
  if (IsWrite) begin : gen_beats
    localparam logic [BufferIdxWidth-1:0] Buffer = BufferIdxWidth'(Idx - FirstWrite);
    logic [StrbWidth-1:0] strb_d, strb_q;
    logic claim_here, beat_here, full_q, none_q;

    assign claim_here = claim_valid_i && claim_i.idx == TrackerIdxWidth'(Idx);

    assign strb = strb_q;
    assign beat_here = beat_take_i && beat_buffer_i == Buffer;
    assign strb_d = claim_here ? (claim_i.int_write ? claim_i.strb : '0) : (strb_q | beat_strb_i);

    // full and empty are kept in flops because the read choice, and from it
    // the manager port's read address, starts from them
    assign full = full_q;
    assign none = none_q;
    // the next state leaves out the claim, because a tracker claimed in this
    // cycle is not live and raises nothing. this keeps the intake's grant off
    // the registered requests
    assign full_next = beat_here ? ((strb_q | beat_strb_i) == '1) : full_q;
    assign none_next = beat_here ? ((strb_q | beat_strb_i) == '0) : none_q;
    assign beats_done_next = beats_done_q || (beat_here && beat_last_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        strb_q <= '0;
        full_q <= 1'b0;
        none_q <= 1'b1;
      end else if (claim_here || beat_here) begin
        strb_q <= strb_d;
        full_q <= (strb_d == '1);
        none_q <= (strb_d == '0);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beats_done_q <= 1'b0;
      end else if (claim_here) begin
        beats_done_q <= claim_i.int_write;
      end else if (beat_here && beat_last_i) begin
        beats_done_q <= 1'b1;
      end
    end
  end else begin : gen_no_beats
    assign strb = '1;
    assign full = 1'b1;
    assign none = 1'b0;
    assign beats_done_q = 1'b0;
    assign full_next = 1'b1;
    assign none_next = 1'b0;
    assign beats_done_next = 1'b0;
  end

  `ANG_ASSERT(
      entry_requests_registered,
      {pol_request_o, rd_request_o, ml_request_o, ctr_request_o} == {pol_request_now, rd_request_now, ml_request_now, ctr_request_now})

endmodule
