`include "ang_assert.svh"

module ang_tracker_lock
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter  int unsigned NumRelease  = 3,
    localparam int unsigned NumLookups  = LockLookups,
    localparam int unsigned PortWidth   = $clog2(NumLookups),
    localparam int unsigned SetWidth    = LockSetWidth,
    localparam int unsigned WayWidth    = LockWayWidth,
    localparam int unsigned EntryWidth  = LockIdxWidth,
    localparam int unsigned TagWidth    = LockTagWidth,
    localparam int unsigned ReaderWidth = $clog2(NumUserReads + 1),
    localparam int unsigned HitWidth    = $clog2(NumRelease + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // way choice for the operations in the holding registers. only the
    // first, the user register, joins a shared read entry
    input  logic [NumLookups-1:0][SetWidth-1:0] lookup_set_i,
    input  logic [NumLookups-1:0][         1:0] lookup_class_i,
    output logic [NumLookups-1:0]               way_available_o,
    output logic [NumLookups-1:0][WayWidth-1:0] way_o,

    // the operation that the user holding register holds in the next cycle
    input logic                stage_read_i,
    input logic [SetWidth-1:0] stage_set_i,
    input logic [TagWidth-1:0] stage_tag_i,

    // insertion of one of them
    input  logic                 insert_i,
    input  logic [PortWidth-1:0] insert_port_i,
    input  logic [ TagWidth-1:0] insert_tag_i,
    input  logic                 insert_write_i,
    output logic [ LockWays-1:0] wait_mask_o,

    input  logic [NumRelease-1:0]               release_valid_i,
    input  logic [NumRelease-1:0][SetWidth-1:0] release_set_i,
    input  logic [NumRelease-1:0][WayWidth-1:0] release_way_i,
    // releases that leave their entry free
    output logic [NumRelease-1:0]               freed_o,

    // lines held by entries
    input  logic [1:0][  EntryWidth-1:0] info_entry_i,
    output logic [1:0][LineIdxWidth-1:0] info_line_o
);

  localparam int unsigned WalkWay = LockUserWays;
  localparam int unsigned SweepWay = LockUserWays + 1;
  localparam int unsigned CmdWay = LockUserWays + 2;
  localparam int unsigned UserPort = 0;

  logic [LockSets-1:0][LockWays-1:0] valid_d, valid_q;
  logic [LockSets-1:0][LockWays-1:0] write_q;
  // packed, so the tags stay flops rather than a memory
  logic [LockSets-1:0][LockWays-1:0][TagWidth-1:0] tag_q;

  // user reads of one line share one entry, counted here. an entry is open to
  // more readers until a write of its line arrives, so the write waits only
  // for the readers ahead of it
  logic [LockSets-1:0][LockUserWays-1:0][ReaderWidth-1:0] readers_d, readers_q;
  logic [LockSets-1:0][LockUserWays-1:0] open_d, open_q;
  logic [LockSets-1:0][LockWays-1:0] leaving;

  logic [NumLookups-1:0] joins;
  logic [LockWays-1:0] releasing_ways, insert_match;
  logic [LockUserWays-1:0] stage_ways;
  logic candidate_valid_d, candidate_valid_q;
  logic [WayWidth-1:0] candidate_way_d, candidate_way_q;
  logic [SetWidth-1:0] insert_set;
  logic [WayWidth-1:0] insert_way;
  logic [1:0] insert_class;
  logic insert_joins, insert_available;

  // ways each class may take
  for (genvar port = 0; port < NumLookups; port++) begin : gen_lookup
    logic [LockWays-1:0] class_ways, free_ways;

    always_comb begin
      class_ways = '0;
      unique case (lookup_class_i[port])
        2'd0: class_ways = LockWays'((1 << LockUserWays) - 1);
        2'd1: class_ways[WalkWay] = 1'b1;
        2'd2: class_ways[SweepWay] = 1'b1;
        default: class_ways[CmdWay] = 1'b1;
      endcase
    end

    // a user read joins the entry found for it a cycle ahead, if still open
    if (port == UserPort) begin : gen_join
      assign joins[port] = candidate_valid_q && open_q[lookup_set_i[port]][candidate_way_q]
                           && (lookup_class_i[port] == 2'd0);
    end else begin : gen_no_join
      assign joins[port] = 1'b0;
    end

    assign free_ways = class_ways & ~valid_q[lookup_set_i[port]];
    assign way_available_o[port] = (free_ways != '0) || joins[port];

    always_comb begin
      way_o[port] = '0;
      for (int w = LockWays - 1; w >= 0; w--) begin
        if (free_ways[w]) way_o[port] = WayWidth'(w);
      end
      if (joins[port]) way_o[port] = candidate_way_q;
    end
  end

  // the open entry of the next read's line is found a cycle ahead, which keeps
  // the tag compare out of the lookup. an entry that opens in this cycle is
  // taken over directly
  always_comb begin
    for (int unsigned w = 0; w < LockUserWays; w++) begin
      stage_ways[w] = open_q[stage_set_i][w] && (tag_q[stage_set_i][w] == stage_tag_i);
    end
    candidate_valid_d = stage_read_i && (stage_ways != '0);
    candidate_way_d   = '0;
    for (int w = LockUserWays - 1; w >= 0; w--) begin
      if (stage_ways[w]) candidate_way_d = WayWidth'(w);
    end
    if (insert_i && !insert_write_i && (insert_class == 2'd0)
        && insert_set == stage_set_i && insert_tag_i == stage_tag_i) begin
      candidate_valid_d = stage_read_i;
      candidate_way_d   = insert_way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
      candidate_way_q   <= '0;
    end else begin
      candidate_valid_q <= candidate_valid_d;
      candidate_way_q   <= candidate_way_d;
    end
  end

  // the inserting port's lookup, selected over the ports that exist
  always_comb begin
    insert_set = '0;
    insert_way = '0;
    insert_class = '0;
    insert_joins = 1'b0;
    insert_available = 1'b0;
    for (int unsigned port = 0; port < NumLookups; port++) begin
      if (insert_port_i == PortWidth'(port)) begin
        insert_set = lookup_set_i[port];
        insert_way = way_o[port];
        insert_class = lookup_class_i[port];
        insert_joins = joins[port];
        insert_available = way_available_o[port];
      end
    end
  end

  // readers that leave in this cycle, and whether their entry empties. the
  // ways of the other classes hold one operation each
  always_comb begin
    leaving = '1;
    for (int unsigned s = 0; s < LockSets; s++) begin
      for (int unsigned w = 0; w < LockUserWays; w++) begin
        logic [HitWidth-1:0] hits;
        hits = '0;
        for (int unsigned port = 0; port < NumRelease; port++) begin
          if (release_valid_i[port] && release_set_i[port] == SetWidth'(s)
              && release_way_i[port] == WayWidth'(w)) begin
            hits = hits + HitWidth'(1);
          end
        end
        leaving[s][w]   = (readers_q[s][w] == ReaderWidth'(hits));
        readers_d[s][w] = readers_q[s][w] - ReaderWidth'(hits);
      end
    end
    if (insert_i && 32'(insert_way) < LockUserWays) begin
      if (insert_joins) begin
        readers_d[insert_set][insert_way] = readers_d[insert_set][insert_way] + ReaderWidth'(1);
      end else begin
        readers_d[insert_set][insert_way] = ReaderWidth'(1);
      end
    end
  end

  for (genvar port = 0; port < NumRelease; port++) begin : gen_freed
    assign freed_o[port] = release_valid_i[port] && leaving[release_set_i[port]][release_way_i[port]];
  end

  // ways of the lookup set leaving this cycle
  always_comb begin
    releasing_ways = '0;
    for (int unsigned port = 0; port < NumRelease; port++) begin
      if (freed_o[port] && release_set_i[port] == insert_set) begin
        releasing_ways[release_way_i[port]] = 1'b1;
      end
    end
  end

  // older holders of the same line that the new operation waits for
  always_comb begin
    for (int unsigned w = 0; w < LockWays; w++) begin
      insert_match[w] = valid_q[insert_set][w] && (tag_q[insert_set][w] == insert_tag_i);
      wait_mask_o[w] = insert_match[w] && !releasing_ways[w]
                       && (insert_write_i || write_q[insert_set][w]);
    end
  end

  always_comb begin
    valid_d = valid_q;
    for (int unsigned port = 0; port < NumRelease; port++) begin
      if (freed_o[port]) valid_d[release_set_i[port]][release_way_i[port]] = 1'b0;
    end
    if (insert_i) valid_d[insert_set][insert_way] = 1'b1;
  end

  // a write closes the open entry of its line
  always_comb begin
    for (int unsigned s = 0; s < LockSets; s++) begin
      open_d[s] = open_q[s] & ~leaving[s][LockUserWays-1:0];
    end
    if (insert_i && insert_write_i) begin
      for (int unsigned w = 0; w < LockUserWays; w++) begin
        if (insert_match[w]) open_d[insert_set][w] = 1'b0;
      end
    end
    if (insert_i && !insert_joins && 32'(insert_way) < LockUserWays) begin
      open_d[insert_set][insert_way] = !insert_write_i && (insert_class == 2'd0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      write_q <= '0;
      readers_q <= '0;
      open_q <= '0;
    end else begin
      valid_q <= valid_d;
      readers_q <= readers_d;
      open_q <= open_d;
      if (insert_i) write_q[insert_set][insert_way] <= insert_write_i;
    end
  end

  // tags are flops, one register per way, compared eight at a time
  always_ff @(posedge clk_i) begin
    if (insert_i) tag_q[insert_set][insert_way] <= insert_tag_i;
  end

  for (genvar port = 0; port < 2; port++) begin : gen_info
    logic [SetWidth-1:0] set;
    logic [WayWidth-1:0] way;
    assign set = info_entry_i[port][EntryWidth-1:WayWidth];
    assign way = info_entry_i[port][WayWidth-1:0];
    assign info_line_o[port] = {tag_q[set][way], set ^ lock_fold(tag_q[set][way])};
  end

  for (genvar port = 0; port < NumRelease; port++) begin : gen_release_check
    `ANG_ASSERT(lock_release_held,
                release_valid_i[port] |-> valid_q[release_set_i[port]][release_way_i[port]])
    for (genvar other = port + 1; other < NumRelease; other++) begin : gen_pair
      // two readers of a shared entry may leave together
      `ANG_ASSERT(lock_release_distinct,
                  release_valid_i[port] && release_valid_i[other]
                  && {release_set_i[port], release_way_i[port]}
                     == {release_set_i[other], release_way_i[other]}
                  |-> !write_q[release_set_i[port]][release_way_i[port]])
    end
  end
  for (genvar s = 0; s < LockSets; s++) begin : gen_entry_check
    for (genvar w = 0; w < LockUserWays; w++) begin : gen_way
      `ANG_ASSERT(lock_readers_match_valid, valid_q[s][w] == (readers_q[s][w] != '0))
      `ANG_ASSERT(lock_readers_in_range, readers_d[s][w] <= ReaderWidth'(NumUserReads))
      `ANG_ASSERT(lock_open_is_read, open_q[s][w] |-> valid_q[s][w] && !write_q[s][w])
      `ANG_ASSERT(lock_writes_alone, valid_q[s][w] && write_q[s][w] |-> readers_q[s][w] == 1)
    end
  end
  `ANG_ASSERT(lock_insert_port_exists, insert_i |-> 32'(insert_port_i) < NumLookups)
  `ANG_ASSERT(lock_insert_has_way, insert_i |-> insert_available)
  `ANG_ASSERT(lock_join_is_read, insert_i && insert_joins |-> !insert_write_i)
  `ANG_ASSERT(lock_join_same_line,
              insert_i && insert_joins |-> tag_q[insert_set][insert_way] == insert_tag_i)
  `ANG_ASSERT_KNOWN(lock_insert_known, insert_i)
  `ANG_ASSERT_INIT(lock_class_ways_fit, LockUserWays + 3 == LockWays)

endmodule
