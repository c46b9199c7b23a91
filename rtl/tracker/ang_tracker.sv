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

  localparam int unsigned NumSources = 5;
  localparam int unsigned SrcRead = 0;
  localparam int unsigned SrcWrite = 1;
  localparam int unsigned SrcWalk = 2;
  localparam int unsigned SrcCmd = 3;
  localparam int unsigned SrcSweep = 4;
  localparam int unsigned NumIntClients = 3;
  localparam int unsigned IntLocalWidth = $clog2(NumIntReads);
  localparam int unsigned UserReadIdxWidth = $clog2(NumUserReads);
  localparam int unsigned UserWriteIdxWidth = $clog2(NumUserWrites);

  // tracker free lists

  logic user_read_valid, user_write_valid;
  logic [ UserReadIdxWidth-1:0] user_read_idx;
  logic [UserWriteIdxWidth-1:0] user_write_idx;
  logic user_read_alloc, user_write_alloc;
  logic [NumFree-1:0] free_valid;
  logic [NumFree-1:0][TrackerIdxWidth-1:0] free_idx;
  logic [NumFree-1:0] user_read_release, user_write_release;
  logic [NumFree-1:0][UserReadIdxWidth-1:0] user_read_release_idx;
  logic [NumFree-1:0][UserWriteIdxWidth-1:0] user_write_release_idx;
  logic [NumIntReads-1:0] int_read_free_q;
  logic [NumIntWrites-1:0] int_write_free_q;

  always_comb begin
    for (int unsigned port = 0; port < NumFree; port++) begin
      user_read_release[port] = free_valid[port] && free_idx[port] < TrackerIdxWidth'(FirstIntRead);
      user_read_release_idx[port] = UserReadIdxWidth'(free_idx[port]);
      user_write_release[port] = free_valid[port]
                                 && free_idx[port] >= TrackerIdxWidth'(FirstWrite)
                                 && free_idx[port] < TrackerIdxWidth'(FirstIntWrite);
      user_write_release_idx[port] = UserWriteIdxWidth'(free_idx[port]
                                                        - TrackerIdxWidth'(FirstWrite));
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ang_tracker_alloc #(
      .Num(NumUserReads),
      .NumRelease(NumFree)
  ) u_user_reads (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_valid_o(user_read_valid),
      .head_idx_o(user_read_idx),
      .alloc_i(user_read_alloc),
      .release_valid_i(user_read_release),
      .release_idx_i(user_read_release_idx),
      .free_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  ang_tracker_alloc #(
      .Num(NumUserWrites),
      .NumRelease(NumFree)
  ) u_user_writes (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_valid_o(user_write_valid),
      .head_idx_o(user_write_idx),
      .alloc_i(user_write_alloc),
      .release_valid_i(user_write_release),
      .release_idx_i(user_write_release_idx),
      .free_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // internal trackers, one reserved for each client and the rest shared. a
  // retry runs on the failing line's own tracker and needs none
  int_req_t int_req[NumIntClients];
  logic [NumIntClients-1:0] int_valid, int_is_write, int_avail;
  logic [NumIntClients-1:0][IntLocalWidth-1:0] int_local;

  assign int_req[0] = walk_req_i;
  assign int_req[1] = cmd_req_i;
  assign int_req[2] = sweep_req_i;
  assign int_valid  = {sweep_req_valid_i, cmd_req_valid_i, walk_req_valid_i};

  always_comb begin
    for (int unsigned client = 0; client < NumIntClients; client++) begin
      logic [NumIntReads-1:0] pool;
      int_is_write[client] = (int_req[client].op != IntRead);
      pool = int_is_write[client] ? int_write_free_q : int_read_free_q;
      int_avail[client] = pool[client] || (pool[NumIntReads-1:NumIntClients] != '0);
      int_local[client] = IntLocalWidth'(client);
      if (!pool[client]) begin
        for (int slot = NumIntReads - 1; slot >= int'(NumIntClients); slot--) begin
          if (pool[slot]) int_local[client] = IntLocalWidth'(slot);
        end
      end
    end
  end

  // intake into the holding registers

  // user and internal operations wait for their line lock in separate
  // registers, so a user operation stalled on a full set never holds back the
  // walk or the command it waits for
  localparam int unsigned HoldUser = 0;
  localparam int unsigned HoldInt = 1;

  logic [1:0] hold_valid_q, hold_leave, hold_free, hold_can_leave;
  hold_t hold_q[2];
  hold_t hold_in, hold_out;
  logic hold_out_port;

  logic rob_head_valid, border_line_ready, buffer_busy;
  logic [  RobIdxWidth-1:0] rob_head_idx;
  logic [BurstIdxWidth-1:0] border_burst;
  logic [NumSources-1:0] source_request, source_grant;
  logic source_valid, intake;
  logic [NumIntClients-1:0] int_take;

  // page under initialization
  //
  // operations of the epoch that the command opened wait in their own
  // channel, not in a holding register. the user register is shared by reads
  // and writes, so a blocked read there would keep out an older write that
  // the command's fence waits for, and a blocked walk in the internal
  // register would keep out the command's own zero-fill writes
  logic [NumSources-1:0] init_blocked;

  assign init_blocked[SrcRead] = init_hold_valid_i && (rd_line_i.epoch == cfg_i.epoch)
                                 && (rd_line_i.line[LineIdxWidth-1:LinesPerPageWidth]
                                     == init_hold_page_i);
  assign init_blocked[SrcWrite] = init_hold_valid_i && (wr_line_i.epoch == cfg_i.epoch)
                                  && (wr_line_i.line[LineIdxWidth-1:LinesPerPageWidth]
                                      == init_hold_page_i);
  for (genvar client = 0; client < NumIntClients; client++) begin : gen_int_blocked
    if (SrcWalk + client == SrcCmd) begin : gen_cmd
      assign init_blocked[SrcCmd] = 1'b0;
    end else if (SrcWalk + client == SrcSweep) begin : gen_sweep
      // the command waits for a sweep of its page, so holding the sweep would deadlock
      assign init_blocked[SrcSweep] = 1'b0;
    end else begin : gen_other
      assign init_blocked[SrcWalk+client] = init_hold_valid_i
          && (int_req[client].line[LineIdxWidth-1:LinesPerPageWidth] == init_hold_page_i);
    end
  end

  assign source_request[SrcRead] = rd_line_valid_i && user_read_valid && rob_head_valid
                                   && hold_free[HoldUser] && !init_blocked[SrcRead];
  assign source_request[SrcWrite] = wr_line_valid_i && user_write_valid && border_line_ready
                                    && hold_free[HoldUser] && !init_blocked[SrcWrite];
  for (genvar client = 0; client < NumIntClients; client++) begin : gen_int_request
    assign source_request[SrcWalk+client] = int_valid[client] && int_avail[client]
                                            && !(int_is_write[client] && buffer_busy)
                                            && hold_free[HoldInt]
                                            && !init_blocked[SrcWalk+client];
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ang_rr_arb #(
      .Num(NumSources)
  ) u_intake_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(source_request),
      .accept_i(intake),
      .grant_o(source_grant),
      .grant_idx_o(),
      .grant_valid_o(source_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign intake = source_valid;
  assign rd_line_ready_o = source_grant[SrcRead];
  assign wr_line_ready_o = source_grant[SrcWrite];
  assign walk_req_ready_o = source_grant[SrcWalk];
  assign cmd_req_ready_o = source_grant[SrcCmd];
  assign sweep_req_ready_o = source_grant[SrcSweep];
  assign int_take = source_grant[SrcSweep:SrcWalk];

  assign user_read_alloc = source_grant[SrcRead];
  assign user_write_alloc = source_grant[SrcWrite];

  // claim of the tracker at acceptance
  logic claim_int_write;
  logic [TrackerIdxWidth-1:0] claim_idx;
  int_req_t claim_int;
  logic [IntLocalWidth-1:0] claim_local;

  always_comb begin
    claim_int   = int_req[0];
    claim_local = int_local[0];
    for (int unsigned client = 0; client < NumIntClients; client++) begin
      if (int_take[client]) begin
        claim_int   = int_req[client];
        claim_local = int_local[client];
      end
    end
  end

  assign claim_int_write = (int_take != '0) && (claim_int.op != IntRead);

  always_comb begin
    if (source_grant[SrcRead]) claim_idx = TrackerIdxWidth'(user_read_idx);
    else if (source_grant[SrcWrite]) claim_idx = TrackerIdxWidth'(FirstWrite + user_write_idx);
    else if (claim_int_write) claim_idx = TrackerIdxWidth'(FirstIntWrite + claim_local);
    else claim_idx = TrackerIdxWidth'(FirstIntRead + claim_local);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_read_free_q  <= '1;
      int_write_free_q <= '1;
    end else begin
      for (int unsigned port = 0; port < NumFree; port++) begin
        if (free_valid[port] && free_idx[port] >= TrackerIdxWidth'(FirstIntRead)
            && free_idx[port] < TrackerIdxWidth'(FirstWrite)) begin
          int_read_free_q[IntLocalWidth'(free_idx[port]-TrackerIdxWidth'(FirstIntRead))] <= 1'b1;
        end
        if (free_valid[port] && free_idx[port] >= TrackerIdxWidth'(FirstIntWrite)) begin
          int_write_free_q[IntLocalWidth'(free_idx[port]-TrackerIdxWidth'(FirstIntWrite))] <= 1'b1;
        end
      end
      if (int_take != '0) begin
        if (claim_int_write) int_write_free_q[claim_local] <= 1'b0;
        else int_read_free_q[claim_local] <= 1'b0;
      end
    end
  end

  always_comb begin
    hold_in.idx = claim_idx;
    hold_in.write = source_grant[SrcWrite] || claim_int_write;
    hold_in.client = source_grant[SrcWalk] ? ClientWalk
                   : source_grant[SrcCmd] ? ClientCmd
                   : source_grant[SrcSweep] ? ClientSweep : ClientUser;
    hold_in.int_op = (int_take != '0) ? claim_int.op : IntRead;
    hold_in.int_tag = claim_int.tag;
    hold_in.table_line = (int_take != '0) && claim_int.table_line;
    hold_in.zero_fill = (int_take != '0) && (claim_int.op == IntInitWrite);
    hold_in.key = claim_int.key;
    hold_in.epoch = source_grant[SrcRead] ? rd_line_i.epoch
                  : source_grant[SrcWrite] ? wr_line_i.epoch : cfg_i.epoch;
    hold_in.line = source_grant[SrcRead] ? rd_line_i.line
                 : source_grant[SrcWrite] ? wr_line_i.line : claim_int.line;
    hold_in.rob = rob_head_idx;
    hold_in.burst = border_burst;
  end

  // holding registers, the internal one first into the lock table
  logic [1:0] way_available;
  logic [1:0][LockWayWidth-1:0] lock_way;
  logic [1:0][LockSetWidth-1:0] lookup_set;
  logic [1:0][1:0] lookup_class;
  logic [LockWays-1:0] wait_mask;

  for (genvar h = 0; h < 2; h++) begin : gen_hold
    logic enter;

    assign lookup_set[h] = hold_q[h].line[LockSetWidth-1:0];
    assign lookup_class[h] = hold_q[h].client;
    assign hold_can_leave[h] = hold_valid_q[h] && way_available[h];
    assign hold_free[h] = !hold_valid_q[h] || hold_leave[h];
    assign enter = intake && ((h == HoldInt) == (int_take != '0));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q[h] <= 1'b0;
        hold_q[h] <= '0;
      end else if (hold_free[h]) begin
        hold_valid_q[h] <= enter;
        if (enter) hold_q[h] <= hold_in;
      end
    end
  end

  assign hold_leave[HoldInt] = hold_can_leave[HoldInt];
  assign hold_leave[HoldUser] = hold_can_leave[HoldUser] && !hold_can_leave[HoldInt];
  assign hold_out_port = hold_can_leave[HoldInt];
  assign hold_out = hold_q[hold_out_port];

  // the user register's next read, whose shared lock is looked up a cycle ahead
  logic stage_read;
  logic [LineIdxWidth-1:0] stage_line;

  assign stage_read = hold_free[HoldUser] ? source_grant[SrcRead]
                                          : (hold_valid_q[HoldUser] && !hold_q[HoldUser].write);
  assign stage_line = hold_free[HoldUser] ? rd_line_i.line : hold_q[HoldUser].line;

  // line locks

  logic [NumLockRelease-1:0] lock_release_valid;
  logic [NumLockRelease-1:0][LockSetWidth-1:0] lock_release_set;
  logic [NumLockRelease-1:0][LockWayWidth-1:0] lock_release_way;
  logic [2:0] ops_release_valid;
  logic [2:0][LockSetWidth-1:0] ops_release_set;
  logic [2:0][LockWayWidth-1:0] ops_release_way;
  logic [NumLockRelease-1:0] lock_freed;
  logic crypto_release_valid;
  logic [LockSetWidth-1:0] crypto_release_set;
  logic [LockWayWidth-1:0] crypto_release_way;
  logic [1:0][LockIdxWidth-1:0] info_entry;
  logic [1:0][LineIdxWidth-1:0] info_line;

  assign lock_release_valid = {crypto_release_valid, ops_release_valid};
  assign lock_release_set   = {crypto_release_set, ops_release_set};
  assign lock_release_way   = {crypto_release_way, ops_release_way};

  ang_tracker_lock #(
      .NumRelease(NumLockRelease)
  ) u_lock (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_set_i(lookup_set),
      .lookup_class_i(lookup_class),
      .way_available_o(way_available),
      .way_o(lock_way),
      .stage_read_i(stage_read),
      .stage_set_i(stage_line[LockSetWidth-1:0]),
      .stage_tag_i(stage_line[LineIdxWidth-1:LockSetWidth]),
      .insert_i(hold_leave != '0),
      .insert_port_i(hold_out_port),
      .insert_tag_i(hold_out.line[LineIdxWidth-1:LockSetWidth]),
      .insert_write_i(hold_out.write),
      .wait_mask_o(wait_mask),
      .release_valid_i(lock_release_valid),
      .release_set_i(lock_release_set),
      .release_way_i(lock_release_way),
      .freed_o(lock_freed),
      .info_entry_i(info_entry),
      .info_line_o(info_line)
  );

  // line operations

  // zero fill and counter installs carry no data of their own
  claim_t claim;
  start_t start;
  logic   claim_no_data;

  assign claim_no_data = claim_int.op inside {IntInitWrite, IntInitFirst, IntInitNext,
                                              IntSweepLine};
  // a sweep line rewrites the line as read, so it sets no strobe of its own
  assign claim = '{
          idx: claim_idx,
          user_write: source_grant[SrcWrite],
          int_write: claim_int_write,
          line: hold_in.line,
          data: claim_no_data ? '0 : claim_int.data,
          strb: (claim_int.op == IntSweepLine) ? '0 : (claim_no_data ? '1 : claim_int.strb)
      };
  assign start = '{
          idx: hold_out.idx,
          client: hold_out.client,
          int_op: hold_out.int_op,
          int_tag: hold_out.int_tag,
          table_line: hold_out.table_line,
          zero_fill: hold_out.zero_fill,
          key: hold_out.key,
          line: hold_out.line,
          rob: hold_out.rob,
          burst: hold_out.burst,
          epoch: hold_out.epoch,
          lock_set: hold_out.line[LockSetWidth-1:0],
          lock_way: lock_way[hold_out_port],
          wait_ways: wait_mask
      };

  slot_t slot;
  logic [DataWidth-1:0] slot_data;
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
      .claim_valid_i(intake),
      .claim_i(claim),
      .init_valid_i(hold_leave != '0),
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
      .release_set_o(ops_release_set),
      .release_way_o(ops_release_way),
      .lock_release_valid_i(lock_freed),
      .lock_release_set_i(lock_release_set),
      .lock_release_way_i(lock_release_way),
      .free_valid_o(free_valid),
      .free_idx_o(free_idx),
      .slot_o(slot),
      .slot_data_o(slot_data),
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
      .release_set_o(crypto_release_set),
      .release_way_o(crypto_release_way),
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
      .alloc_i(source_grant[SrcRead]),
      .alloc_id_i(rd_line_i.id),
      .alloc_beats_i(rd_line_i.beats),
      .alloc_last_i(rd_line_i.last),
      .alloc_epoch_i(rd_line_i.epoch),
      .next_valid_i(rob_next_valid),
      .next_idx_i(rob_next_idx),
      .complete_valid_i(rob_complete),
      .complete_idx_i(slot.rob),
      .complete_resp_i(slot.fault == ErrNone ? RespOkay : RespSlvErr),
      .complete_poison_i(poison_of(slot.fault)),
      .complete_zero_i(slot.source == SrcZero),
      .complete_data_i(slot_data),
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
      .line_valid_i(source_grant[SrcWrite]),
      .line_ready_o(border_line_ready),
      .line_first_i(wr_line_i.first),
      .line_last_i(wr_line_i.last),
      .line_id_i(wr_line_i.id),
      .line_epoch_i(wr_line_i.epoch),
      .line_burst_o(border_burst),
      .done_valid_i(done_valid),
      .done_burst_i(done_burst),
      .done_err_i(done_err),
      .prot_b_valid_o(prot_b_valid_o),
      .prot_b_ready_i(prot_b_ready_i),
      .prot_b_o(prot_b_o),
      .epoch_busy_o(border_epoch_busy)
  );

  // internal responses, one per cycle

  logic int_rsp_valid_q;
  client_e int_rsp_client_q;
  int_rsp_t int_rsp_q;
  logic slot_int_rsp;

  assign slot_int_rsp = slot_internal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_rsp_valid_q  <= 1'b0;
      int_rsp_client_q <= ClientUser;
    end else begin
      int_rsp_valid_q  <= slot_int_rsp || int_done_valid;
      int_rsp_client_q <= slot_int_rsp ? slot.client : int_done_client;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_int_rsp) begin
      int_rsp_q <= '{
          data: (slot.kind == EvIntRead) ? slot_data : '0,
          fault: slot.fault,
          tag: slot.int_tag
      };
    end else if (int_done_valid) begin
      int_rsp_q <= '{data: '0, fault: int_done_fault, tag: int_done_tag};
    end
  end

  assign walk_rsp_valid_o = int_rsp_valid_q && int_rsp_client_q == ClientWalk;
  assign cmd_rsp_valid_o = int_rsp_valid_q && int_rsp_client_q == ClientCmd;
  assign sweep_rsp_valid_o = int_rsp_valid_q && int_rsp_client_q == ClientSweep;
  assign walk_rsp_o = int_rsp_q;
  assign cmd_rsp_o = int_rsp_q;
  assign sweep_rsp_o = int_rsp_q;

  // error events

  logic ops_fifo_valid, ops_fifo_pop;
  err_event_t ops_fifo_head;
  logic [1:0] err_request;
  logic err_grant_ops;

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(err_event_t)),
      .Depth(ErrFifoDepth)
  ) u_err_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(ops_err_valid),
      .push_ready_o(ops_err_room),
      .push_data_i(ops_err),
      .pop_valid_o(ops_fifo_valid),
      .pop_ready_i(ops_fifo_pop),
      .pop_data_o(ops_fifo_head),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the choice is held while the log is not ready
  logic err_stuck_q, err_stuck_ops_q;

  assign err_request = {crypto_err_valid, ops_fifo_valid};

  /* verilator lint_off PINCONNECTEMPTY */
  ang_rr_arb #(
      .Num(2)
  ) u_err_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(err_request),
      .accept_i(err_event_valid_o && err_event_ready_i && !err_stuck_q),
      .grant_o(),
      .grant_idx_o(err_grant_ops),
      .grant_valid_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic err_from_ops;
  assign err_from_ops = err_stuck_q ? err_stuck_ops_q : (err_request[0] && !err_grant_ops);
  assign err_event_valid_o = err_stuck_q || (err_request != '0);
  assign err_event_o = err_from_ops ? ops_fifo_head : crypto_err;
  assign ops_fifo_pop = err_event_valid_o && err_event_ready_i && err_from_ops;
  assign crypto_err_ready = err_event_ready_i && !err_from_ops;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_stuck_q <= 1'b0;
      err_stuck_ops_q <= 1'b0;
    end else begin
      err_stuck_q <= err_event_valid_o && !err_event_ready_i;
      err_stuck_ops_q <= err_from_ops;
    end
  end

  // epochs still in flight

  logic [1:0] hold_epoch_busy;

  always_comb begin
    hold_epoch_busy = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      if (hold_valid_q[h] && (hold_q[h].client == ClientUser
                              || fenced(hold_q[h].client, hold_q[h].table_line))) begin
        hold_epoch_busy[hold_q[h].epoch] = 1'b1;
      end
    end
  end

  assign epoch_busy_o = hold_epoch_busy | ops_epoch_busy | crypto_epoch_busy | rob_epoch_busy
                        | border_epoch_busy;

  `ANG_ASSERT_HANDSHAKE(tracker_err_event, err_event_valid_o, err_event_ready_i, err_event_o)
  `ANG_ASSERT(tracker_one_int_rsp, !(slot_int_rsp && int_done_valid))
  `ANG_ASSERT(tracker_one_line_rsp, !(data_rd_rsp_valid_i && reenc_rd_rsp_valid_i))
  `ANG_ASSERT(tracker_intake_one_hot, $onehot0(source_grant))
  for (genvar h = 0; h < 2; h++) begin : gen_hold_checks
    // an operation taken before the hold rose belongs to the older epoch
    `ANG_ASSERT(tracker_hold_not_under_init,
                init_hold_valid_i && hold_valid_q[h] && (hold_q[h].client != ClientCmd)
                && (hold_q[h].client != ClientSweep)
                && (hold_q[h].line[LineIdxWidth-1:LinesPerPageWidth] == init_hold_page_i)
                |-> (hold_q[h].epoch != cfg_i.epoch))
  end
  `ANG_ASSERT_KNOWN(tracker_valids_known, {rd_line_valid_i, wr_line_valid_i, wr_beat_valid_i,
                                           walk_req_valid_i, cmd_req_valid_i, sweep_req_valid_i})

endmodule
