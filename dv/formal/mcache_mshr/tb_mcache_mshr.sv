module tb_mcache_mshr;

  import ang_pkg::*;
  import ang_tree_pkg::*;

  localparam int unsigned NumWalks = 1 << WalkIdxWidth;
  localparam int unsigned PoolLines = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;

  always #5 clk = ~clk;

  logic fill_alloc, fill_alloc_ready, walk_alloc, walk_alloc_ready;
  meta_id_t fill_alloc_line;
  logic [MshrIdxWidth-1:0] fill_alloc_idx;
  logic [WalkIdxWidth-1:0] walk_alloc_walk;
  logic [WalkLines-1:0] walk_alloc_need, walk_alloc_zero;
  meta_id_t [WalkLines-1:0] walk_alloc_line;
  logic [WalkLines-1:0][MshrIdxWidth-1:0] walk_alloc_idx;
  logic [MshrIdxWidth:0] free_count;
  logic [NumMshrs-1:0] blocked;
  meta_id_t [NumFindPorts-1:0] find_line;
  logic [NumFindPorts-1:0] find_hit;
  logic [NumFindPorts-1:0][MshrIdxWidth-1:0] find_idx;
  logic issue_valid, issue_ready;
  meta_id_t issue_line;
  logic [MshrIdxWidth-1:0] issue_idx;
  logic fill_valid, fill_err;
  logic [MshrIdxWidth-1:0] fill_idx;
  logic [DataWidth-1:0] fill_data, read_data;
  logic [NumMshrs-1:0] valid, done, failed, walk_owned;
  logic [NumMshrs-1:0][WalkIdxWidth-1:0] walk;
  meta_id_t [NumMshrs-1:0] line;
  logic free_walk, free_one, read, retry_pass;
  logic [WalkIdxWidth-1:0] free_walk_idx;
  logic [MshrIdxWidth-1:0] free_one_idx, read_idx;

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
      .blocked_i         (blocked),
      .find_line_i       (find_line),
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
      .valid_o           (valid),
      .done_o            (done),
      .failed_o          (failed),
      .walk_owned_o      (walk_owned),
      .walk_o            (walk),
      .line_o            (line),
      .free_walk_i       (free_walk),
      .free_walk_idx_i   (free_walk_idx),
      .free_one_i        (free_one),
      .free_one_idx_i    (free_one_idx),
      .read_i            (read),
      .read_idx_i        (read_idx),
      .read_data_o       (read_data),
      .retry_pass_o      (retry_pass)
  );

  // entries as the users see them
  logic [NumMshrs-1:0] held_q, owned_q, zero_q, wanted_q, sent_q, erred_q, fetched_q;
  logic [NumMshrs-1:0][WalkIdxWidth-1:0] owner_q;
  meta_id_t [NumMshrs-1:0] line_q;
  logic [NumMshrs-1:0][DataWidth-1:0] data_q;

  logic fill_take, walk_take, issue_take;
  logic [NumMshrs-1:0] frees, busy, fresh;

  assign fill_take = fill_alloc && fill_alloc_ready;
  assign walk_take = walk_alloc && walk_alloc_ready;
  assign issue_take = issue_valid && issue_ready;
  assign busy = wanted_q | sent_q;

  // entries held for parked operations stay out of allocation
  logic [NumMshrs-1:0] available;
  assign available = ~held_q & ~blocked;

  always_comb begin
    fresh = '0;
    if (fill_take) fresh[fill_alloc_idx] = 1'b1;
    for (int l = 0; l < WalkLines; l++) begin
      if (walk_take && walk_alloc_need[l]) fresh[walk_alloc_idx[l]] = 1'b1;
    end
    for (int i = 0; i < NumMshrs; i++) begin
      frees[i] = (free_one && free_one_idx == MshrIdxWidth'(i))
          || (free_walk && held_q[i] && owned_q[i] && owner_q[i] == free_walk_idx);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      owned_q <= '0;
      zero_q <= '0;
      wanted_q <= '0;
      sent_q <= '0;
      erred_q <= '0;
      fetched_q <= '0;
      owner_q <= '0;
      line_q <= '0;
      data_q <= '0;
    end else begin
      for (int i = 0; i < NumMshrs; i++) begin
        if (issue_take && issue_idx == MshrIdxWidth'(i)) begin
          wanted_q[i] <= 1'b0;
          sent_q[i]   <= 1'b1;
        end
        if (fill_valid && fill_idx == MshrIdxWidth'(i)) begin
          sent_q[i] <= 1'b0;
          if (fill_err) erred_q[i] <= 1'b1;
          fetched_q[i] <= !fill_err;
          wanted_q[i]  <= fill_err && !erred_q[i];
          if (!fill_err) data_q[i] <= fill_data;
        end
        if (fill_take && fill_alloc_idx == MshrIdxWidth'(i)) begin
          held_q[i] <= 1'b1;
          owned_q[i] <= 1'b0;
          zero_q[i] <= 1'b0;
          wanted_q[i] <= 1'b1;
          erred_q[i] <= 1'b0;
          fetched_q[i] <= 1'b0;
          line_q[i] <= fill_alloc_line;
        end
        for (int l = 0; l < WalkLines; l++) begin
          if (walk_take && walk_alloc_need[l] && walk_alloc_idx[l] == MshrIdxWidth'(i)) begin
            held_q[i] <= 1'b1;
            owned_q[i] <= 1'b1;
            owner_q[i] <= walk_alloc_walk;
            zero_q[i] <= walk_alloc_zero[l];
            wanted_q[i] <= !walk_alloc_zero[l];
            erred_q[i] <= 1'b0;
            fetched_q[i] <= 1'b0;
            line_q[i] <= walk_alloc_line[l];
          end
        end
        if (frees[i]) held_q[i] <= 1'b0;
      end
    end
  end

  // stimulus, drawn between clock edges from the entries held
  int unsigned fill_percent, walk_percent, answer_percent, free_percent;
  int unsigned full_cycles, walks_big, retries, fills_both, reads_checked;

  function automatic meta_id_t pool_line(input int unsigned n);
    meta_id_t id;
    id = '0;
    id.is_mac = n[0];
    id.id = MetaIdWidth'(n * 37);
    return id;
  endfunction

  function automatic logic line_held(input meta_id_t id);
    for (int i = 0; i < NumMshrs; i++) if (held_q[i] && line_q[i] == id) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    logic [NumWalks-1:0] walk_busy, walk_quiet, walk_holds;
    int unsigned need, room, pick;
    logic [NumMshrs-1:0] out;

    fill_alloc = 1'b0;
    fill_alloc_line = '0;
    walk_alloc = 1'b0;
    walk_alloc_walk = '0;
    walk_alloc_need = '0;
    walk_alloc_zero = '0;
    walk_alloc_line = '0;
    fill_valid = 1'b0;
    fill_idx = '0;
    fill_err = 1'b0;
    fill_data = '0;
    free_walk = 1'b0;
    free_walk_idx = '0;
    free_one = 1'b0;
    free_one_idx = '0;
    read = 1'b0;
    read_idx = '0;
    issue_ready = ($urandom_range(99, 0) < 70);
    for (int p = 0; p < NumFindPorts; p++)
    find_line[p] = pool_line($urandom_range(PoolLines - 1, 0));

    if (rst_n) begin
      walk_busy  = '0;
      walk_holds = '0;
      walk_quiet = '1;
      for (int i = 0; i < NumMshrs; i++) begin
        if (held_q[i] && owned_q[i]) begin
          walk_holds[owner_q[i]] = 1'b1;
          if (busy[i]) walk_quiet[owner_q[i]] = 1'b0;
        end
      end
      walk_busy = walk_holds;

      // a single fill of a line that no entry holds
      if (fill_alloc_ready && $urandom_range(99, 0) < fill_percent) begin
        fill_alloc_line = pool_line($urandom_range(PoolLines - 1, 0));
        fill_alloc = !line_held(fill_alloc_line);
      end

      // a walk of up to nine distinct lines that fits into the free entries
      if ($urandom_range(99, 0) < walk_percent) begin
        pick = $urandom_range(NumWalks - 1, 0);
        room = free_count;
        need = 0;
        if (!walk_busy[pick]) begin
          walk_alloc_walk = WalkIdxWidth'(pick);
          for (int l = 0; l < WalkLines; l++) begin
            meta_id_t id;
            logic repeated;
            id = pool_line($urandom_range(PoolLines - 1, 0));
            repeated = line_held(id);
            for (int m = 0; m < l; m++) begin
              if (walk_alloc_need[m] && walk_alloc_line[m] == id) repeated = 1'b1;
            end
            if (!repeated && need < room && $urandom_range(99, 0) < 60) begin
              walk_alloc_need[l] = 1'b1;
              walk_alloc_line[l] = id;
              walk_alloc_zero[l] = ($urandom_range(99, 0) < 15);
              need++;
            end
          end
          walk_alloc = (need != 0);
        end
      end

      // memory answers a random read that is out
      out = sent_q;
      if (out != '0 && $urandom_range(99, 0) < answer_percent) begin
        pick = $urandom_range(NumMshrs - 1, 0);
        while (!out[pick]) pick = (pick + 1) % NumMshrs;
        fill_valid = 1'b1;
        fill_idx   = MshrIdxWidth'(pick);
        fill_err   = ($urandom_range(99, 0) < 12);
        for (int w = 0; w < DataWidth / 32; w++) fill_data[w*32+:32] = $urandom;
      end

      // releases of finished entries and walks
      if ($urandom_range(99, 0) < free_percent) begin
        pick = $urandom_range(NumMshrs - 1, 0);
        if (held_q[pick] && !owned_q[pick] && !busy[pick]) begin
          free_one = 1'b1;
          free_one_idx = MshrIdxWidth'(pick);
        end
      end
      if ($urandom_range(99, 0) < free_percent) begin
        pick = $urandom_range(NumWalks - 1, 0);
        if (walk_holds[pick] && walk_quiet[pick]) begin
          free_walk = 1'b1;
          free_walk_idx = WalkIdxWidth'(pick);
        end
      end

      read = ($urandom_range(99, 0) < 50);
      read_idx = MshrIdxWidth'($urandom_range(NumMshrs - 1, 0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked <= '0;
      fill_percent <= 30;
      walk_percent <= 30;
      answer_percent <= 40;
      free_percent <= 30;
      full_cycles <= 0;
      walks_big <= 0;
      retries <= 0;
      fills_both <= 0;
      reads_checked <= 0;
    end else begin
      if ($urandom_range(99, 0) < 5) begin
        blocked[$urandom_range(NumMshrs-1, 0)] <= ($urandom_range(99, 0) < 30);
      end
      if ($urandom_range(499, 0) == 0) begin
        fill_percent   <= $urandom_range(100, 0);
        walk_percent   <= $urandom_range(100, 0);
        answer_percent <= $urandom_range(100, 10);
        free_percent   <= $urandom_range(100, 5);
      end
      full_cycles <= full_cycles + (available == '0);
      walks_big <= walks_big + (walk_take && $countones(walk_alloc_need) >= 5);
      retries <= retries + (fill_valid && !fill_err && erred_q[fill_idx]);
      fills_both <= fills_both + (fill_alloc && walk_alloc);
      reads_checked <= reads_checked + (read && held_q[read_idx] && fetched_q[read_idx]);
    end
  end

  // allocation
  mshr_fill_takes_free :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> available[fill_alloc_idx]);

  mshr_fill_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fill_alloc_ready == (available != '0));

  mshr_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) == $countones(available));

  mshr_walk_takes_free :
  assert property (@(posedge clk) disable iff (!rst_n) walk_take |-> $countones(
      fresh
  ) == $countones(
      walk_alloc_need
  ) + 32'(fill_take) && (fresh & ~available) == '0);

  property walk_line_placed(int l);
    logic [MshrIdxWidth-1:0] entry
    ;
    meta_id_t id
    ;
    logic zero;
    (walk_take && walk_alloc_need[l],
    entry = walk_alloc_idx[l]
    ,
    id = walk_alloc_line[l]
    ,
    zero = walk_alloc_zero[l]
    ) |=> valid[entry] && line[entry] == id && walk_owned[entry] && done[entry] == zero;
  endproperty

  for (genvar l = 0; l < WalkLines; l++) begin : gen_walk_line
    mshr_walk_line_placed :
    assert property (@(posedge clk) disable iff (!rst_n) walk_line_placed(l));
  end

  // entries and their lines
  mshr_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid == held_q);

  for (genvar i = 0; i < NumMshrs; i++) begin : gen_entry
    mshr_line_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      held_q[i] |-> line[i] == line_q[i] && walk_owned[i] == owned_q[i]
                    && (!owned_q[i] || walk[i] == owner_q[i]));

    for (genvar j = i + 1; j < NumMshrs; j++) begin : gen_other
      mshr_line_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        held_q[i] && held_q[j] |-> line_q[i] != line_q[j]);
    end

    mshr_found :
    assert property (@(posedge clk) disable iff (!rst_n)
      held_q[i] && line_q[i] == find_line[0] |-> find_hit[0] && find_idx[0] == i);

    // reads out and the status they leave
    mshr_one_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(wanted_q[i] && sent_q[i]) && (!busy[i] || (held_q[i] && !zero_q[i])));

    mshr_status :
    assert property (@(posedge clk) disable iff (!rst_n)
      held_q[i] |-> done[i] == (!busy[i] && (zero_q[i] || fetched_q[i]))
                    && failed[i] == (!busy[i] && !zero_q[i] && !fetched_q[i]));
  end

  mshr_found_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    find_hit[0] |-> held_q[find_idx[0]] && line_q[find_idx[0]] == find_line[0]);

  mshr_issue_wanted :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid == (wanted_q != '0) && (!issue_valid || (wanted_q[issue_idx]
                                                         && issue_line == line_q[issue_idx])));

  property read_not_repeated;
    logic [MshrIdxWidth-1:0] entry;
    (issue_take,
    entry = issue_idx
    ) |=> !(issue_valid && issue_idx == entry) until_with (fill_valid && fill_idx == entry);
  endproperty

  mshr_read_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n) read_not_repeated);

  // fetched data
  property data_kept;
    logic [DataWidth-1:0] expected;
    (read && held_q[read_idx] && fetched_q[read_idx] && !(fill_valid && fill_idx == read_idx),
    expected = data_q[read_idx]
    ) |=> read_data == expected;
  endproperty

  mshr_data_kept :
  assert property (@(posedge clk) disable iff (!rst_n) data_kept);

  mshr_retry_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid |-> retry_pass == (!fill_err && erred_q[fill_idx]));

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (full_cycles < 100 || walks_big < 50 || retries < 50
        || fills_both < 20 || reads_checked < 1000) begin
      $display("full %0d, large walks %0d, retries %0d, fills %0d, reads %0d", full_cycles,
               walks_big, retries, fills_both, reads_checked);
      $error("stimulus too weak");
    end else begin
      $display("TEST PASSED mcache_mshr (%0d cycles full, %0d large walks, %0d retries)",
               full_cycles, walks_big, retries);
    end
    $finish;
  end

endmodule
