`include "ang_assert.svh"

module ang_tracker_intake
  import ang_pkg::*;
  import ang_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,

    // line operations from the front
    input  logic     rd_line_valid_i,
    output logic     rd_line_ready_o,
    input  rd_line_t rd_line_i,
    input  logic     wr_line_valid_i,
    output logic     wr_line_ready_o,
    input  wr_line_t wr_line_i,

    // internal line operations
    input  logic                        walk_req_valid_i,
    output logic                        walk_req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  int_req_t                    walk_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        cmd_req_valid_i,
    output logic                        cmd_req_ready_o,
    input  int_req_t                    cmd_req_i,
    input  logic                        sweep_req_valid_i,
    output logic                        sweep_req_ready_o,
    input  int_req_t                    sweep_req_i,
    input  logic                        init_hold_valid_i,
    input  logic     [PageIdxWidth-1:0] init_hold_page_i,

    // room behind the intake
    input logic                     rob_head_valid_i,
    input logic [  RobIdxWidth-1:0] rob_head_idx_i,
    input logic                     border_line_ready_i,
    input logic [BurstIdxWidth-1:0] border_burst_i,
    input logic                     buffer_busy_i,
    input logic                     ctr_crowded_i,

    // trackers freed by the line operations
    input logic [NumFree-1:0]                      free_valid_i,
    input logic [NumFree-1:0][TrackerIdxWidth-1:0] free_idx_i,

    // accepted operations
    output logic     read_take_o,
    output rd_line_t read_line_o,
    output logic     write_take_o,
    output wr_line_t write_line_o,
    output logic     claim_valid_o,
    output claim_t   claim_o,

    // line locks of the holding registers
    input  logic    [             3:0] lock_room_i,
    input  logic                       lock_write_room_i,
    output logic                       insert_o,
    output client_e                    insert_client_o,
    output logic                       insert_write_o,
    output logic    [LineIdxWidth-1:0] insert_line_o,
    input  logic    [LockIdxWidth-1:0] lock_entry_i,
    input  logic                       lock_wait_i,
    output start_t                     start_o,

    output logic [1:0] epoch_busy_o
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

  assign free_valid = free_valid_i;
  assign free_idx   = free_idx_i;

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

  // the walker sends table line reads only, so its operation, data and
  // strobes are fixed here and its port stays off the write buffer's inputs
  assign int_req[0] = '{
          op: IntRead,
          table_line: walk_req_i.table_line,
          line: walk_req_i.line,
          data: '0,
          strb: '0,
          key: walk_req_i.key,
          tag: walk_req_i.tag
      };
  assign int_req[1] = cmd_req_i;
  assign int_req[2] = sweep_req_i;
  assign int_valid = {sweep_req_valid_i, cmd_req_valid_i, walk_req_valid_i};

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

  // user, internal and sweep operations wait for their line lock in separate
  // registers, so a user operation waiting for a lock entry never holds back
  // the walk or the command it waits for, and a sweep line waiting for a
  // sweep entry holds back only the sweep lines behind it
  localparam int unsigned HoldUser = 0;
  localparam int unsigned HoldInt = 1;
  localparam int unsigned HoldSweep = 2;
  localparam int unsigned NumHolds = 3;

  logic [NumHolds-1:0] hold_valid_q, hold_free, hold_leave, hold_can_leave;
  hold_t hold_q[NumHolds];
  hold_t hold_in, hold_out;
  logic [NumSources-1:0] source_request, source_grant;
  logic source_valid, intake;
  logic [NumIntClients-1:0] int_take;

  // a read line that the arbiter does not take waits in a two-entry register
  // beside the port, and one that it takes passes straight through, so the
  // port's ready comes from a register without adding a cycle to reads
  logic [1:0] read_valid_q;
  rd_line_t read_q[2];
  logic read_valid, read_accept;
  rd_line_t read_line;

  assign rd_line_ready_o = !read_valid_q[1];
  assign read_valid = read_valid_q[0] || rd_line_valid_i;
  assign read_line = read_valid_q[0] ? read_q[0] : rd_line_i;
  assign read_accept = rd_line_valid_i && rd_line_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_q[0] <= '0;
      read_q[1] <= '0;
    end else if (source_grant[SrcRead]) begin
      if (read_valid_q[1]) begin
        read_q[0] <= read_q[1];
        read_valid_q <= 2'b01;
      end else if (read_valid_q[0] && read_accept) begin
        read_q[0] <= rd_line_i;
        read_valid_q <= 2'b01;
      end else begin
        read_valid_q <= 2'b00;
      end
    end else if (read_accept) begin
      if (read_valid_q[0]) begin
        read_q[1] <= rd_line_i;
        read_valid_q <= 2'b11;
      end else begin
        read_q[0] <= rd_line_i;
        read_valid_q <= 2'b01;
      end
    end
  end

  // write lines wait in a two-entry acceptance register, so the port's ready
  // comes from a register and the page compare and the arbiter start from one
  logic write_valid_q, write_spare_valid_q, write_load;
  wr_line_t write_q, write_spare_q;

  assign wr_line_ready_o = !write_spare_valid_q;
  assign write_load = !write_valid_q || source_grant[SrcWrite];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_spare_valid_q <= 1'b0;
      write_q <= '0;
      write_spare_q <= '0;
    end else if (write_load) begin
      write_valid_q <= write_spare_valid_q || wr_line_valid_i;
      write_spare_valid_q <= 1'b0;
      write_q <= write_spare_valid_q ? write_spare_q : wr_line_i;
    end else if (wr_line_valid_i && wr_line_ready_o) begin
      write_spare_valid_q <= 1'b1;
      write_spare_q <= wr_line_i;
    end
  end

  // page under initialization
  //
  // operations of the epoch that the command opened wait in their own
  // channel, not in a holding register. the user register is shared by reads
  // and writes, so a blocked read there would keep out an older write that
  // the command's fence waits for, and a blocked walk in the internal
  // register would keep out the command's own zero-fill writes
  logic [  NumSources-1:0] init_blocked;

  // the held page is set before the hold rises and kept until it falls, so
  // the compares take a registered copy and only the hold and epoch bits are late
  logic [PageIdxWidth-1:0] hold_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_page_q <= '0;
    else hold_page_q <= init_hold_page_i;
  end

  assign init_blocked[SrcRead] = init_hold_valid_i && (read_line.epoch == epoch_i)
                                 && (read_line.line[LineIdxWidth-1:LinesPerPageWidth]
                                     == hold_page_q);
  assign init_blocked[SrcWrite] = init_hold_valid_i && (write_q.epoch == epoch_i)
                                  && (write_q.line[LineIdxWidth-1:LinesPerPageWidth]
                                      == hold_page_q);
  for (genvar client = 0; client < NumIntClients; client++) begin : gen_int_blocked
    if (SrcWalk + client == SrcCmd) begin : gen_cmd
      assign init_blocked[SrcCmd] = 1'b0;
    end else if (SrcWalk + client == SrcSweep) begin : gen_sweep
      // the command waits for a sweep of its page, so holding the sweep would deadlock
      assign init_blocked[SrcSweep] = 1'b0;
    end else begin : gen_other
      assign init_blocked[SrcWalk+client] = init_hold_valid_i
          && (int_req[client].line[LineIdxWidth-1:LinesPerPageWidth] == hold_page_q);
    end
  end

  // new user reads wait while many user operations wait for their counter,
  // but not while sweep lines are offered, because accesses to a page under
  // sweep are served against the sweep pointer rather than held for the
  // sweep. writes wait only while a read is held, so none is taken ahead of
  // it. a write held with no read waiting would stop its w beats and every
  // bypass aw queued behind them in the front
  logic sweep_offered_q, user_held, write_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sweep_offered_q <= 1'b0;
    else sweep_offered_q <= sweep_req_valid_i || hold_valid_q[HoldSweep];
  end

  assign user_held = ctr_crowded_i && !sweep_offered_q;
  assign write_held = user_held && read_valid;

  assign source_request[SrcRead] = read_valid && user_read_valid && rob_head_valid_i
                                   && hold_free[HoldUser] && !init_blocked[SrcRead]
                                   && !user_held;
  assign source_request[SrcWrite] = write_valid_q && user_write_valid && border_line_ready_i
                                    && hold_free[HoldUser] && !init_blocked[SrcWrite]
                                    && !write_held;
  for (genvar client = 0; client < NumIntClients; client++) begin : gen_int_request
    assign source_request[SrcWalk+client] = int_valid[client] && int_avail[client]
                                            && !(int_is_write[client] && buffer_busy_i)
                                            && hold_free[(SrcWalk + client == SrcSweep)
                                                         ? HoldSweep : HoldInt]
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
  assign walk_req_ready_o = source_grant[SrcWalk];
  assign cmd_req_ready_o = source_grant[SrcCmd];
  assign sweep_req_ready_o = source_grant[SrcSweep];
  assign int_take = source_grant[SrcSweep:SrcWalk];

  assign user_read_alloc = source_grant[SrcRead];
  assign user_write_alloc = source_grant[SrcWrite];
  assign read_take_o = source_grant[SrcRead];
  assign read_line_o = read_line;
  assign write_take_o = source_grant[SrcWrite];
  assign write_line_o = write_q;

  // claim of the tracker at acceptance
  logic claim_int_write;
  logic [TrackerIdxWidth-1:0] claim_idx;
  int_req_t claim_int;
  logic [IntLocalWidth-1:0] claim_local;

  // the grant is one-hot, so the claim is an and-or select of the sources
  always_comb begin
    claim_int   = '0;
    claim_local = '0;
    for (int unsigned client = 0; client < NumIntClients; client++) begin
      claim_int   = claim_int | (int_req[client] & {$bits(int_req_t) {int_take[client]}});
      claim_local = claim_local | (int_local[client] & {IntLocalWidth{int_take[client]}});
    end
  end

  assign claim_int_write = (int_take != '0) && (claim_int.op != IntRead);

  assign claim_idx = ({TrackerIdxWidth{source_grant[SrcRead]}}
                      & TrackerIdxWidth'(user_read_idx))
                   | ({TrackerIdxWidth{source_grant[SrcWrite]}}
                      & TrackerIdxWidth'(FirstWrite + user_write_idx))
                   | ({TrackerIdxWidth{claim_int_write}}
                      & TrackerIdxWidth'(FirstIntWrite + claim_local))
                   | ({TrackerIdxWidth{(int_take != '0) && !claim_int_write}}
                      & TrackerIdxWidth'(FirstIntRead + claim_local));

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
    hold_in.epoch = (source_grant[SrcRead] && read_line.epoch)
                  || (source_grant[SrcWrite] && write_q.epoch)
                  || ((int_take != '0) && epoch_i);
    hold_in.line = ({LineIdxWidth{source_grant[SrcRead]}} & read_line.line)
                 | ({LineIdxWidth{source_grant[SrcWrite]}} & write_q.line)
                 | claim_int.line;
    hold_in.rob = rob_head_idx_i;
    hold_in.burst = border_burst_i;
  end

  // holding registers
  for (genvar h = 0; h < NumHolds; h++) begin : gen_hold
    logic enter;

    if (h == HoldUser) begin : gen_user
      assign enter = intake && (int_take == '0);
    end else if (h == HoldInt) begin : gen_int
      assign enter = int_take[SrcWalk-SrcWalk] || int_take[SrcCmd-SrcWalk];
    end else begin : gen_sweep
      assign enter = int_take[SrcSweep-SrcWalk];
    end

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

  // into the lock table: the internal register, the sweep register, then the
  // user register. each waits for a free entry of its pool, and a user write
  // also for room under the cap on entries held by user writes
  assign hold_can_leave[HoldInt] = hold_valid_q[HoldInt] && lock_room_i[hold_q[HoldInt].client];
  assign hold_can_leave[HoldSweep] = hold_valid_q[HoldSweep] && lock_room_i[ClientSweep];
  assign hold_can_leave[HoldUser] = hold_valid_q[HoldUser] && lock_room_i[ClientUser]
                                    && (!hold_q[HoldUser].write || lock_write_room_i);

  assign hold_leave[HoldInt] = hold_can_leave[HoldInt];
  assign hold_leave[HoldSweep] = hold_can_leave[HoldSweep] && !hold_can_leave[HoldInt];
  assign hold_leave[HoldUser] = hold_can_leave[HoldUser] && !hold_can_leave[HoldInt]
                                && !hold_can_leave[HoldSweep];

  assign hold_free[HoldInt] = !hold_valid_q[HoldInt] || hold_leave[HoldInt];
  assign hold_free[HoldSweep] = !hold_valid_q[HoldSweep] || hold_leave[HoldSweep];
  assign hold_free[HoldUser] = !hold_valid_q[HoldUser] || hold_leave[HoldUser];

  always_comb begin
    if (hold_can_leave[HoldInt]) begin
      hold_out = hold_q[HoldInt];
    end else if (hold_can_leave[HoldSweep]) begin
      hold_out = hold_q[HoldSweep];
    end else begin
      hold_out = hold_q[HoldUser];
    end
  end

  assign insert_o = (hold_leave != '0);
  assign insert_client_o = hold_out.client;
  assign insert_write_o = hold_out.write;
  assign insert_line_o = hold_out.line;

  // line operations

  // zero fill and counter installs carry no data of their own
  logic claim_no_data;

  assign claim_no_data = claim_int.op inside {IntInitWrite, IntInitFirst, IntInitNext,
                                              IntSweepLine};
  // a sweep line rewrites the line as read, so it sets no strobe of its own
  assign claim_valid_o = intake;
  assign claim_o = '{
          idx: claim_idx,
          user_write: source_grant[SrcWrite],
          int_write: claim_int_write,
          line: hold_in.line,
          data: claim_no_data ? '0 : claim_int.data,
          strb: (claim_int.op == IntSweepLine) ? '0 : (claim_no_data ? '1 : claim_int.strb)
      };
  assign start_o = '{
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
          lock: lock_entry_i,
          lock_wait: lock_wait_i
      };

  // epochs still in the acceptance and holding registers
  always_comb begin
    epoch_busy_o = '0;
    if (read_valid_q[0]) epoch_busy_o[read_q[0].epoch] = 1'b1;
    if (read_valid_q[1]) epoch_busy_o[read_q[1].epoch] = 1'b1;
    if (write_valid_q) epoch_busy_o[write_q.epoch] = 1'b1;
    if (write_spare_valid_q) epoch_busy_o[write_spare_q.epoch] = 1'b1;
    for (int unsigned h = 0; h < NumHolds; h++) begin
      if (hold_valid_q[h] && (hold_q[h].client == ClientUser || fenced(
              hold_q[h].client, hold_q[h].table_line
          ))) begin
        epoch_busy_o[hold_q[h].epoch] = 1'b1;
      end
    end
  end

  `ANG_ASSERT(tracker_intake_one_hot, $onehot0(source_grant))
  `ANG_ASSERT(tracker_hold_page_stable, init_hold_valid_i |-> init_hold_page_i == hold_page_q)
  `ANG_ASSERT(tracker_read_second_behind, read_valid_q[1] |-> read_valid_q[0])
  `ANG_ASSERT(tracker_write_spare_behind, write_spare_valid_q |-> write_valid_q)
  `ANG_ASSERT(tracker_write_held,
              write_valid_q && !source_grant[SrcWrite] |=> write_valid_q && $stable(write_q))
  for (genvar h = 0; h < NumHolds; h++) begin : gen_hold_checks
    // an operation taken before the hold rose belongs to the older epoch
    `ANG_ASSERT(tracker_hold_not_under_init,
                init_hold_valid_i && hold_valid_q[h] && (hold_q[h].client != ClientCmd)
                && (hold_q[h].client != ClientSweep)
                && (hold_q[h].line[LineIdxWidth-1:LinesPerPageWidth] == init_hold_page_i)
                |-> (hold_q[h].epoch != epoch_i))
  end
  // user operations wait for their entry only while a write is at its cap or
  // another register enters, because user reads always find a free entry
  `ANG_ASSERT(tracker_user_read_finds_lock,
              hold_valid_q[HoldUser] && !hold_q[HoldUser].write |-> lock_room_i[ClientUser])
  `ANG_ASSERT(tracker_user_hold_waits_for_slot,
              hold_valid_q[HoldUser] && !hold_free[HoldUser]
              |-> (hold_q[HoldUser].write && !lock_write_room_i) || hold_can_leave[HoldInt]
                  || hold_can_leave[HoldSweep])
  `ANG_ASSERT(tracker_sweep_hold_only, hold_valid_q[HoldSweep]
                                       |-> hold_q[HoldSweep].client == ClientSweep)
  `ANG_ASSERT(tracker_int_hold_no_sweep, hold_valid_q[HoldInt]
                                         |-> hold_q[HoldInt].client inside {ClientWalk, ClientCmd})
  `ANG_ASSERT(tracker_crowded_holds_reads, user_held |-> !source_grant[SrcRead])
  `ANG_ASSERT(tracker_crowded_holds_writes_behind_reads,
              user_held && read_valid |-> !source_grant[SrcWrite])
  `ANG_ASSERT(intake_walk_reads_only, walk_req_valid_i |-> walk_req_i.op == IntRead)
  `ANG_ASSERT_KNOWN(tracker_valids_known, {rd_line_valid_i, wr_line_valid_i, walk_req_valid_i,
                                           cmd_req_valid_i, sweep_req_valid_i})

endmodule
