package ang_aes_tb_pkg;

  import ang_pkg::*;
  import ang_crypto_pkg::*;

  localparam int unsigned MaxReports = 20;

  // one key slot as software loaded it
  class aes_slot;
    bit aes256;
    bit [KeyWidth-1:0] data_key;
    bit [KeyWidth-1:0] tweak_key;
    bit loaded;
    bit busy;
    longint usable_from;

    function void clear();
      aes256 = 1'b0;
      data_key = '0;
      tweak_key = '0;
      loaded = 1'b0;
      busy = 1'b0;
      usable_from = 0;
    endfunction

    function void load(input bit size256, input bit [KeyWidth-1:0] k1,
                       input bit [KeyWidth-1:0] k2);
      aes256 = size256;
      data_key = size256 ? k1 : {{(KeyWidth - 128) {1'b0}}, k1[127:0]};
      tweak_key = size256 ? k2 : {{(KeyWidth - 128) {1'b0}}, k2[127:0]};
      loaded = 1'b1;
    endfunction
  endclass

  class lane_op;
    lane_op_e op;
    int unsigned key_id;
    bit aes256;
    bit [DataWidth-1:0] data;
    bit [BlockWidth-1:0] tweak;
    bit [BlockWidth-1:0] t;
    bit [LaneTagWidth-1:0] tag;
    bit [DataWidth-1:0] expected;
    bit [DataWidth-1:0] compare_mask = '1;
    longint issue_cycle;
    string origin = "random";

    // expected value from the reference, with the slot as it is at issue
    function void predict(input aes_slot slot);
      aes256 = slot.aes256;
      if (op == LaneEcbEncrypt) begin
        t = random_block();
        expected = ecb_line(aes256, slot.data_key, data);
      end else begin
        t = xts_tweak(aes256, slot.tweak_key, tweak);
        expected = xts_line(aes256, op == LaneXtsDecrypt, slot.data_key, slot.tweak_key, tweak,
                            data);
      end
    endfunction

    function string describe();
      return $sformatf("%s %s key %0d %s tag %0h issued %0d", origin, op.name(), key_id,
                       aes256 ? "aes256" : "aes128", tag, issue_cycle);
    endfunction
  endclass

  class pad_op;
    pad_key_e key_sel;
    int unsigned key_id;
    bit aes256;
    bit [BlockWidth-1:0] block;
    bit [PadTagWidth-1:0] tag;
    bit [BlockWidth-1:0] expected;
    longint issue_cycle;
    string origin = "random";

    function void predict_tweak_key(input aes_slot slot);
      key_sel = PadKeyTweak;
      aes256 = slot.aes256;
      expected = aes_encrypt(aes256, slot.tweak_key, block);
    endfunction

    function void predict_integrity_key(input bit [IntegrityKeyWidth-1:0] integrity_key);
      key_sel = PadKeyIntegrity;
      key_id = $urandom_range(NumKeys - 1);
      aes256 = 1'b0;
      expected = aes_encrypt(1'b0, {{(KeyWidth - IntegrityKeyWidth) {1'b0}}, integrity_key}, block);
    endfunction

    function string describe();
      return $sformatf("%s pad %s key %0d %s tag %0h issued %0d", origin, key_sel.name(), key_id,
                       aes256 ? "aes256" : "aes128", tag, issue_cycle);
    endfunction
  endclass

  // expected results keyed by the cycle in which they must appear
  class aes_scoreboard;
    lane_op lane_expect[longint];
    pad_op pad_expect[longint];
    int unsigned errors;
    string first_error;
    int unsigned lane_checked;
    int unsigned pad_checked;
    longint lane_latency_min[2] = '{1000, 1000};
    longint lane_latency_max[2] = '{0, 0};
    longint pad_latency_min[2] = '{1000, 1000};
    longint pad_latency_max[2] = '{0, 0};

    function void fail(input string message);
      errors++;
      if (errors == 1) first_error = message;
      if (errors <= MaxReports) $display("ERROR %s", message);
      if ($test$plusargs("first_error")) begin
        $display("TEST FAILED at the first error");
        $fatal(1, "stopped at the first error");
      end
    endfunction

    function void flush();
      lane_expect.delete();
      pad_expect.delete();
    endfunction

    function bit empty();
      return lane_expect.num() == 0 && pad_expect.num() == 0;
    endfunction

    function string late_lane(input longint cycle, input bit [LaneTagWidth-1:0] tag);
      foreach (lane_expect[exit]) begin
        if (lane_expect[exit].tag == tag) begin
          return $sformatf(" (tag matches %s, expected in cycle %0d, seen after %0d cycles)",
                           lane_expect[exit].describe(), exit,
                           cycle - lane_expect[exit].issue_cycle);
        end
      end
      return "";
    endfunction

    function string late_pad(input longint cycle, input bit [PadTagWidth-1:0] tag);
      foreach (pad_expect[exit]) begin
        if (pad_expect[exit].tag == tag) begin
          return $sformatf(" (tag matches %s, expected in cycle %0d, seen after %0d cycles)",
                           pad_expect[exit].describe(), exit, cycle - pad_expect[exit].issue_cycle);
        end
      end
      return "";
    endfunction

    function void check_lane(input longint cycle, input logic valid, input lane_result_t result);
      lane_op op;
      if (!lane_expect.exists(cycle)) begin
        if (valid !== 1'b0) begin
          fail($sformatf("cycle %0d: lane result valid=%b with none due, tag %0h%s", cycle, valid,
                         result.tag, late_lane(cycle, result.tag)));
        end
        return;
      end
      op = lane_expect[cycle];
      lane_expect.delete(cycle);
      if (valid !== 1'b1) begin
        fail($sformatf("cycle %0d: lane result missing for %s", cycle, op.describe()));
        return;
      end
      lane_checked++;
      if (result.tag !== op.tag) begin
        fail($sformatf("cycle %0d: lane result tag %0h, expected %0h for %s", cycle, result.tag,
                       op.tag, op.describe()));
      end
      if ((result.data & op.compare_mask) !== (op.expected & op.compare_mask)) begin
        fail($sformatf("cycle %0d: lane data mismatch for %s\n  expected %0h\n  seen     %0h", cycle,
                       op.describe(), op.expected & op.compare_mask,
                       result.data & op.compare_mask));
      end
      if (cycle - op.issue_cycle < lane_latency_min[op.aes256]) begin
        lane_latency_min[op.aes256] = cycle - op.issue_cycle;
      end
      if (cycle - op.issue_cycle > lane_latency_max[op.aes256]) begin
        lane_latency_max[op.aes256] = cycle - op.issue_cycle;
      end
    endfunction

    function void check_pad(input longint cycle, input logic valid, input pad_rsp_t rsp);
      pad_op op;
      if (!pad_expect.exists(cycle)) begin
        if (valid !== 1'b0) begin
          fail($sformatf("cycle %0d: pad response valid=%b with none due, tag %0h%s", cycle, valid,
                         rsp.tag, late_pad(cycle, rsp.tag)));
        end
        return;
      end
      op = pad_expect[cycle];
      pad_expect.delete(cycle);
      if (valid !== 1'b1) begin
        fail($sformatf("cycle %0d: pad response missing for %s", cycle, op.describe()));
        return;
      end
      pad_checked++;
      if (rsp.tag !== op.tag) begin
        fail($sformatf("cycle %0d: pad tag %0h, expected %0h for %s", cycle, rsp.tag, op.tag,
                       op.describe()));
      end
      if (rsp.block !== op.expected) begin
        fail($sformatf("cycle %0d: pad block mismatch for %s, expected %0h, seen %0h", cycle,
                       op.describe(), op.expected, rsp.block));
      end
      if (cycle - op.issue_cycle < pad_latency_min[op.aes256]) begin
        pad_latency_min[op.aes256] = cycle - op.issue_cycle;
      end
      if (cycle - op.issue_cycle > pad_latency_max[op.aes256]) begin
        pad_latency_max[op.aes256] = cycle - op.issue_cycle;
      end
    endfunction
  endclass

endpackage
