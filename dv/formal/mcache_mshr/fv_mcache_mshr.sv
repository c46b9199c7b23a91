module fv_mcache_mshr
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
    localparam int unsigned TagWidth = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        fill_alloc_i,
    input meta_id_t                    fill_alloc_line_i,
    input logic                        walk_alloc_i,
    input logic     [WalkIdxWidth-1:0] walk_alloc_walk_i,
    input logic     [   WalkLines-1:0] walk_alloc_need_i,
    input logic     [   WalkLines-1:0] walk_alloc_zero_i,
    input meta_id_t [   WalkLines-1:0] walk_alloc_line_i,
    input logic     [    NumMshrs-1:0] blocked_i,
    input meta_id_t                    find_line_i,
    input logic                        issue_ready_i,
    input logic                        fill_valid_i,
    input logic     [MshrIdxWidth-1:0] fill_idx_i,
    input logic     [    TagWidth-1:0] fill_tag_i,
    input logic                        fill_err_i,
    input logic                        free_walk_i,
    input logic     [WalkIdxWidth-1:0] free_walk_idx_i,
    input logic                        free_one_i,
    input logic     [MshrIdxWidth-1:0] free_one_idx_i,
    input logic                        read_i,
    input logic     [MshrIdxWidth-1:0] read_idx_i
);

  logic fill_alloc_ready, walk_alloc_ready;
  logic [MshrIdxWidth-1:0] fill_alloc_idx;
  logic [WalkLines-1:0][MshrIdxWidth-1:0] walk_alloc_idx;
  logic [MshrIdxWidth:0] free_count;
  logic [NumFindPorts-1:0] find_hit;
  logic [NumFindPorts-1:0][MshrIdxWidth-1:0] find_idx;
  logic issue_valid;
  meta_id_t issue_line;
  logic [MshrIdxWidth-1:0] issue_idx;
  logic [NumMshrs-1:0] valid, done, failed, walk_owned;
  logic [NumMshrs-1:0][WalkIdxWidth-1:0] walk;
  meta_id_t [NumMshrs-1:0] line;
  logic [DataWidth-1:0] read_data;
  logic retry_pass;

  // only the low bits of a line are followed, so that the rest of the store
  // drops out of the model
  ang_mcache_mshr u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fill_alloc_i      (fill_alloc_i),
      .fill_alloc_line_i (fill_alloc_line_i),
      .fill_alloc_ready_o(fill_alloc_ready),
      .fill_alloc_idx_o  (fill_alloc_idx),
      .walk_alloc_i      (walk_alloc_i),
      .walk_alloc_walk_i (walk_alloc_walk_i),
      .walk_alloc_need_i (walk_alloc_need_i),
      .walk_alloc_zero_i (walk_alloc_zero_i),
      .walk_alloc_line_i (walk_alloc_line_i),
      .walk_alloc_ready_o(walk_alloc_ready),
      .walk_alloc_idx_o  (walk_alloc_idx),
      .free_count_o      (free_count),
      .blocked_i         (blocked_i),
      .find_line_i       ({NumFindPorts{find_line_i}}),
      .find_hit_o        (find_hit),
      .find_idx_o        (find_idx),
      .issue_valid_o     (issue_valid),
      .issue_ready_i     (issue_ready_i),
      .issue_line_o      (issue_line),
      .issue_idx_o       (issue_idx),
      .fill_valid_i      (fill_valid_i),
      .fill_idx_i        (fill_idx_i),
      .fill_data_i       (DataWidth'(fill_tag_i)),
      .fill_err_i        (fill_err_i),
      .valid_o           (valid),
      .done_o            (done),
      .failed_o          (failed),
      .walk_owned_o      (walk_owned),
      .walk_o            (walk),
      .line_o            (line),
      .free_walk_i       (free_walk_i),
      .free_walk_idx_i   (free_walk_idx_i),
      .free_one_i        (free_one_i),
      .free_one_idx_i    (free_one_idx_i),
      .read_i            (read_i),
      .read_idx_i        (read_idx_i),
      .read_data_o       (read_data),
      .retry_pass_o      (retry_pass)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // what the user has been told, entry by entry
  logic [NumMshrs-1:0] held_q, owned_q, zero_q, wanted_q, sent_q, erred_q, fetched_q;
  logic [NumMshrs-1:0][WalkIdxWidth-1:0] owner_q;
  meta_id_t [NumMshrs-1:0] line_q;
  logic [NumMshrs-1:0][TagWidth-1:0] tag_q;

  logic fill_take, walk_take, issue_take;
  logic [NumMshrs-1:0] walk_gets, frees;
  logic [LevelWidth+1:0] need_count;

  assign fill_take  = fill_alloc_i && fill_alloc_ready;
  assign walk_take  = walk_alloc_i && walk_alloc_ready;
  assign issue_take = issue_valid && issue_ready_i;

  always_comb begin
    walk_gets  = '0;
    need_count = '0;
    for (int l = 0; l < WalkLines; l++) begin
      if (walk_take && walk_alloc_need_i[l]) walk_gets[walk_alloc_idx[l]] = 1'b1;
      need_count += (LevelWidth + 2)'(walk_alloc_need_i[l]);
    end
    for (int i = 0; i < NumMshrs; i++) begin
      frees[i] = (free_one_i && free_one_idx_i == MshrIdxWidth'(i))
          || (free_walk_i && held_q[i] && owned_q[i] && owner_q[i] == free_walk_idx_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      owned_q <= '0;
      zero_q <= '0;
      wanted_q <= '0;
      sent_q <= '0;
      erred_q <= '0;
      fetched_q <= '0;
    end else begin
      for (int i = 0; i < NumMshrs; i++) begin
        if (issue_take && issue_idx == MshrIdxWidth'(i)) begin
          wanted_q[i] <= 1'b0;
          sent_q[i]   <= 1'b1;
        end
        if (fill_valid_i && fill_idx_i == MshrIdxWidth'(i)) begin
          sent_q[i] <= 1'b0;
          if (fill_err_i) erred_q[i] <= 1'b1;
          fetched_q[i] <= !fill_err_i;
          wanted_q[i]  <= fill_err_i && !erred_q[i];
        end
        if (fill_take && fill_alloc_idx == MshrIdxWidth'(i)) begin
          held_q[i] <= 1'b1;
          owned_q[i] <= 1'b0;
          zero_q[i] <= 1'b0;
          wanted_q[i] <= 1'b1;
          erred_q[i] <= 1'b0;
          fetched_q[i] <= 1'b0;
        end
        for (int l = 0; l < WalkLines; l++) begin
          if (walk_take && walk_alloc_need_i[l] && walk_alloc_idx[l] == MshrIdxWidth'(i)) begin
            held_q[i] <= 1'b1;
            owned_q[i] <= 1'b1;
            zero_q[i] <= walk_alloc_zero_i[l];
            wanted_q[i] <= !walk_alloc_zero_i[l];
            erred_q[i] <= 1'b0;
            fetched_q[i] <= 1'b0;
          end
        end
        if (frees[i]) held_q[i] <= 1'b0;
      end
    end
  end

  // lines, owners and fetched data of the entries
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumMshrs; i++) begin
      if (fill_valid_i && !fill_err_i && fill_idx_i == MshrIdxWidth'(i)) tag_q[i] <= fill_tag_i;
      if (fill_take && fill_alloc_idx == MshrIdxWidth'(i)) line_q[i] <= fill_alloc_line_i;
      for (int l = 0; l < WalkLines; l++) begin
        if (walk_take && walk_alloc_need_i[l] && walk_alloc_idx[l] == MshrIdxWidth'(i)) begin
          owner_q[i] <= walk_alloc_walk_i;
          line_q[i]  <= walk_alloc_line_i[l];
        end
      end
    end
  end

  // the users' contract: a fill only of a line that no entry holds, a walk
  // that fits into the free entries with lines of its own, and a walk slot
  // that is admitted again only after its entries were released
  logic fill_line_held;
  logic [WalkLines-1:0] walk_line_held;
  logic walk_lines_repeat, walk_slot_busy;
  always_comb begin
    fill_line_held = 1'b0;
    walk_line_held = '0;
    walk_lines_repeat = 1'b0;
    walk_slot_busy = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (held_q[i] && line_q[i] == fill_alloc_line_i) fill_line_held = 1'b1;
      if (held_q[i] && owned_q[i] && owner_q[i] == walk_alloc_walk_i) walk_slot_busy = 1'b1;
      for (int l = 0; l < WalkLines; l++) begin
        if (held_q[i] && line_q[i] == walk_alloc_line_i[l]) walk_line_held[l] = 1'b1;
      end
    end
    for (int l = 0; l < WalkLines; l++) begin
      for (int m = l + 1; m < WalkLines; m++) begin
        if (walk_alloc_need_i[l] && walk_alloc_need_i[m]
            && walk_alloc_line_i[l] == walk_alloc_line_i[m]) begin
          walk_lines_repeat = 1'b1;
        end
      end
    end
  end

  // memory answers each read once, and releases come only after every read
  // of the entries concerned has been answered
  logic [NumMshrs-1:0] busy;
  assign busy = wanted_q | sent_q;

  always_comb begin
    if (rst_ni) begin
      if (fill_alloc_i) assume (fill_alloc_ready && !fill_line_held);
      if (walk_alloc_i) begin
        assume (!walk_slot_busy && !walk_lines_repeat);
        assume ((walk_line_held & walk_alloc_need_i) == '0);
        assume ((MshrIdxWidth + 1)'(need_count) <= free_count);
      end
      if (fill_valid_i) assume (32'(fill_idx_i) < NumMshrs && sent_q[fill_idx_i]);
      if (free_one_i) begin
        assume (32'(free_one_idx_i) < NumMshrs && held_q[free_one_idx_i]);
        assume (!owned_q[free_one_idx_i] && !busy[free_one_idx_i]);
      end
      if (free_walk_i) begin
        for (int i = 0; i < NumMshrs; i++) begin
          if (frees[i]) assume (!busy[i]);
        end
      end
    end
  end

  // read of a fetched line, checked a cycle later
  logic read_check_q;
  logic [TagWidth-1:0] read_tag_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_check_q <= 1'b0;
      read_tag_q   <= '0;
    end else begin
      read_check_q <= read_i && held_q[read_idx_i] && fetched_q[read_idx_i]
          && !(fill_valid_i && fill_idx_i == read_idx_i);
      read_tag_q <= tag_q[read_idx_i];
    end
  end

  // entries still held for parked operations are not given out
  logic [NumMshrs-1:0] entry_free;
  always_comb begin
    for (int i = 0; i < NumMshrs; i++) entry_free[i] = !held_q[i] && !blocked_i[i];
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      // an allocation takes only free entries, one for each line of a walk
      if (fill_take) assert (entry_free[fill_alloc_idx]);
      for (int l = 0; l < WalkLines; l++) begin
        if (walk_take && walk_alloc_need_i[l]) begin
          assert (entry_free[walk_alloc_idx[l]]);
          assert (!fill_take || walk_alloc_idx[l] != fill_alloc_idx);
        end
        for (int m = l + 1; m < WalkLines; m++) begin
          if (walk_take && walk_alloc_need_i[l] && walk_alloc_need_i[m]) begin
            assert (walk_alloc_idx[l] != walk_alloc_idx[m]);
          end
        end
      end
      assert (fill_alloc_ready == (entry_free != '0));
      assert (32'(free_count) == $countones(entry_free));

      // entries are held exactly as the user was told, with their lines
      assert (valid == held_q);
      for (int i = 0; i < NumMshrs; i++) begin
        if (held_q[i]) begin
          assert (line[i] == line_q[i]);
          assert (walk_owned[i] == owned_q[i]);
          if (owned_q[i]) assert (walk[i] == owner_q[i]);
        end
      end

      // one entry a line, and lookups find it
      for (int i = 0; i < NumMshrs; i++) begin
        for (int j = i + 1; j < NumMshrs; j++) begin
          if (held_q[i] && held_q[j]) assert (line_q[i] != line_q[j]);
        end
        if (held_q[i] && line_q[i] == find_line_i) assert (find_hit[0] && find_idx[0] == i);
      end
      if (find_hit[0]) assert (held_q[find_idx[0]] && line_q[find_idx[0]] == find_line_i);

      // one read for every entry that needs one, and none while one is out
      if (issue_valid) assert (wanted_q[issue_idx] && issue_line == line_q[issue_idx]);
      assert (issue_valid == (wanted_q != '0));
      for (int i = 0; i < NumMshrs; i++) begin
        assert (!(wanted_q[i] && sent_q[i]));
        if (wanted_q[i] || sent_q[i]) assert (held_q[i] && !zero_q[i]);

        // an entry is done once its read has returned, or at once when zero
        if (held_q[i]) begin
          assert (done[i] == (!busy[i] && (zero_q[i] || fetched_q[i])));
          assert (failed[i] == (!busy[i] && !zero_q[i] && !fetched_q[i]));
        end
      end

      // a fetched line reads back as it arrived
      if (read_check_q) assert (read_data[TagWidth-1:0] == read_tag_q);

      // a pass after an error response counts as a retry
      if (fill_valid_i) assert (retry_pass == (!fill_err_i && erred_q[fill_idx_i]));

      // internal state that makes the proof inductive
      for (int i = 0; i < NumMshrs; i++) begin
        if (held_q[i]) begin
          assert (u_mshr.retried_q[i] == erred_q[i]);
        end
        if (!held_q[i]) assert (!busy[i]);
        if (zero_q[i]) assert (!erred_q[i] && !fetched_q[i]);
      end

      cover (walk_take && need_count >= 3);
      cover (entry_free == '0 && held_q != '1 && fill_valid_i && fill_err_i && erred_q[fill_idx_i]);
      cover (read_check_q && issue_take && fill_valid_i && free_walk_i);
    end
  end

endmodule
