module tb_ang_aes;

  import ang_pkg::*;
  import ang_crypto_pkg::*;
  import ang_aes_tb_pkg::*;

`ifdef ANG_TB_AES128_ONLY
  localparam bit EnableAes256 = 1'b0;
`else
  localparam bit EnableAes256 = 1'b1;
`endif

  localparam longint WatchdogCycles = 200000;
  localparam longint KeyEventLimit = 300;
  localparam int unsigned MaxErrors = 200;
  localparam int unsigned BurstLength = 64;
  localparam longint LoadBusy128 = 10;
  localparam longint LoadBusy256 = 13;
  localparam longint HashKeyDelay = longint'(pad_latency(1'b0)) + 1;
  localparam longint HashKeyDelayMax = HashKeyDelay + 4;

  typedef enum int {
    SizeMixed,
    Size128,
    Size256
  } size_policy_e;

  typedef enum int {
    KiNone,
    KiPresented,
    KiComputing,
    KiReady
  } ki_state_e;

  // dut ports
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic key_load_valid;
  logic key_load_ready;
  key_load_t key_load;
  logic key_zero_valid;
  logic key_zero_ready;
  logic [KeyIdWidth-1:0] key_zero_id;
  logic integrity_key_valid;
  logic integrity_key_ready;
  logic [IntegrityKeyWidth-1:0] integrity_key;
  logic keys_ready;
  logic hash_key_valid;
  logic [BlockWidth-1:0] hash_key;
  logic lane_issue_valid;
  logic lane_issue_ready;
  lane_issue_t lane_issue;
  lane_payload_t lane_payload;
  logic lane_result_valid;
  lane_result_t lane_result;
  logic pad_req_valid;
  logic pad_req_ready;
  pad_req_t pad_req;
  logic pad_rsp_valid;
  pad_rsp_t pad_rsp;

  ang_aes #(
    .EnableAes256(EnableAes256)
  ) dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .key_load_valid_i(key_load_valid),
    .key_load_ready_o(key_load_ready),
    .key_load_i(key_load),
    .key_zero_valid_i(key_zero_valid),
    .key_zero_ready_o(key_zero_ready),
    .key_zero_id_i(key_zero_id),
    .integrity_key_valid_i(integrity_key_valid),
    .integrity_key_ready_o(integrity_key_ready),
    .integrity_key_i(integrity_key),
    .keys_ready_o(keys_ready),
    .hash_key_valid_o(hash_key_valid),
    .hash_key_o(hash_key),
    .lane_issue_valid_i(lane_issue_valid),
    .lane_issue_ready_o(lane_issue_ready),
    .lane_issue_i(lane_issue),
    .lane_payload_i(lane_payload),
    .lane_result_valid_o(lane_result_valid),
    .lane_result_o(lane_result),
    .pad_req_valid_i(pad_req_valid),
    .pad_req_ready_o(pad_req_ready),
    .pad_req_i(pad_req),
    .pad_rsp_valid_o(pad_rsp_valid),
    .pad_rsp_o(pad_rsp)
  );

  always #5 clk_i = ~clk_i;

  longint cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // testbench state
  aes_scoreboard sb = new();
  aes_slot slots[NumKeys];
  string test_name;
  string fixtures;
  bit checks_armed;

  size_policy_e size_policy;
  int unsigned lane_rate;
  int unsigned pad_rate;
  int unsigned key_rate;
  int unsigned zero_slot_rate;
  bit traffic_on;
  lane_op lane_directed[$];
  pad_op pad_directed[$];

  lane_op lane_held;
  lane_op lane_payload_due;
  pad_op pad_held;
  bit lane_last_accepted;
  bit pad_last_accepted;
  int unsigned lane_tag_next;
  int unsigned pad_tag_next;

  int reset_cycles_left;
  longint reset_release_cycle;
  bit keys_ready_seen;
  int keys_ready_delay = -1;

  bit load_presented;
  key_load_t load_payload;
  int load_slot = -1;
  int load_wait_slot = -1;
  bit load_wait_aes256;
  longint load_handshake_cycle;
  longint load_busy[2] = '{-1, -1};
  bit zero_presented;
  int zero_slot = -1;
  int zero_wait_slot = -1;
  longint zero_handshake_cycle;

  ki_state_e ki_state;
  bit [IntegrityKeyWidth-1:0] ki_value;
  bit [IntegrityKeyWidth-1:0] ki_next;
  bit [BlockWidth-1:0] h_expected;
  longint ki_handshake_cycle;
  longint h_seen_cycle = -100;
  longint h_delay_max;

  int unsigned lane_issued[3];
  int unsigned pad_issued[2];
  int unsigned lane_refused;
  int unsigned lane_held_back;
  int unsigned pad_refused;
  int unsigned loads_done;
  int unsigned zeroizations_done;
  int unsigned reference_kats;
  int unsigned first_cycle_accepts;
  string measurements[$];

  // interface checks
  assert_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_armed)
                   !$isunknown({key_load_ready, key_zero_ready, integrity_key_ready, keys_ready,
                                hash_key_valid, lane_issue_ready, lane_result_valid,
                                pad_req_ready, pad_rsp_valid}))
  else sb.fail($sformatf("cycle %0d: unknown control output", cycle));

  assert_quiet_in_reset :
  assert property (@(posedge clk_i) disable iff (!checks_armed)
                   !rst_ni |-> !(key_load_ready || key_zero_ready || integrity_key_ready ||
                                 keys_ready || hash_key_valid || lane_issue_ready ||
                                 lane_result_valid || pad_req_ready || pad_rsp_valid))
  else sb.fail($sformatf("cycle %0d: output active during reset", cycle));

  assert_hash_key_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hash_key_valid |=> !hash_key_valid)
  else sb.fail($sformatf("cycle %0d: hash_key_valid longer than one cycle", cycle));

  assert_keys_ready_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keys_ready |=> keys_ready)
  else sb.fail($sformatf("cycle %0d: keys_ready fell outside reset", cycle));

  assert_results_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !((lane_result_valid && $isunknown(lane_result)) ||
                     (pad_rsp_valid && $isunknown(pad_rsp)) ||
                     (hash_key_valid && $isunknown(hash_key))))
  else sb.fail($sformatf("cycle %0d: unknown bits in a valid result", cycle));

  // stimulus helpers
  function automatic bit slot_held(input int id);
    return (lane_held != null && lane_held.key_id == id) ||
           (pad_held != null && pad_held.key_sel == PadKeyTweak && pad_held.key_id == id);
  endfunction

  function automatic int pick_slot(input size_policy_e policy);
    int candidates[$];
    bit want_zero;
    want_zero = $urandom_range(99) < zero_slot_rate;
    for (int id = 0; id < NumKeys; id++) begin
      if (slots[id].busy || slots[id].usable_from > cycle) continue;
      if (slots[id].loaded == want_zero) continue;
      if (policy == Size128 && slots[id].aes256) continue;
      if (policy == Size256 && !slots[id].aes256) continue;
      candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic lane_op make_lane_op(input int id, input lane_op_e kind, input string origin);
    lane_op op = new();
    op.op = kind;
    op.key_id = id;
    op.data = random_line();
    op.tweak = random_block();
    op.tag = lane_tag_next[LaneTagWidth-1:0];
    lane_tag_next++;
    op.origin = origin;
    op.predict(slots[id]);
    return op;
  endfunction

  function automatic pad_op make_pad_op(input int id, input bit integrity, input string origin);
    pad_op op = new();
    op.key_id = id;
    op.block = random_block();
    op.tag = pad_tag_next[PadTagWidth-1:0];
    pad_tag_next++;
    op.origin = origin;
    if (integrity) op.predict_integrity_key(ki_value);
    else op.predict_tweak_key(slots[id]);
    return op;
  endfunction

  function automatic lane_op next_lane_op();
    int id;
    if (lane_directed.size() > 0) return lane_directed.pop_front();
    if (!traffic_on || $urandom_range(99) >= lane_rate) return null;
    id = pick_slot(size_policy);
    if (id < 0) return null;
    return make_lane_op(id, lane_op_e'($urandom_range(2)), "random");
  endfunction

  function automatic pad_op next_pad_op();
    int id;
    if (pad_directed.size() > 0) return pad_directed.pop_front();
    if (!traffic_on || $urandom_range(99) >= pad_rate) return null;
    if (ki_state == KiReady && size_policy != Size256 && $urandom_range(3) == 0) begin
      return make_pad_op(0, 1'b1, "random");
    end
    id = pick_slot(size_policy);
    if (id < 0) return null;
    return make_pad_op(id, 1'b0, "random");
  endfunction

  function automatic int pick_key_target();
    int id;
    for (int attempt = 0; attempt < 8; attempt++) begin
      id = $urandom_range(NumKeys - 1);
      if (!slots[id].busy && !slot_held(id)) return id;
    end
    return -1;
  endfunction

  // key channels
  function automatic void present_load(input int id, input bit size256,
                                       input bit [KeyWidth-1:0] k1, input bit [KeyWidth-1:0] k2);
    load_presented = 1'b1;
    load_slot = id;
    slots[id].busy = 1'b1;
    load_payload.key_id = id[KeyIdWidth-1:0];
    load_payload.aes256 = size256;
    load_payload.data_key = k1;
    load_payload.tweak_key = k2;
  endfunction

  // an AES-128 load carries random upper halves, which the unit must ignore
  function automatic void present_random_load(input int id);
    bit size256;
    size256 = EnableAes256 && ($urandom_range(1) == 1);
    present_load(id, size256, random_key(1'b1), random_key(1'b1));
  endfunction

  function automatic void present_zero(input int id);
    zero_presented = 1'b1;
    zero_slot = id;
    slots[id].busy = 1'b1;
  endfunction

  // the cycle process drives the channel at the next falling edge, so a
  // phase that calls this between that edge and the rising one cannot slip a
  // handshake past the sampling
  function automatic void present_integrity(input bit [IntegrityKeyWidth-1:0] value);
    ki_state = KiPresented;
    ki_next = value;
  endfunction

  function automatic void reset_model();
    foreach (slots[id]) slots[id].clear();
    sb.flush();
    lane_held = null;
    lane_payload_due = null;
    pad_held = null;
    lane_directed.delete();
    pad_directed.delete();
    keys_ready_seen = 1'b0;
    load_presented = 1'b0;
    load_wait_slot = -1;
    zero_presented = 1'b0;
    zero_wait_slot = -1;
    ki_state = KiNone;
    h_seen_cycle = -100;
  endfunction

  // every input is driven every cycle, with random values where it is idle
  function automatic void drive_idle();
    bit [2*DataWidth-1:0] junk;
    junk = {random_line(), random_line()};
    key_load_valid = 1'b0;
    key_load = junk[$bits(key_load_t)-1:0];
    key_zero_valid = 1'b0;
    key_zero_id = junk[DataWidth+:KeyIdWidth];
    integrity_key_valid = 1'b0;
    integrity_key = junk[DataWidth+64+:IntegrityKeyWidth];
    lane_issue_valid = 1'b0;
    lane_issue = junk[DataWidth+200+:$bits(lane_issue_t)];
    junk = {random_line(), random_line()};
    lane_payload = junk[$bits(lane_payload_t)-1:0];
    pad_req_valid = 1'b0;
    pad_req = junk[DataWidth+200+:$bits(pad_req_t)];
  endfunction

  // per-cycle checks of the outputs, before the inputs change
  function automatic void check_outputs();
    if (!rst_ni) return;
    sb.check_lane(cycle, lane_result_valid, lane_result);
    sb.check_pad(cycle, pad_rsp_valid, pad_rsp);

    if (keys_ready === 1'b1 && !keys_ready_seen) begin
      keys_ready_seen = 1'b1;
      keys_ready_delay = int'(cycle - reset_release_cycle);
      if (keys_ready_delay != NumKeys) begin
        sb.fail($sformatf("keys_ready %0d cycles after reset, expected %0d", keys_ready_delay,
                          NumKeys));
      end
    end
    if (!keys_ready_seen && cycle - reset_release_cycle > 4 * NumKeys) begin
      sb.fail($sformatf("keys_ready not asserted %0d cycles after reset", 4 * NumKeys));
      keys_ready_seen = 1'b1;
    end

    if (hash_key_valid === 1'b1) begin
      if (ki_state != KiComputing) begin
        sb.fail($sformatf("cycle %0d: hash_key_valid with no integrity key handshake before it",
                          cycle));
      end else begin
        if (hash_key !== h_expected) begin
          sb.fail($sformatf("cycle %0d: hash key %0h, expected AES_Ki(0) = %0h", cycle, hash_key,
                            h_expected));
        end
        if (cycle - ki_handshake_cycle > h_delay_max) h_delay_max = cycle - ki_handshake_cycle;
        if (cycle - ki_handshake_cycle < HashKeyDelay ||
            cycle - ki_handshake_cycle > HashKeyDelayMax) begin
          sb.fail($sformatf("cycle %0d: hash key %0d cycles after the handshake, expected %0d to %0d",
                            cycle, cycle - ki_handshake_cycle, HashKeyDelay, HashKeyDelayMax));
        end
        ki_state = KiReady;
        h_seen_cycle = cycle;
      end
    end else if (ki_state == KiComputing && cycle > ki_handshake_cycle &&
                 integrity_key_ready !== 1'b0) begin
      sb.fail($sformatf("cycle %0d: integrity_key_ready high before the hash key", cycle));
    end
    if (ki_state == KiComputing && cycle - ki_handshake_cycle > KeyEventLimit) begin
      sb.fail($sformatf("hash key not presented %0d cycles after the integrity key load",
                        KeyEventLimit));
      ki_state = KiReady;
    end

    if (load_wait_slot >= 0 && cycle > load_handshake_cycle) begin
      if (key_load_ready === 1'b1) begin
        slots[load_wait_slot].usable_from = cycle + 1;
        slots[load_wait_slot].busy = 1'b0;
        load_busy[load_wait_aes256] = cycle - load_handshake_cycle - 1;
        if (load_busy[load_wait_aes256] != (load_wait_aes256 ? LoadBusy256 : LoadBusy128)) begin
          sb.fail($sformatf("cycle %0d: key_load_ready low %0d cycles after an %s load, expected %0d",
                            cycle, load_busy[load_wait_aes256],
                            load_wait_aes256 ? "aes256" : "aes128",
                            load_wait_aes256 ? LoadBusy256 : LoadBusy128));
        end
        load_wait_slot = -1;
      end else if (cycle - load_handshake_cycle > KeyEventLimit) begin
        sb.fail($sformatf("key_load_ready low %0d cycles after a load", KeyEventLimit));
        load_wait_slot = -1;
      end
    end
    if (zero_wait_slot >= 0 && cycle > zero_handshake_cycle) begin
      if (key_zero_ready === 1'b1 && key_load_ready === 1'b1) begin
        slots[zero_wait_slot].usable_from = cycle + 1;
        slots[zero_wait_slot].busy = 1'b0;
        zero_wait_slot = -1;
      end else if (cycle - zero_handshake_cycle > KeyEventLimit) begin
        sb.fail($sformatf("key ports not ready %0d cycles after a zeroization", KeyEventLimit));
        zero_wait_slot = -1;
      end
    end
  endfunction

  function automatic void drive_inputs();
    drive_idle();

    // reset, asserted mid-cycle and released mid-cycle
    if (reset_cycles_left > 0) begin
      if (rst_ni) begin
        rst_ni = 1'b0;
        reset_model();
      end
      reset_cycles_left--;
      key_load_valid = 1'($urandom_range(1));
      key_zero_valid = 1'($urandom_range(1));
      integrity_key_valid = 1'($urandom_range(1));
      lane_issue_valid = 1'($urandom_range(1));
      pad_req_valid = 1'($urandom_range(1));
      return;
    end
    if (!rst_ni) begin
      rst_ni = 1'b1;
      reset_release_cycle = cycle;
      first_cycle_probes();
    end

    if (lane_payload_due != null) begin
      lane_payload.data = lane_payload_due.data;
      lane_payload.tweak = lane_payload_due.t;
      lane_payload.tag = lane_payload_due.tag;
      lane_payload_due = null;
    end

    // the issuer keeps result cycles apart, as the tracker does
    if (lane_held == null) lane_held = next_lane_op();
    if (lane_held != null &&
        !sb.lane_expect.exists(cycle + longint'(lane_latency(lane_held.aes256)))) begin
      lane_issue_valid = 1'b1;
      lane_issue.op = lane_held.op;
      lane_issue.key_id = lane_held.key_id[KeyIdWidth-1:0];
    end

    if (pad_held == null) pad_held = next_pad_op();
    if (pad_held != null) begin
      pad_req_valid = 1'b1;
      pad_req.key_sel = pad_held.key_sel;
      pad_req.key_id = pad_held.key_id[KeyIdWidth-1:0];
      pad_req.block = pad_held.block;
      pad_req.tag = pad_held.tag;
    end

    if (!load_presented && load_wait_slot < 0 && keys_ready_seen && traffic_on &&
        $urandom_range(999) < key_rate) begin
      int id = pick_key_target();
      if (id >= 0 && id != zero_slot) present_random_load(id);
    end
    if (!zero_presented && zero_wait_slot < 0 && keys_ready_seen && traffic_on &&
        $urandom_range(999) < key_rate / 3) begin
      int id = pick_key_target();
      if (id >= 0 && !(load_presented && id == load_slot)) present_zero(id);
    end

    if (load_presented) begin
      key_load_valid = 1'b1;
      key_load = load_payload;
    end
    if (zero_presented) begin
      key_zero_valid = 1'b1;
      key_zero_id = zero_slot[KeyIdWidth-1:0];
    end
    if (ki_state == KiPresented) begin
      integrity_key_valid = 1'b1;
      integrity_key = ki_next;
    end
  endfunction

  // the first cycle after reset carries a lane issue and a pad request to
  // never-loaded slots, and a key load. The issues may be refused until
  // keys_ready, but once taken they compute with the all-zero key. The load
  // must wait for keys_ready.
  function automatic void first_cycle_probes();
    int lane_slot;
    int pad_slot;
    int key_slot;
    lane_slot = $urandom_range(NumKeys - 1);
    pad_slot = $urandom_range(NumKeys - 1);
    key_slot = (lane_slot + 1 + $urandom_range(NumKeys - 3)) % NumKeys;
    if (key_slot == pad_slot) pad_slot = lane_slot;
    lane_held = make_lane_op(lane_slot, lane_op_e'($urandom_range(2)), "first-cycle");
    pad_held = make_pad_op(pad_slot, 1'b0, "first-cycle");
    present_random_load(key_slot);
  endfunction

  // handshakes of this cycle, seen with the inputs settled
  function automatic void sample_handshakes();
    bit expected_ready;
    longint exit_cycle;

    lane_last_accepted = 1'b0;
    pad_last_accepted = 1'b0;
    if (!rst_ni) begin
      if (key_load_ready !== 1'b0 || key_zero_ready !== 1'b0 || integrity_key_ready !== 1'b0 ||
          lane_issue_ready !== 1'b0 || pad_req_ready !== 1'b0 || keys_ready !== 1'b0 ||
          hash_key_valid !== 1'b0 || lane_result_valid !== 1'b0 || pad_rsp_valid !== 1'b0) begin
        sb.fail($sformatf("cycle %0d: output active or unknown while reset is asserted", cycle));
      end
      return;
    end

    // H may take the pad lane from its handshake cycle on
    if (integrity_key_valid && integrity_key_ready === 1'b1 && ki_state == KiPresented) begin
      ki_value = ki_next;
      h_expected = aes_encrypt(1'b0, {{(KeyWidth - IntegrityKeyWidth) {1'b0}}, ki_value}, '0);
      ki_state = KiComputing;
      ki_handshake_cycle = cycle;
    end

    if (lane_held != null && !lane_issue_valid) lane_held_back++;
    if (lane_issue_valid) begin
      exit_cycle = cycle + longint'(lane_latency(lane_held.aes256));
      expected_ready = keys_ready_seen;
      if (keys_ready_seen && lane_issue_ready !== expected_ready) begin
        sb.fail($sformatf("cycle %0d: lane_issue_ready=%b, expected %b for %s", cycle,
                          lane_issue_ready, expected_ready, lane_held.describe()));
      end
      if (lane_issue_ready === 1'b1) begin
        lane_held.issue_cycle = cycle;
        if (sb.lane_expect.exists(exit_cycle)) begin
          sb.fail($sformatf("cycle %0d: %s accepted into result cycle %0d, already taken by %s",
                            cycle, lane_held.describe(), exit_cycle,
                            sb.lane_expect[exit_cycle].describe()));
        end else begin
          sb.lane_expect[exit_cycle] = lane_held;
        end
        if (lane_held.origin == "first-cycle" && !keys_ready_seen) first_cycle_accepts++;
        lane_issued[lane_held.op]++;
        lane_payload_due = lane_held;
        lane_held = null;
        lane_last_accepted = 1'b1;
      end else begin
        lane_refused++;
      end
    end

    if (pad_req_valid) begin
      exit_cycle = cycle + longint'(pad_latency(pad_held.aes256));
      expected_ready = !sb.pad_expect.exists(exit_cycle);
      if (keys_ready_seen && ki_state != KiComputing && cycle > h_seen_cycle + 1 &&
          pad_req_ready !== expected_ready) begin
        sb.fail($sformatf("cycle %0d: pad_req_ready=%b, expected %b for %s", cycle, pad_req_ready,
                          expected_ready, pad_held.describe()));
      end
      if (pad_req_ready === 1'b1) begin
        pad_held.issue_cycle = cycle;
        if (sb.pad_expect.exists(exit_cycle)) begin
          sb.fail($sformatf("cycle %0d: %s accepted into result cycle %0d, already taken by %s",
                            cycle, pad_held.describe(), exit_cycle,
                            sb.pad_expect[exit_cycle].describe()));
        end else begin
          sb.pad_expect[exit_cycle] = pad_held;
        end
        if (pad_held.origin == "first-cycle" && !keys_ready_seen) first_cycle_accepts++;
        pad_issued[pad_held.key_sel]++;
        pad_held = null;
        pad_last_accepted = 1'b1;
      end else begin
        pad_refused++;
      end
    end

    if (key_load_valid && key_load_ready === 1'b1) begin
      if (keys_ready !== 1'b1) begin
        sb.fail($sformatf("cycle %0d: key load accepted before keys_ready", cycle));
      end
      slots[load_slot].load(key_load.aes256, key_load.data_key, key_load.tweak_key);
      load_presented = 1'b0;
      load_wait_slot = load_slot;
      load_wait_aes256 = key_load.aes256;
      load_handshake_cycle = cycle;
      load_slot = -1;
      loads_done++;
    end

    if (key_zero_valid && key_zero_ready === 1'b1) begin
      if (keys_ready !== 1'b1) begin
        sb.fail($sformatf("cycle %0d: zeroization accepted before keys_ready", cycle));
      end
      slots[zero_slot].clear();
      slots[zero_slot].busy = 1'b1;
      zero_presented = 1'b0;
      zero_wait_slot = zero_slot;
      zero_handshake_cycle = cycle;
      zero_slot = -1;
      zeroizations_done++;
    end

  endfunction

  // one process reports and ends the run, so the report exists once
  event finish_event;
  string finish_reason;

  task automatic finish_test(input string reason);
    finish_reason = reason;
    ->finish_event;
    wait (0);
  endtask

  initial begin
    @(finish_event);
    if (finish_reason != "") sb.fail(finish_reason);
    foreach (measurements[index]) $display("measured: %s", measurements[index]);
    $display("lane operations: xts encrypt %0d, xts decrypt %0d, ecb %0d, checked %0d, refused %0d, held back %0d",
             lane_issued[0], lane_issued[1], lane_issued[2], sb.lane_checked, lane_refused,
             lane_held_back);
    $display("pad requests: tweak key %0d, integrity key %0d, checked %0d, refused %0d",
             pad_issued[0], pad_issued[1], sb.pad_checked, pad_refused);
    $display("key loads %0d, zeroizations %0d, known answers %0d, first-cycle accepts %0d",
             loads_done, zeroizations_done, reference_kats, first_cycle_accepts);
    $display("aes128 latency: lanes %0d to %0d, pad lane %0d to %0d cycles", sb.lane_latency_min[0],
             sb.lane_latency_max[0], sb.pad_latency_min[0], sb.pad_latency_max[0]);
    if (EnableAes256) begin
      $display("aes256 latency: lanes %0d to %0d, pad lane %0d to %0d cycles",
               sb.lane_latency_min[1], sb.lane_latency_max[1], sb.pad_latency_min[1],
               sb.pad_latency_max[1]);
    end
    $display("keys_ready %0d cycles after reset, hash key at most %0d cycles after its handshake",
             keys_ready_delay, h_delay_max);
    $display("key_load_ready low %0d cycles after an aes128 load", load_busy[0]);
    if (EnableAes256) $display("key_load_ready low %0d cycles after an aes256 load", load_busy[1]);
    if (sb.errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, sb.errors, sb.first_error);
      $fatal(1, "%s failed", test_name);
    end
  end

  // the cycle process is the only caller of the per-cycle functions, and the
  // phases below wait for its event
  event cycle_done;

  initial begin
    forever begin
      @(negedge clk_i);
      checks_armed = 1'b1;
      check_outputs();
      drive_inputs();
      #1;
      sample_handshakes();
      if (cycle > WatchdogCycles) begin
        finish_reason = $sformatf("watchdog: %0d cycles", WatchdogCycles);
        ->finish_event;
      end else if (sb.errors >= MaxErrors) begin
        finish_reason = "too many errors";
        ->finish_event;
      end
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic drain();
    longint waited = 0;
    traffic_on = 1'b0;
    while (!(sb.empty() && lane_held == null && pad_held == null && lane_directed.size() == 0 &&
             pad_directed.size() == 0 && !load_presented && load_wait_slot < 0 &&
             !zero_presented && zero_wait_slot < 0 && ki_state inside {KiNone, KiReady})) begin
      tick();
      waited++;
      if (waited > KeyEventLimit) finish_test("timed out draining the unit");
    end
  endtask

  task automatic reset_unit(input int cycles);
    reset_cycles_left = cycles;
    tick();
    while (!rst_ni) tick();
  endtask

  // loads that the phase code waits for
  task automatic load_slot_now(input int id, input bit size256, input bit [KeyWidth-1:0] k1,
                               input bit [KeyWidth-1:0] k2);
    longint waited = 0;
    while (load_presented || load_wait_slot >= 0) begin
      tick();
      if (++waited > KeyEventLimit) finish_test("timed out waiting for the key load channel");
    end
    present_load(id, size256, k1, k2);
    while (load_presented || load_wait_slot >= 0 || slots[id].usable_from > cycle) begin
      tick();
      if (++waited > KeyEventLimit) finish_test("timed out loading a key");
    end
  endtask

  task automatic zero_slot_now(input int id);
    longint waited = 0;
    while (zero_presented || zero_wait_slot >= 0) begin
      tick();
      if (++waited > KeyEventLimit) finish_test("timed out waiting for the zeroization channel");
    end
    present_zero(id);
    while (zero_presented || zero_wait_slot >= 0 || slots[id].usable_from > cycle) begin
      tick();
      if (++waited > KeyEventLimit) finish_test("timed out zeroizing a key");
    end
  endtask

  task automatic load_integrity_now(input bit [IntegrityKeyWidth-1:0] value);
    longint waited = 0;
    present_integrity(value);
    while (ki_state != KiReady) begin
      tick();
      if (++waited > KeyEventLimit) finish_test("timed out loading the integrity key");
    end
  endtask

  task automatic wait_keys_ready();
    longint waited = 0;
    while (!keys_ready_seen) begin
      tick();
      if (++waited > 8 * NumKeys) finish_test("keys_ready never asserted");
    end
  endtask

  // phases
  task automatic check_zero_slots(input int count);
    int id;
    for (int n = 0; n < count; n++) begin
      id = pick_slot_never_loaded();
      if (id < 0) return;
      lane_directed.push_back(make_lane_op(id, LaneXtsEncrypt, "zero-key"));
      lane_directed.push_back(make_lane_op(id, LaneXtsDecrypt, "zero-key"));
      lane_directed.push_back(make_lane_op(id, LaneEcbEncrypt, "zero-key"));
      pad_directed.push_back(make_pad_op(id, 1'b0, "zero-key"));
    end
    drain();
  endtask

  function automatic int pick_slot_never_loaded();
    int candidates[$];
    for (int id = 0; id < NumKeys; id++) begin
      if (!slots[id].loaded && !slots[id].busy && slots[id].usable_from <= cycle) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  task automatic known_answers();
    int file;
    string line;
    int size256;
    int count;
    bit [DataWidth-1:0] text_key;
    bit [DataWidth-1:0] text_key2;
    bit [DataWidth-1:0] text_tweak;
    bit [DataWidth-1:0] text_plain;
    bit [DataWidth-1:0] text_cipher;
    bit [KeyWidth-1:0] k1;
    bit [KeyWidth-1:0] k2;
    bit [BlockWidth-1:0] tweak;
    bit [DataWidth-1:0] plain;
    bit [DataWidth-1:0] cipher;
    bit [DataWidth-1:0] mask;
    bit [DataWidth-1:0] reference;
    lane_op op;
    pad_op pad;
    int id;

    // FIPS 197 blocks through block 0 of an ECB line and through the pad lane
    file = $fopen({fixtures, "/fips197_appendix_c.txt"}, "r");
    if (file == 0) finish_test("cannot open fips197_appendix_c.txt");
    while ($fgets(line, file) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %h %h %h", size256, text_key, text_plain, text_cipher) != 4) begin
        finish_test($sformatf("unparsed known-answer line: %s", line));
      end
      if (size256 == 1 && !EnableAes256) continue;
      text_key = bytes_from_text(text_key, size256 != 0 ? 32 : 16);
      k1 = text_key[KeyWidth-1:0];
      plain = bytes_from_text(text_plain, 16);
      cipher = bytes_from_text(text_cipher, 16);
      if (aes_encrypt(size256 == 1, k1, plain[127:0]) !== cipher[127:0]) begin
        sb.fail("reference disagrees with FIPS 197");
      end
      id = $urandom_range(NumKeys - 1);
      load_slot_now(id, size256 == 1, k1, k1);
      op = make_lane_op(id, LaneEcbEncrypt, "fips197");
      op.data[127:0] = plain[127:0];
      op.predict(slots[id]);
      op.expected[127:0] = cipher[127:0];
      lane_directed.push_back(op);
      pad = make_pad_op(id, 1'b0, "fips197");
      pad.block = plain[127:0];
      pad.expected = cipher[127:0];
      pad_directed.push_back(pad);
      reference_kats++;
      drain();
    end
    $fclose(file);

    // IEEE 1619 lines through both directions of the data lanes
    file = $fopen({fixtures, "/ieee1619_annex_b.txt"}, "r");
    if (file == 0) finish_test("cannot open ieee1619_annex_b.txt");
    while ($fgets(line, file) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %h %h %h %d %h %h", size256, text_key, text_key2, text_tweak, count,
                  text_plain, text_cipher) != 7) begin
        finish_test($sformatf("unparsed known-answer line: %s", line));
      end
      if (size256 == 1 && !EnableAes256) continue;
      text_key = bytes_from_text(text_key, size256 != 0 ? 32 : 16);
      text_key2 = bytes_from_text(text_key2, size256 != 0 ? 32 : 16);
      text_tweak = bytes_from_text(text_tweak, 16);
      k1 = text_key[KeyWidth-1:0];
      k2 = text_key2[KeyWidth-1:0];
      tweak = text_tweak[BlockWidth-1:0];
      plain = bytes_from_text(text_plain, count);
      cipher = bytes_from_text(text_cipher, count);
      mask = '0;
      for (int k = 0; k < count; k++) mask[8*k+:8] = 8'hff;
      reference = xts_line(size256 == 1, 1'b0, k1, k2, tweak, plain);
      if ((reference & mask) !== cipher) sb.fail("reference disagrees with IEEE 1619");
      id = $urandom_range(NumKeys - 1);
      load_slot_now(id, size256 == 1, k1, k2);
      op = make_lane_op(id, LaneXtsEncrypt, "ieee1619");
      op.data = plain | (random_line() & ~mask);
      op.tweak = tweak;
      op.predict(slots[id]);
      op.expected = cipher;
      op.compare_mask = mask;
      lane_directed.push_back(op);
      op = make_lane_op(id, LaneXtsDecrypt, "ieee1619");
      op.data = cipher | (random_line() & ~mask);
      op.tweak = tweak;
      op.predict(slots[id]);
      op.expected = plain;
      op.compare_mask = mask;
      lane_directed.push_back(op);
      pad = make_pad_op(id, 1'b0, "ieee1619");
      pad.block = tweak;
      pad.predict_tweak_key(slots[id]);
      pad_directed.push_back(pad);
      reference_kats++;
      drain();
    end
    $fclose(file);
  endtask

  // back-to-back lines of one size on both lanes
  task automatic full_rate_single_size(input bit size256);
    int id;
    int accepted_lane = 0;
    int accepted_pad = 0;
    int first_checked;
    id = pick_slot(size256 ? Size256 : Size128);
    if (id < 0) begin
      id = (size256 ? 62 : 61);
      load_slot_now(id, size256, random_key(size256), random_key(size256));
    end
    for (int n = 0; n < BurstLength; n++) begin
      lane_directed.push_back(make_lane_op(id, lane_op_e'(n % 3), "full-rate"));
      pad_directed.push_back(make_pad_op(id, 1'b0, "full-rate"));
    end
    first_checked = sb.lane_checked;
    for (int n = 0; n < BurstLength; n++) begin
      tick();
      accepted_lane += lane_last_accepted;
      accepted_pad += pad_last_accepted;
    end
    if (accepted_lane != BurstLength || accepted_pad != BurstLength) begin
      sb.fail($sformatf("%s single size: %0d lane and %0d pad issues accepted in %0d cycles",
                        size256 ? "aes256" : "aes128", accepted_lane, accepted_pad,
                        BurstLength));
    end
    drain();
    measurements.push_back($sformatf(
                           "%s single size: %0d lines and %0d pad blocks accepted in %0d cycles",
                           size256 ? "aes256" : "aes128", accepted_lane, accepted_pad,
                           BurstLength));
    if (sb.lane_checked - first_checked != BurstLength) begin
      sb.fail("full-rate results lost");
    end
  endtask

  // an AES-128 issue whose result cycle an AES-256 issue holds waits until
  // the cycle is free, on the pad lane by its ready and on the data lanes
  // because the issuer holds it back. Every other issue is taken.
  task automatic size_conflicts();
    int id128;
    int id256;
    bit [4:0] refused;
    id128 = pick_slot(Size128);
    id256 = pick_slot(Size256);
    if (id128 < 0 || id256 < 0) finish_test("no slots for the size conflict test");

    // 256 then 128 four cycles later
    lane_directed.push_back(make_lane_op(id256, LaneXtsEncrypt, "conflict"));
    pad_directed.push_back(make_pad_op(id256, 1'b0, "conflict"));
    tick();
    run(3);
    lane_directed.push_back(make_lane_op(id128, LaneXtsDecrypt, "conflict"));
    pad_directed.push_back(make_pad_op(0, 1'b1, "conflict"));
    tick();
    if (lane_last_accepted || pad_last_accepted) begin
      sb.fail("aes128 issue four cycles after an aes256 issue was accepted");
    end
    tick();
    if (!lane_last_accepted || !pad_last_accepted) begin
      sb.fail("aes128 issue five cycles after an aes256 issue was refused");
    end
    drain();

    // 256, gap, 128 three cycles later, 256, 128: all taken
    lane_directed.push_back(make_lane_op(id256, LaneEcbEncrypt, "conflict"));
    tick();
    run(2);
    lane_directed.push_back(make_lane_op(id128, LaneXtsEncrypt, "conflict"));
    lane_directed.push_back(make_lane_op(id256, LaneXtsDecrypt, "conflict"));
    lane_directed.push_back(make_lane_op(id128, LaneEcbEncrypt, "conflict"));
    for (int n = 0; n < 3; n++) begin
      tick();
      if (!lane_last_accepted) sb.fail($sformatf("non-conflicting issue %0d refused", n));
    end
    drain();

    // four 256 issues then a 128 issue waits four cycles
    for (int n = 0; n < 4; n++) begin
      lane_directed.push_back(make_lane_op(id256, lane_op_e'(n % 3), "conflict"));
      pad_directed.push_back(make_pad_op(id256, 1'b0, "conflict"));
    end
    lane_directed.push_back(make_lane_op(id128, LaneXtsEncrypt, "conflict"));
    pad_directed.push_back(make_pad_op(id128, 1'b0, "conflict"));
    run(4);
    for (int n = 0; n < 5; n++) begin
      tick();
      refused[n] = !lane_last_accepted;
      if (lane_last_accepted != pad_last_accepted) begin
        sb.fail("data lanes and pad lane disagree on a size conflict");
      end
    end
    if (refused != 5'b01111) begin
      sb.fail($sformatf("aes128 after four aes256 issues: refusals %b (first cycle right), expected 01111",
                        refused));
    end
    drain();
    measurements.push_back("aes128 issue 4 cycles after an aes256 issue: waits, taken a cycle later");
    measurements.push_back($sformatf("aes128 issue after four aes256 issues: refusals %b, first cycle right",
                                     refused));
  endtask

  task automatic random_traffic(input int cycles, input size_policy_e policy, input int rate);
    size_policy = policy;
    lane_rate = rate;
    pad_rate = rate;
    traffic_on = 1'b1;
    run(cycles);
  endtask

  task automatic load_working_set(input int count);
    int id;
    bit size256;
    for (int n = 0; n < count; n++) begin
      id = $urandom_range(NumKeys - 1);
      size256 = EnableAes256 && (n % 2 == 1);
      load_slot_now(id, size256, random_key(1'b1), random_key(1'b1));
    end
  endtask

  initial begin
    int random_cycles;
    int zeroized;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "ang_aes";
    if (!$value$plusargs("fixtures=%s", fixtures)) fixtures = "dv/tests/fixtures";
    if (!$value$plusargs("random_cycles=%d", random_cycles)) random_cycles = 10000;
    reference_check();
    if (lane_latency(1'b0) != 10 || pad_latency(1'b0) != 11 || lane_latency(1'b1) != 14 ||
        pad_latency(1'b1) != 15) begin
      finish_test("package latencies differ from Nr and Nr+1");
    end
    foreach (slots[id]) slots[id] = new();
    zero_slot_rate = 0;
    key_rate = 0;
    drive_idle();
    reset_model();

    // power-up reset, probes in the first cycle, then the sweep
    reset_cycles_left = 5;
    tick();
    while (!rst_ni) tick();
    wait_keys_ready();
    drain();
    check_zero_slots(4);

    // integrity key, known answers, sizes, rates
    load_integrity_now(random_block());
    known_answers();
    load_working_set(12);
    full_rate_single_size(1'b0);
    if (EnableAes256) begin
      full_rate_single_size(1'b1);
      size_conflicts();
    end

    // zeroize a loaded slot and use it at once
    zeroized = pick_slot(EnableAes256 ? Size256 : Size128);
    if (zeroized >= 0) begin
      zero_slot_now(zeroized);
      lane_directed.push_back(make_lane_op(zeroized, LaneXtsEncrypt, "zeroized"));
      lane_directed.push_back(make_lane_op(zeroized, LaneEcbEncrypt, "zeroized"));
      pad_directed.push_back(make_pad_op(zeroized, 1'b0, "zeroized"));
      drain();
    end

    // random traffic with key churn, then every cycle
    key_rate = 20;
    zero_slot_rate = 5;
    random_traffic(random_cycles / 2, SizeMixed, 70);
    random_traffic(random_cycles / 4, SizeMixed, 100);
    drain();

    // integrity key reload under tweak-key traffic
    size_policy = SizeMixed;
    traffic_on = 1'b1;
    present_integrity(random_block());
    run(40);
    drain();

    // reset in mid-stream, then the unit must work again
    key_rate = 20;
    random_traffic(100 + $urandom_range(50), SizeMixed, 90);
    reset_unit(1 + $urandom_range(5));
    wait_keys_ready();
    drain();
    check_zero_slots(4);
    load_integrity_now(random_block());
    load_working_set(12);
    random_traffic(random_cycles / 4, SizeMixed, 80);

    // a short reset right after the sweep
    reset_unit(1);
    wait_keys_ready();
    drain();
    load_working_set(4);
    load_integrity_now(random_block());
    random_traffic(200, SizeMixed, 90);
    drain();

    finish_test("");
  end

endmodule
