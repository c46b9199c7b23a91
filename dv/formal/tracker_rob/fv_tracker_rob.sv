module fv_tracker_rob
  import ang_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      alloc_i,
    input logic [   SIdMaxWidth-1:0] alloc_id_i,
    input logic [BeatCountWidth-1:0] alloc_beats_i,
    input logic                      alloc_last_i,
    input logic                      alloc_epoch_i,
    input logic                      next_valid_i,
    input logic [   RobIdxWidth-1:0] next_idx_i,
    input logic                      plain_valid_i,
    input logic [   RobIdxWidth-1:0] plain_idx_i,
    input logic [               1:0] complete_resp_i,
    input logic                      complete_poison_i,
    input logic                      complete_zero_i,
    input logic [     DataWidth-1:0] complete_data_i,
    input logic                      complete_lane_i,
    input logic [     DataWidth-1:0] complete_other_i,
    input logic                      prot_r_ready_i,
    input logic                      pick_i,
    input logic [   SIdMaxWidth-1:0] watch_i
);

  localparam int unsigned IdLimit = 4;
  localparam int unsigned CountWidth = RobIdxWidth + 2;

  logic head_valid;
  logic [RobIdxWidth-1:0] head_idx;
  logic prot_r_valid;
  prot_r_t prot_r;
  logic [1:0] epoch_busy;

  // a completion follows its notice by one cycle, and plain completions come
  // without one
  logic notice_q, complete_valid;
  logic [RobIdxWidth-1:0] notice_idx_q, complete_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_q <= 1'b0;
      notice_idx_q <= '0;
    end else begin
      notice_q <= next_valid_i;
      notice_idx_q <= next_idx_i;
    end
  end

  assign complete_valid = notice_q || plain_valid_i;
  assign complete_idx   = notice_q ? notice_idx_q : plain_idx_i;

  ang_tracker_rob u_rob (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_valid_o     (head_valid),
      .head_idx_o       (head_idx),
      .alloc_i          (alloc_i),
      .alloc_id_i       (alloc_id_i),
      .alloc_beats_i    (alloc_beats_i),
      .alloc_last_i     (alloc_last_i),
      .alloc_epoch_i    (alloc_epoch_i),
      .next_valid_i     (next_valid_i),
      .next_idx_i       (next_idx_i),
      .complete_valid_i (complete_valid),
      .complete_idx_i   (complete_idx),
      .complete_resp_i  (axi_resp_e'(complete_resp_i)),
      .complete_poison_i(complete_poison_i),
      .complete_zero_i  (complete_zero_i),
      .complete_data_i  (complete_data_i),
      // the data comes from the lane or from the held slot data, and the
      // source not chosen carries any other value
      .complete_lane_i  (complete_lane_i),
      .complete_lane_data_i(complete_lane_i ? complete_data_i : complete_other_i),
      .complete_held_data_i(complete_lane_i ? complete_other_i : complete_data_i),
      .prot_r_valid_o   (prot_r_valid),
      .prot_r_ready_i   (prot_r_ready_i),
      .prot_r_o         (prot_r),
      .epoch_busy_o     (epoch_busy)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  logic send;
  assign send = prot_r_valid && prot_r_ready_i;

  // allocation only at a free head, one completion per allocated line, and
  // zeros with a zero line. Ids are only compared, so four of them show every
  // case
  always_comb begin
    if (rst_ni) begin
      if (alloc_i) assume (head_valid);
      if (next_valid_i) begin
        assume (32'(next_idx_i) < RobDepth);
        assume (u_rob.valid_q[next_idx_i] && !u_rob.done_q[next_idx_i]);
        assume (!(complete_valid && complete_idx == next_idx_i));
      end
      if (plain_valid_i) begin
        assume (32'(plain_idx_i) < RobDepth);
        assume (!notice_q && u_rob.valid_q[plain_idx_i] && !u_rob.done_q[plain_idx_i]);
      end
      if (complete_valid && complete_zero_i) assume (complete_data_i == '0);
    end
    assume (alloc_id_i < IdLimit && watch_i < IdLimit);
  end

  logic [SIdMaxWidth-1:0] watch_q;
  always_ff @(posedge clk_i) watch_q <= watch_i;
  always_comb if (!initial_q) assume (watch_i == watch_q);

  // lines of the followed id in the buffer
  logic watch_alloc, watch_send;
  logic [CountWidth-1:0] outstanding_q;

  assign watch_alloc = alloc_i && alloc_id_i == watch_i;
  assign watch_send  = send && prot_r.id == watch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) outstanding_q <= '0;
    else outstanding_q <= outstanding_q + watch_alloc - watch_send;
  end

  // one followed line, with its entry, the lines of its id ahead of it, and
  // what it was allocated and completed with
  logic followed_q, done_q, queued_q, take;
  logic [RobIdxWidth-1:0] idx_q;
  logic [CountWidth-1:0] ahead_q;
  logic [BeatCountWidth-1:0] beats_q;
  logic last_q, zero_q, poison_q;
  logic [1:0] resp_q;
  logic [DataWidth-1:0] data_q;

  assign take = pick_i && watch_alloc && !followed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      followed_q <= 1'b0;
      done_q <= 1'b0;
      queued_q <= 1'b0;
      idx_q <= '0;
      ahead_q <= '0;
    end else if (take) begin
      followed_q <= 1'b1;
      done_q <= 1'b0;
      idx_q <= head_idx;
      ahead_q <= outstanding_q - watch_send;
      queued_q <= (outstanding_q - watch_send) != 0;
    end else if (followed_q) begin
      if (send && u_rob.out_idx_q == idx_q) followed_q <= 1'b0;
      else if (watch_send) ahead_q <= ahead_q - 1'b1;
      if (complete_valid && complete_idx == idx_q) done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      beats_q <= alloc_beats_i;
      last_q  <= alloc_last_i;
    end
    if (followed_q && complete_valid && complete_idx == idx_q) begin
      zero_q   <= complete_zero_i;
      poison_q <= complete_poison_i;
      resp_q   <= complete_resp_i;
      data_q   <= complete_data_i;
    end
  end

  // a line can leave in the cycle that it completes, straight from the lanes
  logic completing, expect_zero, expect_poison;
  logic [1:0] expect_resp;
  logic [DataWidth-1:0] expect_data;

  assign completing = complete_valid && complete_idx == idx_q;
  assign expect_zero = completing ? complete_zero_i : zero_q;
  assign expect_poison = completing ? complete_poison_i : poison_q;
  assign expect_resp = completing ? complete_resp_i : resp_q;
  assign expect_data = completing ? complete_data_i : data_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      // lines of one id leave in allocation order, each once, when complete
      if (followed_q && send && u_rob.out_idx_q == idx_q) begin
        assert (ahead_q == 0 && (done_q || completing));
        assert (prot_r.id == watch_q && prot_r.beats == beats_q && prot_r.last == last_q);
        assert (prot_r.resp == axi_resp_e'(expect_resp) && prot_r.poison == expect_poison);
        assert (prot_r.data == (expect_zero ? '0 : expect_data));
      end
      if (followed_q && watch_send && u_rob.out_idx_q != idx_q) assert (ahead_q != 0);
      if (followed_q) assert (u_rob.valid_q[idx_q] && ahead_q < outstanding_q);

      cover (followed_q && send && u_rob.out_idx_q == idx_q && queued_q);
      cover (followed_q && send && u_rob.out_idx_q == idx_q && u_rob.out_held_q);
    end
  end

endmodule
