`include "ang_assert.svh"

module ang_tracker
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter bit EnableTree = 1'b1
) (
    input logic clk_i,
    // the handshake checks sample the reset through their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input cfg_t cfg_i,

    // line operations from the front
    input  logic     rd_line_valid_i,
    output logic     rd_line_ready_o,
    input  rd_line_t rd_line_i,
    input  logic     wr_line_valid_i,
    output logic     wr_line_ready_o,
    input  wr_line_t wr_line_i,
    input  logic     wr_beat_valid_i,
    output logic     wr_beat_ready_o,
    input  wr_beat_t wr_beat_i,
    output logic     prot_r_valid_o,
    input  logic     prot_r_ready_i,
    output prot_r_t  prot_r_o,
    output logic     prot_b_valid_o,
    input  logic     prot_b_ready_i,
    output prot_b_t  prot_b_o,

    // policy
    output logic     pol_req_valid_o,
    input  logic     pol_req_ready_i,
    output pol_req_t pol_req_o,
    input  logic     pol_rsp_valid_i,
    input  pol_rsp_t pol_rsp_i,

    // internal line operations
    input  logic                        walk_req_valid_i,
    output logic                        walk_req_ready_o,
    input  int_req_t                    walk_req_i,
    output logic                        walk_rsp_valid_o,
    output int_rsp_t                    walk_rsp_o,
    input  logic                        cmd_req_valid_i,
    output logic                        cmd_req_ready_o,
    input  int_req_t                    cmd_req_i,
    output logic                        cmd_rsp_valid_o,
    output int_rsp_t                    cmd_rsp_o,
    input  logic                        sweep_req_valid_i,
    output logic                        sweep_req_ready_o,
    input  int_req_t                    sweep_req_i,
    output logic                        sweep_rsp_valid_o,
    output int_rsp_t                    sweep_rsp_o,
    input  logic                        init_hold_valid_i,
    input  logic     [PageIdxWidth-1:0] init_hold_page_i,
    output logic     [             1:0] epoch_busy_o,
    input  logic     [     NumKeys-1:0] contained_i,

    // cryptography
    input  logic          keys_ready_i,
    output logic          lane_issue_valid_o,
    input  logic          lane_issue_ready_i,
    output lane_issue_t   lane_issue_o,
    output lane_payload_t lane_payload_o,
    input  logic          lane_result_valid_i,
    input  lane_result_t  lane_result_i,
    output logic          pad_req_valid_o,
    input  logic          pad_req_ready_i,
    output pad_req_t      pad_req_o,
    input  logic          pad_rsp_valid_i,
    input  pad_rsp_t      pad_rsp_i,
    output logic          mac_req_valid_o,
    input  logic          mac_req_ready_i,
    output mac_req_t      mac_req_o,
    input  logic          mac_rsp_valid_i,
    input  mac_rsp_t      mac_rsp_i,

    // tree, idle in the minimal build
    output logic       ctr_req_valid_o,
    input  logic       ctr_req_ready_i,
    output ctr_req_t   ctr_req_o,
    input  logic       ctr_rsp_valid_i,
    input  ctr_rsp_t   ctr_rsp_i,
    output logic       mac_store_valid_o,
    input  logic       mac_store_ready_i,
    output mac_store_t mac_store_o,

    // memory
    output logic        data_rd_req_valid_o,
    input  logic        data_rd_req_ready_i,
    output mem_rd_req_t data_rd_req_o,
    input  logic        data_rd_rsp_valid_i,
    output logic        data_rd_rsp_ready_o,
    input  mem_rd_rsp_t data_rd_rsp_i,
    output logic        data_wr_req_valid_o,
    input  logic        data_wr_req_ready_i,
    output mem_wr_req_t data_wr_req_o,
    input  logic        data_wr_rsp_valid_i,
    output logic        data_wr_rsp_ready_o,
    input  mem_wr_rsp_t data_wr_rsp_i,
    output logic        reenc_rd_req_valid_o,
    input  logic        reenc_rd_req_ready_i,
    output mem_rd_req_t reenc_rd_req_o,
    input  logic        reenc_rd_rsp_valid_i,
    output logic        reenc_rd_rsp_ready_o,
    input  mem_rd_rsp_t reenc_rd_rsp_i,
    output logic        reenc_wr_req_valid_o,
    input  logic        reenc_wr_req_ready_i,
    output mem_wr_req_t reenc_wr_req_o,
    input  logic        reenc_wr_rsp_valid_i,
    output logic        reenc_wr_rsp_ready_o,
    input  mem_wr_rsp_t reenc_wr_rsp_i,
    output logic        meta_rd_req_valid_o,
    input  logic        meta_rd_req_ready_i,
    output mem_rd_req_t meta_rd_req_o,
    input  logic        meta_rd_rsp_valid_i,
    output logic        meta_rd_rsp_ready_o,
    input  mem_rd_rsp_t meta_rd_rsp_i,
    output logic        meta_wr_req_valid_o,
    input  logic        meta_wr_req_ready_i,
    output mem_wr_req_t meta_wr_req_o,
    input  logic        meta_wr_rsp_valid_i,
    output logic        meta_wr_rsp_ready_o,
    input  mem_wr_rsp_t meta_wr_rsp_i,

    output logic       err_event_valid_o,
    input  logic       err_event_ready_i,
    output err_event_t err_event_o,
    output logic       retry_pass_o
);

  // intake

  logic rob_head_valid, border_line_ready, buffer_busy;
  logic [  RobIdxWidth-1:0] rob_head_idx;
  logic [BurstIdxWidth-1:0] border_burst;
  logic [NumFree-1:0] free_valid;
  logic [NumFree-1:0][TrackerIdxWidth-1:0] free_idx;
  logic read_take, write_take, claim_valid, start_valid;
  // the accepted lines' addresses go to their holding register alone
  /* verilator lint_off UNUSEDSIGNAL */
  rd_line_t read_line;
  wr_line_t write_line;
  /* verilator lint_on UNUSEDSIGNAL */
  claim_t claim;
  start_t start;
  logic [3:0] lock_room;
  logic lock_write_room, insert_write, insert_wait;
  client_e insert_client;
  logic [LineIdxWidth-1:0] insert_line;
  logic [LockIdxWidth-1:0] insert_entry;
  logic [1:0] intake_epoch_busy;
  logic ctr_crowded;

  ang_tracker_intake u_intake (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .epoch_i(cfg_i.epoch),
      .rd_line_valid_i(rd_line_valid_i),
      .rd_line_ready_o(rd_line_ready_o),
      .rd_line_i(rd_line_i),
      .wr_line_valid_i(wr_line_valid_i),
      .wr_line_ready_o(wr_line_ready_o),
      .wr_line_i(wr_line_i),
      .walk_req_valid_i(walk_req_valid_i),
      .walk_req_ready_o(walk_req_ready_o),
      .walk_req_i(walk_req_i),
      .cmd_req_valid_i(cmd_req_valid_i),
      .cmd_req_ready_o(cmd_req_ready_o),
      .cmd_req_i(cmd_req_i),
      .sweep_req_valid_i(sweep_req_valid_i),
      .sweep_req_ready_o(sweep_req_ready_o),
      .sweep_req_i(sweep_req_i),
      .init_hold_valid_i(init_hold_valid_i),
      .init_hold_page_i(init_hold_page_i),
      .rob_head_valid_i(rob_head_valid),
      .rob_head_idx_i(rob_head_idx),
      .border_line_ready_i(border_line_ready),
      .border_burst_i(border_burst),
      .buffer_busy_i(buffer_busy),
      .ctr_crowded_i(ctr_crowded),
      .free_valid_i(free_valid),
      .free_idx_i(free_idx),
      .read_take_o(read_take),
      .read_line_o(read_line),
      .write_take_o(write_take),
      .write_line_o(write_line),
      .claim_valid_o(claim_valid),
      .claim_o(claim),
      .lock_room_i(lock_room),
      .lock_write_room_i(lock_write_room),
      .insert_o(start_valid),
      .insert_client_o(insert_client),
      .insert_write_o(insert_write),
      .insert_line_o(insert_line),
      .lock_entry_i(insert_entry),
      .lock_wait_i(insert_wait),
      .start_o(start),
      .epoch_busy_o(intake_epoch_busy)
  );

  // line locks

  logic [NumLockRelease-1:0] lock_release_valid, lock_grant_valid;
  logic [NumLockRelease-1:0][LockIdxWidth-1:0] lock_release_entry, lock_grant_entry;
  logic [2:0] ops_release_valid;
  logic [2:0][LockIdxWidth-1:0] ops_release_entry;
  logic crypto_release_valid;
  logic [LockIdxWidth-1:0] crypto_release_entry;
  logic [1:0][LockIdxWidth-1:0] info_entry;
  logic [1:0][LineIdxWidth-1:0] info_line;

  assign lock_release_valid = {crypto_release_valid, ops_release_valid};
  assign lock_release_entry = {crypto_release_entry, ops_release_entry};

  ang_tracker_lock #(
      .NumRelease(NumLockRelease)
  ) u_lock (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .room_o(lock_room),
      .write_room_o(lock_write_room),
      .insert_i(start_valid),
      .insert_client_i(insert_client),
      .insert_write_i(insert_write),
      .insert_line_i(insert_line),
      .insert_entry_o(insert_entry),
      .insert_wait_o(insert_wait),
      .release_valid_i(lock_release_valid),
      .release_entry_i(lock_release_entry),
      .grant_valid_o(lock_grant_valid),
      .grant_entry_o(lock_grant_entry),
      .info_entry_i(info_entry),
      .info_line_o(info_line)
  );

  // line operations

  slot_t slot;
  logic [DataWidth-1:0] slot_data, slot_held_data;
  logic slot_lane;
  logic slot_internal, rob_next_valid, crypto_retry_pass;
  logic [RobIdxWidth-1:0] rob_next_idx;
  logic tweak_valid, tweak_ready, check_valid, check_room, commit_room, commit_launch;
  logic commit_spare;
  pad_req_t tweak;
  mac_req_t check;
  logic ops_err_valid, ops_err_room;
  err_event_t ops_err;
  logic [1:0] ops_epoch_busy, crypto_epoch_busy, rob_epoch_busy, border_epoch_busy;
  logic ctr_mac_valid, ctr_mac_ready, ctr_mac_rsp_valid;
  mac_req_t ctr_mac;
  logic ctr_store_valid, ctr_store_ready;
  mac_store_t ctr_store;
  logic [LockIdxWidth-1:0] ctr_store_lock;

  // read data of both classes. each memory queue passes its beat on in the
  // cycle it arrives and both are always taken, so at most one is valid
  logic line_rd_rsp_valid, line_rd_rsp_ready;
  mem_rd_rsp_t line_rd_rsp;

  assign line_rd_rsp_valid = data_rd_rsp_valid_i || reenc_rd_rsp_valid_i;

  // the tag and error are selected by the data class valid, so the select of
  // the wide data stays off the tag decode of every entry
  always_comb begin
    line_rd_rsp = reenc_rd_rsp_valid_i ? reenc_rd_rsp_i : data_rd_rsp_i;
    line_rd_rsp.tag = data_rd_rsp_valid_i ? data_rd_rsp_i.tag : reenc_rd_rsp_i.tag;
    line_rd_rsp.err = data_rd_rsp_valid_i ? data_rd_rsp_i.err : reenc_rd_rsp_i.err;
  end

  assign data_rd_rsp_ready_o = line_rd_rsp_ready;
  assign reenc_rd_rsp_ready_o = line_rd_rsp_ready;

  ang_tracker_ops #(
      .EnableTree(EnableTree)
  ) u_ops (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .contained_i(contained_i),
      .claim_valid_i(claim_valid),
      .claim_i(claim),
      .init_valid_i(start_valid),
      .init_i(start),
      .wr_beat_valid_i(wr_beat_valid_i),
      .wr_beat_ready_o(wr_beat_ready_o),
      .wr_beat_i(wr_beat_i),
      .buffer_busy_o(buffer_busy),
      .data_rd_req_valid_o(data_rd_req_valid_o),
      .data_rd_req_ready_i(data_rd_req_ready_i),
      .data_rd_req_o(data_rd_req_o),
      .data_rd_rsp_valid_i(line_rd_rsp_valid),
      .data_rd_rsp_ready_o(line_rd_rsp_ready),
      .data_rd_rsp_i(line_rd_rsp),
      // sweep reads never take the lanes, so the lane key is read by the data
      // class tag alone, away from the class select
      .lane_rd_tag_i(data_rd_rsp_i.tag),
      .reenc_rd_req_valid_o(reenc_rd_req_valid_o),
      .reenc_rd_req_ready_i(reenc_rd_req_ready_i),
      .reenc_rd_req_o(reenc_rd_req_o),
      .pol_req_valid_o(pol_req_valid_o),
      .pol_req_ready_i(pol_req_ready_i),
      .pol_req_o(pol_req_o),
      .pol_rsp_valid_i(pol_rsp_valid_i),
      .pol_rsp_i(pol_rsp_i),
      .meta_rd_req_valid_o(meta_rd_req_valid_o),
      .meta_rd_req_ready_i(meta_rd_req_ready_i),
      .meta_rd_req_o(meta_rd_req_o),
      .meta_rd_rsp_valid_i(meta_rd_rsp_valid_i),
      .meta_rd_rsp_ready_o(meta_rd_rsp_ready_o),
      .meta_rd_rsp_i(meta_rd_rsp_i),
      .keys_ready_i(keys_ready_i),
      .lane_issue_valid_o(lane_issue_valid_o),
      .lane_issue_ready_i(lane_issue_ready_i),
      .lane_issue_o(lane_issue_o),
      .lane_payload_o(lane_payload_o),
      .lane_result_valid_i(lane_result_valid_i),
      .lane_result_i(lane_result_i),
      .ctr_req_valid_o(ctr_req_valid_o),
      .ctr_req_ready_i(ctr_req_ready_i),
      .ctr_req_o(ctr_req_o),
      .ctr_rsp_valid_i(ctr_rsp_valid_i),
      .ctr_rsp_i(ctr_rsp_i),
      .ctr_crowded_o(ctr_crowded),
      .ctr_mac_valid_o(ctr_mac_valid),
      .ctr_mac_ready_i(ctr_mac_ready),
      .ctr_mac_o(ctr_mac),
      .ctr_mac_rsp_valid_i(ctr_mac_rsp_valid),
      .mac_rsp_i(mac_rsp_i),
      .store_valid_o(ctr_store_valid),
      .store_ready_i(ctr_store_ready),
      .store_o(ctr_store),
      .store_lock_o(ctr_store_lock),
      .tweak_valid_o(tweak_valid),
      .tweak_ready_i(tweak_ready),
      .tweak_o(tweak),
      .pad_rsp_valid_i(pad_rsp_valid_i),
      .pad_rsp_i(pad_rsp_i),
      .check_valid_o(check_valid),
      .check_o(check),
      .check_room_i(check_room),
      .commit_room_i(commit_room),
      .commit_spare_i(commit_spare),
      .commit_launch_o(commit_launch),
      .release_valid_o(ops_release_valid),
      .release_entry_o(ops_release_entry),
      .grant_valid_i(lock_grant_valid),
      .grant_entry_i(lock_grant_entry),
      .free_valid_o(free_valid),
      .free_idx_o(free_idx),
      .slot_o(slot),
      .slot_data_o(slot_data),
      .slot_lane_o(slot_lane),
      .slot_held_data_o(slot_held_data),
      .slot_internal_o(slot_internal),
      .rob_next_valid_o(rob_next_valid),
      .rob_next_idx_o(rob_next_idx),
      .err_valid_o(ops_err_valid),
      .err_o(ops_err),
      .err_room_i(ops_err_room),
      .write_retry_pass_i(crypto_retry_pass),
      .retry_pass_o(retry_pass_o),
      .epoch_busy_o(ops_epoch_busy)
  );

  // committed writes, mac and pad requests

  logic burst_done_valid, int_done_valid, crypto_err_valid, crypto_err_ready;
  logic [BurstIdxWidth-1:0] burst_done_idx;
  logic burst_done_err;
  client_e int_done_client;
  logic [IntTagWidth-1:0] int_done_tag;
  err_type_e int_done_fault;
  err_event_t crypto_err;

  ang_tracker_crypto #(
      .EnableTree(EnableTree)
  ) u_crypto (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .slot_i(slot),
      .slot_data_i(slot_data),
      .slot_internal_i(slot_internal),
      .commit_launch_i(commit_launch),
      .commit_room_o(commit_room),
      .commit_spare_o(commit_spare),
      .check_valid_i(check_valid),
      .check_i(check),
      .check_room_o(check_room),
      .tweak_valid_i(tweak_valid),
      .tweak_ready_o(tweak_ready),
      .tweak_i(tweak),
      .ctr_mac_valid_i(ctr_mac_valid),
      .ctr_mac_ready_o(ctr_mac_ready),
      .ctr_mac_i(ctr_mac),
      .ctr_mac_rsp_valid_o(ctr_mac_rsp_valid),
      .mac_req_valid_o(mac_req_valid_o),
      .mac_req_ready_i(mac_req_ready_i),
      .mac_req_o(mac_req_o),
      .mac_rsp_valid_i(mac_rsp_valid_i),
      .mac_rsp_i(mac_rsp_i),
      .pad_req_valid_o(pad_req_valid_o),
      .pad_req_ready_i(pad_req_ready_i),
      .pad_req_o(pad_req_o),
      .pad_rsp_valid_i(pad_rsp_valid_i),
      .pad_rsp_i(pad_rsp_i),
      .data_wr_req_valid_o(data_wr_req_valid_o),
      .data_wr_req_ready_i(data_wr_req_ready_i),
      .data_wr_req_o(data_wr_req_o),
      .data_wr_rsp_valid_i(data_wr_rsp_valid_i),
      .data_wr_rsp_ready_o(data_wr_rsp_ready_o),
      .data_wr_rsp_i(data_wr_rsp_i),
      .reenc_wr_req_valid_o(reenc_wr_req_valid_o),
      .reenc_wr_req_ready_i(reenc_wr_req_ready_i),
      .reenc_wr_req_o(reenc_wr_req_o),
      .reenc_wr_rsp_valid_i(reenc_wr_rsp_valid_i),
      .reenc_wr_rsp_ready_o(reenc_wr_rsp_ready_o),
      .reenc_wr_rsp_i(reenc_wr_rsp_i),
      .ctr_store_valid_i(ctr_store_valid),
      .ctr_store_ready_o(ctr_store_ready),
      .ctr_store_i(ctr_store),
      .ctr_store_lock_i(ctr_store_lock),
      .mac_store_valid_o(mac_store_valid_o),
      .mac_store_ready_i(mac_store_ready_i),
      .mac_store_o(mac_store_o),
      .meta_wr_req_valid_o(meta_wr_req_valid_o),
      .meta_wr_req_ready_i(meta_wr_req_ready_i),
      .meta_wr_req_o(meta_wr_req_o),
      .meta_wr_rsp_valid_i(meta_wr_rsp_valid_i),
      .meta_wr_rsp_ready_o(meta_wr_rsp_ready_o),
      .meta_wr_rsp_i(meta_wr_rsp_i),
      .info_entry_o(info_entry),
      .info_line_i(info_line),
      .release_valid_o(crypto_release_valid),
      .release_entry_o(crypto_release_entry),
      .burst_done_valid_o(burst_done_valid),
      .burst_done_idx_o(burst_done_idx),
      .burst_done_err_o(burst_done_err),
      .int_done_valid_o(int_done_valid),
      .int_done_client_o(int_done_client),
      .int_done_tag_o(int_done_tag),
      .int_done_fault_o(int_done_fault),
      .err_valid_o(crypto_err_valid),
      .err_ready_i(crypto_err_ready),
      .err_o(crypto_err),
      .retry_pass_o(crypto_retry_pass),
      .epoch_busy_o(crypto_epoch_busy)
  );

  // read reorder buffer

  logic rob_complete;

  assign rob_complete = (slot.kind == EvRead);

  ang_tracker_rob u_rob (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_valid_o(rob_head_valid),
      .head_idx_o(rob_head_idx),
      .alloc_i(read_take),
      .alloc_id_i(read_line.id),
      .alloc_beats_i(read_line.beats),
      .alloc_last_i(read_line.last),
      .alloc_epoch_i(read_line.epoch),
      .next_valid_i(rob_next_valid),
      .next_idx_i(rob_next_idx),
      .complete_valid_i(rob_complete),
      .complete_idx_i(slot.rob),
      .complete_resp_i(slot.fault == ErrNone ? RespOkay : RespSlvErr),
      .complete_poison_i(poison_of(slot.fault)),
      .complete_zero_i(slot.source == SrcZero),
      .complete_data_i(slot_data),
      .complete_lane_i(slot_lane),
      .complete_lane_data_i(lane_result_i.data),
      .complete_held_data_i(slot_held_data),
      .prot_r_valid_o(prot_r_valid_o),
      .prot_r_ready_i(prot_r_ready_i),
      .prot_r_o(prot_r_o),
      .epoch_busy_o(rob_epoch_busy)
  );

  // write response order

  logic [1:0] done_valid, done_err;
  logic [1:0][BurstIdxWidth-1:0] done_burst;

  assign done_valid = {burst_done_valid, slot.kind == EvDrop && slot.client == ClientUser};
  assign done_burst = {burst_done_idx, slot.burst};
  assign done_err   = {burst_done_err, slot.fault != ErrNone};

  ang_tracker_border #(
      .NumDone(2)
  ) u_border (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .line_valid_i(write_take),
      .line_ready_o(border_line_ready),
      .line_first_i(write_line.first),
      .line_last_i(write_line.last),
      .line_id_i(write_line.id),
      .line_epoch_i(write_line.epoch),
      .line_burst_o(border_burst),
      .done_valid_i(done_valid),
      .done_burst_i(done_burst),
      .done_err_i(done_err),
      .prot_b_valid_o(prot_b_valid_o),
      .prot_b_ready_i(prot_b_ready_i),
      .prot_b_o(prot_b_o),
      .epoch_busy_o(border_epoch_busy)
  );

  // internal responses and error events

  ang_tracker_resp u_resp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_i(slot),
      .slot_data_i(slot_data),
      .slot_internal_i(slot_internal),
      .int_done_valid_i(int_done_valid),
      .int_done_client_i(int_done_client),
      .int_done_tag_i(int_done_tag),
      .int_done_fault_i(int_done_fault),
      .walk_rsp_valid_o(walk_rsp_valid_o),
      .walk_rsp_o(walk_rsp_o),
      .cmd_rsp_valid_o(cmd_rsp_valid_o),
      .cmd_rsp_o(cmd_rsp_o),
      .sweep_rsp_valid_o(sweep_rsp_valid_o),
      .sweep_rsp_o(sweep_rsp_o),
      .ops_err_valid_i(ops_err_valid),
      .ops_err_room_o(ops_err_room),
      .ops_err_i(ops_err),
      .crypto_err_valid_i(crypto_err_valid),
      .crypto_err_ready_o(crypto_err_ready),
      .crypto_err_i(crypto_err),
      .err_event_valid_o(err_event_valid_o),
      .err_event_ready_i(err_event_ready_i),
      .err_event_o(err_event_o)
  );

  // epochs still in flight

  assign epoch_busy_o = intake_epoch_busy | ops_epoch_busy | crypto_epoch_busy | rob_epoch_busy
                        | border_epoch_busy;

  `ANG_ASSERT(tracker_one_line_rsp, !(data_rd_rsp_valid_i && reenc_rd_rsp_valid_i))
  `ANG_ASSERT_KNOWN(tracker_beat_valid_known, wr_beat_valid_i)

endmodule
