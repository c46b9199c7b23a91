module tb_tracker_lock;

  import ang_pkg::*;
  import ang_tracker_pkg::*;

  localparam int unsigned NumRelease = NumLockRelease;
  localparam int unsigned EntryWidth = LockIdxWidth;
  localparam int unsigned NumLines = 8;
  localparam int unsigned LineIdWidth = $clog2(NumLines);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;

  always #5 clk = ~clk;

  // a few lines far apart, so that every operation meets others of its line
  function automatic logic [LineIdxWidth-1:0] line_of(input int unsigned id);
    return LineIdxWidth'(id) * LineIdxWidth'(42'h0_0400_0001);
  endfunction

  logic [3:0] room;
  logic write_room, insert, insert_write, insert_wait;
  client_e insert_client;
  logic [LineIdWidth-1:0] insert_id;
  logic [EntryWidth-1:0] insert_entry;
  logic [NumRelease-1:0] release_valid, grant_valid;
  logic [NumRelease-1:0][EntryWidth-1:0] release_entry, grant_entry;
  logic [1:0][  EntryWidth-1:0] info_entry;
  logic [1:0][LineIdxWidth-1:0] info_line;

  ang_tracker_lock #(
      .NumRelease(NumRelease)
  ) u_lock (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .room_o         (room),
      .write_room_o   (write_room),
      .insert_i       (insert),
      .insert_client_i(insert_client),
      .insert_write_i (insert_write),
      .insert_line_i  (line_of(insert_id)),
      .insert_entry_o (insert_entry),
      .insert_wait_o  (insert_wait),
      .release_valid_i(release_valid),
      .release_entry_i(release_entry),
      .grant_valid_o  (grant_valid),
      .grant_entry_o  (grant_entry),
      .info_entry_i   (info_entry),
      .info_line_o    (info_line)
  );

  function automatic int unsigned pool_of(input int unsigned entry);
    if (entry >= FirstCmdLock) return int'(ClientCmd);
    if (entry >= FirstSweepLock) return int'(ClientSweep);
    if (entry >= FirstWalkLock) return int'(ClientWalk);
    return int'(ClientUser);
  endfunction

  // holders of each entry as the trackers see them, the entry each waits
  // for, and the youngest entry of each line
  int unsigned holders_q[NumLocks];
  logic [NumLocks-1:0] seen_q, shared_q, write_q, before_q;
  logic [LineIdWidth-1:0] line_q[NumLocks];
  logic [EntryWidth-1:0] ahead_q[NumLocks];
  logic [NumLines-1:0] last_valid_q;
  logic [EntryWidth-1:0] last_q[NumLines];
  logic [NumRelease-1:0] grant_valid_q;
  logic [NumRelease-1:0][EntryWidth-1:0] grant_entry_q;

  // random choices, drawn a cycle ahead. holders leave at a rate that
  // changes every 2000 cycles, so the pools run both nearly empty and full
  int unsigned cycles_q, rate_q, start_q, roll_q;
  logic [NumLocks-1:0][1:0] leave_roll_q;
  logic offer_q, write_roll_q;
  logic [LineIdWidth-1:0] id_q;
  logic [ EntryWidth-1:0] info_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= 0;
      rate_q <= 2;
      start_q <= 0;
      roll_q <= 0;
      leave_roll_q <= '0;
      offer_q <= 1'b0;
      write_roll_q <= 1'b0;
      id_q <= '0;
      info_pick <= '0;
    end else begin
      cycles_q <= cycles_q + 1;
      if (cycles_q % 2000 == 1999) rate_q <= (rate_q == 2) ? 64 : (rate_q == 64) ? 8 : 2;
      start_q <= $urandom_range(NumLocks - 1, 0);
      roll_q  <= $urandom_range(99, 0);
      for (int e = 0; e < NumLocks; e++) begin
        for (int h = 0; h < 2; h++) leave_roll_q[e][h] <= ($urandom_range(rate_q - 1, 0) == 0);
      end
      offer_q <= ($urandom_range(3, 0) != 0);
      write_roll_q <= ($urandom_range(2, 0) == 0);
      id_q <= LineIdWidth'($urandom_range(NumLines - 1, 0));
      info_pick <= EntryWidth'($urandom_range(NumLocks - 1, 0));
    end
  end

  int unsigned leaving[NumLocks], read_holders, write_entries;
  logic [NumLocks-1:0] held, freed, granted_now, granted_seen;

  always_comb begin
    automatic int unsigned port = 0;
    release_valid = '0;
    release_entry = '0;
    for (int e = 0; e < NumLocks; e++) leaving[e] = 0;
    for (int n = 0; n < NumLocks; n++) begin
      automatic int unsigned e = (start_q + n) % NumLocks;
      for (int h = 0; h < 2; h++) begin
        if (port < NumRelease && seen_q[e] && leaving[e] < holders_q[e] && leave_roll_q[e][h]) begin
          release_valid[port] = 1'b1;
          release_entry[port] = EntryWidth'(e);
          leaving[e]++;
          port++;
        end
      end
    end
  end

  always_comb begin
    read_holders  = 0;
    write_entries = 0;
    granted_seen  = '0;
    for (int port = 0; port < NumRelease; port++) begin
      if (grant_valid_q[port]) granted_seen[grant_entry_q[port]] = 1'b1;
    end
    for (int e = 0; e < NumLocks; e++) begin
      held[e]  = (holders_q[e] != 0);
      freed[e] = held[e] && (leaving[e] == holders_q[e]);
      if (held[e] && shared_q[e]) read_holders += holders_q[e];
      if (held[e] && write_q[e] && pool_of(e) == int'(ClientUser)) write_entries++;
    end
    for (int e = 0; e < NumLocks; e++) granted_now[e] = before_q[e] && freed[ahead_q[e]];
  end

  // operations offered at random, taken as the intake would take them
  logic found, joins, wait_expected;
  logic [EntryWidth-1:0] last;

  always_comb begin
    insert_client = (roll_q < 70) ? ClientUser : (roll_q < 80) ? ClientWalk
                  : (roll_q < 90) ? ClientCmd : ClientSweep;
    insert_write = (insert_client == ClientWalk) ? 1'b0
                 : (insert_client == ClientSweep) ? 1'b1 : write_roll_q;
    insert_id = id_q;
    insert = offer_q && room[insert_client]
             && !(insert_client == ClientUser && insert_write && !write_room)
             && !(insert_client == ClientUser && !insert_write && read_holders >= NumUserReads);
    last = last_q[insert_id];
    found = last_valid_q[insert_id] && !freed[last];
    joins = found && shared_q[last] && insert_client == ClientUser && !insert_write;
    wait_expected = joins ? (before_q[last] && !granted_now[last]) : found;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NumLocks; e++) begin
        holders_q[e] <= 0;
        line_q[e] <= '0;
        ahead_q[e] <= '0;
      end
      for (int line = 0; line < NumLines; line++) last_q[line] <= '0;
      seen_q <= '0;
      shared_q <= '0;
      write_q <= '0;
      before_q <= '0;
      last_valid_q <= '0;
      grant_valid_q <= '0;
      grant_entry_q <= '0;
    end else begin
      for (int e = 0; e < NumLocks; e++) begin
        holders_q[e] <= holders_q[e] - leaving[e];
        if (freed[e]) seen_q[e] <= 1'b0;
        else if (granted_seen[e]) seen_q[e] <= 1'b1;
        if (granted_now[e]) before_q[e] <= 1'b0;
      end
      for (int line = 0; line < NumLines; line++) begin
        if (freed[last_q[line]]) last_valid_q[line] <= 1'b0;
      end
      if (insert && joins) begin
        holders_q[last] <= holders_q[last] - leaving[last] + 1;
        if (!insert_wait || granted_seen[last]) seen_q[last] <= 1'b1;
      end else if (insert) begin
        holders_q[insert_entry] <= 1;
        seen_q[insert_entry] <= !insert_wait;
        shared_q[insert_entry] <= insert_client == ClientUser && !insert_write;
        write_q[insert_entry] <= insert_write;
        line_q[insert_entry] <= insert_id;
        before_q[insert_entry] <= found;
        ahead_q[insert_entry] <= last;
        last_valid_q[insert_id] <= 1'b1;
        last_q[insert_id] <= insert_entry;
      end
      grant_valid_q <= grant_valid;
      grant_entry_q <= grant_entry;
    end
  end

  // the properties of the proof, on the full table
  logic exclusive_ok, order_ok, lost_ok, leak_ok, room_ok, answer_ok;

  always_comb begin
    automatic int unsigned seen_of [NumLines] = '{default: 0};
    automatic int unsigned heads_of[NumLines] = '{default: 0};
    exclusive_ok = 1'b1;
    order_ok = 1'b1;
    lost_ok = 1'b1;
    leak_ok = 1'b1;
    for (int e = 0; e < NumLocks; e++) begin
      if (seen_q[e]) seen_of[line_q[e]]++;
      if (held[e] && !before_q[e]) heads_of[line_q[e]]++;
      if (holders_q[e] > 1 && !shared_q[e]) exclusive_ok = 1'b0;
      if (seen_q[e] && (before_q[e] || u_lock.waiting_q[e])) order_ok = 1'b0;
      if (before_q[e] && line_q[ahead_q[e]] != line_q[e]) order_ok = 1'b0;
      if (u_lock.waiting_q[e] != before_q[e]) lost_ok = 1'b0;
      if (granted_now[e]) begin
        automatic logic sent = 1'b0;
        for (int port = 0; port < NumRelease; port++) begin
          if (grant_valid[port] && grant_entry[port] == EntryWidth'(e)) sent = 1'b1;
        end
        if (!sent) lost_ok = 1'b0;
      end
      if (u_lock.valid_q[e] != held[e]) leak_ok = 1'b0;
      if (held[e] && u_lock.line_q[e] != line_of(line_q[e])) leak_ok = 1'b0;
    end
    for (int port = 0; port < NumRelease; port++) begin
      if (grant_valid[port] && !(granted_now[grant_entry[port]]
                                 && ahead_q[grant_entry[port]] == release_entry[port])) begin
        lost_ok = 1'b0;
      end
    end
    for (int line = 0; line < NumLines; line++) begin
      if (seen_of[line] > 1 || heads_of[line] > 1) exclusive_ok = 1'b0;
    end
  end

  always_comb begin
    room_ok = (write_room == (write_entries < LockWriteCap)) && (!write_room || room[ClientUser]);
    for (int pool = 0; pool < 4; pool++) begin
      automatic logic any_free = 1'b0;
      for (int e = 0; e < NumLocks; e++) begin
        if (pool_of(e) == pool && !held[e]) any_free = 1'b1;
      end
      if (room[pool] != any_free) room_ok = 1'b0;
    end
    answer_ok = (insert_wait == wait_expected)
              && (joins ? (insert_entry == last)
                        : (!held[insert_entry] && pool_of(insert_entry) == int'(insert_client)));
  end

  lock_exclusive_owner :
  assert property (@(posedge clk) disable iff (!rst_n) exclusive_ok);

  lock_grant_in_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  lock_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) lost_ok);

  lock_no_entry_leaks :
  assert property (@(posedge clk) disable iff (!rst_n) leak_ok);

  lock_room_exact :
  assert property (@(posedge clk) disable iff (!rst_n) room_ok);

  lock_insert_answer :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> answer_ok);

  // a held entry gives its line back
  assign info_entry[0] = info_pick;
  assign info_entry[1] = insert_entry;

  logic info_ok;

  assign info_ok = !held[info_pick] || (info_line[0] == line_of(line_q[info_pick]));

  lock_info_line :
  assert property (@(posedge clk) disable iff (!rst_n) info_ok);

  // stimulus strength
  int unsigned join_count, chain_count, cap_cycles;
  int unsigned full_cycles[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_count  <= 0;
      chain_count <= 0;
      cap_cycles  <= 0;
      for (int pool = 0; pool < 4; pool++) full_cycles[pool] <= 0;
    end else begin
      join_count  <= join_count + 32'(insert && joins);
      chain_count <= chain_count + 32'(insert && !joins && found && before_q[last]);
      cap_cycles  <= cap_cycles + 32'(!write_room);
      for (int pool = 0; pool < 4; pool++) begin
        full_cycles[pool] <= full_cycles[pool] + 32'(!room[pool]);
      end
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (join_count < 200 || chain_count < 200 || cap_cycles < 50 || full_cycles[1] < 50 || full_cycles[2] < 50 || full_cycles[3] < 50) begin
      $error(
          "stimulus too weak: %0d joins, %0d entries behind a waiting one, %0d cycles at the write cap, pools full %0d %0d %0d %0d cycles",
          join_count, chain_count, cap_cycles, full_cycles[0], full_cycles[1], full_cycles[2],
          full_cycles[3]);
    end else begin
      $display(
          "stimulus: %0d joins, %0d entries behind a waiting one, %0d cycles at the write cap, pools full %0d %0d %0d %0d cycles",
          join_count, chain_count, cap_cycles, full_cycles[0], full_cycles[1], full_cycles[2],
          full_cycles[3]);
      $display("TEST PASSED tracker_lock");
    end
    $finish;
  end

endmodule
