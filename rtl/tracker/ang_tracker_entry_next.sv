`include "ang_assert.svh"

module ang_tracker_entry_next
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter int unsigned Idx = 0,
    parameter bit EnableTree = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [        NumKeys-1:0]                   contained_i,
    input logic                                             claim_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input claim_t                                           claim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             init_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input start_t                                           init_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             init_pol_sent_i,
    input logic                                             init_rd_sent_i,
    input logic                                             init_ml_sent_i,
    input logic                                             pol_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   pol_idx_i,
    input logic                                             pol_stuck_i,
    input logic                                             pol_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pol_rsp_t                                         pol_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input logic                                             pad_check_match_i,
    input logic                                             pad_ctr_rsp_i,
    input logic                                             ctr_sent_i,
    input logic     [TrackerIdxWidth-1:0]                   ctr_idx_i,
    input logic                                             ctr_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input ctr_rsp_t                                         ctr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input logic                                             meta_own_flag_i,
    input logic                                             act_go_i,
    input logic                                             act_self_i,
    input action_e                                          act_i,
    input logic                                             keystream_go_i,
    input logic     [TrackerIdxWidth-1:0]                   keystream_idx_i,
    input logic                                             merge_done_i,
    input logic     [TrackerIdxWidth-1:0]                   merge_idx_i,
    input logic     [ NumLockRelease-1:0]                   grant_valid_i,
    input logic     [ NumLockRelease-1:0][LockIdxWidth-1:0] grant_entry_i,

    // state, and the conditions the step logic finds in it
    input entry_flags_t                    flags_i,
    input logic                            written_seen_i,
    input logic                            beats_done_next_i,
    input logic                            none_next_i,
    input logic         [LockIdxWidth-1:0] lock_i,
    input logic                            counter_only_i,
    input logic                            sweep_i,
    input logic                            is_write_once_i,
    input logic                            is_cw_i,
    input logic                            rmw_i,
    input logic                            keystream_due_i,

    output entry_flags_t flags_o,
    output entry_flags_t flags_held_o,
    output logic         launch_ends_o,
    output logic         init_o,
    output logic         meta_rsp_o,
    output logic         ctr_rsp_o
);

  localparam bit IsWrite = (Idx >= FirstWrite);
  localparam logic [TrackerIdxWidth-1:0] Self = TrackerIdxWidth'(Idx);

  // events

  logic init_sweep;
  logic claim, init, pol_rsp, port_rsp, meta_rsp, tweak_rsp, check_rsp, launch, merged_now;
  logic keystream_launch;
  logic ctr_rsp, pad_rsp, keystream_rsp, result;
  logic port_drop, port_err;
  logic granted;
  err_type_e pol_fault;
  logic meta_fresh, written_known;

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
  assign check_rsp = pad_check_rsp_i && pad_check_idx_i == Self;
  assign pad_rsp = pad_ctr_rsp_i && pad_idx_i == Self;
  assign ctr_rsp = ctr_rsp_valid_i && ctr_rsp_i.tag == TrackerTagWidth'(Idx);
  assign keystream_rsp = keystream_write_i && keystream_write_idx_i == Self;
  assign result = result_valid_i && result_idx_i == Self;
  assign launch = act_go_i && act_self_i;
  assign keystream_launch = keystream_go_i && keystream_idx_i == Self;
  assign merged_now = merge_done_i && merge_idx_i == Self;
  assign port_drop = flags_i.discard || flags_i.fail;
  assign port_err = port_err_i && !port_drop;

  assign meta_fresh = meta_rsp && !flags_i.ml_stale && !meta_err_i;

  always_comb begin
    granted = 1'b0;
    for (int unsigned port = 0; port < NumLockRelease; port++) begin
      if (grant_valid_i[port] && grant_entry_i[port] == lock_i) granted = 1'b1;
    end
  end

  // written flag of the line's own mac line, as the next state holds it
  always_comb begin
    written_known = meta_fresh ? meta_own_flag_i : (flags_i.ml_done && written_seen_i);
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

  // next state
  always_comb begin
    flags_o = flags_i;

    flags_o.lock_wait = flags_i.lock_wait && !granted;

    // a free tracker is never live, so the claim sets only the valid flag
    if (claim) flags_o.valid = 1'b1;

    if (init) begin
      flags_o.live = 1'b1;
      flags_o.table_line = init_i.table_line;
      flags_o.zero_fill = init_i.zero_fill;
      flags_o.epoch = init_i.epoch;
      flags_o.client = init_i.client;
      flags_o.op = init_i.int_op;
      flags_o.lock_wait = init_i.lock_wait;
      flags_o.pol_done = init_i.table_line || init_sweep;
      flags_o.pol_pend = !init_i.table_line && !init_sweep && !init_pol_sent_i;
      flags_o.pol_out = !init_i.table_line && !init_sweep && init_pol_sent_i;
      flags_o.mode = init_sweep ? ModeCounter : ModeBypass;
      flags_o.key = init_sweep ? init_i.key.key_id : '0;
      flags_o.key_valid = init_sweep;
      flags_o.aes256 = init_sweep && init_i.key.aes256;
      flags_o.contain = init_sweep && init_i.key.contain;
      flags_o.fail = 1'b0;
      flags_o.fault = ErrNone;
      flags_o.rd_need = !(EnableTree && init_i.int_op inside {IntInitFirst, IntInitNext});
      flags_o.rd_out = init_rd_sent_i;
      flags_o.discard = init_rd_sent_i && init_i.lock_wait;
      flags_o.here = 1'b0;
      flags_o.tweak_out = 1'b0;
      flags_o.tweak_done = 1'b0;
      flags_o.ml_out = init_ml_sent_i;
      flags_o.ml_done = 1'b0;
      flags_o.ml_retry = 1'b0;
      flags_o.ml_stale = init_ml_sent_i && init_i.lock_wait;
      flags_o.check_busy = 1'b0;
      flags_o.check_done = 1'b0;
      flags_o.check_retry = 1'b0;
      flags_o.merge_busy = 1'b0;
      flags_o.merged = 1'b0;
      flags_o.ctr_out = 1'b0;
      flags_o.ctr_done = 1'b0;
      flags_o.ctr_retry = 1'b0;
      flags_o.ctr_failed = 1'b0;
      flags_o.sweep_skip = 1'b0;
      flags_o.read_retry = 1'b0;
      flags_o.read_again = 1'b0;
      flags_o.pad_out = 1'b0;
      flags_o.pad_done = 1'b0;
      flags_o.keystream_busy = 1'b0;
      flags_o.keystream_done = 1'b0;
    end else if (flags_i.live) begin
      // policy
      if (pol_sent_i && pol_idx_i == Self) begin
        flags_o.pol_pend = 1'b0;
        flags_o.pol_out  = 1'b1;
      end else if (flags_i.fail && flags_i.pol_pend && !pol_stuck_i) begin
        flags_o.pol_pend = 1'b0;
      end
      if (pol_rsp) begin
        flags_o.pol_out = 1'b0;
        flags_o.pol_done = 1'b1;
        flags_o.mode = pol_rsp_i.mode;
        flags_o.key = pol_rsp_i.key_id;
        flags_o.key_valid = pol_rsp_i.key_valid;
        flags_o.aes256 = pol_rsp_i.aes256;
        flags_o.contain = pol_rsp_i.contain;
        // a refusal outranks a data read error that came back first
        if (pol_fault != ErrNone && (!flags_i.fail || flags_i.fault == ErrDataRead)) begin
          flags_o.fail  = 1'b1;
          flags_o.fault = pol_fault;
        end
      end

      // line read
      if (rd_sent_i && rd_idx_i == Self) begin
        flags_o.rd_out  = 1'b1;
        flags_o.discard = flags_i.lock_wait;
      end
      if (port_rsp) begin
        flags_o.rd_out  = 1'b0;
        flags_o.discard = 1'b0;
        if (!port_drop) begin
          flags_o.rd_need = 1'b0;
          flags_o.read_again = 1'b0;
          if (port_err && sweep_i && !flags_i.read_retry) begin
            // a sweep reads its line once more before it gives up on it
            flags_o.read_retry = 1'b1;
            flags_o.read_again = 1'b1;
            flags_o.rd_need = 1'b1;
          end else if (port_err) begin
            if (!flags_i.fail) begin
              flags_o.fail  = 1'b1;
              flags_o.fault = ErrDataRead;
            end
          end else if (port_park_i) begin
            flags_o.here = 1'b1;
          end else if (port_ctr_i) begin
            flags_o.check_busy = 1'b1;
          end
        end
      end

      // counters from the tree, a major of zero being an uninitialized page
      if (ctr_sent_i && ctr_idx_i == Self) begin
        flags_o.ctr_out   = 1'b1;
        flags_o.ctr_retry = 1'b0;
      end
      if (ctr_rsp) begin
        flags_o.ctr_out = 1'b0;
        if (ctr_rsp_i.fault != ErrNone) begin
          flags_o.ctr_failed = 1'b1;
          if (!flags_i.fail) begin
            flags_o.fail  = 1'b1;
            flags_o.fault = ctr_rsp_i.fault;
          end
        end else if (ctr_rsp_i.major == '0 && !counter_only_i) begin
          if (!flags_i.fail) begin
            flags_o.fail  = 1'b1;
            flags_o.fault = ErrUninitialized;
          end
        end else if (rmw_i && !flags_i.merged && is_write_once_i && ctr_rsp_i.minor != '0) begin
          // a second write-once write is refused before its read is checked
          if (!flags_i.fail) begin
            flags_o.fail  = 1'b1;
            flags_o.fault = ErrWriteOnce;
          end
        end else if (sweep_i && !flags_i.merged && !ctr_rsp_i.unswept) begin
          // swept since the sweep unit sent it, so nothing is rewritten
          flags_o.sweep_skip = 1'b1;
        end else begin
          flags_o.ctr_done = 1'b1;
        end
      end

      // tweak or carter-wegman pad, and keystream
      if (tweak_sent_i && tweak_idx_i == Self) begin
        if (is_cw_i) flags_o.pad_out = 1'b1;
        else flags_o.tweak_out = 1'b1;
      end
      if (tweak_rsp) begin
        flags_o.tweak_out  = 1'b0;
        flags_o.tweak_done = 1'b1;
      end
      if (pad_rsp) begin
        flags_o.pad_out  = 1'b0;
        flags_o.pad_done = 1'b1;
      end
      if (keystream_launch) flags_o.keystream_busy = 1'b1;
      if (keystream_rsp) begin
        flags_o.keystream_busy = 1'b0;
        flags_o.keystream_done = 1'b1;
      end

      // mac line
      if (ml_sent_i && ml_idx_i == Self) flags_o.ml_out = 1'b1;
      if (meta_rsp) begin
        flags_o.ml_out = 1'b0;
        // a read that left ahead of an older write of the line is dropped
        if (flags_i.ml_stale) begin
          flags_o.ml_stale = 1'b0;
        end else if (meta_err_i) begin
          flags_o.ml_retry = 1'b1;
          if (flags_i.ml_retry && !flags_i.fail) begin
            flags_o.fail  = 1'b1;
            flags_o.fault = ErrMetaRead;
          end
        end else begin
          flags_o.ml_done = 1'b1;
        end
      end

      // address-bound check, and the one retry from memory
      if (check_rsp || result) begin
        flags_o.check_busy = 1'b0;
        if (check_rsp ? pad_check_match_i : result_match_i) begin
          flags_o.check_done = 1'b1;
          // a carter-wegman line leaves with its check
          if (result) begin
            if (IsWrite) flags_o.merge_busy = 1'b1;
            else begin
              flags_o.valid = 1'b0;
              flags_o.live  = 1'b0;
            end
          end
        end else if (!flags_i.check_retry) begin
          flags_o.check_retry = 1'b1;
          flags_o.here = 1'b0;
          flags_o.rd_need = 1'b1;
          flags_o.ml_done = 1'b0;
          flags_o.ctr_done = 1'b0;
          flags_o.ctr_retry = EnableTree;
          flags_o.pad_done = 1'b0;
          flags_o.keystream_done = 1'b0;
        end else if (!flags_i.fail) begin
          flags_o.fail  = 1'b1;
          flags_o.fault = ErrDataMac;
        end
      end

      // merge of a read-modify-write, after which a counter line takes its
      // new counters
      if (merged_now) begin
        flags_o.merge_busy = 1'b0;
        flags_o.merged = 1'b1;
        flags_o.here = 1'b0;
        flags_o.ctr_done = 1'b0;
        flags_o.pad_done = 1'b0;
        flags_o.keystream_done = 1'b0;
      end

      if (port_rsp && port_done_i) begin
        flags_o.valid = 1'b0;
        flags_o.live  = 1'b0;
      end

      // a second write of a write-once line is refused once its policy, its
      // mac line and all its beats are in, and only if a strobe is set. it is
      // judged on the next state, so no step is chosen before the refusal
      if (IsWrite && flags_o.ml_done && written_known && beats_done_next_i && !none_next_i
          && flags_o.live
          && !flags_o.zero_fill && !flags_o.table_line && flags_o.pol_done
          && flags_o.mode == ModeWriteOnce && !flags_o.fail) begin
        flags_o.fail  = 1'b1;
        flags_o.fault = ErrWriteOnce;
      end
    end

    // the tracker's own launch goes last, and the state before it is kept for
    // the registered requests, because the launch decision arrives late. a
    // launch never meets a response that changes the same flag, so the order
    // does not matter
    flags_held_o = flags_o;
    if (launch) begin
      if (act_i inside {ActCheck, ActCtrCheck}) flags_o.check_busy = 1'b1;
      if (act_i inside {ActMergeLane, ActMergePlain}) flags_o.merge_busy = 1'b1;
      if (act_i inside {ActDeliverLane, ActDeliverPlain, ActFail, ActCommitLane, ActCommitPlain,
                        ActCommitCtr}) begin
        flags_o.valid = 1'b0;
        flags_o.live  = 1'b0;
      end
    end
  end

  // a launch that ends the tracker's channel requests
  assign launch_ends_o = launch && (act_i inside {ActDeliverLane, ActDeliverPlain, ActFail,
                                                  ActMergeLane, ActMergePlain, ActCommitLane,
                                                  ActCommitPlain, ActCommitCtr});

  assign init_o = init;
  assign meta_rsp_o = meta_rsp;
  assign ctr_rsp_o = ctr_rsp;

  `ANG_ASSERT(entry_claim_free, claim |-> !flags_i.valid)
  `ANG_ASSERT(entry_live_valid, flags_i.live |-> flags_i.valid)
  `ANG_ASSERT(entry_init_claimed, init |-> flags_i.valid && !flags_i.live)
  `ANG_ASSERT(entry_rsp_expected, port_rsp |-> flags_i.live && flags_i.rd_out)
  // a freed tracker's read would come back under the tag of its next use
  `ANG_ASSERT(entry_free_read_idle, !flags_i.valid |-> !flags_i.rd_out)
  `ANG_ASSERT(entry_meta_expected, meta_rsp |-> flags_i.live && flags_i.ml_out)
  `ANG_ASSERT(entry_pol_expected, pol_rsp |-> flags_i.live && flags_i.pol_out)
  `ANG_ASSERT(entry_check_expected, check_rsp || result |-> flags_i.live && flags_i.check_busy)
  `ANG_ASSERT(entry_tweak_expected, tweak_rsp |-> flags_i.live && flags_i.tweak_out)
  `ANG_ASSERT(entry_pad_expected, pad_rsp |-> flags_i.live && flags_i.pad_out)
  `ANG_ASSERT(entry_ctr_expected, ctr_rsp |-> flags_i.live && flags_i.ctr_out)
  `ANG_ASSERT(entry_keystream_expected, keystream_rsp |-> flags_i.live && flags_i.keystream_busy)
  `ANG_ASSERT(entry_keystream_launch_due, keystream_launch |-> keystream_due_i)
  `ANG_ASSERT(entry_one_launch, !(keystream_launch && launch))
  `ANG_ASSERT(entry_launch_live, launch |-> flags_i.live && !init && !claim)
  `ANG_ASSERT(entry_ctr_only_tree, EnableTree || !flags_i.ctr_out)
  `ANG_ASSERT(entry_sweep_without_policy, init && init_sweep |-> !init_pol_sent_i)

endmodule
