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
    input logic     [TrackerIdxWidth-1:0]                   pol_stuck_idx_i,
    input logic                                             pol_rsp_valid_i,
    input pol_rsp_t                                         pol_rsp_i,
    input logic                                             rd_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   rd_idx_i,
    input logic                                             rd_stuck_i,
    input logic     [TrackerIdxWidth-1:0]                   rd_stuck_idx_i,
    input logic                                             port_valid_i,
    input logic     [TrackerIdxWidth-1:0]                   port_idx_i,
    input logic                                             port_err_i,
    input logic                                             port_park_i,
    input logic                                             port_done_i,
    input logic                                             tweak_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   tweak_idx_i,
    input logic                                             pad_tweak_rsp_i,
    input logic                                             pad_check_rsp_i,
    input logic     [TrackerIdxWidth-1:0]                   pad_idx_i,
    input logic                                             pad_check_match_i,
    input logic                                             pad_ctr_rsp_i,
    input logic                                             ctr_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   ctr_idx_i,
    input logic                                             ctr_stuck_i,
    input logic     [TrackerIdxWidth-1:0]                   ctr_stuck_idx_i,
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
    input logic                                             ml_stuck_i,
    input logic     [TrackerIdxWidth-1:0]                   ml_stuck_idx_i,
    input logic                                             meta_valid_i,
    input logic     [TrackerIdxWidth-1:0]                   meta_idx_i,
    input logic                                             meta_err_i,
    input logic     [       MacWidth-1:0]                   meta_mac_i,
    input logic                                             meta_own_flag_i,
    input logic                                             act_go_i,
    input logic     [TrackerIdxWidth-1:0]                   act_idx_i,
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
    input logic     [ NumLockRelease-1:0]                   lock_release_valid_i,
    input logic     [ NumLockRelease-1:0][LockSetWidth-1:0] lock_release_set_i,
    input logic     [ NumLockRelease-1:0][LockWayWidth-1:0] lock_release_way_i,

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
  localparam logic [TrackerIdxWidth-1:0] Self = TrackerIdxWidth'(Idx);

  logic valid_q, live_q, table_q, zero_fill_q, epoch_q;
  client_e client_q;
  int_op_e op_q;
  logic [IntTagWidth-1:0] int_tag_q;
  logic [LineIdxWidth-1:0] line_q;
  logic [RobIdxWidth-1:0] rob_q;
  logic [BurstIdxWidth-1:0] burst_q;
  logic [LockSetWidth-1:0] lock_set_q;
  logic [LockWayWidth-1:0] lock_way_q;
  logic [LockWays-1:0] wait_q;
  logic pol_pend_q, pol_out_q, pol_done_q, aes256_q, contain_q, key_valid_q;
  page_mode_e mode_q;
  logic [KeyIdWidth-1:0] key_q;
  logic fail_q;
  err_type_e fault_q;
  logic rd_need_q, rd_out_q, discard_q, here_q;
  logic tweak_out_q, tweak_done_q;
  logic ml_out_q, ml_done_q, ml_retry_q, ml_stale_q;
  logic [MacWidth-1:0] mac_expected_q;
  logic written_seen_q;
  logic check_busy_q, check_done_q, check_retry_q;
  logic beats_done_q, merge_busy_q, merged_q;
  logic [StrbWidth-1:0] strb;
  logic ctr_out_q, ctr_done_q, ctr_retry_q, ctr_failed_q, sweep_skip_q, read_retry_q;
  logic read_again_q;
  logic pad_out_q, pad_done_q, keystream_busy_q, keystream_done_q;
  logic [MajorWidth-1:0] major_q;
  logic [MinorWidth-1:0] minor_q;

  logic
      valid_d,
      live_d,
      table_d,
      zero_fill_d,
      epoch_d,
      pol_pend_d,
      pol_out_d,
      pol_done_d,
      aes256_d,
      contain_d,
      key_valid_d,
      fail_d,
      rd_need_d,
      rd_out_d,
      discard_d,
      here_d,
      tweak_out_d,
      tweak_done_d,
      ml_out_d,
      ml_done_d,
      ml_retry_d,
      ml_stale_d,
      check_busy_d,
      check_done_d,
      check_retry_d,
      merge_busy_d,
      merged_d,
      ctr_out_d,
      ctr_done_d,
      ctr_retry_d,
      ctr_failed_d,
      sweep_skip_d,
      read_retry_d,
      read_again_d,
      pad_out_d,
      pad_done_d,
      keystream_busy_d,
      keystream_done_d;
  client_e client_d;
  int_op_e op_d;
  logic [LockWays-1:0] wait_d;
  page_mode_e mode_d;
  logic [KeyIdWidth-1:0] key_d;
  err_type_e fault_d;
  logic is_write_once, is_cw, counter_only, sweep, rmw, none, full;
  entry_state_t state, state_next;
  logic full_next, none_next, beats_done_next;
  logic pol_request_now, rd_request_now, ml_request_now, ctr_request_now;
  logic pol_request_next, rd_request_next, ml_request_next, ctr_request_next;
  logic pol_request_q, rd_request_q, ml_request_q, ctr_request_q;

  // state seen by the step choice
  assign state = '{
          live: live_q,
          table_line: table_q,
          zero_fill: zero_fill_q,
          epoch: epoch_q,
          client: client_q,
          op: op_q,
          int_tag: int_tag_q,
          line: line_q,
          rob: rob_q,
          burst: burst_q,
          lock_set: lock_set_q,
          lock_way: lock_way_q,
          wait_ways: wait_q,
          pol_pend: pol_pend_q,
          pol_out: pol_out_q,
          pol_done: pol_done_q,
          aes256: aes256_q,
          mode: mode_q,
          key: key_q,
          key_valid: key_valid_q,
          fail: fail_q,
          fault: fault_q,
          rd_need: rd_need_q,
          rd_out: rd_out_q,
          here: here_q,
          tweak_out: tweak_out_q,
          tweak_done: tweak_done_q,
          ml_out: ml_out_q,
          ml_done: ml_done_q,
          check_busy: check_busy_q,
          check_done: check_done_q,
          beats_done: beats_done_q,
          merge_busy: merge_busy_q,
          merged: merged_q,
          ctr_out: ctr_out_q,
          ctr_done: ctr_done_q,
          ctr_retry: ctr_retry_q,
          sweep_skip: sweep_skip_q,
          pad_out: pad_out_q,
          pad_done: pad_done_q,
          keystream_busy: keystream_busy_q,
          keystream_done: keystream_done_q,
          major: major_q,
          minor: minor_q,
          strb: strb,
          full: full,
          none: none
      };

  assign state_next = '{
          live: live_d,
          table_line: table_d,
          zero_fill: zero_fill_d,
          epoch: epoch_d,
          client: client_d,
          op: op_d,
          int_tag: int_tag_q,
          line: line_q,
          rob: rob_q,
          burst: burst_q,
          lock_set: lock_set_q,
          lock_way: lock_way_q,
          wait_ways: wait_d,
          pol_pend: pol_pend_d,
          pol_out: pol_out_d,
          pol_done: pol_done_d,
          aes256: aes256_d,
          mode: mode_d,
          key: key_d,
          key_valid: key_valid_d,
          fail: fail_d,
          fault: fault_d,
          rd_need: rd_need_d,
          rd_out: rd_out_d,
          here: here_d,
          tweak_out: tweak_out_d,
          tweak_done: tweak_done_d,
          ml_out: ml_out_d,
          ml_done: ml_done_d,
          check_busy: check_busy_d,
          check_done: check_done_d,
          beats_done: beats_done_next,
          merge_busy: merge_busy_d,
          merged: merged_d,
          ctr_out: ctr_out_d,
          ctr_done: ctr_done_d,
          ctr_retry: ctr_retry_d,
          sweep_skip: sweep_skip_d,
          pad_out: pad_out_d,
          pad_done: pad_done_d,
          keystream_busy: keystream_busy_d,
          keystream_done: keystream_done_d,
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
      .pol_stuck_i(pol_stuck_i),
      .pol_stuck_idx_i(pol_stuck_idx_i),
      .rd_stuck_i(rd_stuck_i),
      .rd_stuck_idx_i(rd_stuck_idx_i),
      .ml_stuck_i(ml_stuck_i),
      .ml_stuck_idx_i(ml_stuck_idx_i),
      .ctr_stuck_i(ctr_stuck_i),
      .ctr_stuck_idx_i(ctr_stuck_idx_i),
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
  // every tracker start from flops
  /* verilator lint_off PINCONNECTEMPTY */
  ang_tracker_entry_step #(
      .Idx(Idx),
      .EnableTree(EnableTree),
      .Checks(1'b0)
  ) u_step_next (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .state_i(state_next),
      .pol_stuck_i(pol_stuck_i),
      .pol_stuck_idx_i(pol_stuck_idx_i),
      .rd_stuck_i(rd_stuck_i),
      .rd_stuck_idx_i(rd_stuck_idx_i),
      .ml_stuck_i(ml_stuck_i),
      .ml_stuck_idx_i(ml_stuck_idx_i),
      .ctr_stuck_i(ctr_stuck_i),
      .ctr_stuck_idx_i(ctr_stuck_idx_i),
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
    end else begin
      pol_request_q <= pol_request_next;
      rd_request_q  <= rd_request_next;
      ml_request_q  <= ml_request_next;
      ctr_request_q <= ctr_request_next;
    end
  end

  assign pol_request_o = pol_request_q;
  assign rd_request_o = rd_request_q;
  assign ml_request_o = ml_request_q;
  assign ctr_request_o = ctr_request_q;


  assign valid_o = valid_q;
  assign line_o = line_q;
  assign key_o = key_q;
  assign short_o = !aes256_q;
  assign table_o = table_q;
  assign mac_expected_o = mac_expected_q;
  assign drop_o = discard_q || fail_q;
  assign check_retry_o = check_retry_q;
  assign ml_retry_o = ml_retry_q;
  assign strb_o = strb;
  // a write whose counter update failed contains its key id whatever the policy
  assign contain_o = contain_q || (IsWrite && ctr_failed_q);
  assign internal_busy_o = valid_q && fenced(client_q, table_q);
  assign sweep_o = sweep;
  assign read_retry_o = read_again_q;
  assign epoch_o = epoch_q;
  assign major_o = major_q;
  assign minor_o = minor_q;
  assign plain_o = table_q;

  // events

  logic init_sweep;
  logic claim, init, pol_rsp, port_rsp, meta_rsp, tweak_rsp, check_rsp, launch, merged_now;
  logic keystream_launch;
  logic ctr_rsp, pad_rsp, keystream_rsp, result;
  logic port_drop, port_err;
  logic [LockWays-1:0] wait_release;
  err_type_e pol_fault;
  logic written_early;

  assign claim = claim_valid_i && claim_i.idx == Self;
  assign init = init_valid_i && init_i.idx == Self;
  // a sweep line of a data page runs under the key that its context copied
  // from the overflowing write, without a policy lookup, because a table write
  // may wait for the sweep while it holds the table line
  assign init_sweep = EnableTree && (init_i.int_op == IntSweepLine) && !init_i.table_line;
  assign pol_rsp = pol_rsp_valid_i && PolicyTagWidth'(Idx) == pol_rsp_i.tag;
  assign port_rsp = port_valid_i && port_idx_i == Self;
  assign meta_rsp = meta_valid_i && meta_idx_i == Self;
  assign tweak_rsp = pad_tweak_rsp_i && pad_idx_i == Self;
  assign check_rsp = pad_check_rsp_i && pad_idx_i == Self;
  assign pad_rsp = pad_ctr_rsp_i && pad_idx_i == Self;
  assign ctr_rsp = ctr_rsp_valid_i && ctr_rsp_i.tag == TrackerTagWidth'(Idx);
  assign keystream_rsp = keystream_write_i && keystream_write_idx_i == Self;
  assign result = result_valid_i && result_idx_i == Self;
  assign launch = act_go_i && act_idx_i == Self;
  assign keystream_launch = keystream_go_i && keystream_idx_i == Self;
  assign merged_now = merge_done_i && merge_idx_i == Self;
  assign port_drop = discard_q || fail_q;
  assign port_err = port_err_i && !port_drop;

  // the flag of a mac line read ahead of the policy is judged when the policy returns
  assign written_early = (ml_done_q && written_seen_q)
                         || (meta_rsp && !ml_stale_q && !meta_err_i && meta_own_flag_i);

  always_comb begin
    wait_release = '0;
    for (int unsigned port = 0; port < NumLockRelease; port++) begin
      if (lock_release_valid_i[port] && lock_release_set_i[port] == lock_set_q) begin
        wait_release[lock_release_way_i[port]] = 1'b1;
      end
    end
  end

  // refusals found on the policy response, first in the specified order
  always_comb begin
    pol_fault = pol_rsp_i.fault;
    if (pol_fault == ErrNone) begin
      if ((!EnableTree && pol_rsp_i.mode inside {ModeCounter, ModeBypass})) begin
        pol_fault = ErrModeDenied;
      end else if (contained_i[pol_rsp_i.key_id]) begin
        pol_fault = ErrContained;
      end
    end
  end

  // state

  // next state
  always_comb begin
    valid_d = valid_q;
    live_d = live_q;
    table_d = table_q;
    zero_fill_d = zero_fill_q;
    epoch_d = epoch_q;
    client_d = client_q;
    op_d = op_q;
    wait_d = wait_q;
    pol_pend_d = pol_pend_q;
    pol_out_d = pol_out_q;
    pol_done_d = pol_done_q;
    aes256_d = aes256_q;
    contain_d = contain_q;
    mode_d = mode_q;
    key_d = key_q;
    key_valid_d = key_valid_q;
    fail_d = fail_q;
    fault_d = fault_q;
    rd_need_d = rd_need_q;
    rd_out_d = rd_out_q;
    discard_d = discard_q;
    here_d = here_q;
    tweak_out_d = tweak_out_q;
    tweak_done_d = tweak_done_q;
    ml_out_d = ml_out_q;
    ml_done_d = ml_done_q;
    ml_retry_d = ml_retry_q;
    ml_stale_d = ml_stale_q;
    check_busy_d = check_busy_q;
    check_done_d = check_done_q;
    check_retry_d = check_retry_q;
    merge_busy_d = merge_busy_q;
    merged_d = merged_q;
    ctr_out_d = ctr_out_q;
    ctr_done_d = ctr_done_q;
    ctr_retry_d = ctr_retry_q;
    ctr_failed_d = ctr_failed_q;
    sweep_skip_d = sweep_skip_q;
    read_retry_d = read_retry_q;
    read_again_d = read_again_q;
    pad_out_d = pad_out_q;
    pad_done_d = pad_done_q;
    keystream_busy_d = keystream_busy_q;
    keystream_done_d = keystream_done_q;

    wait_d = wait_q & ~wait_release;

    if (claim) begin
      valid_d = 1'b1;
      live_d  = 1'b0;
    end

    if (init) begin
      live_d = 1'b1;
      table_d = init_i.table_line;
      zero_fill_d = init_i.zero_fill;
      epoch_d = init_i.epoch;
      client_d = init_i.client;
      op_d = init_i.int_op;
      wait_d = init_i.wait_ways;
      pol_done_d = init_i.table_line || init_sweep;
      pol_pend_d = !init_i.table_line && !init_sweep && !init_pol_sent_i;
      pol_out_d = !init_i.table_line && !init_sweep && init_pol_sent_i;
      mode_d = init_sweep ? ModeCounter : ModeBypass;
      key_d = init_sweep ? init_i.key.key_id : '0;
      key_valid_d = init_sweep;
      aes256_d = init_sweep && init_i.key.aes256;
      contain_d = init_sweep && init_i.key.contain;
      fail_d = 1'b0;
      fault_d = ErrNone;
      rd_need_d = !(EnableTree && init_i.int_op inside {IntInitFirst, IntInitNext});
      rd_out_d = init_rd_sent_i;
      discard_d = init_rd_sent_i && (init_i.wait_ways != '0);
      here_d = 1'b0;
      tweak_out_d = 1'b0;
      tweak_done_d = 1'b0;
      ml_out_d = init_ml_sent_i;
      ml_done_d = 1'b0;
      ml_retry_d = 1'b0;
      ml_stale_d = init_ml_sent_i && (init_i.wait_ways != '0);
      check_busy_d = 1'b0;
      check_done_d = 1'b0;
      check_retry_d = 1'b0;
      merge_busy_d = 1'b0;
      merged_d = 1'b0;
      ctr_out_d = 1'b0;
      ctr_done_d = 1'b0;
      ctr_retry_d = 1'b0;
      ctr_failed_d = 1'b0;
      sweep_skip_d = 1'b0;
      read_retry_d = 1'b0;
      read_again_d = 1'b0;
      pad_out_d = 1'b0;
      pad_done_d = 1'b0;
      keystream_busy_d = 1'b0;
      keystream_done_d = 1'b0;
    end else if (live_q) begin
      // policy
      if (pol_sent_i && pol_idx_i == Self) begin
        pol_pend_d = 1'b0;
        pol_out_d  = 1'b1;
      end else if (fail_q && pol_pend_q && !(pol_stuck_i && pol_stuck_idx_i == Self)) begin
        pol_pend_d = 1'b0;
      end
      if (pol_rsp) begin
        pol_out_d = 1'b0;
        pol_done_d = 1'b1;
        mode_d = pol_rsp_i.mode;
        key_d = pol_rsp_i.key_id;
        key_valid_d = pol_rsp_i.key_valid;
        aes256_d = pol_rsp_i.aes256;
        contain_d = pol_rsp_i.contain;
        // a refusal outranks a data read error that came back first
        if (pol_fault != ErrNone && (!fail_q || fault_q == ErrDataRead)) begin
          fail_d  = 1'b1;
          fault_d = pol_fault;
        end else if (IsWrite && !zero_fill_q && pol_rsp_i.mode == ModeWriteOnce && written_early
                     && !fail_q) begin
          fail_d  = 1'b1;
          fault_d = ErrWriteOnce;
        end
      end

      // line read
      if (rd_sent_i && rd_idx_i == Self) begin
        rd_out_d  = 1'b1;
        discard_d = (wait_q != '0);
      end
      if (port_rsp) begin
        rd_out_d  = 1'b0;
        discard_d = 1'b0;
        if (!port_drop) begin
          rd_need_d = 1'b0;
          read_again_d = 1'b0;
          if (port_err && sweep && !read_retry_q) begin
            // a sweep reads its line once more before it gives up on it
            read_retry_d = 1'b1;
            read_again_d = 1'b1;
            rd_need_d = 1'b1;
          end else if (port_err) begin
            if (!fail_q) begin
              fail_d  = 1'b1;
              fault_d = ErrDataRead;
            end
          end else if (port_park_i) begin
            here_d = 1'b1;
          end else if (port_ctr_i) begin
            check_busy_d = 1'b1;
          end
        end
      end

      // counters from the tree, a major of zero being an uninitialized page
      if (ctr_sent_i && ctr_idx_i == Self) begin
        ctr_out_d   = 1'b1;
        ctr_retry_d = 1'b0;
      end
      if (ctr_rsp) begin
        ctr_out_d = 1'b0;
        if (ctr_rsp_i.fault != ErrNone) begin
          ctr_failed_d = 1'b1;
          if (!fail_q) begin
            fail_d  = 1'b1;
            fault_d = ctr_rsp_i.fault;
          end
        end else if (ctr_rsp_i.major == '0 && !counter_only) begin
          if (!fail_q) begin
            fail_d  = 1'b1;
            fault_d = ErrUninitialized;
          end
        end else if (rmw && !merged_q && is_write_once && ctr_rsp_i.minor != '0) begin
          // a second write-once write is refused before its read is checked
          if (!fail_q) begin
            fail_d  = 1'b1;
            fault_d = ErrWriteOnce;
          end
        end else if (sweep && !merged_q && !ctr_rsp_i.unswept) begin
          // swept since the sweep unit sent it, so nothing is rewritten
          sweep_skip_d = 1'b1;
        end else begin
          ctr_done_d = 1'b1;
        end
      end

      // tweak or carter-wegman pad, and keystream
      if (tweak_sent_i && tweak_idx_i == Self) begin
        if (is_cw) pad_out_d = 1'b1;
        else tweak_out_d = 1'b1;
      end
      if (tweak_rsp) begin
        tweak_out_d  = 1'b0;
        tweak_done_d = 1'b1;
      end
      if (pad_rsp) begin
        pad_out_d  = 1'b0;
        pad_done_d = 1'b1;
      end
      if (keystream_launch) keystream_busy_d = 1'b1;
      if (keystream_rsp) begin
        keystream_busy_d = 1'b0;
        keystream_done_d = 1'b1;
      end

      // mac line
      if (ml_sent_i && ml_idx_i == Self) ml_out_d = 1'b1;
      if (meta_rsp) begin
        ml_out_d = 1'b0;
        // a read that left ahead of an older write of the line is dropped
        if (ml_stale_q) begin
          ml_stale_d = 1'b0;
        end else if (meta_err_i) begin
          ml_retry_d = 1'b1;
          if (ml_retry_q && !fail_q) begin
            fail_d  = 1'b1;
            fault_d = ErrMetaRead;
          end
        end else begin
          ml_done_d = 1'b1;
          if (IsWrite && is_write_once && !zero_fill_q && meta_own_flag_i && !fail_q) begin
            fail_d  = 1'b1;
            fault_d = ErrWriteOnce;
          end
        end
      end

      // address-bound check, and the one retry from memory
      if (launch && act_i inside {ActCheck, ActCtrCheck}) check_busy_d = 1'b1;
      if (check_rsp || result) begin
        check_busy_d = 1'b0;
        if (check_rsp ? pad_check_match_i : result_match_i) begin
          check_done_d = 1'b1;
          // a carter-wegman line leaves with its check
          if (result) begin
            if (IsWrite) merge_busy_d = 1'b1;
            else begin
              valid_d = 1'b0;
              live_d  = 1'b0;
            end
          end
        end else if (!check_retry_q) begin
          check_retry_d = 1'b1;
          here_d = 1'b0;
          rd_need_d = 1'b1;
          ml_done_d = 1'b0;
          ctr_done_d = 1'b0;
          ctr_retry_d = EnableTree;
          pad_done_d = 1'b0;
          keystream_done_d = 1'b0;
        end else if (!fail_q) begin
          fail_d  = 1'b1;
          fault_d = ErrDataMac;
        end
      end

      // merge of a read-modify-write, after which a counter line takes its
      // new counters
      if (launch && (act_i == ActMergeLane || act_i == ActMergePlain)) merge_busy_d = 1'b1;
      if (merged_now) begin
        merge_busy_d = 1'b0;
        merged_d = 1'b1;
        here_d = 1'b0;
        ctr_done_d = 1'b0;
        pad_done_d = 1'b0;
        keystream_done_d = 1'b0;
      end

      if ((launch && (act_i inside {ActDeliverLane, ActDeliverPlain, ActFail, ActCommitLane,
                                  ActCommitPlain, ActCommitCtr}))
          || (port_rsp && port_done_i)) begin
        valid_d = 1'b0;
        live_d  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      live_q <= 1'b0;
      table_q <= 1'b0;
      zero_fill_q <= 1'b0;
      epoch_q <= 1'b0;
      client_q <= ClientUser;
      op_q <= IntRead;
      wait_q <= '0;
      pol_pend_q <= 1'b0;
      pol_out_q <= 1'b0;
      pol_done_q <= 1'b0;
      aes256_q <= 1'b0;
      contain_q <= 1'b0;
      mode_q <= ModeBypass;
      key_q <= '0;
      key_valid_q <= 1'b0;
      fail_q <= 1'b0;
      fault_q <= ErrNone;
      rd_need_q <= 1'b0;
      rd_out_q <= 1'b0;
      discard_q <= 1'b0;
      here_q <= 1'b0;
      tweak_out_q <= 1'b0;
      tweak_done_q <= 1'b0;
      ml_out_q <= 1'b0;
      ml_done_q <= 1'b0;
      ml_retry_q <= 1'b0;
      ml_stale_q <= 1'b0;
      check_busy_q <= 1'b0;
      check_done_q <= 1'b0;
      check_retry_q <= 1'b0;
      merge_busy_q <= 1'b0;
      merged_q <= 1'b0;
      ctr_out_q <= 1'b0;
      ctr_done_q <= 1'b0;
      ctr_retry_q <= 1'b0;
      ctr_failed_q <= 1'b0;
      sweep_skip_q <= 1'b0;
      read_retry_q <= 1'b0;
      read_again_q <= 1'b0;
      pad_out_q <= 1'b0;
      pad_done_q <= 1'b0;
      keystream_busy_q <= 1'b0;
      keystream_done_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      live_q <= live_d;
      table_q <= table_d;
      zero_fill_q <= zero_fill_d;
      epoch_q <= epoch_d;
      client_q <= client_d;
      op_q <= op_d;
      wait_q <= wait_d;
      pol_pend_q <= pol_pend_d;
      pol_out_q <= pol_out_d;
      pol_done_q <= pol_done_d;
      aes256_q <= aes256_d;
      contain_q <= contain_d;
      mode_q <= mode_d;
      key_q <= key_d;
      key_valid_q <= key_valid_d;
      fail_q <= fail_d;
      fault_q <= fault_d;
      rd_need_q <= rd_need_d;
      rd_out_q <= rd_out_d;
      discard_q <= discard_d;
      here_q <= here_d;
      tweak_out_q <= tweak_out_d;
      tweak_done_q <= tweak_done_d;
      ml_out_q <= ml_out_d;
      ml_done_q <= ml_done_d;
      ml_retry_q <= ml_retry_d;
      ml_stale_q <= ml_stale_d;
      check_busy_q <= check_busy_d;
      check_done_q <= check_done_d;
      check_retry_q <= check_retry_d;
      merge_busy_q <= merge_busy_d;
      merged_q <= merged_d;
      ctr_out_q <= ctr_out_d;
      ctr_done_q <= ctr_done_d;
      ctr_retry_q <= ctr_retry_d;
      ctr_failed_q <= ctr_failed_d;
      sweep_skip_q <= sweep_skip_d;
      read_retry_q <= read_retry_d;
      read_again_q <= read_again_d;
      pad_out_q <= pad_out_d;
      pad_done_q <= pad_done_d;
      keystream_busy_q <= keystream_busy_d;
      keystream_done_q <= keystream_done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (init) begin
      int_tag_q <= init_i.int_tag;
      line_q <= init_i.line;
      rob_q <= init_i.rob;
      burst_q <= init_i.burst;
      lock_set_q <= init_i.lock_set;
      lock_way_q <= init_i.lock_way;
    end
    if (meta_rsp && !ml_stale_q && !meta_err_i) begin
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
    logic beat_here, full_q, none_q;

    assign strb = strb_q;
    assign beat_here = beat_take_i && beat_buffer_i == Buffer;
    assign strb_d = claim ? (claim_i.int_write ? claim_i.strb : '0) : (strb_q | beat_strb_i);

    // full and empty are kept in flops because the read choice, and from it
    // the manager port's read address, starts from them
    assign full = full_q;
    assign none = none_q;
    assign full_next = (claim || beat_here) ? (strb_d == '1) : full_q;
    assign none_next = (claim || beat_here) ? (strb_d == '0) : none_q;
    assign beats_done_next = claim ? claim_i.int_write : (beats_done_q || (beat_here && beat_last_i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        strb_q <= '0;
        full_q <= 1'b0;
        none_q <= 1'b1;
      end else if (claim || beat_here) begin
        strb_q <= strb_d;
        full_q <= (strb_d == '1);
        none_q <= (strb_d == '0);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beats_done_q <= 1'b0;
      end else if (claim) begin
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

  `ANG_ASSERT(entry_claim_free, claim |-> !valid_q)
  `ANG_ASSERT(
      entry_requests_registered,
      {pol_request_q, rd_request_q, ml_request_q, ctr_request_q} == {pol_request_now, rd_request_now, ml_request_now, ctr_request_now})
  `ANG_ASSERT(entry_init_claimed, init |-> valid_q && !live_q)
  `ANG_ASSERT(entry_rsp_expected, port_rsp |-> live_q && rd_out_q)
  // a freed tracker's read would come back under the tag of its next use
  `ANG_ASSERT(entry_free_read_idle, !valid_q |-> !rd_out_q)
  `ANG_ASSERT(entry_meta_expected, meta_rsp |-> live_q && ml_out_q)
  `ANG_ASSERT(entry_pol_expected, pol_rsp |-> live_q && pol_out_q)
  `ANG_ASSERT(entry_check_expected, check_rsp || result |-> live_q && check_busy_q)
  `ANG_ASSERT(entry_tweak_expected, tweak_rsp |-> live_q && tweak_out_q)
  `ANG_ASSERT(entry_pad_expected, pad_rsp |-> live_q && pad_out_q)
  `ANG_ASSERT(entry_ctr_expected, ctr_rsp |-> live_q && ctr_out_q)
  `ANG_ASSERT(entry_keystream_expected, keystream_rsp |-> live_q && keystream_busy_q)
  `ANG_ASSERT(entry_keystream_launch_due, keystream_launch |-> keystream_due_o)
  `ANG_ASSERT(entry_one_launch, !(keystream_launch && launch))
  `ANG_ASSERT(entry_ctr_only_tree, EnableTree || !ctr_out_q)
  `ANG_ASSERT(entry_sweep_without_policy, init && init_sweep |-> !init_pol_sent_i)

endmodule
