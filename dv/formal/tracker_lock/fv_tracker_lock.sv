module fv_tracker_lock
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    localparam int unsigned NumRelease = NumLockRelease,
    localparam int unsigned SetWidth = LockSetWidth,
    localparam int unsigned WayWidth = LockWayWidth,
    localparam int unsigned TagWidth = LockTagWidth,
    localparam int unsigned EntryWidth = LockIdxWidth,
    localparam int unsigned PortWidth = $clog2(LockLookups),
    localparam int unsigned ReaderWidth = $clog2(NumUserReads + 1)
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [ LockLookups-1:0][  SetWidth-1:0] lookup_set_i,
    input logic [ LockLookups-1:0][           1:0] lookup_class_i,
    input logic                                    stage_read_i,
    input logic [    SetWidth-1:0]                 stage_set_i,
    input logic [    TagWidth-1:0]                 stage_tag_i,
    input logic                                    insert_i,
    input logic [   PortWidth-1:0]                 insert_port_i,
    input logic [    TagWidth-1:0]                 insert_tag_i,
    input logic                                    insert_write_i,
    input logic [  NumRelease-1:0]                 release_valid_i,
    input logic [  NumRelease-1:0][  SetWidth-1:0] release_set_i,
    input logic [  NumRelease-1:0][  WayWidth-1:0] release_way_i,
    input logic [             1:0][EntryWidth-1:0] info_entry_i,
    input logic [LineIdxWidth-1:0]                 line_a_i,
    input logic [LineIdxWidth-1:0]                 line_b_i
);

  localparam int unsigned TagLimit = 4;

  logic [LockLookups-1:0] way_available;
  logic [LockLookups-1:0][WayWidth-1:0] way;
  logic [LockWays-1:0] wait_mask;
  logic [NumRelease-1:0] freed;
  logic [1:0][LineIdxWidth-1:0] info_line;

  ang_tracker_lock #(
      .NumRelease(NumRelease)
  ) u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_set_i   (lookup_set_i),
      .lookup_class_i (lookup_class_i),
      .way_available_o(way_available),
      .way_o          (way),
      .stage_read_i   (stage_read_i),
      .stage_set_i    (stage_set_i),
      .stage_tag_i    (stage_tag_i),
      .insert_i       (insert_i),
      .insert_port_i  (insert_port_i),
      .insert_tag_i   (insert_tag_i),
      .insert_write_i (insert_write_i),
      .wait_mask_o    (wait_mask),
      .release_valid_i(release_valid_i),
      .release_set_i  (release_set_i),
      .release_way_i  (release_way_i),
      .freed_o        (freed),
      .info_entry_i   (info_entry_i),
      .info_line_o    (info_line)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  logic [SetWidth-1:0] insert_set;
  logic [WayWidth-1:0] insert_way;
  logic [1:0] insert_class;
  logic [LockWays-1:0] insert_class_ways;
  logic joining;

  assign insert_set = lookup_set_i[insert_port_i];
  assign insert_way = way[insert_port_i];
  assign insert_class = lookup_class_i[insert_port_i];
  assign joining = u_lock.joins[insert_port_i];

  // ways of each class
  function automatic logic [LockWays-1:0] class_ways(input logic [1:0] client);
    logic [LockWays-1:0] ways;
    ways = '0;
    unique case (client)
      2'd0: ways = LockWays'((1 << LockUserWays) - 1);
      2'd1: ways[LockUserWays] = 1'b1;
      2'd2: ways[LockUserWays+1] = 1'b1;
      default: ways[LockUserWays+2] = 1'b1;
    endcase
    return ways;
  endfunction

  assign insert_class_ways = class_ways(insert_class);

  // read staged a cycle ahead
  logic staged_q;
  logic [SetWidth-1:0] staged_set_q;
  logic [TagWidth-1:0] staged_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= 1'b0;
      staged_set_q <= '0;
      staged_tag_q <= '0;
    end else begin
      staged_q <= stage_read_i;
      staged_set_q <= stage_set_i;
      staged_tag_q <= stage_tag_i;
    end
  end

  // releases per way, and user holders
  logic [LockSets-1:0][LockWays-1:0][2:0] leaving;
  logic [7:0] readers_total;

  always_comb begin
    leaving = '0;
    for (int port = 0; port < NumRelease; port++) begin
      if (release_valid_i[port]) leaving[release_set_i[port]][release_way_i[port]] += 3'd1;
    end
    readers_total = '0;
    for (int s = 0; s < LockSets; s++) begin
      for (int w = 0; w < LockUserWays; w++) readers_total += 8'(u_lock.readers_q[s][w]);
    end
  end

  // the user holding register holds the staged read in the next cycle, an
  // insertion has a way, and only holders leave, each once. Line tags are
  // only compared, so four of them show every case
  always_comb begin
    if (rst_ni) begin
      assume (stage_tag_i < TagLimit && insert_tag_i < TagLimit);
      if (insert_i) assume (32'(insert_port_i) < LockLookups);
      for (int port = 0; port < 2; port++) begin
        assume (32'(info_entry_i[port][WayWidth-1:0]) < LockWays);
      end
      if (staged_q) begin
        assume (lookup_set_i[0] == staged_set_q && lookup_class_i[0] == 2'd0);
        if (insert_i && insert_port_i == 1'b0)
          assume (insert_tag_i == staged_tag_q && !insert_write_i);
      end
      if (insert_i) assume (way_available[insert_port_i]);
      if (insert_i && joining) assume (readers_total < NumUserReads);
      if (insert_i && !joining) assume (readers_total < NumUserReads || insert_class != 2'd0);
      for (int port = 0; port < NumRelease; port++) begin
        if (release_valid_i[port]) begin
          assume (32'(release_way_i[port]) < LockWays);
          assume (u_lock.valid_q[release_set_i[port]][release_way_i[port]]);
        end
      end
      for (int s = 0; s < LockSets; s++) begin
        for (int w = 0; w < LockWays; w++) begin
          if (w < LockUserWays) begin
            assume (32'(leaving[s][w]) <= 32'(u_lock.readers_q[s][w]));
          end else begin
            assume (leaving[s][w] <= 3'd1);
          end
        end
      end
    end
  end

  // ways each holder still waits for, cleared as those ways are freed, as
  // the tracker clears them
  logic [LockSets-1:0][LockWays-1:0][LockWays-1:0] pending_d, pending_q;
  logic [LockSets-1:0][LockWays-1:0] freed_ways;

  always_comb begin
    freed_ways = '0;
    for (int port = 0; port < NumRelease; port++) begin
      if (freed[port]) freed_ways[release_set_i[port]][release_way_i[port]] = 1'b1;
    end
    for (int s = 0; s < LockSets; s++) begin
      for (int w = 0; w < LockWays; w++) begin
        pending_d[s][w] = freed_ways[s][w] ? '0 : pending_q[s][w] & ~freed_ways[s];
      end
    end
    if (insert_i && joining) begin
      pending_d[insert_set][insert_way] = pending_d[insert_set][insert_way] | wait_mask;
    end else if (insert_i) begin
      pending_d[insert_set][insert_way] = wait_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_q <= '0;
    else pending_q <= pending_d;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      // every class keeps to its own ways, and finds one whenever one is free
      if (insert_i) assert (insert_class_ways[insert_way]);
      for (int port = 0; port < LockLookups; port++) begin
        if (lookup_class_i[port] != 2'd0) begin
          assert (way_available[port] ==
                  ((class_ways(lookup_class_i[port]) & ~u_lock.valid_q[lookup_set_i[port]]) != '0));
        end else if ((class_ways(2'd0) & ~u_lock.valid_q[lookup_set_i[port]]) != '0) begin
          assert (way_available[port]);
        end
      end

      // a read joins only an open entry of its own line
      if (u_lock.candidate_valid_q) begin
        assert (staged_q && 32'(u_lock.candidate_way_q) < LockUserWays);
        if (u_lock.open_q[staged_set_q][u_lock.candidate_way_q]) begin
          assert (u_lock.tag_q[staged_set_q][u_lock.candidate_way_q] == staged_tag_q);
        end
      end
      if (insert_i && joining) begin
        assert (!insert_write_i && u_lock.open_q[insert_set][insert_way]);
        assert (u_lock.tag_q[insert_set][insert_way] == insert_tag_i);
      end

      assert (readers_total <= NumUserReads);

      for (int s = 0; s < LockSets; s++) begin
        for (int w = 0; w < LockWays; w++) begin
          // a write holds its entry alone
          if (w < LockUserWays) begin
            assert (u_lock.valid_q[s][w] == (u_lock.readers_q[s][w] != '0));
            if (u_lock.valid_q[s][w] && u_lock.write_q[s][w]) assert (u_lock.readers_q[s][w] == 1);
            if (u_lock.open_q[s][w]) assert (u_lock.valid_q[s][w] && !u_lock.write_q[s][w]);
          end

          // waits are for older holders of the same line
          for (int x = 0; x < LockWays; x++) begin
            if (pending_q[s][w][x]) begin
              assert (x != w && u_lock.valid_q[s][w] && u_lock.valid_q[s][x]);
              assert (u_lock.tag_q[s][w] == u_lock.tag_q[s][x]);
              assert (!pending_q[s][x][w]);
            end
          end

          // of two holders of one line where either writes, one waits for
          // the other
          for (int x = 0; x < LockWays; x++) begin
            if (x != w && u_lock.valid_q[s][w] && u_lock.valid_q[s][x]
                && u_lock.tag_q[s][w] == u_lock.tag_q[s][x]
                && (u_lock.write_q[s][w] || u_lock.write_q[s][x])) begin
              assert (pending_q[s][w][x] || pending_q[s][x][w]);
            end

            // a write closes the open entries of its line, so an open entry
            // waits for every write of its line
            if (w < LockUserWays && x != w && u_lock.open_q[s][w] && u_lock.valid_q[s][x]
                && u_lock.tag_q[s][w] == u_lock.tag_q[s][x] && u_lock.write_q[s][x]) begin
              assert (pending_q[s][w][x]);
            end
          end
        end
      end

      // a set and a tag name exactly one line, and an entry gives its line back
      if (lock_set(line_a_i) == lock_set(line_b_i)
          && line_a_i[LineIdxWidth-1:SetWidth] == line_b_i[LineIdxWidth-1:SetWidth]) begin
        assert (line_a_i == line_b_i);
      end
      for (int port = 0; port < 2; port++) begin
        assert (lock_set(info_line[port]) == info_entry_i[port][EntryWidth-1:WayWidth]);
        assert (info_line[port][LineIdxWidth-1:SetWidth]
                == u_lock.tag_q[info_entry_i[port][EntryWidth-1:WayWidth]]
                               [info_entry_i[port][WayWidth-1:0]]);
      end

      cover (insert_i && joining && wait_mask != '0);
      cover (insert_i && 32'(insert_port_i) >= 3 && wait_mask != '0);
      cover (insert_i && insert_write_i && $countones(wait_mask) == 2);
    end
  end

endmodule
