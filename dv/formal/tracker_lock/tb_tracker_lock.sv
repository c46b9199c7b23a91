module tb_tracker_lock;

  import ang_pkg::*;
  import ang_tracker_pkg::*;

  localparam int unsigned NumRelease = NumLockRelease;
  localparam int unsigned SetWidth = LockSetWidth;
  localparam int unsigned WayWidth = LockWayWidth;
  localparam int unsigned TagWidth = LockTagWidth;
  localparam int unsigned EntryWidth = LockIdxWidth;
  localparam int unsigned PortWidth = $clog2(LockLookups);
  localparam int unsigned MaxOps = NumUserReads + 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;

  always #5 clk = ~clk;

  typedef struct packed {
    logic valid;
    logic write;
    logic [1:0] client;
    logic [SetWidth-1:0] set;
    logic [TagWidth-1:0] tag;
  } op_t;

  logic [LockLookups-1:0][SetWidth-1:0] lookup_set;
  logic [LockLookups-1:0][1:0] lookup_class;
  logic [LockLookups-1:0] way_available;
  logic [LockLookups-1:0][WayWidth-1:0] way;
  logic stage_read;
  logic [SetWidth-1:0] stage_set;
  logic [TagWidth-1:0] stage_tag;
  logic insert, insert_write;
  logic [PortWidth-1:0] insert_port;
  logic [TagWidth-1:0] insert_tag;
  logic [LockWays-1:0] wait_mask;
  logic [NumRelease-1:0] release_valid, freed;
  logic [NumRelease-1:0][SetWidth-1:0] release_set;
  logic [NumRelease-1:0][WayWidth-1:0] release_way;
  logic [1:0][EntryWidth-1:0] info_entry;
  logic [1:0][LineIdxWidth-1:0] info_line;

  ang_tracker_lock #(
      .NumRelease(NumRelease)
  ) u_lock (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lookup_set_i   (lookup_set),
      .lookup_class_i (lookup_class),
      .way_available_o(way_available),
      .way_o          (way),
      .stage_read_i   (stage_read),
      .stage_set_i    (stage_set),
      .stage_tag_i    (stage_tag),
      .insert_i       (insert),
      .insert_port_i  (insert_port),
      .insert_tag_i   (insert_tag),
      .insert_write_i (insert_write),
      .wait_mask_o    (wait_mask),
      .release_valid_i(release_valid),
      .release_set_i  (release_set),
      .release_way_i  (release_way),
      .freed_o        (freed),
      .info_entry_i   (info_entry),
      .info_line_o    (info_line)
  );

  function automatic logic [LockWays-1:0] class_ways(input logic [1:0] client);
    logic [LockWays-1:0] ways;
    ways = '0;
    case (client)
      2'd0: ways = LockWays'((1 << LockUserWays) - 1);
      2'd1: ways[LockUserWays] = 1'b1;
      2'd2: ways[LockUserWays+1] = 1'b1;
      default: ways[LockUserWays+2] = 1'b1;
    endcase
    return ways;
  endfunction

  // operations in the lock, each with the ways it still waits for
  typedef struct packed {
    logic valid;
    logic write;
    logic [SetWidth-1:0] set;
    logic [WayWidth-1:0] way;
    logic [TagWidth-1:0] tag;
    logic [LockWays-1:0] waits;
  } holder_t;

  holder_t holders_q[MaxOps];
  int unsigned user_ops;

  // two sets and four lines carry most of the traffic, so lines collide
  function automatic op_t random_op(input logic [1:0] client, input logic any_class);
    op_t op;
    op.valid = ($urandom_range(3, 0) != 0);
    op.write = ($urandom_range(2, 0) == 0);
    op.client = any_class ? client : 2'd0;
    op.set = ($urandom_range(7, 0) == 0) ? SetWidth'($urandom) : SetWidth'($urandom_range(1, 0));
    op.tag = TagWidth'($urandom_range(3, 0));
    return op;
  endfunction

  // the user holding register and the operation offered after it, then the
  // other lookups: an internal register of any class, the sweep register and
  // the parked user operations
  op_t user_q, user_next_q;
  op_t other_q[LockLookups];
  logic user_take, user_first_q;
  logic [LockLookups-1:0] other_ready, other_take;
  int unsigned insert_roll_q, other_first_q;

  always_comb begin
    for (int port = 0; port < LockLookups; port++) begin
      lookup_set[port] = (port == 0) ? user_q.set : other_q[port].set;
      lookup_class[port] = (port == 0) ? 2'd0 : other_q[port].client;
    end
  end

  always_comb begin
    user_take = user_q.valid && way_available[0] && (insert_roll_q % 4 != 0)
                && (user_ops < NumUserReads);
    other_ready = '0;
    other_take = '0;
    for (int port = 1; port < LockLookups; port++) begin
      other_ready[port] = other_q[port].valid && way_available[port]
                          && ((insert_roll_q >> port) % 3 != 0)
                          && (other_q[port].client != 2'd0 || user_ops < NumUserReads);
    end
    for (int n = 0; n < LockLookups; n++) begin
      int port;
      port = 1 + (other_first_q + n) % (LockLookups - 1);
      if (other_take == '0 && other_ready[port]) other_take[port] = 1'b1;
    end
    if (other_take != '0 && user_take) begin
      if (user_first_q) other_take = '0;
      else user_take = 1'b0;
    end
    insert = user_take || other_take != '0;
    insert_port = '0;
    insert_tag = user_q.tag;
    insert_write = user_q.write;
    for (int port = 1; port < LockLookups; port++) begin
      if (other_take[port]) begin
        insert_port = PortWidth'(port);
        insert_tag = other_q[port].tag;
        insert_write = other_q[port].write;
      end
    end
  end

  op_t staged;
  always_comb begin
    staged = (user_take || !user_q.valid) ? user_next_q : user_q;
    stage_read = staged.valid && !staged.write;
    stage_set = staged.set;
    stage_tag = staged.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      user_q <= '0;
      user_next_q <= '0;
      for (int port = 0; port < LockLookups; port++) other_q[port] <= '0;
      user_first_q <= 1'b0;
      insert_roll_q <= 0;
      other_first_q <= 0;
    end else begin
      if (user_take || !user_q.valid) begin
        user_q <= user_next_q;
        user_next_q <= random_op(2'd0, 1'b1);
      end
      for (int port = 1; port < LockLookups; port++) begin
        if (other_take[port] || !other_q[port].valid) begin
          other_q[port] <= random_op((port == 2) ? 2'd3 : 2'($urandom_range(3, 0)), port < 3);
        end
      end
      user_first_q  <= $urandom_range(1, 0);
      insert_roll_q <= $urandom;
      other_first_q <= $urandom;
    end
  end

  // holders that no longer wait leave at random, one write or several reads
  // of an entry at a time
  always_comb begin
    logic [LockSets-1:0][LockWays-1:0] taken_write;
    int unsigned port;
    release_valid = '0;
    release_set = '0;
    release_way = '0;
    taken_write = '0;
    port = 0;
    for (int i = 0; i < MaxOps; i++) begin
      if (port < NumRelease && holders_q[i].valid && holders_q[i].waits == '0
          && ((insert_roll_q >> (i % 24)) & 32'd7) == 0
          && !taken_write[holders_q[i].set][holders_q[i].way]) begin
        release_valid[port] = 1'b1;
        release_set[port]   = holders_q[i].set;
        release_way[port]   = holders_q[i].way;
        if (holders_q[i].write) taken_write[holders_q[i].set][holders_q[i].way] = 1'b1;
        port++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < MaxOps; i++) holders_q[i] <= '0;
    end else begin
      automatic holder_t next[MaxOps] = holders_q;
      automatic int unsigned port = 0;
      for (int i = 0; i < MaxOps; i++) begin
        if (port < NumRelease && release_valid[port] && next[i].valid && next[i].waits == '0
            && next[i].set == release_set[port] && next[i].way == release_way[port]) begin
          next[i].valid = 1'b0;
          port++;
        end
      end
      for (int p = 0; p < NumRelease; p++) begin
        if (freed[p]) begin
          for (int i = 0; i < MaxOps; i++) begin
            if (next[i].valid && next[i].set == release_set[p])
              next[i].waits[release_way[p]] = 1'b0;
          end
        end
      end
      if (insert) begin
        for (int i = 0; i < MaxOps; i++) begin
          if (!next[i].valid) begin
            next[i] = '{
                valid: 1'b1,
                write: insert_write,
                set: lookup_set[insert_port],
                way: way[insert_port],
                tag: insert_tag,
                waits: wait_mask
            };
            break;
          end
        end
      end
      holders_q <= next;
    end
  end

  // two owners of one line, where either writes
  logic conflict;
  int unsigned joins, write_waits, busy_cycles;

  always_comb begin
    conflict = 1'b0;
    user_ops = 0;
    for (int i = 0; i < MaxOps; i++) begin
      if (holders_q[i].valid && holders_q[i].way < LockUserWays) user_ops++;
      for (int j = 0; j < MaxOps; j++) begin
        if (i != j && holders_q[i].valid && holders_q[j].valid
            && holders_q[i].waits == '0 && holders_q[j].waits == '0
            && holders_q[i].set == holders_q[j].set && holders_q[i].tag == holders_q[j].tag
            && (holders_q[i].write || holders_q[j].write)) begin
          conflict = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joins <= 0;
      write_waits <= 0;
      busy_cycles <= 0;
    end else begin
      joins <= joins + (insert && u_lock.joins[insert_port]);
      write_waits <= write_waits + (insert && insert_write && wait_mask != '0);
      busy_cycles <= busy_cycles + (user_q.valid && !way_available[0]);
    end
  end

  lock_exclusive_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !conflict);

  // a held entry gives its line back from its set and tag
  holder_t info_holder;

  always_comb begin
    info_holder = holders_q[insert_roll_q % MaxOps];
    info_entry[0] = {info_holder.set, info_holder.way};
    info_entry[1] = EntryWidth'(insert_roll_q >> 8);
  end

  lock_info_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    info_holder.valid |-> lock_set(info_line[0]) == info_holder.set
      && info_line[0][LineIdxWidth-1:SetWidth] == info_holder.tag);

  // ways free for each lookup, and the ways of the inserting class
  logic [LockWays-1:0] user_free, internal_free, insert_ways;
  logic [SetWidth-1:0] insert_set;
  logic [WayWidth-1:0] insert_way;

  assign user_free = class_ways(2'd0) & ~u_lock.valid_q[lookup_set[0]];
  assign internal_free = class_ways(lookup_class[1]) & ~u_lock.valid_q[lookup_set[1]];
  assign insert_ways = class_ways(lookup_class[insert_port]);
  assign insert_set = lookup_set[insert_port];
  assign insert_way = way[insert_port];

  lock_class_ways :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> insert_ways[insert_way]);

  lock_join_open_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    insert && u_lock.joins[insert_port] |-> !insert_write && u_lock.open_q[insert_set][insert_way]
      && u_lock.tag_q[insert_set][insert_way] == insert_tag);

  lock_reserved_way_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_class[1] != 2'd0 |-> way_available[1] == (internal_free != '0));

  lock_user_way_found :
  assert property (@(posedge clk) disable iff (!rst_n) user_free != '0 |-> way_available[0]);

  // a release of the last holder frees its way, unless the way is taken
  // again in the same cycle
  for (genvar p = 0; p < NumRelease; p++) begin : gen_release
    property way_freed;
      logic [SetWidth-1:0] freed_set;
      logic [WayWidth-1:0] freed_way;
      logic reused;
      (freed[p], freed_set = release_set[p], freed_way = release_way[p],
       reused = insert && insert_set == release_set[p] && insert_way == release_way[p])
      |=> !u_lock.valid_q[freed_set][freed_way] || reused;
    endproperty

    lock_release_frees :
    assert property (@(posedge clk) disable iff (!rst_n) way_freed);
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (joins < 200 || write_waits < 200 || busy_cycles < 50) begin
      $error("stimulus too weak: %0d joins, %0d writes that waited, %0d cycles without a user way",
             joins, write_waits, busy_cycles);
    end else begin
      $display("TEST PASSED tracker_lock");
    end
    $finish;
  end

endmodule
