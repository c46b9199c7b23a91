module tb_ang_mac;

  import ang_pkg::*;
  import ang_crypto_pkg::*;

  localparam longint WatchdogCycles = 100000;
  localparam longint PowersLimit = 100;
  localparam int unsigned MaxErrors = 200;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned BurstLength = 256;

  class mac_op;
    bit [DataWidth-1:0] line;
    bit [BlockWidth-1:0] mask;
    bit [MacWidth-1:0] expected_tag;
    bit [MacTagWidth-1:0] tag;
    bit [BlockWidth-1:0] value;
    bit match;
    longint issue_cycle;
    string origin;

    function string describe();
      return $sformatf("%s request tag %0h issued %0d", origin, tag, issue_cycle);
    endfunction
  endclass

  // dut ports
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic hash_key_valid;
  logic [BlockWidth-1:0] hash_key;
  logic hash_key_ready;
  logic req_valid;
  logic req_ready;
  mac_req_t req;
  logic rsp_valid;
  mac_rsp_t rsp;

  ang_mac dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hash_key_valid_i(hash_key_valid),
    .hash_key_i(hash_key),
    .hash_key_ready_o(hash_key_ready),
    .req_valid_i(req_valid),
    .req_ready_o(req_ready),
    .req_i(req),
    .rsp_valid_o(rsp_valid),
    .rsp_o(rsp)
  );

  always #5 clk_i = ~clk_i;

  longint cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // testbench state
  string test_name;
  bit checks_armed;
  int unsigned errors;
  string first_error;
  mac_op expect_at[longint];
  mac_op held;
  int unsigned tag_next;
  int unsigned rate;
  bit traffic_on;

  int reset_cycles_left;
  bit pulse_due;
  bit [BlockWidth-1:0] h_next;
  bit [BlockWidth-1:0] h_current;
  bit h_given;
  bit powers_pending;
  longint pulse_cycle;
  longint powers_delay_max;
  bit last_accepted;

  int unsigned issued;
  int unsigned checked;
  int unsigned matches_seen;
  int unsigned refused;
  int unsigned early_refusals;
  string measurements[$];

  // interface checks
  assert_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_armed)
                   !$isunknown({hash_key_ready, req_ready, rsp_valid}))
  else fail($sformatf("cycle %0d: unknown control output", cycle));

  assert_quiet_in_reset :
  assert property (@(posedge clk_i) disable iff (!checks_armed)
                   !rst_ni |-> !(hash_key_ready || req_ready || rsp_valid))
  else fail($sformatf("cycle %0d: output active during reset", cycle));

  assert_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rsp_valid && $isunknown(rsp)))
  else fail($sformatf("cycle %0d: unknown bits in a valid response", cycle));

  function automatic void fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MaxReports) $display("ERROR %s", message);
    if ($test$plusargs("first_error")) begin
      $display("TEST FAILED at the first error");
      $fatal(1, "stopped at the first error");
    end
  endfunction

  // requests
  function automatic bit [BlockWidth-1:0] h_for_new_requests();
    return pulse_due ? h_next : h_current;
  endfunction

  function automatic mac_op make_op(input string origin);
    mac_op op = new();
    bit [MacWidth-1:0] right;
    op.line = random_line();
    op.mask = ($urandom_range(3) == 0) ? '0 : random_block();
    op.tag = tag_next[MacTagWidth-1:0];
    tag_next++;
    op.origin = origin;
    right = trunc56(ghash_line(h_for_new_requests(), op.line) ^ op.mask);
    case ($urandom_range(3))
      0, 1: op.expected_tag = right;
      2: op.expected_tag = right ^ (56'd1 << $urandom_range(MacWidth - 1));
      default: op.expected_tag = trunc56(random_block());
    endcase
    return op;
  endfunction

  function automatic void drive_idle();
    bit [2*DataWidth-1:0] junk;
    junk = {random_line(), random_line()};
    hash_key_valid = 1'b0;
    hash_key = junk[DataWidth+:BlockWidth];
    req_valid = 1'b0;
    req = junk[$bits(mac_req_t)-1:0];
  endfunction

  function automatic void reset_model();
    expect_at.delete();
    held = null;
    h_given = 1'b0;
    powers_pending = 1'b0;
    pulse_due = 1'b0;
  endfunction

  function automatic void check_outputs();
    mac_op op;
    if (!rst_ni) return;
    if (!expect_at.exists(cycle)) begin
      if (rsp_valid !== 1'b0) begin
        fail($sformatf("cycle %0d: response valid=%b with none due, tag %0h", cycle, rsp_valid,
                       rsp.tag));
      end
      return;
    end
    op = expect_at[cycle];
    expect_at.delete(cycle);
    if (rsp_valid !== 1'b1) begin
      fail($sformatf("cycle %0d: response missing for %s", cycle, op.describe()));
      return;
    end
    checked++;
    matches_seen += rsp.match;
    if (rsp.tag !== op.tag || rsp.value !== op.value || rsp.tag56 !== trunc56(op.value) ||
        rsp.match !== op.match) begin
      fail($sformatf(
           "cycle %0d: %s\n  expected value %0h tag56 %0h match %b tag %0h\n  seen     value %0h tag56 %0h match %b tag %0h",
           cycle, op.describe(), op.value, trunc56(op.value), op.match, op.tag, rsp.value,
           rsp.tag56, rsp.match, rsp.tag));
    end
  endfunction

  function automatic void drive_inputs();
    drive_idle();

    if (reset_cycles_left > 0) begin
      if (rst_ni) begin
        rst_ni = 1'b0;
        reset_model();
      end
      reset_cycles_left--;
      hash_key_valid = 1'($urandom_range(1));
      req_valid = 1'($urandom_range(1));
      return;
    end
    if (!rst_ni) begin
      rst_ni = 1'b1;
      h_next = random_block();
      pulse_due = 1'b1;
      held = make_op("first-cycle");
    end

    if (held == null && traffic_on && $urandom_range(99) < rate) held = make_op("random");
    if (held != null) begin
      req_valid = 1'b1;
      req.line = held.line;
      req.mask = held.mask;
      req.expected = held.expected_tag;
      req.tag = held.tag;
    end
  endfunction

  function automatic void sample_handshakes(input bit pulse);
    last_accepted = 1'b0;
    if (!rst_ni) begin
      if (hash_key_ready !== 1'b0 || req_ready !== 1'b0 || rsp_valid !== 1'b0) begin
        fail($sformatf("cycle %0d: output active or unknown while reset is asserted", cycle));
      end
      return;
    end

    if (!h_given) begin
      if (hash_key_ready !== 1'b0) fail($sformatf("cycle %0d: hash_key_ready before any hash key", cycle));
      if (req_ready !== 1'b0) fail($sformatf("cycle %0d: req_ready before any hash key", cycle));
    end else if (powers_pending) begin
      if (hash_key_ready === 1'b1) begin
        powers_pending = 1'b0;
        if (cycle - pulse_cycle > powers_delay_max) powers_delay_max = cycle - pulse_cycle;
      end else if (cycle - pulse_cycle > PowersLimit) begin
        fail($sformatf("hash_key_ready not asserted %0d cycles after the hash key", PowersLimit));
        powers_pending = 1'b0;
      end
      if (powers_pending && req_ready !== 1'b0) begin
        fail($sformatf("cycle %0d: req_ready while the powers of H are computed", cycle));
      end
    end
    if (h_given && !powers_pending && !pulse && (hash_key_ready !== 1'b1 || req_ready !== 1'b1)) begin
      fail($sformatf("cycle %0d: stall with the powers ready (hash_key_ready=%b, req_ready=%b)",
                     cycle, hash_key_ready, req_ready));
    end

    if (req_valid) begin
      if (req_ready === 1'b1) begin
        held.issue_cycle = cycle;
        held.value = ghash_line(h_current, held.line) ^ held.mask;
        held.match = trunc56(held.value) == held.expected_tag;
        expect_at[cycle+longint'(MacLatency)] = held;
        held = null;
        issued++;
        last_accepted = 1'b1;
      end else begin
        refused++;
        if (!h_given || powers_pending) early_refusals++;
      end
    end

    if (pulse) begin
      h_current = h_next;
      h_given = 1'b1;
      powers_pending = 1'b1;
      pulse_cycle = cycle;
      pulse_due = 1'b0;
    end
  endfunction

  // one process reports and ends the run
  event finish_event;
  string finish_reason;

  task automatic finish_test(input string reason);
    finish_reason = reason;
    ->finish_event;
    wait (0);
  endtask

  initial begin
    @(finish_event);
    if (finish_reason != "") fail(finish_reason);
    foreach (measurements[index]) $display("measured: %s", measurements[index]);
    $display("requests %0d, responses checked %0d (%0d matching), refused %0d (%0d before the powers)",
             issued, checked, matches_seen, refused, early_refusals);
    $display("hash_key_ready at most %0d cycles after the hash key", powers_delay_max);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1, "%s failed", test_name);
    end
  end

  // the only caller of the per-cycle functions
  event cycle_done;
  bit pulse_request;

  initial begin
    bit pulse;
    forever begin
      @(negedge clk_i);
      checks_armed = 1'b1;
      check_outputs();
      drive_inputs();
      pulse = pulse_request && rst_ni;
      pulse_request = 1'b0;
      if (pulse) begin
        hash_key_valid = 1'b1;
        hash_key = h_next;
      end
      #1;
      sample_handshakes(pulse);
      if (cycle > WatchdogCycles) begin
        finish_reason = $sformatf("watchdog: %0d cycles", WatchdogCycles);
        ->finish_event;
      end else if (errors >= MaxErrors) begin
        finish_reason = "too many errors";
        ->finish_event;
      end
      ->cycle_done;
    end
  end

  task automatic tick(input bit pulse = 1'b0);
    pulse_request = pulse;
    @(cycle_done);
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic drain();
    longint waited = 0;
    traffic_on = 1'b0;
    while (held != null || expect_at.num() != 0) begin
      tick();
      if (++waited > PowersLimit) finish_test("timed out draining the unit");
    end
  endtask

  // the hash key arrives as a single-cycle pulse, as from the cipher unit
  task automatic give_hash_key(input int idle_before);
    longint waited = 0;
    if (!pulse_due) begin
      h_next = random_block();
      pulse_due = 1'b1;
    end
    run(idle_before);
    tick(1'b1);
    while (powers_pending) begin
      tick();
      if (++waited > PowersLimit) finish_test("timed out waiting for the powers of H");
    end
  endtask

  task automatic reset_unit(input int cycles);
    reset_cycles_left = cycles;
    tick();
    while (!rst_ni) tick();
  endtask

  task automatic traffic(input int cycles, input int percent);
    rate = percent;
    traffic_on = 1'b1;
    run(cycles);
  endtask

  initial begin
    int random_cycles;
    int accepted;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "ang_mac";
    if (!$value$plusargs("random_cycles=%d", random_cycles)) random_cycles = 10000;
    reference_check();
    if (MacLatency != 2) finish_test("package MAC latency differs from 2");
    drive_idle();
    reset_model();

    // power-up reset, with a request waiting from the first cycle
    reset_cycles_left = 5;
    tick();
    while (!rst_ni) tick();
    give_hash_key($urandom_range(2, 8));
    drain();

    // one request every cycle
    rate = 100;
    traffic_on = 1'b1;
    accepted = 0;
    for (int n = 0; n < BurstLength; n++) begin
      tick();
      accepted += last_accepted;
    end
    drain();
    measurements.push_back($sformatf("%0d requests accepted in %0d cycles at full rate", accepted,
                                     BurstLength));
    if (accepted != BurstLength) fail("requests refused at full rate");

    // random gaps
    traffic(random_cycles / 2, 60);
    drain();

    // H reloaded, requests presented right after the pulse
    h_next = random_block();
    pulse_due = 1'b1;
    run(2);
    tick(1'b1);
    traffic(random_cycles / 4, 80);

    // reset in mid-stream, then requests wait for the new H
    reset_unit(1 + $urandom_range(3));
    traffic($urandom_range(3, 12), 100);
    give_hash_key(0);
    traffic(random_cycles / 4, 70);
    drain();

    // H reloaded once more after traffic
    give_hash_key(1);
    traffic(400, 90);
    drain();

    finish_test("");
  end

endmodule
