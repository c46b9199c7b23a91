`include "ang_assert.svh"

module ang_tracker_lock
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter  int unsigned NumRelease = 3,
    localparam int unsigned SetWidth   = LockSetWidth,
    localparam int unsigned WayWidth   = LockWayWidth,
    localparam int unsigned EntryWidth = LockIdxWidth,
    localparam int unsigned TagWidth   = LockTagWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // way choice for the operations in the two holding registers
    input  logic [1:0][SetWidth-1:0] lookup_set_i,
    input  logic [1:0][         1:0] lookup_class_i,
    output logic [1:0]               way_available_o,
    output logic [1:0][WayWidth-1:0] way_o,

    // insertion of one of them
    input  logic                insert_i,
    input  logic                insert_port_i,
    input  logic [TagWidth-1:0] insert_tag_i,
    input  logic                insert_write_i,
    output logic [LockWays-1:0] wait_mask_o,

    input logic [NumRelease-1:0]               release_valid_i,
    input logic [NumRelease-1:0][SetWidth-1:0] release_set_i,
    input logic [NumRelease-1:0][WayWidth-1:0] release_way_i,

    // lines held by entries
    input  logic [1:0][  EntryWidth-1:0] info_entry_i,
    output logic [1:0][LineIdxWidth-1:0] info_line_o
);

  localparam int unsigned WalkWay = LockUserWays;
  localparam int unsigned SweepWay = LockUserWays + 1;
  localparam int unsigned CmdWay = LockUserWays + 2;

  logic [LockSets-1:0][LockWays-1:0] valid_d, valid_q;
  logic [LockSets-1:0][LockWays-1:0] write_q;
  // packed, so the tags stay flops rather than a memory
  logic [LockSets-1:0][LockWays-1:0][TagWidth-1:0] tag_q;

  logic [LockWays-1:0] releasing_ways;
  logic [SetWidth-1:0] insert_set;
  logic [WayWidth-1:0] insert_way;

  // ways each class may take
  for (genvar port = 0; port < 2; port++) begin : gen_lookup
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

    assign free_ways = class_ways & ~valid_q[lookup_set_i[port]];
    assign way_available_o[port] = (free_ways != '0);

    always_comb begin
      way_o[port] = '0;
      for (int w = LockWays - 1; w >= 0; w--) begin
        if (free_ways[w]) way_o[port] = WayWidth'(w);
      end
    end
  end

  assign insert_set = lookup_set_i[insert_port_i];
  assign insert_way = way_o[insert_port_i];

  // ways of the lookup set leaving this cycle
  always_comb begin
    releasing_ways = '0;
    for (int unsigned port = 0; port < NumRelease; port++) begin
      if (release_valid_i[port] && release_set_i[port] == insert_set) begin
        releasing_ways[release_way_i[port]] = 1'b1;
      end
    end
  end

  // older holders of the same line that the new operation waits for
  always_comb begin
    for (int unsigned w = 0; w < LockWays; w++) begin
      wait_mask_o[w] = valid_q[insert_set][w] && !releasing_ways[w]
                       && (tag_q[insert_set][w] == insert_tag_i)
                       && (insert_write_i || write_q[insert_set][w]);
    end
  end

  always_comb begin
    valid_d = valid_q;
    for (int unsigned port = 0; port < NumRelease; port++) begin
      if (release_valid_i[port]) valid_d[release_set_i[port]][release_way_i[port]] = 1'b0;
    end
    if (insert_i) valid_d[insert_set][insert_way] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      write_q <= '0;
    end else begin
      valid_q <= valid_d;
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
    assign info_line_o[port] = {tag_q[set][way], set};
  end

  for (genvar port = 0; port < NumRelease; port++) begin : gen_release_check
    `ANG_ASSERT(lock_release_held,
                release_valid_i[port] |-> valid_q[release_set_i[port]][release_way_i[port]])
    for (genvar other = port + 1; other < NumRelease; other++) begin : gen_pair
      `ANG_ASSERT(lock_release_distinct,
                  release_valid_i[port] && release_valid_i[other]
                  |-> {release_set_i[port], release_way_i[port]}
                      != {release_set_i[other], release_way_i[other]})
    end
  end
  `ANG_ASSERT(lock_insert_has_way, insert_i |-> way_available_o[insert_port_i])
  `ANG_ASSERT_KNOWN(lock_insert_known, insert_i)
  `ANG_ASSERT_INIT(lock_class_ways_fit, LockUserWays + 3 == LockWays)

endmodule
