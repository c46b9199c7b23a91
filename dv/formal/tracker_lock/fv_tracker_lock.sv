module fv_tracker_lock
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    localparam int unsigned NumRelease  = NumLockRelease,
    // lines are only compared, so two of them show every case
    localparam int unsigned LineWidth   = 1,
    localparam int unsigned NumLines    = 2 ** LineWidth,
    localparam int unsigned EntryWidth  = LockIdxWidth,
    localparam int unsigned HolderWidth = $clog2(NumUserReads + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  insert_i,
    input logic [           1:0]                 insert_client_i,
    input logic                                  insert_write_i,
    input logic [ LineWidth-1:0]                 insert_line_i,
    input logic [NumRelease-1:0]                 release_valid_i,
    input logic [NumRelease-1:0][EntryWidth-1:0] release_entry_i,
    input logic [           1:0][EntryWidth-1:0] info_entry_i
);

  logic [3:0] room;
  logic write_room, insert_wait;
  logic [EntryWidth-1:0] insert_entry;
  logic [NumRelease-1:0] grant_valid;
  logic [NumRelease-1:0][EntryWidth-1:0] grant_entry;
  logic [1:0][LineWidth-1:0] info_line;
  client_e client;

  assign client = client_e'(insert_client_i);

  ang_tracker_lock #(
      .NumRelease(NumRelease),
      .LineWidth (LineWidth)
  ) u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .room_o         (room),
      .write_room_o   (write_room),
      .insert_i       (insert_i),
      .insert_client_i(client),
      .insert_write_i (insert_write_i),
      .insert_line_i  (insert_line_i),
      .insert_entry_o (insert_entry),
      .insert_wait_o  (insert_wait),
      .release_valid_i(release_valid_i),
      .release_entry_i(release_entry_i),
      .grant_valid_o  (grant_valid),
      .grant_entry_o  (grant_entry),
      .info_entry_i   (info_entry_i),
      .info_line_o    (info_line)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  function automatic int unsigned pool_of(input int unsigned entry);
    if (entry >= FirstCmdLock) return int'(ClientCmd);
    if (entry >= FirstSweepLock) return int'(ClientSweep);
    if (entry >= FirstWalkLock) return int'(ClientWalk);
    return int'(ClientUser);
  endfunction

  // holders of each entry as the trackers see them, apart from the table.
  // seen is set once a holder of the entry has been told it holds the line,
  // from the table's answer or from a grant a cycle after the table sent it
  logic [NumLocks-1:0][HolderWidth-1:0] holders_d, holders_q;
  logic [NumLocks-1:0] seen_d, seen_q, shared_d, shared_q, write_d, write_q;
  logic [NumLocks-1:0][LineWidth-1:0] line_d, line_q;
  // the youngest entry of each line, and the entry each entry waits for,
  // which was the youngest of its line when it was taken
  logic [NumLines-1:0] last_valid_d, last_valid_q;
  logic [NumLines-1:0][EntryWidth-1:0] last_d, last_q;
  logic [NumLocks-1:0] before_d, before_q;
  logic [NumLocks-1:0][EntryWidth-1:0] ahead_d, ahead_q;
  // place of each entry in its line's chain, the holder at 0. it shows that
  // the chain has no loop
  logic [NumLocks-1:0][EntryWidth-1:0] rank_d, rank_q;
  logic [NumLines-1:0] head_leaves;
  logic [NumRelease-1:0] grant_valid_q;
  logic [NumRelease-1:0][EntryWidth-1:0] grant_entry_q;

  // leaving holders and freed entries
  logic [NumLocks-1:0][2:0] leaving;
  logic [NumLocks-1:0] freed, held, granted_seen, granted_now;
  int unsigned read_holders, write_entries;

  always_comb begin
    leaving = '0;
    for (int port = 0; port < NumRelease; port++) begin
      if (release_valid_i[port]) leaving[release_entry_i[port]] += 3'd1;
    end
    read_holders  = 0;
    write_entries = 0;
    granted_seen  = '0;
    for (int port = 0; port < NumRelease; port++) begin
      if (grant_valid_q[port]) granted_seen[grant_entry_q[port]] = 1'b1;
    end
    for (int e = 0; e < NumLocks; e++) begin
      held[e]  = (holders_q[e] != '0);
      freed[e] = held[e] && (32'(leaving[e]) == 32'(holders_q[e]));
      if (held[e] && shared_q[e]) read_holders += 32'(holders_q[e]);
      if (held[e] && write_q[e] && pool_of(e) == int'(ClientUser)) write_entries++;
    end
    head_leaves = '0;
    for (int e = 0; e < NumLocks; e++) begin
      granted_now[e] = before_q[e] && freed[ahead_q[e]];
      if (freed[e]) head_leaves[line_q[e]] = 1'b1;
    end
  end

  // the operation's reference answer: the youngest holder of its line, if
  // it stays, and whether a user read joins it. the youngest is freed only
  // once every older holder has gone
  logic found, joins, wait_expected;
  logic [EntryWidth-1:0] last;

  always_comb begin
    last = last_q[insert_line_i];
    found = last_valid_q[insert_line_i] && !freed[last];
    joins = found && shared_q[last] && client == ClientUser && !insert_write_i;
    wait_expected = joins ? (before_q[last] && !granted_now[last]) : found;
  end

  // trackers release only what they hold and were told they hold. every
  // operation finds room as the intake requires it, and user reads are no
  // more than the read trackers
  always_comb begin
    if (rst_ni) begin
      for (int port = 0; port < NumRelease; port++) begin
        if (release_valid_i[port]) begin
          assume (32'(release_entry_i[port]) < NumLocks && seen_q[release_entry_i[port]]);
        end
      end
      for (int port = 0; port < 2; port++) assume (32'(info_entry_i[port]) < NumLocks);
      for (int e = 0; e < NumLocks; e++) assume (32'(leaving[e]) <= 32'(holders_q[e]));
      if (insert_i) begin
        assume (room[client]);
        if (client == ClientUser && insert_write_i) assume (write_room);
        if (client == ClientUser && !insert_write_i) assume (read_holders < NumUserReads);
      end
    end
  end

  always_comb begin
    holders_d = holders_q;
    seen_d = seen_q | granted_seen;
    shared_d = shared_q;
    write_d = write_q;
    line_d = line_q;
    last_valid_d = last_valid_q;
    last_d = last_q;
    before_d = before_q & ~granted_now;
    ahead_d = ahead_q;
    for (int e = 0; e < NumLocks; e++) begin
      holders_d[e] = holders_q[e] - HolderWidth'(leaving[e]);
      rank_d[e] = rank_q[e] - EntryWidth'(held[e] && !freed[e] && head_leaves[line_q[e]]);
      if (freed[e]) begin
        seen_d[e] = 1'b0;
        rank_d[e] = '0;
      end
    end
    for (int line = 0; line < NumLines; line++) begin
      if (freed[last_q[line]]) last_valid_d[line] = 1'b0;
    end
    if (insert_i && joins) begin
      holders_d[last] = holders_d[last] + HolderWidth'(1);
      seen_d[last] = seen_d[last] || !insert_wait;
    end else if (insert_i) begin
      holders_d[insert_entry] = HolderWidth'(1);
      seen_d[insert_entry] = !insert_wait;
      shared_d[insert_entry] = client == ClientUser && !insert_write_i;
      write_d[insert_entry] = insert_write_i;
      line_d[insert_entry] = insert_line_i;
      before_d[insert_entry] = found;
      ahead_d[insert_entry] = last;
      rank_d[insert_entry] = found ? rank_d[last] + EntryWidth'(1) : '0;
      last_valid_d[insert_line_i] = 1'b1;
      last_d[insert_line_i] = insert_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holders_q <= '0;
      seen_q <= '0;
      shared_q <= '0;
      write_q <= '0;
      line_q <= '0;
      last_valid_q <= '0;
      last_q <= '0;
      before_q <= '0;
      ahead_q <= '0;
      rank_q <= '0;
      grant_valid_q <= '0;
      grant_entry_q <= '0;
    end else begin
      holders_q <= holders_d;
      seen_q <= seen_d;
      shared_q <= shared_d;
      write_q <= write_d;
      line_q <= line_d;
      last_valid_q <= last_valid_d;
      last_q <= last_d;
      before_q <= before_d;
      ahead_q <= ahead_d;
      rank_q <= rank_d;
      grant_valid_q <= grant_valid;
      grant_entry_q <= grant_entry;
    end
  end

  always_comb begin
    if (rst_ni && !initial_q) begin
      for (int e = 0; e < NumLocks; e++) begin
        // exclusive ownership: of two holders of one line that were told they
        // hold it, both are readers of one shared entry
        for (int f = 0; f < NumLocks; f++) begin
          if (e != f && seen_q[e] && seen_q[f]) assert (line_q[e] != line_q[f]);
        end
        if (holders_q[e] > 1) assert (shared_q[e]);

        // per-line order: an entry holds its line only once the entry taken
        // before it on the line is gone, and one entry of a line holds it
        for (int f = 0; f < NumLocks; f++) begin
          if (e != f && held[e] && held[f] && line_q[e] == line_q[f]) begin
            assert (before_q[e] || before_q[f]);
          end
        end
        if (seen_q[e]) assert (!u_lock.waiting_q[e] && !before_q[e]);

        // nothing lost: a waiting entry is granted as the entry ahead of it
        // frees, and no longer waits in the next cycle
        if (granted_now[e]) assert (u_lock.waiting_q[e]);
        assert (u_lock.waiting_q[e] == before_q[e]);

        // no entry leaks, and a holder's entry keeps its line
        assert (u_lock.valid_q[e] == held[e]);
        if (held[e]) assert (u_lock.line_q[e] == line_q[e]);
      end
      for (int port = 0; port < NumRelease; port++) begin
        if (grant_valid[port]) begin
          assert (granted_now[grant_entry[port]]);
          assert (ahead_q[grant_entry[port]] == release_entry_i[port]);
        end
      end
      for (int e = 0; e < NumLocks; e++) begin
        if (granted_now[e]) begin
          automatic logic sent = 1'b0;
          for (int port = 0; port < NumRelease; port++) begin
            if (grant_valid[port] && grant_entry[port] == EntryWidth'(e)) sent = 1'b1;
          end
          assert (sent);
        end
      end

      // each pool shows room exactly while it has a free entry, and user
      // writes leave one for every user read
      for (int pool = 0; pool < 4; pool++) begin
        automatic logic any_free = 1'b0;
        for (int e = 0; e < NumLocks; e++) begin
          if (pool_of(e) == pool && !held[e]) any_free = 1'b1;
        end
        assert (room[pool] == any_free);
      end
      assert (write_room == (write_entries < LockWriteCap));
      if (write_room) assert (room[ClientUser]);
      for (int port = 0; port < 2; port++) begin
        if (held[info_entry_i[port]]) assert (info_line[port] == line_q[info_entry_i[port]]);
      end

      // the table's answer
      if (insert_i) begin
        assert (insert_wait == wait_expected);
        if (joins) begin
          assert (insert_entry == last);
        end else begin
          assert (!held[insert_entry] && pool_of(insert_entry) == int'(client));
        end
      end

      cover (insert_i && joins && insert_wait);
      cover (insert_i && !joins && found && before_q[last]);
      cover (insert_i && client == ClientUser && insert_write_i && write_entries + 1 == LockWriteCap);
      cover (!room[ClientUser] && !room[ClientCmd]);
    end
  end

  // the table's own state, kept in step with the holders, so that the proof
  // by induction starts only from states the holders can reach
  always_comb begin
    if (rst_ni && !initial_q) begin
      for (int line = 0; line < NumLines; line++) begin
        if (last_valid_q[line]) begin
          assert (32'(last_q[line]) < NumLocks);
          assert (held[last_q[line]] && line_q[last_q[line]] == LineWidth'(line));
        end
      end
      for (int e = 0; e < NumLocks; e++) begin
        automatic logic has_next = 1'b0;
        automatic logic [EntryWidth-1:0] next = '0;
        for (int f = 0; f < NumLocks; f++) begin
          if (held[f] && before_q[f] && ahead_q[f] == EntryWidth'(e)) begin
            has_next = 1'b1;
            next = EntryWidth'(f);
          end
          // each entry has at most one successor
          if (e != f && before_q[e] && before_q[f]) assert (ahead_q[e] != ahead_q[f]);
        end
        if (held[e]) begin
          assert (last_valid_q[line_q[e]]);
          assert (u_lock.youngest_q[e] == (last_q[line_q[e]] == EntryWidth'(e)));
          assert (u_lock.successor_valid_q[e] == has_next);
          assert (has_next != (last_q[line_q[e]] == EntryWidth'(e)));
          if (has_next) assert (u_lock.successor_q[e] == next);
        end else begin
          assert (!u_lock.successor_valid_q[e] && !before_q[e] && !seen_q[e]);
          assert (holders_q[e] == '0 && leaving[e] == '0);
        end
        if (before_q[e]) begin
          assert (32'(ahead_q[e]) < NumLocks);
          assert (held[ahead_q[e]] && line_q[ahead_q[e]] == line_q[e]);
          assert (rank_q[e] == rank_q[ahead_q[e]] + EntryWidth'(1) && rank_q[e] != '0);
        end else begin
          assert (rank_q[e] == '0);
        end
        if (pool_of(e) == int'(ClientUser)) begin
          assert (32'(u_lock.readers_q[e]) == 32'(holders_q[e]));
          if (held[e]) begin
            assert (u_lock.shared_q[e] == shared_q[e] && u_lock.write_q[e] == write_q[e]);
            assert (shared_q[e] != write_q[e]);
          end
        end else begin
          assert (holders_q[e] <= 1 && !shared_q[e]);
        end
        if (shared_q[e]) assert (!write_q[e]);
      end
      assert (32'(u_lock.writes_q) == write_entries);
      assert (u_lock.write_room_q == (write_entries < LockWriteCap));
      assert (read_holders <= NumUserReads);
      for (int port = 0; port < NumRelease; port++) begin
        if (grant_valid_q[port]) begin
          assert (held[grant_entry_q[port]] && !u_lock.waiting_q[grant_entry_q[port]]);
        end
        if (u_lock.freed_q[port]) begin
          assert (32'(u_lock.freed_entry_q[port]) < NumLocks && !held[u_lock.freed_entry_q[port]]);
        end
      end
      for (int pool = 0; pool < 4; pool++) begin
        if (u_lock.pick_valid_q[pool]) begin
          assert (32'(u_lock.pick_q[pool]) < NumLocks && !held[u_lock.pick_q[pool]]);
          assert (pool_of(u_lock.pick_q[pool]) == pool);
        end else begin
          for (int e = 0; e < NumLocks; e++) begin
            if (pool_of(e) == pool && !held[e]) begin
              automatic logic listed = 1'b0;
              for (int port = 0; port < NumRelease; port++) begin
                if (u_lock.freed_q[port] && u_lock.freed_entry_q[port] == EntryWidth'(e)) begin
                  listed = 1'b1;
                end
              end
              assert (listed);
            end
          end
        end
      end
    end
  end

endmodule
