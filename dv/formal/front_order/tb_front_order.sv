module tb_front_order;

  import ang_pkg::*;
  import ang_front_pkg::*;

  localparam int unsigned NumIds = 1 << SIdMaxWidth;
  localparam int unsigned CountMax = (1 << OrderCountWidth) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;

  always #5 clk = ~clk;

  logic check_valid, check_ok, commit, release_valid;
  logic [SIdMaxWidth-1:0] check_id, release_id;
  front_path_e check_path;

  ang_front_order u_order (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .check_valid_i  (check_valid),
      .check_id_i     (check_id),
      .check_path_i   (check_path),
      .check_ok_o     (check_ok),
      .commit_i       (commit),
      .release_valid_i(release_valid),
      .release_id_i   (release_id)
  );

  // responses outstanding per id, their path, and an id whose last response
  // was released in the previous cycle
  int unsigned out_q[NumIds];
  front_path_e path_q[NumIds];
  logic [NumIds-1:0] lingering_q;
  int unsigned ids_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumIds; i++) begin
        out_q[i]  <= 0;
        path_q[i] <= PathBypass;
      end
      lingering_q <= '0;
    end else begin
      lingering_q <= '0;
      if (commit && release_valid && check_id == release_id) begin
        path_q[check_id] <= check_path;
      end else begin
        if (commit) begin
          out_q[check_id]  <= out_q[check_id] + 1;
          path_q[check_id] <= check_path;
        end
        if (release_valid) begin
          out_q[release_id] <= out_q[release_id] - 1;
          lingering_q[release_id] <= (out_q[release_id] == 1);
        end
      end
    end
  end

  always_comb begin
    ids_held = 0;
    for (int i = 0; i < NumIds; i++) ids_held += (out_q[i] != 0 || lingering_q[i]);
  end

  // a few ids collide often, and bursts of many ids fill the table. A
  // checked request waits at random before it is taken
  int unsigned id_span, commit_percent, release_percent;
  int unsigned release_pick, commit_roll, release_roll;
  int unsigned blocked_checks, full_checks, commits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_id <= '0;
      check_path <= PathBypass;
      id_span <= 4;
      commit_percent <= 50;
      release_percent <= 50;
      release_pick <= 0;
      commit_roll <= 0;
      release_roll <= 0;
    end else begin
      if ($urandom_range(199, 0) == 0) begin
        id_span <= ($urandom_range(1, 0) != 0) ? 4 : 48;
        commit_percent <= $urandom_range(100, 20);
        release_percent <= $urandom_range(100, 0);
      end
      release_pick <= $urandom_range(NumIds - 1, 0);
      commit_roll  <= $urandom_range(99, 0);
      release_roll <= $urandom_range(99, 0);
      if (!check_valid || commit || $urandom_range(7, 0) == 0) begin
        check_valid <= ($urandom_range(3, 0) != 0);
        check_id <= ($urandom_range(
            9, 0
        ) == 0) ? SIdMaxWidth'($urandom) : SIdMaxWidth'($urandom_range(
            id_span - 1, 0
        ));
        check_path <= front_path_e'($urandom_range(2, 0));
      end
    end
  end

  always_comb begin
    commit = rst_n && check_valid && check_ok && (commit_roll < commit_percent);
    release_valid = 1'b0;
    release_id = '0;
    if (rst_n && (release_roll < release_percent)) begin
      for (int i = NumIds - 1; i >= 0; i--) begin
        if (out_q[(release_pick+i)%NumIds] != 0) begin
          release_valid = 1'b1;
          release_id = SIdMaxWidth'((release_pick + i) % NumIds);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_checks <= 0;
      full_checks <= 0;
      commits <= 0;
    end else begin
      blocked_checks <= blocked_checks
          + (check_valid && out_q[check_id] != 0 && check_path != path_q[check_id]);
      full_checks <= full_checks + (check_valid && ids_held == OrderEntries);
      commits <= commits + commit;
    end
  end

  order_no_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid && out_q[check_id] != 0 && check_path != path_q[check_id] |-> !check_ok);

  order_same_path_goes :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid && out_q[check_id] != 0 && check_path == path_q[check_id]
    && out_q[check_id] < CountMax - 1 |-> check_ok);

  order_idle_id_goes :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid && out_q[check_id] == 0 && !lingering_q[check_id] && ids_held < OrderEntries
    |-> check_ok);

  order_table_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid && out_q[check_id] == 0 && !lingering_q[check_id] && ids_held == OrderEntries
    |-> !check_ok);

  for (genvar i = 0; i < OrderEntries; i++) begin : gen_entry
    // the count of an entry, less a release in flight, is what its id has out
    order_entry_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_order.valid_q[i] |-> u_order.count_q[i]
          - OrderCountWidth'(u_order.release_valid_q && u_order.release_q[i])
          == OrderCountWidth'(out_q[u_order.id_q[i]]));

    order_entry_path :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_order.valid_q[i] && out_q[u_order.id_q[i]] != 0 |-> u_order.path_q[i] == path_q[u_order.id_q[i]]);
  end

  order_entries_match_ids :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(u_order.valid_q) == ids_held);

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (blocked_checks < 100 || full_checks < 10 || commits < 5000) begin
      $error("stimulus too weak: %0d crossing checks, %0d with the table full, %0d commits",
             blocked_checks, full_checks, commits);
    end else begin
      $display("TEST PASSED front_order");
    end
    $finish;
  end

endmodule
