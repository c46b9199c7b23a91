module fv_front_order
  import ang_pkg::*;
  import ang_front_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   check_valid_i,
    input logic [SIdMaxWidth-1:0] check_id_i,
    input logic [            1:0] check_path_i,
    input logic                   commit_i,
    input logic                   release_valid_i,
    input logic [SIdMaxWidth-1:0] release_id_i,
    input logic [SIdMaxWidth-1:0] watch_i
);

  localparam int unsigned CountMax = (1 << OrderCountWidth) - 1;
  localparam int unsigned IdLimit = 16;

  logic check_ok;
  front_path_e check_path;

  assign check_path = front_path_e'(check_path_i);

  ang_front_order u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_valid_i  (check_valid_i),
      .check_id_i     (check_id_i),
      .check_path_i   (check_path),
      .check_ok_o     (check_ok),
      .commit_i       (commit_i),
      .release_valid_i(release_valid_i),
      .release_id_i   (release_id_i)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // responses outstanding per entry, as the response side has released them
  logic [OrderEntries-1:0][OrderCountWidth-1:0] left;
  always_comb begin
    for (int i = 0; i < OrderEntries; i++) begin
      left[i] = u_order.count_q[i] - OrderCountWidth'(u_order.release_valid_q && u_order.release_q[i]);
    end
  end

  // requests are committed only when checked, and a response is released
  // only for an id with responses outstanding
  logic release_outstanding;
  always_comb begin
    release_outstanding = 1'b0;
    for (int i = 0; i < OrderEntries; i++) begin
      if (u_order.valid_q[i] && u_order.id_q[i] == release_id_i) begin
        release_outstanding = 1'b1;
        if (rst_ni && release_valid_i) assume (left[i] != '0);
      end
    end
    if (rst_ni && commit_i) assume (check_ok);
    if (rst_ni && release_valid_i) assume (release_outstanding);
    assume (check_path_i != 2'd3);

    // ids are only compared, so sixteen of them show every case. With
    // full-width ids the solver stalled on the equalities
    assume (check_id_i < IdLimit && release_id_i < IdLimit && watch_i < IdLimit);
  end

  // responses outstanding for one followed id, and their path
  logic [SIdMaxWidth-1:0] watch_q;
  logic [OrderCountWidth:0] out_q;
  front_path_e path_q;
  logic watch_commit, watch_release;

  assign watch_commit  = commit_i && check_id_i == watch_i;
  assign watch_release = release_valid_i && release_id_i == watch_i;

  always_ff @(posedge clk_i) watch_q <= watch_i;
  always_comb if (!initial_q) assume (watch_i == watch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q  <= '0;
      path_q <= PathBypass;
    end else begin
      out_q <= out_q + watch_commit - watch_release;
      if (watch_commit) path_q <= check_path;
    end
  end

  // entries that hold the followed id
  logic [OrderEntries-1:0] holds;
  always_comb begin
    for (int i = 0; i < OrderEntries; i++) begin
      holds[i] = u_order.valid_q[i] && u_order.id_q[i] == watch_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      // never on two paths at once
      if (check_valid_i && check_id_i == watch_q && out_q != 0 && check_path != path_q)
        assert (!check_ok);

      // the same path goes ahead while the count has room
      if (check_valid_i && check_id_i == watch_q && out_q != 0 && check_path == path_q
          && out_q < CountMax - 1)
        assert (check_ok);

      // an id with nothing outstanding waits only for a free entry
      if (check_valid_i && check_id_i == watch_q && holds == '0 && u_order.valid_q != '1)
        assert (check_ok);

      // nothing lost or counted twice, in one entry at most
      assert ((holds & (holds - 1'b1)) == '0);
      if (out_q != 0) assert (holds != '0);
      for (int i = 0; i < OrderEntries; i++) begin
        if (holds[i]) assert ({1'b0, left[i]} == out_q);
        if (holds[i]) assert (u_order.path_q[i] == path_q);
        assert (u_order.valid_q[i] == (u_order.count_q[i] != '0));
        if (u_order.release_valid_q && u_order.release_q[i]) assert (u_order.valid_q[i]);
      end

      // after the last release only the release in flight keeps the entry
      if (out_q == 0)
        assert ((holds & ~(u_order.release_q &{OrderEntries{u_order.release_valid_q}})) == '0);

      cover (out_q == 3 && watch_release);
      cover (check_valid_i && check_id_i == watch_q && holds == '0 && u_order.valid_q == '1);
      cover (check_valid_i && check_id_i == watch_q && out_q != 0 && check_path != path_q);
    end
  end

endmodule
