module tb_tree_walk_admit;

  import ang_pkg::*;
  import ang_tree_pkg::*;

  localparam int unsigned TopLevel = 4;
  localparam int unsigned PipeDepth = 3;
  localparam int unsigned MemDepth = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;

  always #5 clk = ~clk;

  // walk engine
  logic start, stale, free, op_valid, op_ready;
  walk_kind_e start_kind;
  logic [PageRelWidth-1:0] start_page;
  logic [WalkIdxWidth-1:0] stale_walk, free_idx;
  logic [NumWalkSlots-1:0] active, init_first, init_drop, done;
  logic [NumWalkSlots-1:0][PageRelWidth-1:0] page;
  err_type_e [NumWalkSlots-1:0] fault;
  logic [NumWalkSlots-1:0] walk_blocked, hold, hold_active;
  logic hold_waits, fill_room;
  logic [NumWalkSlots-1:0][WayWidth-1:0] hold_way;
  logic [NumMshrs-1:0] mshr_blocked;
  pipe_op_t op;
  pipe_result_t result;
  logic [NumRoot-1:0][NodeCounterWidth-1:0] root;
  logic fill_done, job_valid, job_ready, job_result_valid, retry_pass, busy;
  logic [MshrIdxWidth-1:0] fill_done_idx;
  err_type_e fill_fault;
  logic [DataWidth-1:0] job_data;
  logic [BlockWidth-1:0] job_block;
  logic [OwnerWidth-1:0] job_owner, job_result_owner;
  logic [LevelWidth-1:0] job_level, job_result_level;
  logic [MacWidth-1:0] job_result_tag;
  logic [NumWb-1:0] wb_active;
  meta_id_t [NumWb-1:0] wb_line;

  // mshr file
  logic fill_alloc, fill_alloc_ready, walk_alloc, walk_alloc_ready;
  meta_id_t fill_alloc_line;
  logic [MshrIdxWidth-1:0] fill_alloc_idx;
  logic [WalkIdxWidth-1:0] walk_alloc_walk;
  logic [WalkLines-1:0] walk_alloc_need, walk_alloc_zero;
  meta_id_t [WalkLines-1:0] walk_alloc_line;
  logic [WalkLines-1:0][MshrIdxWidth-1:0] walk_alloc_idx;
  logic [MshrIdxWidth:0] free_count;
  logic [NumFindPorts-1:0] find_hit;
  logic [NumFindPorts-1:0][MshrIdxWidth-1:0] find_idx;
  logic issue_valid, issue_ready, fill_valid, fill_err;
  meta_id_t issue_line;
  logic [MshrIdxWidth-1:0] issue_idx, fill_idx;
  logic [DataWidth-1:0] fill_data, read_data;
  logic [NumMshrs-1:0] mshr_valid, mshr_done, mshr_failed, mshr_walk_owned;
  logic [NumMshrs-1:0][WalkIdxWidth-1:0] mshr_walk;
  meta_id_t [NumMshrs-1:0] mshr_line;
  logic free_walk, free_one, read, mshr_retry_pass;
  logic [WalkIdxWidth-1:0] free_walk_idx;
  logic [MshrIdxWidth-1:0] free_one_idx, read_idx;

  ang_tree_walk u_walk (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .top_level_i         (LevelWidth'(TopLevel)),
      .bases_i             ('0),
      .root_i              (root),
      .start_i             (start),
      .start_kind_i        (start_kind),
      .start_page_i        (start_page),
      .stale_i             (stale),
      .stale_walk_i        (stale_walk),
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
      .blocked_i           (walk_blocked),
      .hold_waits_i        (hold_waits),
      .fill_room_o         (fill_room),
      .hold_o              (hold),
      .hold_active_o       (hold_active),
      .hold_way_o          (hold_way),
      .op_valid_o          (op_valid),
      .op_ready_i          (op_ready),
      .op_o                (op),
      .result_i            (result),
      .mshr_free_count_i   (free_count),
      .mshr_alloc_o        (walk_alloc),
      .mshr_alloc_walk_o   (walk_alloc_walk),
      .mshr_alloc_need_o   (walk_alloc_need),
      .mshr_alloc_zero_o   (walk_alloc_zero),
      .mshr_alloc_line_o   (walk_alloc_line),
      .mshr_alloc_ready_i  (walk_alloc_ready),
      .mshr_alloc_idx_i    (walk_alloc_idx),
      .mshr_valid_i        (mshr_valid),
      .mshr_done_i         (mshr_done),
      .mshr_failed_i       (mshr_failed),
      .mshr_walk_owned_i   (mshr_walk_owned),
      .mshr_line_i         (mshr_line),
      .fill_valid_i        (fill_valid),
      .fill_idx_i          (fill_idx),
      .fill_data_i         (fill_data),
      .fill_err_i          (fill_err),
      .mshr_free_walk_o    (free_walk),
      .mshr_free_walk_idx_o(free_walk_idx),
      .mshr_free_one_o     (free_one),
      .mshr_free_one_idx_o (free_one_idx),
      .mshr_read_busy_i    (1'b0),
      .mshr_read_o         (read),
      .mshr_read_idx_o     (read_idx),
      .mshr_read_data_i    (read_data),
      .fill_done_o         (fill_done),
      .fill_done_idx_o     (fill_done_idx),
      .fill_fault_o        (fill_fault),
      .wb_active_i         (wb_active),
      .wb_line_i           (wb_line),
      .wb_start_i          (1'b0),
      .wb_start_line_i     ('0),
      .mac_victim_valid_i  ('0),
      .mac_victim_line_i   ('0),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready),
      .job_data_o          (job_data),
      .job_block_o         (job_block),
      .job_owner_o         (job_owner),
      .job_level_o         (job_level),
      .job_result_valid_i  (job_result_valid),
      .job_result_owner_i  (job_result_owner),
      .job_result_level_i  (job_result_level),
      .job_result_tag_i    (job_result_tag),
      .retry_pass_o        (retry_pass),
      .busy_o              (busy)
  );

  ang_mcache_mshr u_mshr (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .fill_alloc_i      (fill_alloc),
      .fill_alloc_line_i (fill_alloc_line),
      .fill_alloc_ready_o(fill_alloc_ready),
      .fill_alloc_idx_o  (fill_alloc_idx),
      .walk_alloc_i      (walk_alloc),
      .walk_alloc_walk_i (walk_alloc_walk),
      .walk_alloc_need_i (walk_alloc_need),
      .walk_alloc_zero_i (walk_alloc_zero),
      .walk_alloc_line_i (walk_alloc_line),
      .walk_alloc_ready_o(walk_alloc_ready),
      .walk_alloc_idx_o  (walk_alloc_idx),
      .free_count_o      (free_count),
      .blocked_i         (mshr_blocked),
      .find_line_i       ('0),
      .find_hit_o        (find_hit),
      .find_idx_o        (find_idx),
      .issue_valid_o     (issue_valid),
      .issue_ready_i     (issue_ready),
      .issue_line_o      (issue_line),
      .issue_idx_o       (issue_idx),
      .fill_valid_i      (fill_valid),
      .fill_idx_i        (fill_idx),
      .fill_data_i       (fill_data),
      .fill_err_i        (fill_err),
      .valid_o           (mshr_valid),
      .done_o            (mshr_done),
      .failed_o          (mshr_failed),
      .walk_owned_o      (mshr_walk_owned),
      .walk_o            (mshr_walk),
      .line_o            (mshr_line),
      .free_walk_i       (free_walk),
      .free_walk_idx_i   (free_walk_idx),
      .free_one_i        (free_one),
      .free_one_idx_i    (free_one_idx),
      .read_i            (read),
      .read_idx_i        (read_idx),
      .read_data_o       (read_data),
      .retry_pass_o      (mshr_retry_pass)
  );

  // pipeline: every operation taken returns a result a fixed time later.
  // counters come from a small set, so that pins often match their probe
  pipe_result_t pipe_q[PipeDepth];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < PipeDepth; s++) pipe_q[s] <= '0;
    end else begin
      pipe_result_t next;
      next = '0;
      if (op_valid && op_ready) begin
        next.valid = 1'b1;
        next.kind = op.kind;
        next.owner = op.owner;
        next.level = op.level;
        next.ok = ($urandom_range(99, 0) < 95);
        next.hit = ($urandom_range(99, 0) < (op.level == '0 ? 25 : 45));
        next.way = WayWidth'($urandom);
        next.counter = ($urandom_range(99, 0) < 20) ? '0 : NodeCounterWidth'(5);
        next.conflict = ($urandom_range(99, 0) < 4);
        next.mac_hit = ($urandom_range(99, 0) < 50);
        next.mac_conflict = ($urandom_range(99, 0) < 4);
      end
      pipe_q[0] <= next;
      for (int s = 1; s < PipeDepth; s++) pipe_q[s] <= pipe_q[s-1];
    end
  end
  assign result = pipe_q[PipeDepth-1];

  // tag unit: a fixed latency, and a tag that matches the stored zero mac
  // except now and then
  logic [3:0] job_pipe_q;
  logic [3:0][OwnerWidth-1:0] job_owner_q;
  logic [3:0][LevelWidth-1:0] job_level_q;
  logic [3:0] job_bad_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_pipe_q  <= '0;
      job_owner_q <= '0;
      job_level_q <= '0;
      job_bad_q   <= '0;
    end else begin
      job_pipe_q  <= {job_pipe_q[2:0], job_valid && job_ready};
      job_owner_q <= {job_owner_q[2:0], job_owner};
      job_level_q <= {job_level_q[2:0], job_level};
      job_bad_q   <= {job_bad_q[2:0], ($urandom_range(99, 0) < 8)};
    end
  end
  assign job_result_valid = job_pipe_q[3];
  assign job_result_owner = job_owner_q[3];
  assign job_result_level = job_level_q[3];
  assign job_result_tag   = job_bad_q[3] ? MacWidth'(1) : '0;

  // memory: reads come back out of order, some with an error response. The
  // mac field of every line is zero and its counters are not
  logic [MemDepth-1:0] mem_busy_q;
  logic [MemDepth-1:0][MshrIdxWidth-1:0] mem_idx_q;
  logic [MemDepth-1:0][7:0] mem_wait_q;
  int unsigned mem_pick, mem_slot;

  always_comb begin
    fill_valid = 1'b0;
    fill_idx   = '0;
    mem_pick   = 0;
    mem_slot   = 0;
    for (int s = MemDepth - 1; s >= 0; s--) begin
      if (mem_busy_q[s] && mem_wait_q[s] == 0) begin
        fill_valid = 1'b1;
        fill_idx   = mem_idx_q[s];
        mem_pick   = s;
      end
      if (!mem_busy_q[s]) mem_slot = s;
    end
    issue_ready = (mem_busy_q != '1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_busy_q <= '0;
      mem_idx_q  <= '0;
      mem_wait_q <= '0;
      fill_err   <= 1'b0;
      fill_data  <= '0;
    end else begin
      for (int s = 0; s < MemDepth; s++) begin
        if (mem_busy_q[s] && mem_wait_q[s] != 0) mem_wait_q[s] <= mem_wait_q[s] - 1'b1;
      end
      if (fill_valid) mem_busy_q[mem_pick] <= 1'b0;
      if (issue_valid && issue_ready) begin
        mem_busy_q[mem_slot] <= 1'b1;
        mem_idx_q[mem_slot]  <= issue_idx;
        mem_wait_q[mem_slot] <= 8'($urandom_range(40, 2));
      end
      fill_err <= ($urandom_range(99, 0) < 6);
      for (int w = 0; w < 14; w++) fill_data[w*32+:32] <= $urandom;
    end
  end

  // walk starts, stale marks, write-backs and single mac-line fills
  int unsigned start_percent, fill_percent;

  always @(negedge clk) begin
    logic [PageRelWidth-1:0] fill_page;
    logic held;
    start = 1'b0;
    start_kind = WalkNormal;
    start_page = '0;
    stale = 1'b0;
    stale_walk = '0;
    fill_alloc = 1'b0;
    fill_alloc_line = '0;
    op_ready = ($urandom_range(99, 0) < 80);
    job_ready = ($urandom_range(99, 0) < 80);
    if (rst_n) begin
      if (free && $urandom_range(99, 0) < start_percent) begin
        start = 1'b1;
        start_page = PageRelWidth'($urandom_range(31, 0) * 9);
        start_kind = ($urandom_range(99, 0) < 10) ? WalkInitNext : WalkNormal;
      end
      if ($urandom_range(999, 0) < 5) begin
        stale = 1'b1;
        stale_walk = WalkIdxWidth'($urandom);
      end
      if (fill_alloc_ready && $urandom_range(99, 0) < fill_percent) begin
        fill_page = PageRelWidth'($urandom_range(31, 0) * 9);
        fill_alloc_line = '{is_mac: 1'b1, id: MetaIdWidth'({fill_page, 3'b000})};
        held = 1'b0;
        for (int m = 0; m < NumMshrs; m++) begin
          if (mshr_valid[m] && mshr_line[m] == fill_alloc_line) held = 1'b1;
        end
        // most fills keep the room of a walk with the admission claim, and
        // those of reads that keep a walk's hold do not
        fill_alloc = !held && !walk_alloc && (fill_room || ($urandom_range(99, 0) < 10));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_active <= '0;
      wb_line <= '0;
      walk_blocked <= '0;
      hold_waits <= 1'b0;
      mshr_blocked <= '0;
      start_percent <= 40;
      fill_percent <= 10;
      for (int r = 0; r < NumRoot; r++) root[r] <= NodeCounterWidth'(r + 1);
    end else begin
      int unsigned b;
      b = $urandom_range(NumWb - 1, 0);
      if ($urandom_range(99, 0) < 10) begin
        wb_active[b] <= !wb_active[b];
        wb_line[b] <= '{
            is_mac: 1'b0,
            id:
            path_id
            (
                PageRelWidth'($urandom_range(31, 0) * 9), LevelWidth'($urandom_range(3, 0))
            )
        };
      end
      // slots and mshrs held for parked operations, freed again at random
      if ($urandom_range(99, 0) < 3) begin
        walk_blocked[$urandom_range(NumWalkSlots-1, 0)] <= ($urandom_range(99, 0) < 30);
        hold_waits <= ($urandom_range(99, 0) < 5);
      end
      if ($urandom_range(99, 0) < 3) begin
        mshr_blocked[$urandom_range(NumMshrs-1, 0)] <= ($urandom_range(99, 0) < 30);
      end
      if ($urandom_range(999, 0) == 0) begin
        start_percent <= $urandom_range(100, 5);
        fill_percent  <= $urandom_range(40, 0);
      end
    end
  end

  // the admitted walk and its missing path
  logic [WalkIdxWidth-1:0] slot;
  logic [LevelWidth-1:0] first, top;
  logic [PageRelWidth-1:0] walk_page;
  logic [NodeCounterWidth-1:0] parent_counter;
  logic mac_need;
  logic [LevelWidth+1:0] need_count;
  logic [WalkLines-1:0] path, line_held, line_written;
  meta_id_t [WalkLines-1:0] path_line;
  logic lines_repeat, slot_holds;
  logic [NumWalkSlots-1:0] walk_quiet;

  assign slot = walk_alloc_walk;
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
    slot_holds = 1'b0;
    walk_quiet = '1;
    for (int l = 0; l < NumLevels; l++) begin
      path[l] = (top >= first) && (LevelWidth'(l) >= first) && (LevelWidth'(l) <= top);
      path_line[l] = '{is_mac: 1'b0, id: path_id(walk_page, LevelWidth'(l))};
    end
    path[NumLevels] = mac_need && (parent_counter != '0);
    path_line[NumLevels] = '{is_mac: 1'b1, id: MetaIdWidth'({walk_page, 3'b000})};
    for (int l = 0; l < WalkLines; l++) begin
      need_count += (LevelWidth + 2)'(walk_alloc_need[l]);
      for (int m = 0; m < NumMshrs; m++) begin
        if (mshr_valid[m] && mshr_line[m] == walk_alloc_line[l]) line_held[l] = 1'b1;
      end
      for (int b = 0; b < NumWb; b++) begin
        if (wb_active[b] && wb_line[b] == walk_alloc_line[l]) line_written[l] = 1'b1;
      end
      for (int m = l + 1; m < WalkLines; m++) begin
        if (walk_alloc_need[l] && walk_alloc_need[m]
            && walk_alloc_line[l] == walk_alloc_line[m]) begin
          lines_repeat = 1'b1;
        end
      end
    end
    for (int m = 0; m < NumMshrs; m++) begin
      if (mshr_valid[m] && mshr_walk_owned[m]) begin
        if (mshr_walk[m] == slot) slot_holds = 1'b1;
        if (!mshr_done[m] && !mshr_failed[m]) walk_quiet[mshr_walk[m]] = 1'b0;
      end
    end
  end

  // admission
  walk_admit_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_alloc |-> walk_alloc_ready && u_walk.slot_admit[slot]);

  walk_admit_path :
  assert property (@(posedge clk) disable iff (!rst_n) walk_alloc |-> walk_alloc_need == path);

  for (genvar l = 0; l < WalkLines; l++) begin : gen_path_line
    walk_admit_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_alloc && path[l] |-> walk_alloc_line[l] == path_line[l]);
  end

  walk_admit_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_alloc |-> (MshrIdxWidth + 1)'(need_count) <= free_count);

  walk_admit_lines_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_alloc |-> (walk_alloc_need & (line_held | line_written)) == '0 && !lines_repeat);

  walk_admit_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_alloc |-> walk_alloc_zero[NumLevels-1:0]
                   == (parent_counter == '0 ? path[NumLevels-1:0] : '0));

  // the contract that the mshr proof assumes of its users
  walk_admit_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_alloc |-> !slot_holds);

  walk_release_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) free_walk |-> walk_quiet[free_walk_idx]);

  walk_free_one_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_one |-> mshr_valid[free_one_idx] && !mshr_walk_owned[free_one_idx]
                 && (mshr_done[free_one_idx] || mshr_failed[free_one_idx]));

  property fill_answered;
    logic [MshrIdxWidth-1:0] entry;
    (issue_valid && issue_ready,
    entry = issue_idx
    ) |=> mshr_valid[entry] until_with (fill_valid && fill_idx == entry);
  endproperty

  walk_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) fill_answered);

  // a blocked slot keeps its held block and starts no walk
  walk_blocked_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> !walk_blocked[free_idx]);

  for (genvar w = 0; w < NumWalkSlots; w++) begin : gen_hold
    walk_hold_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      hold_active[w] ##1 walk_blocked[w] |-> hold_active[w] && $stable(
        hold_way[w]
    ) && $stable(
        page[w]
    ));
  end

  // how far the stimulus got
  int unsigned admits, admits_large, refused_room, refused_line, fills_done, holds_blocked;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admits <= 0;
      admits_large <= 0;
      refused_room <= 0;
      refused_line <= 0;
      fills_done <= 0;
      holds_blocked <= 0;
    end else begin
      admits <= admits + walk_alloc;
      admits_large <= admits_large + (walk_alloc && need_count >= 4);
      for (int w = 0; w < NumWalkSlots; w++) begin
        if (u_walk.slot_admit[w] && walk_alloc_ready && !u_walk.admit_ok[w]) begin
          logic [LevelWidth+1:0] want_count;
          want_count = '0;
          for (int l = 0; l < WalkLines; l++) want_count += (LevelWidth + 2)'(u_walk.want[w][l]);
          if ((MshrIdxWidth + 1)'(want_count) > free_count) refused_room <= refused_room + 1;
          else refused_line <= refused_line + 1;
        end
      end
      fills_done <= fills_done + fill_done;
      holds_blocked <= holds_blocked + $countones(hold_active & walk_blocked & ~active);
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (admits < 1000 || admits_large < 50 || refused_room < 50 || refused_line < 50
        || fills_done < 50 || holds_blocked < 100) begin
      $display("admissions %0d, large %0d, refused for room %0d, for a line %0d, fills %0d",
               admits, admits_large, refused_room, refused_line, fills_done);
      $display("idle slots held while blocked %0d", holds_blocked);
      $error("stimulus too weak");
    end else begin
      $display("TEST PASSED tree_walk_admit (%0d admissions, %0d refused for room)", admits,
               refused_room);
    end
    $finish;
  end

endmodule
