`include "ang_assert.svh"

module ang_tracker_lock
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter  int unsigned NumRelease  = 3,
    // the proof narrows the line index to keep its state small
    parameter  int unsigned LineWidth   = LineIdxWidth,
    localparam int unsigned EntryWidth  = LockIdxWidth,
    localparam int unsigned NumPools    = 4,
    localparam int unsigned ReaderWidth = $clog2(NumUserReads + 1),
    localparam int unsigned HitWidth    = $clog2(NumRelease + 1),
    localparam int unsigned CountWidth  = $clog2(LockWriteCap + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // a free entry for each client (as client_e), and room for a user write
    output logic [NumPools-1:0] room_o,
    output logic                write_room_o,

    // the operation that enters in this cycle, and the entry it holds
    input  logic                     insert_i,
    input  client_e                  insert_client_i,
    input  logic                     insert_write_i,
    input  logic    [ LineWidth-1:0] insert_line_i,
    output logic    [EntryWidth-1:0] insert_entry_o,
    output logic                     insert_wait_o,

    // holders that leave, and the successors of the entries they free
    input  logic [NumRelease-1:0]                 release_valid_i,
    input  logic [NumRelease-1:0][EntryWidth-1:0] release_entry_i,
    output logic [NumRelease-1:0]                 grant_valid_o,
    output logic [NumRelease-1:0][EntryWidth-1:0] grant_entry_o,

    // lines held by entries
    input  logic [1:0][EntryWidth-1:0] info_entry_i,
    output logic [1:0][ LineWidth-1:0] info_line_o
);

  localparam int unsigned Leaves = 2 ** EntryWidth;

  // entries of each pool, indexed as client_e
  function automatic int unsigned pool_first(input int unsigned pool);
    if (pool == int'(ClientWalk)) return FirstWalkLock;
    if (pool == int'(ClientCmd)) return FirstCmdLock;
    if (pool == int'(ClientSweep)) return FirstSweepLock;
    return 0;
  endfunction

  function automatic int unsigned pool_size(input int unsigned pool);
    if (pool == int'(ClientWalk)) return LockWalkEntries;
    if (pool == int'(ClientCmd)) return LockCmdEntries;
    if (pool == int'(ClientSweep)) return LockSweepEntries;
    return LockUserEntries;
  endfunction

  function automatic logic [NumLocks-1:0] pool_mask(input int unsigned pool);
    logic [NumLocks-1:0] mask;
    for (int unsigned e = 0; e < NumLocks; e++) begin
      mask[e] = (e >= pool_first(pool)) && (e < pool_first(pool) + pool_size(pool));
    end
    return mask;
  endfunction

  // lowest set bit, found by a tree of pairs with the leaves from Leaves up
  function automatic logic [EntryWidth:0] lowest(input logic [NumLocks-1:0] bits);
    logic [2*Leaves-1:1] found;
    logic [2*Leaves-1:1][EntryWidth-1:0] index;
    logic [Leaves-1:0] padded;
    padded = Leaves'(bits);
    for (int unsigned leaf = 0; leaf < Leaves; leaf++) begin
      found[Leaves+leaf] = padded[leaf];
      index[Leaves+leaf] = EntryWidth'(leaf);
    end
    for (int unsigned node = Leaves - 1; node >= 1; node--) begin
      found[node] = found[2*node] || found[2*node+1];
      index[node] = found[2*node] ? index[2*node] : index[2*node+1];
    end
    return {found[1], index[1]};
  endfunction

  // entry state. the line is kept in flops, compared all at once
  logic [NumLocks-1:0] valid_d, valid_q, youngest_d, youngest_q, waiting_d, waiting_q;
  logic [NumLocks-1:0] successor_valid_d, successor_valid_q;
  logic [NumLocks-1:0][EntryWidth-1:0] successor_d, successor_q;
  logic [NumLocks-1:0][LineWidth-1:0] line_q;

  // user reads of one line share an entry, counted here, while it is the
  // youngest holder of its line
  logic [LockUserEntries-1:0] shared_q, write_q;
  logic [LockUserEntries-1:0][ReaderWidth-1:0] readers_d, readers_q;

  // releases

  logic [NumLocks-1:0][HitWidth-1:0] hits;
  logic [NumLocks-1:0] freed, granted;
  logic [NumRelease-1:0] port_freed;

  always_comb begin
    for (int unsigned e = 0; e < NumLocks; e++) begin
      hits[e] = '0;
      for (int unsigned port = 0; port < NumRelease; port++) begin
        if (release_valid_i[port] && release_entry_i[port] == EntryWidth'(e)) begin
          hits[e] = hits[e] + HitWidth'(1);
        end
      end
      freed[e] = (hits[e] != '0);
    end
    for (int unsigned e = 0; e < LockUserEntries; e++) begin
      freed[e] = (hits[e] != '0) && (readers_q[e] == ReaderWidth'(hits[e]));
    end
  end

  // a freed entry grants its successor
  always_comb begin
    granted = '0;
    for (int unsigned port = 0; port < NumRelease; port++) begin
      port_freed[port] = release_valid_i[port] && freed[release_entry_i[port]];
      grant_valid_o[port] = port_freed[port] && successor_valid_q[release_entry_i[port]];
      grant_entry_o[port] = successor_q[release_entry_i[port]];
      if (grant_valid_o[port]) granted[grant_entry_o[port]] = 1'b1;
    end
  end

  // line compare against the youngest holder of every line
  logic [NumLocks-1:0] same_line, match;
  logic [LockUserEntries-1:0] match_open;
  logic match_any, joins, join_wait;
  logic [EntryWidth-1:0] match_entry;

  always_comb begin
    match_entry = '0;
    for (int unsigned e = 0; e < NumLocks; e++) begin
      same_line[e] = (line_q[e] == insert_line_i);
      match[e] = valid_q[e] && youngest_q[e] && !freed[e] && same_line[e];
      match_entry = match_entry | (EntryWidth'(e) & {EntryWidth{match[e]}});
    end
    match_any = (match != '0);
    match_open = match[LockUserEntries-1:0] & shared_q;
    joins = (insert_client_i == ClientUser) && !insert_write_i && (match_open != '0);
    join_wait = ((match & waiting_q & ~granted) != '0);
  end

  // next free entry of each pool, kept in registers. an entry freed in the
  // last cycle is taken directly while its pool has none, so a pool that runs
  // full refills at once
  logic [NumPools-1:0] pick_valid_q, head_valid, consumed;
  logic [NumPools-1:0][EntryWidth-1:0] pick_q, head;
  logic [NumRelease-1:0] freed_q;
  logic [NumRelease-1:0][EntryWidth-1:0] freed_entry_q;
  logic new_entry;
  logic [EntryWidth-1:0] new_idx;
  logic [NumLocks-1:0] new_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
      freed_entry_q <= '0;
    end else begin
      freed_q <= port_freed;
      freed_entry_q <= release_entry_i;
    end
  end

  for (genvar pool = 0; pool < NumPools; pool++) begin : gen_pool
    localparam logic [NumLocks-1:0] Mask = pool_mask(pool);
    logic [NumLocks-1:0] others_free;
    logic [EntryWidth:0] search;

    always_comb begin
      head_valid[pool] = pick_valid_q[pool];
      head[pool] = pick_q[pool];
      for (int port = NumRelease - 1; port >= 0; port--) begin
        if (!pick_valid_q[pool] && freed_q[port] && Mask[freed_entry_q[port]]) begin
          head_valid[pool] = 1'b1;
          head[pool] = freed_entry_q[port];
        end
      end
    end

    assign consumed[pool] = new_entry && (insert_client_i == client_e'(pool));
    assign others_free = ~valid_q & Mask & ~(NumLocks'(head_valid[pool]) << head[pool]);
    assign search = lowest(others_free);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pick_valid_q[pool] <= (pool_size(pool) != 0);
        pick_q[pool] <= EntryWidth'(pool_first(pool));
      end else if (consumed[pool] || !head_valid[pool]) begin
        {pick_valid_q[pool], pick_q[pool]} <= search;
      end else begin
        pick_valid_q[pool] <= 1'b1;
        pick_q[pool] <= head[pool];
      end
    end

    `ANG_ASSERT(lock_pick_free, pick_valid_q[pool] |-> !valid_q[pick_q[pool]])
    `ANG_ASSERT(lock_head_in_pool, head_valid[pool] |-> Mask[head[pool]])
  end

  assign room_o = head_valid;

  // the operation joins an open read entry of its line or takes a new entry,
  // behind the youngest holder of its line if there is one
  assign new_entry = insert_i && !joins;
  assign new_idx = head[insert_client_i];
  assign new_onehot = NumLocks'(new_entry) << new_idx;
  assign insert_entry_o = joins ? match_entry : new_idx;
  assign insert_wait_o = joins ? join_wait : match_any;

  always_comb begin
    valid_d = (valid_q & ~freed) | new_onehot;
    youngest_d = (youngest_q & ~freed & ~(match &{NumLocks{new_entry}})) | new_onehot;
    waiting_d = (waiting_q & ~granted & ~new_onehot) | (new_onehot & {NumLocks{match_any}});
    successor_valid_d = (successor_valid_q & ~freed & ~new_onehot)
                        | (match & {NumLocks{new_entry}});
    successor_d = successor_q;
    for (int unsigned e = 0; e < NumLocks; e++) begin
      if (new_entry && match[e]) successor_d[e] = new_idx;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < LockUserEntries; e++) begin
      readers_d[e] = readers_q[e] - ReaderWidth'(hits[e]);
      if (new_onehot[e]) readers_d[e] = ReaderWidth'(1);
      if (insert_i && joins && match[e]) readers_d[e] = readers_d[e] + ReaderWidth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      youngest_q <= '0;
      waiting_q <= '0;
      successor_valid_q <= '0;
      successor_q <= '0;
      readers_q <= '0;
      shared_q <= '0;
      write_q <= '0;
    end else begin
      valid_q <= valid_d;
      youngest_q <= youngest_d;
      waiting_q <= waiting_d;
      successor_valid_q <= successor_valid_d;
      successor_q <= successor_d;
      readers_q <= readers_d;
      for (int unsigned e = 0; e < LockUserEntries; e++) begin
        if (new_onehot[e]) begin
          shared_q[e] <= (insert_client_i == ClientUser) && !insert_write_i;
          write_q[e]  <= insert_write_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NumLocks; e++) begin
      if (new_onehot[e]) line_q[e] <= insert_line_i;
    end
  end

  for (genvar port = 0; port < 2; port++) begin : gen_info
    assign info_line_o[port] = line_q[info_entry_i[port]];
  end

  // user writes may hold LockWriteCap entries, so every user read finds one
  logic [CountWidth-1:0] writes_d, writes_q;
  logic write_room_q;
  logic [LockUserEntries-1:0] write_held;

  assign write_held = valid_q[LockUserEntries-1:0] & write_q;

  always_comb begin
    writes_d = writes_q;
    if (new_entry && insert_client_i == ClientUser && insert_write_i) begin
      writes_d = writes_d + CountWidth'(1);
    end
    for (int unsigned port = 0; port < NumRelease; port++) begin
      if (port_freed[port] && 32'(release_entry_i[port]) < LockUserEntries
          && write_q[release_entry_i[port]]) begin
        writes_d = writes_d - CountWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
      write_room_q <= 1'b1;
    end else begin
      writes_q <= writes_d;
      write_room_q <= (32'(writes_d) < LockWriteCap);
    end
  end

  assign write_room_o = write_room_q;

  // checks

  for (genvar port = 0; port < NumRelease; port++) begin : gen_release_check
    `ANG_ASSERT(lock_release_held, release_valid_i[port] |-> valid_q[release_entry_i[port]])
    // a holder leaves only once its entry was granted, so its successor
    // never holds the line beside it
    `ANG_ASSERT(lock_release_granted, release_valid_i[port] |-> !waiting_q[release_entry_i[port]])
    `ANG_ASSERT(lock_grant_waits, grant_valid_o[port] |-> waiting_q[grant_entry_o[port]])
    for (genvar other = port + 1; other < NumRelease; other++) begin : gen_pair
      // two readers of a shared entry may leave together
      `ANG_ASSERT(lock_release_distinct,
                  release_valid_i[port] && release_valid_i[other]
                  && release_entry_i[port] == release_entry_i[other]
                  |-> 32'(release_entry_i[port]) < LockUserEntries
                      && shared_q[release_entry_i[port]])
    end
  end
  for (genvar e = 0; e < NumLocks; e++) begin : gen_entry_check
    `ANG_ASSERT(lock_waiting_held, waiting_q[e] || successor_valid_q[e] |-> valid_q[e])
    // a successor waits while its predecessor holds the line, and an entry
    // that is no longer the youngest has one
    `ANG_ASSERT(lock_successor_waits,
                successor_valid_q[e] |-> valid_q[successor_q[e]] && waiting_q[successor_q[e]]
                                         && line_q[successor_q[e]] == line_q[e])
    `ANG_ASSERT(lock_older_has_successor, valid_q[e] && !youngest_q[e] |-> successor_valid_q[e])
    if (e < LockUserEntries) begin : gen_user
      `ANG_ASSERT(lock_readers_match_valid, valid_q[e] == (readers_q[e] != '0))
      `ANG_ASSERT(lock_readers_in_range, readers_d[e] <= ReaderWidth'(NumUserReads))
      `ANG_ASSERT(lock_alone_unless_shared,
                  valid_q[e] && !shared_q[e] |-> readers_q[e] == ReaderWidth'(1))
      `ANG_ASSERT(lock_shared_is_read, valid_q[e] && shared_q[e] |-> !write_q[e])
    end
  end
  `ANG_ASSERT(lock_one_match, $onehot0(match))
  `ANG_ASSERT(lock_one_youngest, insert_i |-> $onehot0(same_line & valid_q & youngest_q))
  `ANG_ASSERT(lock_insert_has_room, new_entry |-> head_valid[insert_client_i] && !valid_q[new_idx])
  `ANG_ASSERT(lock_insert_write_room,
              new_entry && insert_client_i == ClientUser && insert_write_i |-> write_room_q)
  `ANG_ASSERT(lock_write_cap_leaves_room, write_room_q |-> head_valid[ClientUser])
  `ANG_ASSERT(lock_join_is_open, insert_i && joins |-> $onehot(match_open)
                                 && youngest_q[match_entry])
  `ANG_ASSERT(lock_writes_counted, 32'(writes_q) == $countones(write_held))
  `ANG_ASSERT(lock_writes_capped, 32'(writes_q) <= LockWriteCap)
  `ANG_ASSERT_KNOWN(lock_insert_known, insert_i)
  `ANG_ASSERT_INIT(lock_entry_fits_tag, LockIdxWidth <= EngineTagWidth)

endmodule
