`include "ang_assert.svh"

module ang_tracker_requests
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter bit EnableTree = 1'b1
) (
    input logic   clk_i,
    input logic   rst_ni,
    input cfg_t   cfg_i,
    input logic   claim_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input claim_t claim_i,
    input start_t init_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   init_valid_i,

    // entry state
    input logic    [NumTrackers-1:0]                   pol_request_i,
    input logic    [NumTrackers-1:0]                   rd_request_i,
    input logic    [NumTrackers-1:0]                   ml_request_i,
    input logic    [NumTrackers-1:0]                   tweak_request_i,
    input logic    [NumTrackers-1:0]                   ctr_request_i,
    input logic    [NumTrackers-1:0]                   sweep_i,
    input logic    [NumTrackers-1:0][LineIdxWidth-1:0] line_i,
    input logic    [NumTrackers-1:0][  KeyIdWidth-1:0] key_i,
    input logic    [NumTrackers-1:0]                   keyed_i,
    input logic    [NumTrackers-1:0]                   short_i,
    input logic    [NumTrackers-1:0]                   contain_i,
    input ctr_op_e [NumTrackers-1:0]                   ctr_op_i,
    input logic    [NumTrackers-1:0]                   ctr_retry_i,
    input logic    [NumTrackers-1:0]                   pad_counter_i,
    input logic    [NumTrackers-1:0]                   plain_i,
    input logic    [NumTrackers-1:0][  MajorWidth-1:0] major_i,
    input logic    [NumTrackers-1:0][  MinorWidth-1:0] minor_i,

    output logic        pol_req_valid_o,
    input  logic        pol_req_ready_i,
    output pol_req_t    pol_req_o,
    input  logic        pol_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pol_rsp_t    pol_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        data_rd_req_valid_o,
    input  logic        data_rd_req_ready_i,
    output mem_rd_req_t data_rd_req_o,
    output logic        reenc_rd_req_valid_o,
    input  logic        reenc_rd_req_ready_i,
    output mem_rd_req_t reenc_rd_req_o,
    output logic        meta_rd_req_valid_o,
    input  logic        meta_rd_req_ready_i,
    output mem_rd_req_t meta_rd_req_o,
    output logic        ctr_req_valid_o,
    input  logic        ctr_req_ready_i,
    output ctr_req_t    ctr_req_o,
    output logic        tweak_valid_o,
    input  logic        tweak_ready_i,
    output pad_req_t    tweak_o,

    // requests taken and held, by tracker index
    output logic                       pol_fire_o,
    output logic                       pol_from_hold_o,
    output logic [TrackerIdxWidth-1:0] pol_idx_o,
    output logic [    NumTrackers-1:0] pol_stuck_o,
    output logic [    NumTrackers-1:0] stuck_o,
    output logic                       rd_fire_o,
    output logic                       rd_from_hold_o,
    output logic [TrackerIdxWidth-1:0] rd_idx_o,
    output logic                       sweep_rd_load_o,
    output logic [TrackerIdxWidth-1:0] sweep_rd_idx_o,
    output logic                       ml_fire_o,
    output logic                       ml_early_sent_o,
    output logic [TrackerIdxWidth-1:0] ml_idx_o,
    output logic                       ctr_fire_o,
    output logic [TrackerIdxWidth-1:0] ctr_idx_o,
    input  logic                       ctr_rsp_valid_i,
    input  logic [TrackerIdxWidth-1:0] ctr_rsp_idx_i,
    output logic                       ctr_crowded_o,
    output logic [TrackerIdxWidth-1:0] tweak_idx_o
);

  localparam int unsigned Num = NumTrackers;
  localparam int unsigned CtrFlightLimit = 24;
  localparam int unsigned CtrWaitLimit = 8;
  localparam int unsigned CtrFlightWidth = $clog2(CtrFlightLimit + 1);
  // bounds of the checks. a tracker asks for its counter at most three times
  // (a read, its retry and the write of a read-modify-write)
  localparam int unsigned CtrRequestsMax = 3;
  localparam int unsigned CtrPassMax = CtrRequestsMax * (Num - 1);
  localparam int unsigned CtrOpsMax = CtrFlightLimit;
  localparam int unsigned CtrPayloadWidth = $bits(ctr_op_e) + LineIdxWidth + KeyIdWidth + 4;

  logic pol_valid, pol_from_hold, pol_fire;
  logic [TrackerIdxWidth-1:0] pol_idx;
  logic rd_valid, rd_from_hold, rd_fire, rd_stuck;
  logic [TrackerIdxWidth-1:0] rd_idx;
  logic [Num-1:0] pol_stuck, rd_stuck_onehot, ml_stuck, ctr_stuck;
  logic sweep_rd_turn, sweep_rd_load;
  logic [TrackerIdxWidth-1:0] sweep_rd_idx;
  logic ml_valid, ml_fire, ml_early_sent;
  logic [TrackerIdxWidth-1:0] ml_idx;
  logic ctr_valid, ctr_fire;
  logic [TrackerIdxWidth-1:0] ctr_idx;
  logic tweak_grant_valid;
  logic [TrackerIdxWidth-1:0] tweak_idx;

  ang_tracker_pick #(
      .Num(Num)
  ) u_pol_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(pol_request_i),
      .hold_valid_i(init_valid_i && !init_i.table_line && (init_i.int_op != IntSweepLine)),
      .hold_idx_i(init_i.idx),
      .ready_i(pol_req_ready_i),
      .valid_o(pol_valid),
      .idx_o(pol_idx),
      .from_hold_o(pol_from_hold),
      .fire_o(pol_fire),
      /* verilator lint_off PINCONNECTEMPTY */
      .stuck_valid_o(),
      .stuck_idx_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .stuck_onehot_o(pol_stuck)
  );

  logic [PageIdxWidth-1:0] pol_page;

  assign pol_page = pol_from_hold ? init_i.line[LineIdxWidth-1:LinesPerPageWidth]
                                  : line_i[pol_idx][LineIdxWidth-1:LinesPerPageWidth];
  assign pol_req_valid_o = pol_valid;
  assign pol_req_o = '{
          page: pol_page,
          write: (pol_idx >= TrackerIdxWidth'(FirstWrite)),
          tag: PolicyTagWidth'(pol_idx)
      };

  // line reads leave from a register loaded by the pick. the read of a newly
  // started tracker goes out straight from the holding register while the
  // register is empty, so only retried and deferred reads take the extra
  // cycle. a loaded read is shown only while its tracker still asks for it,
  // because the tracker may fail or end in the cycle it is loaded
  logic rd_out_valid_q, rd_out_shown_q;
  logic [TrackerIdxWidth-1:0] rd_out_idx_q;
  logic [Num-1:0] rd_out_onehot_q;
  logic [LineIdxWidth-1:0] rd_out_line_q;
  logic rd_grant_valid, rd_hold_valid, rd_hold_stuck, rd_out_keep, rd_out_wanted, rd_out_free;
  logic [TrackerIdxWidth-1:0] rd_grant_idx;

  ang_tracker_arb #(
      .Num(Num)
  ) u_rd_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(rd_request_i & ~sweep_i & ~rd_out_onehot_q),
      .accept_i(rd_out_free && rd_grant_valid && !rd_hold_stuck),
      .grant_idx_o(rd_grant_idx),
      .grant_valid_o(rd_grant_valid)
  );

  assign rd_out_wanted = (rd_out_onehot_q & rd_request_i & ~sweep_i) != '0;
  assign rd_out_keep = rd_out_valid_q && (rd_out_shown_q || rd_out_wanted);
  assign rd_hold_valid = !rd_out_valid_q && init_valid_i
                         && (init_i.idx < TrackerIdxWidth'(FirstWrite)) && !sweep_rd_turn;
  assign rd_hold_stuck = rd_hold_valid && !data_rd_req_ready_i;
  assign rd_valid = rd_out_valid_q ? (rd_out_keep && (rd_out_shown_q || !sweep_rd_turn))
                                   : rd_hold_valid;
  assign rd_from_hold = !rd_out_valid_q;
  assign rd_idx = rd_out_valid_q ? rd_out_idx_q : init_i.idx;
  assign rd_fire = rd_valid && data_rd_req_ready_i;
  assign rd_stuck = rd_out_shown_q;
  assign rd_stuck_onehot = rd_out_shown_q ? rd_out_onehot_q : '0;
  assign rd_out_free = !rd_out_keep || rd_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_valid_q <= 1'b0;
      rd_out_shown_q <= 1'b0;
      rd_out_idx_q <= '0;
      rd_out_onehot_q <= '0;
      rd_out_line_q <= '0;
    end else if (rd_hold_stuck) begin
      rd_out_valid_q <= 1'b1;
      rd_out_shown_q <= 1'b1;
      rd_out_idx_q <= init_i.idx;
      rd_out_onehot_q <= Num'(1) << init_i.idx;
      rd_out_line_q <= init_i.line;
    end else if (rd_out_free) begin
      rd_out_valid_q <= rd_grant_valid;
      rd_out_shown_q <= 1'b0;
      rd_out_idx_q <= rd_grant_idx;
      rd_out_onehot_q <= rd_grant_valid ? (Num'(1) << rd_grant_idx) : '0;
      rd_out_line_q <= line_i[rd_grant_idx];
    end else if (rd_valid) begin
      rd_out_shown_q <= 1'b1;
    end
  end

  assign data_rd_req_valid_o = rd_valid;
  assign data_rd_req_o = '{
          tag: EngineTagWidth'(rd_idx),
          line: rd_out_valid_q ? rd_out_line_q : init_i.line
      };

  // sweep_i reads leave on the re-encryption class from a register of their
  // own, so a sweep_i read held back by the metadata share never holds up a
  // user read. the entries note one sent read a cycle, so a sweep_i read takes
  // its turn in a cycle in which the user picker shows nothing new. the
  // register loads only when empty, because its ready would otherwise reach
  // the user picker's valid through the memory port's arbiter
  localparam int unsigned IntWriteIdxWidth = $clog2(NumIntWrites);

  logic [NumIntWrites-1:0] sweep_rd_request;
  logic sweep_rd_grant_valid, sweep_rd_valid_q;
  logic [IntWriteIdxWidth-1:0] sweep_rd_grant;
  mem_rd_req_t sweep_rd_q;

  assign sweep_rd_request = EnableTree ? (rd_request_i[FirstIntWrite+:NumIntWrites]
                                          & sweep_i[FirstIntWrite+:NumIntWrites]) : '0;
  assign sweep_rd_turn = sweep_rd_grant_valid && !sweep_rd_valid_q && !rd_stuck;
  assign sweep_rd_load = sweep_rd_turn;
  assign sweep_rd_idx = TrackerIdxWidth'(FirstIntWrite + 32'(sweep_rd_grant));

  ang_tracker_arb #(
      .Num(NumIntWrites)
  ) u_sweep_rd_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(sweep_rd_request),
      .accept_i(sweep_rd_load),
      .grant_idx_o(sweep_rd_grant),
      .grant_valid_o(sweep_rd_grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_rd_valid_q <= 1'b0;
      sweep_rd_q <= '0;
    end else if (sweep_rd_load) begin
      sweep_rd_valid_q <= 1'b1;
      sweep_rd_q <= '{tag: EngineTagWidth'(sweep_rd_idx), line: line_i[sweep_rd_idx]};
    end else if (reenc_rd_req_ready_i) begin
      sweep_rd_valid_q <= 1'b0;
    end
  end

  assign reenc_rd_req_valid_o = sweep_rd_valid_q;
  assign reenc_rd_req_o = sweep_rd_q;

  // counter operations, after the line lock and the policy. they leave from a
  // register loaded by the pick, and the request is read from its tracker
  // through the register's one-hot index, so neither the pick nor a wide
  // select lies between the trackers and the port. a loaded request is shown
  // only while its tracker still asks for it, and once shown it stays until
  // taken
  logic ctr_out_valid_q, ctr_out_shown_q, ctr_grant_valid, ctr_out_keep, ctr_out_wanted;
  logic ctr_out_free;
  logic [TrackerIdxWidth-1:0] ctr_out_idx_q, ctr_grant_idx;
  logic [Num-1:0] ctr_out_onehot_q, ctr_grant;
  logic [Num-1:0][CtrPayloadWidth-1:0] ctr_payload;
  logic [CtrPayloadWidth-1:0] ctr_out_payload;

  // the pick takes the oldest requester by claim order. user operations stop
  // being picked while CtrFlightLimit of them are in the tree, counted from
  // the request to the response and including one loaded here, so the tree
  // keeps room for the internal operations that user operations may wait for
  logic [Num-1:0] user_tracker, ctr_eligible;
  logic ctr_out_user_q, ctr_user_full, ctr_rsp_user;
  logic [CtrFlightWidth-1:0] ctr_flight_q;

  for (genvar i = 0; i < Num; i++) begin : gen_user_tracker
    assign user_tracker[i] = (i < FirstIntRead) || (i >= FirstWrite && i < FirstIntWrite);
  end

  assign ctr_user_full = 32'(ctr_flight_q) + 32'(ctr_valid && ctr_out_user_q) >= CtrFlightLimit;
  assign ctr_eligible = ctr_request_i & ~ctr_out_onehot_q
                        & ~(user_tracker & {Num{ctr_user_full}});
  assign ctr_rsp_user = ctr_rsp_valid_i && user_tracker[ctr_rsp_idx_i];

  if (EnableTree) begin : gen_ctr_age
    ang_tracker_age #(
        .Num(Num)
    ) u_ctr_age (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .claim_valid_i(claim_valid_i),
        .claim_idx_i(claim_i.idx),
        .request_i(ctr_eligible),
        .oldest_o(ctr_grant),
        .oldest_idx_o(ctr_grant_idx),
        .oldest_valid_o(ctr_grant_valid)
    );
  end else begin : gen_no_ctr_age
    assign ctr_grant = '0;
    assign ctr_grant_idx = '0;
    assign ctr_grant_valid = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_flight_q <= '0;
    end else begin
      ctr_flight_q <= ctr_flight_q + CtrFlightWidth'(ctr_fire && ctr_out_user_q)
                      - CtrFlightWidth'(ctr_rsp_user);
    end
  end

  // user operations waiting for their counter. past CtrWaitLimit the intake
  // holds new user operations, so walks and commands still find trackers
  // and the waiting ones drain oldest first
  logic [$clog2(Num+1)-1:0] ctr_waiting;
  logic ctr_crowded_q;

  always_comb begin
    ctr_waiting = '0;
    for (int unsigned i = 0; i < Num; i++) begin
      ctr_waiting = ctr_waiting + $bits(ctr_waiting)'(ctr_request_i[i] && user_tracker[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctr_crowded_q <= 1'b0;
    else ctr_crowded_q <= EnableTree && (32'(ctr_waiting) > CtrWaitLimit);
  end

  assign ctr_crowded_o = ctr_crowded_q;

  assign ctr_out_wanted = (ctr_out_onehot_q & ctr_request_i) != '0;
  assign ctr_out_keep = ctr_out_valid_q && (ctr_out_shown_q || ctr_out_wanted);
  assign ctr_valid = ctr_out_keep;
  assign ctr_idx = ctr_out_idx_q;
  assign ctr_fire = ctr_valid && ctr_req_ready_i;
  assign ctr_out_free = !ctr_out_keep || ctr_fire;
  assign ctr_stuck = ctr_out_shown_q ? ctr_out_onehot_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_out_valid_q <= 1'b0;
      ctr_out_shown_q <= 1'b0;
      ctr_out_idx_q <= '0;
      ctr_out_onehot_q <= '0;
      ctr_out_user_q <= 1'b0;
    end else if (ctr_out_free) begin
      ctr_out_valid_q <= ctr_grant_valid;
      ctr_out_shown_q <= 1'b0;
      ctr_out_idx_q <= ctr_grant_idx;
      ctr_out_onehot_q <= ctr_grant;
      ctr_out_user_q <= ctr_grant_valid && user_tracker[ctr_grant_idx];
    end else if (ctr_valid) begin
      ctr_out_shown_q <= 1'b1;
    end
  end

  for (genvar i = 0; i < Num; i++) begin : gen_ctr_payload
    assign ctr_payload[i] = {
      ctr_op_i[i], line_i[i], ctr_retry_i[i], keyed_i[i], key_i[i], !short_i[i], contain_i[i]
    };
  end

  ang_tracker_select #(
      .Num  (Num),
      .Width(CtrPayloadWidth)
  ) u_ctr_select (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .select_i(ctr_out_onehot_q),
      .data_i(ctr_payload),
      .data_o(ctr_out_payload)
  );

  assign ctr_req_valid_o = EnableTree && ctr_valid;
  always_comb begin
    ctr_req_o = '0;
    {ctr_req_o.op, ctr_req_o.line, ctr_req_o.retry, ctr_req_o.key.keyed, ctr_req_o.key.key_id,
     ctr_req_o.key.aes256, ctr_req_o.key.contain} = ctr_out_payload;
    ctr_req_o.tag = TrackerTagWidth'(ctr_out_idx_q);
  end

  // mac-line reads are chosen a cycle ahead with their address, so the request
  // leaves from registers
  logic ml_grant_valid, ml_load, ml_early, ml_pending_q, ml_leave;
  logic [TrackerIdxWidth-1:0] ml_grant_idx, pol_rsp_idx;
  logic [LineIdxWidth-1:0] ml_line_q;
  logic hint_valid_q;
  logic [PageIdxWidth-1:0] hint_page_q, hint_next_q;
  logic [PageIdxWidth-1:0] claim_page, pol_rsp_page;

  // without the tree, a user write to the page whose last write policy was
  // write-once, or to the page after it, has its mac-line read staged at
  // acceptance, and the read leaves with the line lock, before the policy
  // returns. the 32 write trackers could not keep half a line per cycle if each
  // waited out the policy lookup as well as the mac-line read. a wrong guess
  // costs one read that the tracker waits for and ignores. the staged read goes
  // ahead of the arbiter, or writes that lose to it would keep the arbiter busy
  // in turn. a staged read whose write does not take its lock in the next cycle
  // is dropped, because reads that hold the user lock entries may wait for the
  // mac-line channel
  assign pol_rsp_idx = TrackerIdxWidth'(pol_rsp_i.tag);
  assign claim_page = claim_i.line[LineIdxWidth-1:LinesPerPageWidth];
  assign pol_rsp_page = line_i[pol_rsp_idx][LineIdxWidth-1:LinesPerPageWidth];
  assign ml_early = !EnableTree && claim_valid_i && claim_i.user_write && hint_valid_q
                    && (claim_page == hint_page_q || claim_page == hint_next_q);
  assign ml_leave = !ml_pending_q || (init_valid_i && init_i.idx == ml_idx);
  assign ml_early_sent = ml_valid && ml_pending_q && (init_valid_i && init_i.idx == ml_idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_valid_q <= 1'b0;
      hint_page_q  <= '0;
      hint_next_q  <= '0;
    end else if (pol_rsp_valid_i && pol_rsp_idx >= TrackerIdxWidth'(FirstWrite)
                 && pol_rsp_idx < TrackerIdxWidth'(FirstIntWrite)) begin
      hint_valid_q <= (pol_rsp_i.mode == ModeWriteOnce);
      hint_page_q  <= pol_rsp_page;
      hint_next_q  <= pol_rsp_page + 1'b1;
    end
  end

  ang_tracker_arb #(
      .Num(Num)
  ) u_ml_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(ml_request_i),
      .accept_i(ml_load && ml_grant_valid && !ml_early),
      .grant_idx_o(ml_grant_idx),
      .grant_valid_o(ml_grant_valid)
  );

  assign ml_load = !ml_valid || ml_fire || !ml_leave;
  assign ml_fire = ml_valid && ml_leave && meta_rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ml_valid <= 1'b0;
      ml_pending_q <= 1'b0;
      ml_idx <= '0;
      ml_stuck <= '0;
      ml_line_q <= '0;
    end else if (ml_load) begin
      ml_valid <= ml_early || (ml_grant_valid && !(ml_fire && ml_grant_idx == ml_idx));
      ml_pending_q <= ml_early;
      ml_idx <= ml_early ? claim_i.idx : ml_grant_idx;
      ml_stuck <= (ml_early || (ml_grant_valid && !(ml_fire && ml_grant_idx == ml_idx)))
                  ? (Num'(1) << (ml_early ? claim_i.idx : ml_grant_idx)) : '0;
      ml_line_q <= mac_line(cfg_i, ml_early ? claim_i.line : line_i[ml_grant_idx]);
    end else if (ml_leave) begin
      ml_pending_q <= 1'b0;
    end
  end

  assign meta_rd_req_valid_o = ml_valid && ml_leave;
  assign meta_rd_req_o = '{tag: EngineTagWidth'(ml_idx), line: ml_line_q};

  ang_tracker_arb #(
      .Num(Num)
  ) u_tweak_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(tweak_request_i),
      .accept_i(tweak_ready_i),
      .grant_idx_o(tweak_idx),
      .grant_valid_o(tweak_grant_valid)
  );

  assign tweak_valid_o = tweak_grant_valid;
  always_comb begin
    if (pad_counter_i[tweak_idx]) begin
      tweak_o = '{
          key_sel: PadKeyIntegrity,
          key_id: '0,
          block:
          pad_block
          (
            line_i[tweak_idx], plain_i[tweak_idx], major_i[tweak_idx], minor_i[tweak_idx]
          ),
          tag: {PadKindCounter, (PadTagWidth - 2)'(tweak_idx)}
      };
    end else begin
      tweak_o = '{
          key_sel: PadKeyTweak,
          key_id: key_i[tweak_idx],
          block: BlockWidth'(line_i[tweak_idx]),
          tag: {PadKindTweak, (PadTagWidth - 2)'(tweak_idx)}
      };
    end
  end

  assign pol_fire_o = pol_fire;
  assign pol_from_hold_o = pol_from_hold;
  assign pol_idx_o = pol_idx;
  // requests held by the pickers, one bit for each tracker
  assign pol_stuck_o = pol_stuck;
  assign stuck_o = pol_stuck | rd_stuck_onehot | ml_stuck | ctr_stuck;
  assign rd_fire_o = rd_fire;
  assign rd_from_hold_o = rd_from_hold;
  assign rd_idx_o = rd_idx;
  assign sweep_rd_load_o = sweep_rd_load;
  assign sweep_rd_idx_o = sweep_rd_idx;
  assign ml_fire_o = ml_fire;
  assign ml_early_sent_o = ml_early_sent;
  assign ml_idx_o = ml_idx;
  assign ctr_fire_o = ctr_fire;
  assign ctr_idx_o = ctr_idx;
  assign tweak_idx_o = tweak_idx;

  `ANG_ASSERT(requests_ml_stuck, ml_stuck == (ml_valid ? (Num'(1) << ml_idx) : '0))
  `ANG_ASSERT_HANDSHAKE(ops_data_rd_req, data_rd_req_valid_o, data_rd_req_ready_i, data_rd_req_o)
  `ANG_ASSERT_HANDSHAKE(ops_reenc_rd_req, reenc_rd_req_valid_o, reenc_rd_req_ready_i,
                        reenc_rd_req_o)
  `ANG_ASSERT(ops_rd_shown_holds, rd_out_shown_q |-> rd_valid && rd_out_valid_q)
  `ANG_ASSERT(ops_rd_out_onehot,
              rd_out_onehot_q == (rd_out_valid_q ? (Num'(1) << rd_out_idx_q) : '0))
  `ANG_ASSERT(ops_sweep_reads_apart, data_rd_req_valid_o |-> !sweep_i[rd_idx])
  `ANG_ASSERT(ops_sweep_read_alone, sweep_rd_load |-> !rd_fire)
  `ANG_ASSERT(ops_minimal_no_sweep, EnableTree || !reenc_rd_req_valid_o)
  `ANG_ASSERT_HANDSHAKE(ops_pol_req, pol_req_valid_o, pol_req_ready_i, pol_req_o)
  `ANG_ASSERT_HANDSHAKE(ops_meta_rd_req, meta_rd_req_valid_o, meta_rd_req_ready_i, meta_rd_req_o)
  `ANG_ASSERT_HANDSHAKE(ops_ctr_req, ctr_req_valid_o, ctr_req_ready_i, ctr_req_o)
  `ANG_ASSERT(ops_ctr_out_onehot,
              ctr_out_onehot_q == (ctr_out_valid_q ? (Num'(1) << ctr_out_idx_q) : '0))
  `ANG_ASSERT(ops_ctr_shown_holds, ctr_out_shown_q |-> ctr_valid)
  `ANG_ASSERT(ops_ctr_shown_requested, ctr_valid |-> ctr_request_i[ctr_idx] || ctr_out_shown_q)
  `ANG_ASSERT(ops_ctr_ops_max,
              32'(ctr_flight_q) + 32'(ctr_out_valid_q && ctr_out_user_q) <= CtrOpsMax)
  `ANG_ASSERT(ops_ctr_flight_no_underflow, ctr_rsp_user |-> ctr_flight_q != '0)
  `ANG_ASSERT(ops_ctr_grant_eligible, ctr_grant_valid |-> ctr_eligible[ctr_grant_idx])

`ifndef ANG_SYNTHESIS
  // claim order, kept apart from the age matrix
  longint unsigned claim_time_q[Num];
  longint unsigned now_q;
  logic ctr_load, pick_in_order;
  logic [Num-1:0] pass_over;
  int unsigned passes_q[Num];

  assign ctr_load = ctr_out_free && ctr_grant_valid;

  always_comb begin
    pick_in_order = 1'b1;
    for (int unsigned i = 0; i < Num; i++) begin
      if (ctr_load && ctr_eligible[i] && claim_time_q[i] < claim_time_q[ctr_grant_idx]) begin
        pick_in_order = 1'b0;
      end
      pass_over[i] = ctr_load && ctr_eligible[i] && (ctr_grant_idx != TrackerIdxWidth'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= 0;
      for (int unsigned i = 0; i < Num; i++) begin
        claim_time_q[i] <= 0;
        passes_q[i] <= 0;
      end
    end else begin
      now_q <= now_q + 1;
      if (claim_valid_i) claim_time_q[claim_i.idx] <= now_q;
      for (int unsigned i = 0; i < Num; i++) begin
        if (!ctr_request_i[i]) passes_q[i] <= 0;
        else if (pass_over[i]) passes_q[i] <= passes_q[i] + 1;
      end
    end
  end

  `ANG_ASSERT(ops_ctr_pick_in_claim_order, pick_in_order)
  for (genvar i = 0; i < Num; i++) begin : gen_pass_checks
    `ANG_ASSERT(ops_ctr_pass_max, passes_q[i] <= CtrPassMax)
  end
`endif

endmodule
