module tb_tracker_rob;

  import ang_pkg::*;

  localparam int unsigned NumIds = 8;
  localparam int unsigned SerialWidth = BeatCountWidth;
  localparam int unsigned NumSerials = 1 << SerialWidth;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;

  always #5 clk = ~clk;

  logic head_valid, alloc, next_valid, complete_valid, complete_zero, complete_poison;
  logic [RobIdxWidth-1:0] head_idx, next_idx, complete_idx;
  logic [SIdMaxWidth-1:0] alloc_id;
  logic [SerialWidth-1:0] alloc_serial;
  axi_resp_e complete_resp;
  logic [DataWidth-1:0] complete_data;
  logic prot_r_valid, prot_r_ready;
  prot_r_t prot_r;
  logic [1:0] epoch_busy;

  // each allocation carries its serial number in the beat count, so every
  // line that leaves names itself
  ang_tracker_rob u_rob (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .head_valid_o     (head_valid),
      .head_idx_o       (head_idx),
      .alloc_i          (alloc),
      .alloc_id_i       (alloc_id),
      .alloc_beats_i    (alloc_serial),
      .alloc_last_i     (alloc_serial[0]),
      .alloc_epoch_i    (1'b0),
      .next_valid_i     (next_valid),
      .next_idx_i       (next_idx),
      .complete_valid_i (complete_valid),
      .complete_idx_i   (complete_idx),
      .complete_resp_i  (complete_resp),
      .complete_poison_i(complete_poison),
      .complete_zero_i  (complete_zero),
      .complete_data_i  (complete_data),
      .complete_lane_i  (cycles[0]),
      .complete_lane_data_i(cycles[0] ? complete_data : ~complete_data),
      .complete_held_data_i(cycles[0] ? ~complete_data : complete_data),
      .prot_r_valid_o   (prot_r_valid),
      .prot_r_ready_i   (prot_r_ready),
      .prot_r_o         (prot_r),
      .epoch_busy_o     (epoch_busy)
  );

  function automatic logic [DataWidth-1:0] pattern(input logic [SerialWidth-1:0] serial);
    return {(DataWidth / 16) {7'h5a, serial}};
  endfunction

  // entries as the tracker sees them
  logic [RobDepth-1:0] busy_q, done_q;
  logic [SerialWidth-1:0] serial_of_q[RobDepth];
  logic [SerialWidth-1:0] serial_q;
  logic zero_of_q[NumSerials];
  logic notice_q;
  logic [RobIdxWidth-1:0] notice_idx_q;

  // oldest line not yet sent, per id
  logic [SerialWidth-1:0] order_q[NumIds][$];
  logic [SerialWidth-1:0] oldest[NumIds];
  int unsigned alloc_total_q[NumIds], send_total_q[NumIds];

  always_comb begin
    for (int i = 0; i < NumIds; i++) oldest[i] = (order_q[i].size() != 0) ? order_q[i][0] : '0;
  end

  // random choices are drawn at the clock edge
  int unsigned alloc_roll, complete_roll, ready_roll, pick, ready_percent, alloc_percent;
  logic [SIdMaxWidth-1:0] id_roll;
  logic zero_roll, poison_roll;

  always_ff @(posedge clk) begin
    alloc_roll <= $urandom_range(99, 0);
    complete_roll <= $urandom_range(99, 0);
    ready_roll <= $urandom_range(99, 0);
    pick <= $urandom_range(RobDepth - 1, 0);
    id_roll <= SIdMaxWidth'($urandom_range(NumIds - 1, 0));
    zero_roll <= ($urandom_range(7, 0) == 0);
    poison_roll <= ($urandom_range(7, 0) == 0);
  end

  logic [RobIdxWidth-1:0] chosen;
  logic chosen_valid;

  always_comb begin
    alloc = rst_n && head_valid && (alloc_roll < alloc_percent);
    alloc_id = id_roll;
    alloc_serial = serial_q;
    prot_r_ready = rst_n && (ready_roll < ready_percent);

    // one line not yet completed or announced, from a random start
    chosen_valid = 1'b0;
    chosen = '0;
    for (int i = RobDepth - 1; i >= 0; i--) begin
      automatic int unsigned entry = (pick + i) % RobDepth;
      if (busy_q[entry] && !done_q[entry] && !(notice_q && notice_idx_q == RobIdxWidth'(entry))) begin
        chosen_valid = 1'b1;
        chosen = RobIdxWidth'(entry);
      end
    end

    // announced lines complete a cycle later, and some complete unannounced
    complete_valid = notice_q || (chosen_valid && complete_roll < 15);
    complete_idx = notice_q ? notice_idx_q : chosen;
    next_valid = rst_n && chosen_valid && complete_roll >= 50
                 && !(complete_valid && complete_idx == chosen);
    next_idx = chosen;
    complete_zero = zero_roll;
    complete_poison = poison_roll;
    complete_resp = poison_roll ? RespSlvErr : RespOkay;
    complete_data = complete_zero ? '0 : pattern(serial_of_q[complete_idx]);
  end

  logic send, drain = 1'b0;
  int unsigned sends, held_sends, phase;
  assign send = prot_r_valid && prot_r_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      done_q <= '0;
      serial_q <= '0;
      notice_q <= 1'b0;
      notice_idx_q <= '0;
      sends <= 0;
      held_sends <= 0;
      phase <= 0;
      ready_percent <= 80;
      alloc_percent <= 60;
      for (int i = 0; i < NumIds; i++) begin
        order_q[i].delete();
        alloc_total_q[i] <= 0;
        send_total_q[i]  <= 0;
      end
    end else begin
      phase <= phase + 1;
      if (drain) begin
        ready_percent <= 100;
        alloc_percent <= 0;
      end else if (phase % 500 == 0) begin
        ready_percent <= $urandom_range(100, 5);
        alloc_percent <= $urandom_range(100, 20);
      end
      notice_q <= next_valid;
      notice_idx_q <= next_idx;
      if (complete_valid) begin
        done_q[complete_idx] <= 1'b1;
        zero_of_q[serial_of_q[complete_idx]] <= complete_zero;
      end
      if (send) begin
        busy_q[u_rob.out_idx_q] <= 1'b0;
        void'(order_q[prot_r.id].pop_front());
        send_total_q[prot_r.id] <= send_total_q[prot_r.id] + 1;
        sends <= sends + 1;
        held_sends <= held_sends + u_rob.out_held_q;
      end
      if (alloc) begin
        busy_q[head_idx] <= 1'b1;
        done_q[head_idx] <= 1'b0;
        serial_of_q[head_idx] <= serial_q;
        serial_q <= serial_q + 1'b1;
        order_q[alloc_id].push_back(serial_q);
        alloc_total_q[alloc_id] <= alloc_total_q[alloc_id] + 1;
      end
    end
  end

  // lines of one id leave in allocation order, each once, with their data
  rob_id_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    send |-> prot_r.id < NumIds && prot_r.beats == oldest[prot_r.id]);

  // a line can leave in the cycle that it completes
  logic expect_zero;
  assign expect_zero = (complete_valid && complete_idx == u_rob.out_idx_q) ? complete_zero
                                                                         : zero_of_q[prot_r.beats];

  rob_line_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    send |-> prot_r.data == (expect_zero ? '0 : pattern(
      prot_r.beats
  )) && prot_r.last == prot_r.beats[0]);

  property line_leaves_in_turn;
    logic [SIdMaxWidth-1:0] id;
    int unsigned ticket;
    logic [SerialWidth-1:0] serial;
    (alloc, id = alloc_id, ticket = alloc_total_q[alloc_id], serial = alloc_serial)
    |=> (send && prot_r.id == id && send_total_q[id] == ticket) [-> 1] ##0 prot_r.beats == serial;
  endproperty

  rob_leaves_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) line_leaves_in_turn);

  rob_sends_complete_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
    send |-> done_q[u_rob.out_idx_q] || (complete_valid && complete_idx == u_rob.out_idx_q));

  property output_held;
    prot_r_valid && !prot_r_ready |=> prot_r_valid && $stable(prot_r);
  endproperty

  rob_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) output_held);

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);

    // drain, then every line must have left
    @(negedge clk) drain = 1'b1;
    repeat (2000) @(posedge clk);
    if (busy_q != '0) $error("lines left in the buffer: %b", busy_q);
    if (sends < 5000 || held_sends < 100) begin
      $error("stimulus too weak: %0d lines sent, %0d from the held output", sends, held_sends);
    end else begin
      $display("TEST PASSED tracker_rob");
    end
    $finish;
  end

endmodule
