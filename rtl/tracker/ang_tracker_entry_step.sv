`include "ang_assert.svh"

module ang_tracker_entry_step
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter int unsigned Idx = 0,
    parameter bit EnableTree = 1'b1,
    // the copy that reads the next state leaves its checks to the other
    parameter bit Checks = 1'b1
) (
    // clock and reset of the checks alone
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    /* verilator lint_off UNUSEDSIGNAL */
    input entry_state_t state_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // a request of the tracker held by a picker
    input logic stuck_i,

    // shared resources free this cycle
    input logic lanes_up_i,
    input logic short_free_i,
    input logic long_free_i,
    input logic plain_free_i,
    input logic commit_room_i,
    input logic err_room_i,
    input logic check_room_i,
    input logic ctr_room_i,

    // conditions the state changes on
    output logic counter_only_o,
    output logic sweep_o,
    output logic is_write_once_o,
    output logic is_cw_o,
    output logic rmw_o,

    output logic    pol_request_o,
    output logic    rd_request_o,
    output logic    ml_request_o,
    output logic    tweak_request_o,
    output logic    pad_counter_o,
    output logic    ctr_request_o,
    output ctr_op_e ctr_op_o,
    output logic    ctr_retry_o,
    output logic    port_lane_ok_o,
    output logic    port_plain_ok_o,
    output logic    port_ctr_ok_o,
    output action_e act_kind_o,
    output logic    act_request_o,
    output logic    keystream_due_o,
    output logic    short_lane_o,
    output slot_t   slot_o
);

  localparam bit IsWrite = (Idx >= FirstWrite);
  localparam logic [TrackerIdxWidth-1:0] Self = TrackerIdxWidth'(Idx);

  logic is_write_once, is_xts, is_bound, is_cw, is_keyed_cw, counter_only, sweep, uses_ctr;
  logic wait_clear, key_known, rmw, need_ml, mac_known, cw_ready, quiet;
  logic stuck_here, empty_write;

  // conditions

  // an init operation only installs the page's counters
  assign counter_only = EnableTree && (state_i.op inside {IntInitFirst, IntInitNext});
  // a sweep line is a read-modify-write that keeps none of its own bytes
  assign sweep = EnableTree && (state_i.op == IntSweepLine);
  assign is_write_once = state_i.pol_done && !state_i.table_line && !counter_only && (state_i.mode == ModeWriteOnce);
  assign is_xts = state_i.pol_done && !state_i.table_line && !counter_only
                  && (state_i.mode == ModeXts || state_i.mode == ModeWriteOnce);
  // carter-wegman lines: counter-mode data and, with the tree, table lines
  assign is_cw = EnableTree && state_i.pol_done && !counter_only && (state_i.table_line || state_i.mode == ModeCounter);
  assign is_keyed_cw = is_cw && !state_i.table_line;
  // address-bound lines: write-once, and table lines without the tree
  assign is_bound = is_write_once || (!EnableTree && state_i.table_line);
  assign uses_ctr = counter_only || is_cw || (EnableTree && is_write_once);
  assign wait_clear = !state_i.lock_wait;
  assign key_known = state_i.pol_done && !state_i.table_line && state_i.key_valid;

  // a bypass-mode partial write goes out with its strobes and no read
  assign rmw = IsWrite && state_i.beats_done && state_i.pol_done && !state_i.full && (!state_i.none || sweep) && !state_i.zero_fill
               && !counter_only && (state_i.table_line || state_i.mode != ModeBypass);
  assign need_ml = !EnableTree && is_bound
                   && (!IsWrite || (state_i.beats_done && !state_i.none && (is_write_once || rmw)));
  assign mac_known = EnableTree ? state_i.ctr_done : state_i.ml_done;
  assign cw_ready = state_i.ctr_done && state_i.pad_done && (state_i.keystream_done || !is_keyed_cw);

  assign stuck_here = stuck_i;
  assign quiet = !state_i.pol_pend && !state_i.pol_out && !state_i.rd_out && !state_i.ml_out && !state_i.tweak_out
                 && !state_i.check_busy && !state_i.merge_busy && !state_i.ctr_out && !state_i.pad_out && !state_i.keystream_busy
                 && !stuck_here;

  // requests on the shared channels
  assign pol_request_o = state_i.live && state_i.pol_pend && !state_i.fail;
  // a sweep line found swept sends no read, because its drop is chosen a cycle
  // ahead and may launch in the cycle the read would be taken
  assign rd_request_o = state_i.live && state_i.rd_need && !state_i.rd_out && wait_clear && !state_i.fail && !state_i.sweep_skip
                        && (!IsWrite || (rmw && !state_i.here && !state_i.merged && !state_i.merge_busy));
  assign ml_request_o = state_i.live && need_ml && !state_i.ml_out && !state_i.ml_done && !state_i.fail && wait_clear;
  assign ctr_request_o = state_i.live && state_i.pol_done && uses_ctr && !state_i.ctr_out && !state_i.ctr_done && !state_i.fail
                         && wait_clear && !state_i.sweep_skip
                         && (!IsWrite || (state_i.beats_done && (!state_i.none || sweep) && !state_i.merge_busy));
  // a write without strobes finishes without its tweak, and must not leave one
  // in flight when it does. it is told from its flags rather than from its
  // next step, which keeps the pickers' held indices off the tweak request
  assign empty_write = IsWrite && state_i.beats_done && state_i.pol_done && state_i.none && !sweep;
  assign tweak_request_o = state_i.live && !state_i.fail && !empty_write
                           && ((is_xts && !state_i.tweak_out && !state_i.tweak_done)
                               || (is_cw && state_i.ctr_done && !state_i.pad_out && !state_i.pad_done));
  assign pad_counter_o = is_cw;

  always_comb begin
    if (counter_only) ctr_op_o = (state_i.op == IntInitFirst) ? CtrInitFirst : CtrInitNext;
    else if (!IsWrite || state_i.zero_fill || (rmw && !state_i.merged)) ctr_op_o = CtrRead;
    else if (sweep) ctr_op_o = CtrSweepCommit;
    else if (is_write_once) ctr_op_o = CtrSetWritten;
    else ctr_op_o = CtrIncrement;
  end
  assign ctr_retry_o = state_i.ctr_retry && (ctr_op_o == CtrRead);

  // returning data that can skip the parking store
  assign port_lane_ok_o = !IsWrite && !state_i.fail && is_xts && !is_bound && state_i.tweak_done
                          && wait_clear && lanes_up_i && (state_i.aes256 ? long_free_i : short_free_i);
  assign port_plain_ok_o = !IsWrite && !state_i.fail && state_i.pol_done && !is_xts && !is_bound && !is_cw
                           && wait_clear && plain_free_i;
  assign port_ctr_ok_o = state_i.live && !state_i.fail && is_cw && cw_ready && wait_clear && !state_i.check_busy
                         && !state_i.check_done && ctr_room_i
                         && (!IsWrite || (rmw && !state_i.merged && !state_i.merge_busy));

  // keystream, launched on its own path
  assign keystream_due_o = state_i.live && is_keyed_cw && state_i.ctr_done && !state_i.keystream_done
                           && !state_i.keystream_busy;

  // next step
  //
  // a due keystream holds back every other step, also on a line that has
  // failed meanwhile, because a chosen step must still be due in the cycle it
  // launches
  always_comb begin
    act_kind_o = ActNone;
    if (state_i.live && !keystream_due_o) begin
      if (state_i.fail) begin
        // a failed line still leaves only once it holds its lock, because its
        // release grants the lock to the next holder of the line
        if (quiet && wait_clear && (!IsWrite || state_i.beats_done)) act_kind_o = ActFail;
      end else if (counter_only || state_i.sweep_skip) begin
        // the answer leaves as a drop without a fault
        if ((state_i.ctr_done || state_i.sweep_skip) && quiet) act_kind_o = ActFail;
      end else if (!IsWrite) begin
        if (state_i.here && is_cw) begin
          if (cw_ready && !state_i.check_busy && wait_clear) act_kind_o = ActCtrCheck;
        end else if (state_i.here && is_bound && !state_i.check_done) begin
          if (mac_known && !state_i.check_busy) act_kind_o = ActCheck;
        end else if (state_i.here && state_i.pol_done && quiet && wait_clear) begin
          if (!is_xts) act_kind_o = ActDeliverPlain;
          else if (state_i.tweak_done) act_kind_o = ActDeliverLane;
        end
      end else if (state_i.beats_done && state_i.pol_done) begin
        if (state_i.none && !sweep) begin
          if (quiet && wait_clear) act_kind_o = ActFail;
        end else if (rmw && !state_i.merged) begin
          if (state_i.here && is_cw && !state_i.check_done) begin
            if (cw_ready && !state_i.check_busy && wait_clear) act_kind_o = ActCtrCheck;
          end else if (state_i.here && is_bound && !state_i.check_done) begin
            if (mac_known && !state_i.check_busy) act_kind_o = ActCheck;
          end else if (state_i.here && !is_cw && quiet) begin
            if (!is_xts) act_kind_o = ActMergePlain;
            else if (state_i.tweak_done) act_kind_o = ActMergeLane;
          end
        end else if (wait_clear && quiet && (!need_ml || state_i.ml_done) && (!uses_ctr || state_i.ctr_done))
        begin
          if (is_cw) begin
            if (cw_ready) act_kind_o = ActCommitCtr;
          end else if (!is_xts) begin
            act_kind_o = ActCommitPlain;
          end else if (state_i.tweak_done) begin
            act_kind_o = ActCommitLane;
          end
        end
      end
    end
  end

  // launch only what the shared resources take this cycle
  always_comb begin
    unique case (act_kind_o)
      ActDeliverLane, ActMergeLane: begin
        act_request_o = lanes_up_i && (state_i.aes256 ? long_free_i : short_free_i);
      end
      ActCommitLane: begin
        act_request_o = lanes_up_i && (state_i.aes256 ? long_free_i : short_free_i) && commit_room_i;
      end
      ActDeliverPlain, ActMergePlain: act_request_o = plain_free_i;
      ActCommitPlain: act_request_o = plain_free_i && commit_room_i;
      ActFail: act_request_o = plain_free_i && (state_i.fault == ErrNone || err_room_i);
      ActCheck: act_request_o = check_room_i;
      ActCtrCheck: act_request_o = ctr_room_i;
      ActCommitCtr: act_request_o = ctr_room_i && commit_room_i;
      default: act_request_o = 1'b0;
    endcase
  end

  // an aes-128 lane step, whether or not its result cycle or queue room is free
  assign short_lane_o = !state_i.aes256 && lanes_up_i
                        && (act_kind_o inside {ActDeliverLane, ActMergeLane, ActCommitLane});

  // completion record, kind and source set at launch
  always_comb begin
    slot_o.kind = EvNone;
    slot_o.source = SrcZero;
    slot_o.tracker = Self;
    slot_o.lock = state_i.lock;
    slot_o.rob = state_i.rob;
    slot_o.burst = state_i.burst;
    slot_o.client = state_i.client;
    slot_o.int_tag = state_i.int_tag;
    slot_o.fault = state_i.fail ? state_i.fault : ErrNone;
    slot_o.line = state_i.line;
    slot_o.key_valid = key_known;
    slot_o.key_id = state_i.key;
    slot_o.epoch = state_i.epoch;
    slot_o.mac = is_bound;
    slot_o.table_line = state_i.table_line;
    slot_o.major = (uses_ctr && state_i.ctr_done) ? state_i.major : '0;
    slot_o.minor = (uses_ctr && state_i.ctr_done) ? state_i.minor : '0;
    slot_o.flags_valid = !EnableTree && is_write_once;
    slot_o.written = !state_i.zero_fill;
    slot_o.strb = (!state_i.table_line && state_i.mode == ModeBypass) ? state_i.strb : '1;
  end

  assign counter_only_o = counter_only;
  assign sweep_o = sweep;
  assign is_write_once_o = is_write_once;
  assign is_cw_o = is_cw;
  assign rmw_o = rmw;

  if (Checks) begin : gen_checks
    // a chosen step stays due until its launch because no request is raised
    // beside it, apart from a write-once line's tweak beside its mac check
    logic any_request;
    assign any_request = pol_request_o || rd_request_o || ml_request_o || ctr_request_o;
    `ANG_ASSERT(entry_step_quiet_alone,
                act_kind_o inside {ActFail, ActDeliverLane, ActDeliverPlain, ActMergeLane, ActMergePlain, ActCommitLane, ActCommitPlain, ActCommitCtr} |-> !any_request && !tweak_request_o && quiet)
    `ANG_ASSERT(entry_step_check_alone,
                act_kind_o inside {ActCheck, ActCtrCheck} |-> !any_request && !state_i.check_busy)
    `ANG_ASSERT(entry_step_keystream_first, keystream_due_o |-> act_kind_o == ActNone)
    `ANG_ASSERT(entry_step_request_due, act_request_o |-> act_kind_o != ActNone)
  end

endmodule
