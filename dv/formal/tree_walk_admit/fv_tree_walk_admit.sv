module fv_tree_walk_admit
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic         [  LevelWidth-1:0]                       top_level_i,
    input level_bases_t                                          bases_i,
    input logic         [     NumRoot-1:0][NodeCounterWidth-1:0] root_i,
    input logic                                                  start_i,
    input walk_kind_e                                            start_kind_i,
    input logic         [PageRelWidth-1:0]                       start_page_i,
    input logic                                                  stale_i,
    input logic         [WalkIdxWidth-1:0]                       stale_walk_i,
    input logic         [NumWalkSlots-1:0]                       blocked_i,
    input logic                                                  hold_waits_i,
    input logic                                                  op_ready_i,
    input pipe_result_t                                          result_i,
    input logic         [  MshrIdxWidth:0]                       mshr_free_count_i,
    input logic                                                  mshr_alloc_ready_i,
    input logic         [   WalkLines-1:0][    MshrIdxWidth-1:0] mshr_alloc_idx_i,
    input logic         [    NumMshrs-1:0]                       mshr_valid_i,
    input logic         [    NumMshrs-1:0]                       mshr_done_i,
    input logic         [    NumMshrs-1:0]                       mshr_failed_i,
    input logic         [    NumMshrs-1:0]                       mshr_walk_owned_i,
    input meta_id_t     [    NumMshrs-1:0]                       mshr_line_i,
    input logic                                                  fill_valid_i,
    input logic         [MshrIdxWidth-1:0]                       fill_idx_i,
    input logic         [   DataWidth-1:0]                       fill_data_i,
    input logic                                                  fill_err_i,
    input logic                                                  mshr_read_busy_i,
    input logic         [   DataWidth-1:0]                       mshr_read_data_i,
    input logic         [       NumWb-1:0]                       wb_active_i,
    input meta_id_t     [       NumWb-1:0]                       wb_line_i,
    input logic                                                  job_ready_i,
    input logic                                                  job_result_valid_i,
    input logic         [  OwnerWidth-1:0]                       job_result_owner_i,
    input logic         [  LevelWidth-1:0]                       job_result_level_i,
    input logic         [    MacWidth-1:0]                       job_result_tag_i
);

  logic [NumWalkSlots-1:0] active;
  logic [NumWalkSlots-1:0] init_first;
  logic [NumWalkSlots-1:0] init_drop;
  logic [NumWalkSlots-1:0][PageRelWidth-1:0] page;
  logic free;
  logic [WalkIdxWidth-1:0] free_idx;
  logic [NumWalkSlots-1:0] done;
  err_type_e [NumWalkSlots-1:0] fault;
  logic op_valid;
  pipe_op_t op;
  logic mshr_alloc;
  logic [WalkIdxWidth-1:0] mshr_alloc_walk;
  logic [WalkLines-1:0] mshr_alloc_need;
  logic [WalkLines-1:0] mshr_alloc_zero;
  meta_id_t [WalkLines-1:0] mshr_alloc_line;
  logic mshr_free_walk;
  logic [WalkIdxWidth-1:0] mshr_free_walk_idx;
  logic mshr_free_one;
  logic [NumWalkSlots-1:0] hold, hold_active;
  logic [NumWalkSlots-1:0][WayWidth-1:0] hold_way;
  logic [MshrIdxWidth-1:0] mshr_free_one_idx;
  logic mshr_read;
  logic [MshrIdxWidth-1:0] mshr_read_idx;
  logic fill_done;
  logic [MshrIdxWidth-1:0] fill_done_idx;
  err_type_e fill_fault;
  logic job_valid;
  logic [DataWidth-1:0] job_data;
  logic [BlockWidth-1:0] job_block;
  logic [OwnerWidth-1:0] job_owner;
  logic [LevelWidth-1:0] job_level;
  logic retry_pass;
  logic busy;

  ang_tree_walk u_walk (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .top_level_i         (top_level_i),
      .bases_i             (bases_i),
      .root_i              (root_i),
      .start_i             (start_i),
      .start_kind_i        (start_kind_i),
      .start_page_i        (start_page_i),
      .stale_i             (stale_i),
      .stale_walk_i        (stale_walk_i),
      .active_o            (active),
      .init_first_o        (init_first),
      .init_drop_o         (init_drop),
      .page_o              (page),
      .mac_fetch_o         (),
      .mac_stale_o         (),
      .install_wait_o      (),
      .free_o              (free),
      .free_idx_o          (free_idx),
      .done_o              (done),
      .fault_o             (fault),
      .blocked_i           (blocked_i),
      .hold_waits_i        (hold_waits_i),
      .fill_room_o         (),
      .hold_o              (hold),
      .hold_active_o       (hold_active),
      .hold_way_o          (hold_way),
      .op_valid_o          (op_valid),
      .op_ready_i          (op_ready_i),
      .op_o                (op),
      .result_i            (result_i),
      .mshr_free_count_i   (mshr_free_count_i),
      .mshr_alloc_o        (mshr_alloc),
      .mshr_alloc_walk_o   (mshr_alloc_walk),
      .mshr_alloc_need_o   (mshr_alloc_need),
      .mshr_alloc_zero_o   (mshr_alloc_zero),
      .mshr_alloc_line_o   (mshr_alloc_line),
      .mshr_alloc_ready_i  (mshr_alloc_ready_i),
      .mshr_alloc_idx_i    (mshr_alloc_idx_i),
      .mshr_valid_i        (mshr_valid_i),
      .mshr_done_i         (mshr_done_i),
      .mshr_failed_i       (mshr_failed_i),
      .mshr_walk_owned_i   (mshr_walk_owned_i),
      .mshr_line_i         (mshr_line_i),
      .fill_valid_i        (fill_valid_i),
      .fill_idx_i          (fill_idx_i),
      .fill_data_i         (fill_data_i),
      .fill_err_i          (fill_err_i),
      .mshr_free_walk_o    (mshr_free_walk),
      .mshr_free_walk_idx_o(mshr_free_walk_idx),
      .mshr_free_one_o     (mshr_free_one),
      .mshr_free_one_idx_o (mshr_free_one_idx),
      .mshr_read_busy_i    (mshr_read_busy_i),
      .mshr_read_o         (mshr_read),
      .mshr_read_idx_o     (mshr_read_idx),
      .mshr_read_data_i    (mshr_read_data_i),
      .fill_done_o         (fill_done),
      .fill_done_idx_o     (fill_done_idx),
      .fill_fault_o        (fill_fault),
      .wb_active_i         (wb_active_i),
      .wb_line_i           (wb_line_i),
      .wb_start_i          (1'b0),
      .wb_start_line_i     ('0),
      .mac_victim_valid_i  ('0),
      .mac_victim_line_i   ('0),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready_i),
      .job_data_o          (job_data),
      .job_block_o         (job_block),
      .job_owner_o         (job_owner),
      .job_level_o         (job_level),
      .job_result_valid_i  (job_result_valid_i),
      .job_result_owner_i  (job_result_owner_i),
      .job_result_level_i  (job_result_level_i),
      .job_result_tag_i    (job_result_tag_i),
      .retry_pass_o        (retry_pass),
      .busy_o              (busy)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // the admitted slot and its missing path
  logic [WalkIdxWidth-1:0] slot;
  logic [LevelWidth-1:0] first, top;
  logic [PageRelWidth-1:0] walk_page;
  logic [NodeCounterWidth-1:0] parent_counter;
  logic mac_need;
  logic [LevelWidth+1:0] need_count;
  logic [WalkLines-1:0] path, line_held, line_written;
  meta_id_t [WalkLines-1:0] path_line;
  logic lines_repeat;

  assign slot = mshr_alloc_walk;
  assign first = u_walk.slot_first[slot];
  assign top = u_walk.slot_top[slot];
  assign walk_page = page[slot];
  assign parent_counter = u_walk.slot_parent_counter[slot];
  assign mac_need = u_walk.slot_mac_need[slot];

  always_comb begin
    need_count = '0;
    path = '0;
    line_held = '0;
    line_written = '0;
    lines_repeat = 1'b0;
    for (int l = 0; l < NumLevels; l++) begin
      path[l] = (top >= first) && (LevelWidth'(l) >= first) && (LevelWidth'(l) <= top);
      path_line[l] = '{is_mac: 1'b0, id: path_id(walk_page, LevelWidth'(l))};
    end
    path[NumLevels] = mac_need && (parent_counter != '0);
    path_line[NumLevels] = '{is_mac: 1'b1, id: MetaIdWidth'({walk_page, 3'b000})};
    for (int l = 0; l < WalkLines; l++) begin
      need_count += (LevelWidth + 2)'(mshr_alloc_need[l]);
      for (int m = 0; m < NumMshrs; m++) begin
        if (mshr_valid_i[m] && mshr_line_i[m] == mshr_alloc_line[l]) line_held[l] = 1'b1;
      end
      for (int b = 0; b < NumWb; b++) begin
        if (wb_active_i[b] && wb_line_i[b] == mshr_alloc_line[l]) line_written[l] = 1'b1;
      end
      for (int m = l + 1; m < WalkLines; m++) begin
        if (mshr_alloc_need[l] && mshr_alloc_need[m]
            && mshr_alloc_line[l] == mshr_alloc_line[m]) begin
          lines_repeat = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q && mshr_alloc) begin
      // a walk waiting for admission takes the MSHRs of its whole missing
      // path, and only when that many are free
      assert (mshr_alloc_ready_i && u_walk.slot_admit[slot]);
      assert (mshr_alloc_need == path);
      for (int l = 0; l < WalkLines; l++) begin
        if (path[l]) assert (mshr_alloc_line[l] == path_line[l]);
      end
      assert ((MshrIdxWidth + 1)'(need_count) <= mshr_free_count_i);

      // no line of it has an MSHR or a write-back, and none is asked twice
      assert ((mshr_alloc_need & (line_held | line_written)) == '0);
      assert (!lines_repeat);

      // lines under a zero counter are taken without a read
      for (int l = 0; l < NumLevels; l++) begin
        assert (mshr_alloc_zero[l] == (path[l] && parent_counter == '0));
      end
    end
  end

  // a walk starts only in a slot that the walk engine offers
  always_comb if (rst_ni && start_i) assume (free);

  // a slot that the park blocks keeps its held block and starts no walk
  logic [NumWalkSlots-1:0] hold_seen_q;
  logic [NumWalkSlots-1:0][WayWidth-1:0] hold_way_q;
  logic [NumWalkSlots-1:0][PageRelWidth-1:0] hold_page_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_seen_q <= '0;
      hold_way_q  <= '0;
      hold_page_q <= '0;
    end else begin
      hold_seen_q <= hold_active;
      hold_way_q  <= hold_way;
      hold_page_q <= page;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      if (free) assert (!blocked_i[free_idx]);
      for (int w = 0; w < NumWalkSlots; w++) begin
        if (hold_seen_q[w] && blocked_i[w]) begin
          assert (hold_active[w] && hold_way[w] == hold_way_q[w] && page[w] == hold_page_q[w]);
        end
      end
    end
  end

  // a walk that waits for the install token in its pin phase sees at most
  // NumWalkSlots - 1 grants to others
  logic [NumWalkSlots-1:0][WalkIdxWidth:0] token_passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_passed_q <= '0;
    end else begin
      for (int w = 0; w < NumWalkSlots; w++) begin
        if (!u_walk.slot_pin[w] || (u_walk.token_valid_q && u_walk.token_slot_q == WalkIdxWidth'(w))) begin
          token_passed_q[w] <= '0;
        end else if (u_walk.token_take && u_walk.token_take_slot != WalkIdxWidth'(w)
                     && (!u_walk.token_valid_q || u_walk.token_take_slot != u_walk.token_slot_q)
                     && token_passed_q[w] != '1) begin
          token_passed_q[w] <= token_passed_q[w] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      for (int w = 0; w < NumWalkSlots; w++) begin
        assert (token_passed_q[w] <= (WalkIdxWidth + 1)'(NumWalkSlots - 1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      cover (hold_seen_q != '0 && blocked_i != '0 && start_i);
      cover (mshr_alloc && need_count >= 3 && mshr_alloc_need[NumLevels]);
      cover (u_walk.slot_admit != '0 && mshr_alloc_ready_i && !mshr_alloc);
    end
  end

endmodule
