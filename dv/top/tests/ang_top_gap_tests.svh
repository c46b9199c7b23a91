// two writes to one write-once line, two retries passed together, and
// counter-mode writes under a retired key

// Two writes to one write-once line from different IDs. Of the two, the
// second is the one whose AW was accepted later, so it is refused with
// type 9 and the line keeps the first.
localparam int WoRaceRounds = 6;
localparam int WoRaceVariants = 5;

int wo_race_next;

function addr_t wo_race_lines(int count);
  int page;
  int line;
  if (wo_race_next % 64 > 64 - count) wo_race_next += 64 - wo_race_next % 64;
  page = PageWoFresh + wo_race_next / 64;
  line = wo_race_next % 64;
  wo_race_next += count;
  if (page >= PageWoFresh + 8) begin
    report.fail("write-once race: no unwritten write-once lines left");
    return page_addr(PageWoFresh);
  end
  return page_addr(page) + addr_t'(line) * 64;
endfunction

// full line, four 16-byte beats, or one beat with random strobes
function ang_axi_txn wo_race_write(int initiator, addr_t line, int shape);
  ang_axi_txn txn;
  case (shape)
    0: txn = full_write(initiator, line, 1);
    1: txn = lane_write(initiator, line, 3, 4, BurstIncr);
    default: begin
      txn = make_txn(initiator, 1'b1, line, 0, 6, BurstIncr);
      txn.wstrb[0] = {$urandom(), $urandom()} | 64'h1;
    end
  endcase
  return txn;
endfunction

function line_t wo_race_merged(ang_axi_txn txn, line_idx_t line);
  foreach (txn.ops[i]) begin
    if (txn.ops[i].line == line) return merge_bytes('0, txn.ops[i].data, txn.ops[i].mask);
  end
  return '0;
endfunction

task wait_accepted(ang_axi_txn txn);
  while (txn.accept_time < 0) @(posedge ctl.clk);
endtask

// Variants: 0 both pushed at once, so the second AW meets the first W beat,
// 1 the second pushed once the first was accepted, 2 a read of the line
// accepted between them, 3 bursts of two lines that share one, 4 both pushed
// at once with the first W burst four beats long.
task wo_race_round(int variant, int round, ref int gaps[int], ref int same_beat);
  ang_axi_txn first;
  ang_axi_txn second;
  ang_axi_txn earlier;
  ang_axi_txn later;
  ang_axi_txn between;
  ang_axi_txn reader;
  addr_t line;
  addr_t shared;
  line_t expected;
  line_t stored;
  string what;
  int initiator;
  longint first_beat;
  what = $sformatf("write-once race, variant %0d round %0d", variant, round);
  initiator = 1 + round % 2;

  if (variant == 3) begin
    line = wo_race_lines(3);
    shared = line + 64;
    first = full_write(initiator, line, 2);
    second = full_write(3 - initiator, shared, 2);
  end else begin
    line = wo_race_lines(1);
    shared = line;
    first = wo_race_write(initiator, line, variant == 4 ? 1 : $urandom_range(2, 0));
    second = wo_race_write(3 - initiator, line, $urandom_range(2, 0));
  end

  case (variant)
    1: begin
      port.push(first);
      wait_accepted(first);
      port.push(second);
    end
    2: begin
      port.push(first);
      wait_accepted(first);
      between = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
      port.push(between);
      wait_accepted(between);
      port.push(second);
    end
    default: begin
      port.push(first);
      port.push(second);
    end
  endcase
  first_beat = -1;
  while (first.done_time < 0 || second.done_time < 0 ||
         (between != null && between.done_time < 0)) begin
    @(posedge ctl.clk);
    if (first_beat < 0 && first.accept_time >= 0 && s_vif.wvalid && s_vif.wready) begin
      first_beat = ctl.cycle;
    end
  end
  if (first_beat == second.accept_time) same_beat++;

  if (first.accept_time == second.accept_time) begin
    report.fail($sformatf("%s: both AWs accepted in cycle %0d", what, first.accept_time));
  end
  earlier = first.accept_time < second.accept_time ? first : second;
  later = first.accept_time < second.accept_time ? second : first;
  gaps[int'(later.accept_time - earlier.accept_time)]++;
  if (earlier.bresp != RespOkay || later.bresp != RespSlvErr) begin
    report.fail($sformatf("%s: write accepted first got bresp %0d, the one accepted %0d cycles later %0d, expected OKAY then SLVERR",
                          what, earlier.bresp, later.accept_time - earlier.accept_time,
                          later.bresp));
  end

  // the shared line holds the first write over the zeros of initialization
  expected = wo_race_merged(earlier, line_idx_t'(shared >> 6));
  if (between != null && !is_line(between, '0) && !is_line(between, expected)) begin
    report.fail($sformatf("%s: read between the writes returned resp %0d data %0h, expected zeros or the first write",
                          what, between.rresp[0], between.rdata[0]));
  end
  reader = make_txn(0, 1'b0, shared, 0, 6, BurstIncr);
  send_and_wait(reader);
  expect_line(reader, expected, what);
  stored = attacker.snapshot(shared);
  if (stored != model.xts_encrypt(3, line_idx_t'(shared >> 6), expected)) begin
    report.fail($sformatf("%s: line %0h in memory is not the first write's ciphertext", what,
                          shared));
  end
  if (variant == 3) begin
    send_and_wait(make_txn(0, 1'b0, line, 2, 6, BurstIncr));
    expect_line_beat(line, earlier, what);
  end
  check_log(what);
endtask

// the line of a two-line burst that only one write touched holds that write
task expect_line_beat(addr_t line, ang_axi_txn earlier, string what);
  ang_axi_txn reader;
  addr_t own;
  own = earlier.addr == line ? line : line + 128;
  reader = make_txn(1, 1'b0, own, 0, 6, BurstIncr);
  send_and_wait(reader);
  expect_line(reader, wo_race_merged(earlier, line_idx_t'(own >> 6)), {what, ", unshared line"});
endtask

task test_write_once_race();
  int gaps[int];
  int same_beat;
  string summary;
  bring_up();
  add_write_once_pages();
  check_log("write-once race set-up");
  wo_race_next = 0;
  same_beat = 0;
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) ddr.set_stress();
    port.set_ideal();
    for (int variant = 0; variant < WoRaceVariants; variant++) begin
      for (int round = 0; round < WoRaceRounds; round++) begin
        wo_race_round(variant, pass * WoRaceRounds + round, gaps, same_beat);
      end
    end
  end
  ddr.set_ideal();
  summary = "";
  foreach (gaps[gap]) summary = {summary, $sformatf(" %0d:%0d", gap, gaps[gap])};
  $display("measure: write-once race, %0d pairs, cycles between the two AWs and count:%s",
           2 * WoRaceVariants * WoRaceRounds, summary);
  $display("cover: write-once race, second AW accepted in the cycle of the first W beat in %0d pairs",
           same_beat);
  if (same_beat == 0) report.fail("write-once race: no second AW met the first W beat");
  if (!gaps.exists(1) || !gaps.exists(2)) begin
    report.fail("write-once race: no pair had its AWs one or two cycles apart");
  end
  check_image("write-once race");
endtask

// Two retries passed together. A sweep's data write gets an error B and is
// written once more, and a counter-mode read gets a corrupted response and
// is read once more. The memory holds the B of the second write and the R
// of the refetches until both are there, then returns them with the B
// moved by an offset. Each pass advances RETRY_COUNT once.
localparam int RetryPairOffsets = 11;
localparam int RetryPairReads = 8;
localparam longint RetryPairWait = 20000;

ang_ddr_req retry_held_reads[$];
ang_ddr_req retry_held_write;

function void find_held();
  retry_held_reads.delete();
  retry_held_write = null;
  foreach (ddr.arrived_ar[i]) begin
    if (ddr.arrived_ar[i].ready == Never) retry_held_reads.push_back(ddr.arrived_ar[i]);
  end
  foreach (ddr.reads[i]) begin
    if (ddr.reads[i].ready == Never) retry_held_reads.push_back(ddr.reads[i]);
  end
  foreach (ddr.b_waiting[i]) begin
    if (ddr.b_waiting[i].ready == Never) retry_held_write = ddr.b_waiting[i];
  end
endfunction

task retry_pair_round(addr_t page, addr_t hot, addr_t target, addr_t reread, int offset,
                      ref int deltas[int], ref int same_cycle);
  ang_axi_txn overflow;
  ang_axi_txn reader;
  line_idx_t target_line;
  line_idx_t reread_line;
  line_idx_t mac_line;
  longint start;
  longint base;
  longint last_read;
  longint write_cycle;
  int reads_left;
  bit [TbIdWidth-1:0] read_ids[$];
  string what;
  what = $sformatf("retry pair, offset %0d", offset);
  target_line = line_idx_t'(target >> 6);
  reread_line = line_idx_t'(reread >> 6);
  mac_line = line_idx_t'(model.mac_line_addr(reread) >> 6);

  raise_minors('{hot});
  access_line(1'b1, reread, 2);
  access_line(1'b0, reread, 2);
  wait_idle();
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;

  model.write_error_budget[target_line] = 1;
  model.read_corrupt_budget[reread_line] = 1;
  ddr.held_write_skip[target_line] = 1;
  ddr.held_read_skip[reread_line] = 1;
  ddr.held_read_skip[mac_line] = 0;
  overflow = full_write(1, hot, 1);
  reader = make_txn(2, 1'b0, reread, 0, 6, BurstIncr);
  port.push(overflow);
  port.push(reader);

  // the refetch of the MAC line can follow that of the data line
  start = ctl.cycle;
  do begin
    @(posedge ctl.clk);
    find_held();
  end while ((retry_held_write == null || retry_held_reads.size() == 0) &&
             ctl.cycle - start < RetryPairWait);
  cycles(100);
  find_held();
  if (retry_held_write == null || retry_held_reads.size() == 0) begin
    report.fail($sformatf("%s: %0d refetches and %0d rewrites held in memory after %0d cycles, expected both",
                          what, retry_held_reads.size(), retry_held_write != null,
                          RetryPairWait));
    ddr.release_at(ctl.cycle + 1, ctl.cycle + 1);
    wait_idle();
    return;
  end

  base = ctl.cycle + 8;
  foreach (retry_held_reads[i]) read_ids.push_back(retry_held_reads[i].id);
  ddr.release_at(base, base + retry_held_reads.size() - 1 + offset);
  reads_left = read_ids.size();
  last_read = -1;
  write_cycle = -1;
  start = ctl.cycle;
  while ((reads_left > 0 || write_cycle < 0) && ctl.cycle - start < 2000) begin
    @(posedge ctl.clk);
    if (m_vif.rvalid && m_vif.rready && m_vif.rlast) begin
      foreach (read_ids[i]) begin
        if (m_vif.rid == read_ids[i]) begin
          last_read = ctl.cycle;
          reads_left--;
        end
      end
    end
    if (m_vif.bvalid && m_vif.bready && m_vif.bid == retry_held_write.id) write_cycle = ctl.cycle;
  end
  if (reads_left > 0 || write_cycle < 0) begin
    report.fail($sformatf("%s: released responses not taken within 2000 cycles", what));
  end else begin
    deltas[int'(write_cycle - last_read)]++;
    if (write_cycle == last_read) same_cycle++;
    $display("%s: %0d refetches held, rewrite B of %0h taken at cycle %0d, last refetch R at %0d",
             what, read_ids.size(), retry_held_write.addr, write_cycle, last_read);
  end

  while (overflow.done_time < 0 || reader.done_time < 0) @(posedge ctl.clk);
  poll(RegStatus, 32'h4, 32'h4, 2000, {what, ": STATUS.IDLE after the sweep"});
  wait_idle();
  if (model.write_error_budget[target_line] != 0) begin
    report.fail($sformatf("%s: the sweep never wrote line %0h", what, target));
  end
  model.write_error_budget.delete(target_line);
  model.read_corrupt_budget.delete(reread_line);
  model.retry_count++;
  expect_retry_count(what);
  check_log(what);
endtask

// corrupted first responses of several reads at once
task retry_read_cluster(addr_t page);
  ang_axi_txn readers[$];
  for (int k = 0; k < RetryPairReads; k++) access_line(1'b1, page + addr_t'(k) * 576, k % 4);
  wait_idle();
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;
  for (int k = 0; k < RetryPairReads; k++) begin
    model.read_corrupt_budget[line_idx_t'((page + addr_t'(k) * 576) >> 6)] = 1;
    readers.push_back(make_txn(k % 4, 1'b0, page + addr_t'(k) * 576, 0, 6, BurstIncr));
  end
  foreach (readers[k]) port.push(readers[k]);
  wait_idle();
  model.read_corrupt_budget.delete();
  expect_retry_count("retry cluster of reads");
  check_log("retry cluster of reads");
endtask

task test_retry_pass_pair();
  int deltas[int];
  int same_cycle;
  addr_t page;
  string summary;
  require_tree();
  bring_up();
  check_log("retry pair set-up");
  ddr.set_ideal();
  port.set_ideal();
  page = page_addr(PageCounter + 2);
  send_and_wait(full_write(0, page, 64));
  same_cycle = 0;
  for (int n = 0; n < RetryPairOffsets; n++) begin
    retry_pair_round(page, page + 12'h0c0, page + 12'h9c0,
                     counter_line(PageCounter + 6, 8 * n + 3), n - RetryPairOffsets / 2,
                     deltas, same_cycle);
  end
  summary = "";
  foreach (deltas[delta]) summary = {summary, $sformatf(" %0d:%0d", delta, deltas[delta])};
  $display("measure: retry pair, %0d rounds, B of the rewrite minus last R of the refetch and count:%s",
           RetryPairOffsets, summary);
  $display("cover: retry pair, rewrite B and refetch R taken in one cycle in %0d rounds",
           same_cycle);
  if (same_cycle == 0) report.fail("retry pair: the two deciding responses never met in one cycle");
  retry_read_cluster(page_addr(PageCounter + 7));
  check_image("retry pair");
  monitor_summary("retry pair");
endtask

// Counter-mode writes under key 43 are in memory's hands when KEY_RETIRE
// clears the key's valid bit, which is where the model retires it, so their
// m_axi writes are checked under the retired key. Writes after the
// retirement fail fast, and after a new key and initialization the lines
// are written under the new key.
localparam int RetireFlight = 8;
localparam int RetireHistory = 3;

// An m_axi write made up by the test, for a line written before: under the
// key in the model's keeping it reuses the line's last major and minor for
// other data, which the check must report. The model's state is restored.
function string forged_write(key_id_t key_id, line_idx_t line, bit aes256,
                             bit [KeyWidth-1:0] k1);
  bit [MajorWidth-1:0] major;
  bit [7:0] minor;
  string pair_key;
  line_t forged;
  line_t saved_use;
  bit had_use;
  line_t saved_last;
  bit had_last;
  bit [MacWidth-1:0] saved_tags[$];
  int saved_checked;
  string message;
  major = model.written_major[line];
  minor = model.written_minor[line];
  forged = model.keystream_under(aes256, k1, line, major, minor);
  pair_key = $sformatf("%0d.%0d/%0h/%0h/%0h", key_id, model.nonce_generation[key_id], line,
                       major, minor);
  had_use = model.nonce_use.exists(pair_key);
  if (had_use) saved_use = model.nonce_use[pair_key];
  had_last = model.stored_last.exists(line);
  if (had_last) saved_last = model.stored_last[line];
  saved_tags = model.write_tags[line];
  saved_checked = model.nonce_checked;

  model.observe_data_write(line, forged, 1'b0);
  message = "";
  while (model.monitor_errors.size() > 0) begin
    message = {message, model.monitor_errors.pop_front()};
  end

  if (had_use) model.nonce_use[pair_key] = saved_use;
  else model.nonce_use.delete(pair_key);
  if (had_last) model.stored_last[line] = saved_last;
  else model.stored_last.delete(line);
  model.write_tags[line] = saved_tags;
  model.written_major[line] = major;
  model.written_minor[line] = minor;
  model.nonce_checked = saved_checked;
  return message;
endfunction

function bit has_text(string message, string text);
  for (int i = 0; i + text.len() <= message.len(); i++) begin
    if (message.substr(i, i + text.len() - 1) == text) return 1'b1;
  end
  return 1'b0;
endfunction

task test_retired_key_reuse();
  ang_axi_txn flight[$];
  ang_axi_txn late[$];
  line_t kept[$];
  bit [KeyWidth-1:0] old_k1;
  bit old_aes256;
  bit [31:0] status;
  bit [31:0] value;
  int checked_before;
  int checked_after;
  int tries;
  int in_memory;
  line_idx_t probe;
  string message;
  require_tree();
  bring_up();
  check_log("retired key set-up");
  ddr.set_ideal();
  port.set_ideal();

  // history under the key, each line written a few times
  for (int n = 0; n < RetireHistory; n++) begin
    for (int k = 0; k < RetireFlight; k++) begin
      send(full_write(k % 4, counter_line(PageCounterRetire, k), 1));
      send(full_write(k % 4, counter_line(PageCounterRetire + 1, k), 1));
    end
  end
  wait_idle();

  // writes still waiting for memory's B when the key's valid bit clears
  ddr.latency = 800;
  for (int k = 0; k < RetireFlight; k++) begin
    flight.push_back(k % 2 ? full_write(k % 4, counter_line(PageCounterRetire, k + 8), 1)
                           : make_txn(k % 4, 1'b1, counter_line(PageCounterRetire + 1, k), 0, 6,
                                      BurstIncr));
    flight[k].wstrb[0] |= 64'h1;
    port.push(flight[k]);
  end
  // the full-line writes need no read, so they reach memory first
  tries = 0;
  do begin
    @(posedge ctl.clk);
    in_memory = 0;
    foreach (ddr.b_waiting[i]) in_memory += ddr.b_waiting[i].tag == 1;
    tries++;
  end while (in_memory < RetireFlight / 2 && tries < 600);
  if (in_memory < RetireFlight / 2) begin
    report.fail($sformatf("retired key: %0d of %0d full-line writes reached memory before the retirement",
                          in_memory, RetireFlight / 2));
  end
  start_retire(KeyCounterRetire);
  apb.write(RegCmdArg, {18'h0, 6'(KeyCounterRetire), 8'h0});
  apb.write(RegCmdPush, 32'(CmdKeyRetire));
  poll(RegKeyValidLo + 4, 32'h1 << (KeyCounterRetire - 32), 32'h0, 1000,
       "KEY_VALID_HI after the KEY_RETIRE push");
  old_k1 = model.nonce_key[KeyCounterRetire];
  old_aes256 = model.nonce_key256[KeyCounterRetire];
  model.retire_key(KeyCounterRetire);
  checked_before = model.nonce_checked;

  // the command completes only once every write under the key has drained
  tries = 0;
  do begin
    apb.read(RegCmdStatus, status);
    tries++;
  end while (!status[9] && tries < 2000);
  foreach (flight[k]) begin
    if (status[9] && flight[k].done_time < 0) begin
      report.fail($sformatf("retired key: KEY_RETIRE completed while %s was in flight",
                            flight[k].describe()));
    end
  end
  collect_result(CmdKeyRetire, "retired key: KEY_RETIRE");
  model.retiring[KeyCounterRetire] = 1'b0;
  wait_idle();
  ddr.latency = 60;
  checked_after = model.nonce_checked - checked_before;
  $display("cover: retired key, %0d counter-mode writes checked after the model retired key %0d",
           checked_after, KeyCounterRetire);
  if (checked_after == 0) begin
    report.fail("retired key: no write under the key reached memory after its valid bit cleared");
  end
  // a partial write that was still reading its line may fail fast instead
  foreach (flight[k]) begin
    if (k % 2 && flight[k].bresp != RespOkay) begin
      report.fail($sformatf("retired key: %s reached memory but got bresp %0d",
                            flight[k].describe(), flight[k].bresp));
    end
  end
  apb.expect_read(RegRetiredLo + 4, 32'h1 << (KeyCounterRetire - 32), 32'hffff_ffff,
                  "RETIRED_HI after retirement");
  check_log("retired key, writes in flight");

  // the check keeps the retired key's counter uses
  probe = line_idx_t'(counter_line(PageCounterRetire, 9) >> 6);
  message = forged_write(KeyCounterRetire, probe, old_aes256, old_k1);
  if (!has_text(message, "used for two contents") || !has_text(message, "since retired")) begin
    report.fail($sformatf("retired key: a reused counter under the retired key was not reported (%s)",
                          message));
  end

  // writes and reads before the slot takes a new key fail fast
  apb.write(RegFailfastCount, 32'h0);
  model.failfast_count = 0;
  checked_before = model.nonce_checked;
  for (int k = 0; k < 4; k++) begin
    kept.push_back(attacker.snapshot(counter_line(PageCounterRetire, k)));
    late.push_back(k % 2 ? full_write(k, counter_line(PageCounterRetire, k), 1)
                         : make_txn(k, 1'b1, counter_line(PageCounterRetire, k), 0, 6,
                                    BurstIncr));
    late[k].wstrb[0] |= 64'h1;
    send_and_wait(late[k]);
    if (late[k].bresp != RespSlvErr) begin
      report.fail($sformatf("retired key: %s got bresp %0d, expected SLVERR", late[k].describe(),
                            late[k].bresp));
    end
  end
  access_line(1'b0, counter_line(PageCounterRetire + 1, 2));
  wait_idle();
  foreach (kept[k]) begin
    if (attacker.snapshot(counter_line(PageCounterRetire, k)) != kept[k]) begin
      report.fail($sformatf("retired key: line %0h changed in memory after the retirement",
                            counter_line(PageCounterRetire, k)));
    end
  end
  if (model.nonce_checked != checked_before) begin
    report.fail("retired key: a counter-mode write under the retired key reached memory");
  end
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff,
                  "FAILFAST_COUNT after the retirement");
  check_log("retired key, accesses after the retirement");

  // a new key in the slot, and the pages initialized again under it
  load_key(KeyCounterRetire, 1'b0);
  message = forged_write(KeyCounterRetire, probe, old_aes256, old_k1);
  if (!has_text(message, "is not the keystream encryption")) begin
    report.fail($sformatf("retired key: a write under the old key after a new load was not reported (%s)",
                          message));
  end
  page_init(page_addr(PageCounterRetire), 1'b0);
  page_init(page_addr(PageCounterRetire + 1), 1'b0);
  checked_before = model.nonce_checked;
  for (int n = 0; n < 2; n++) begin
    for (int k = 0; k < RetireFlight; k++) begin
      send(full_write(k % 4, counter_line(PageCounterRetire, k + 8 * n), 1));
      send(make_txn(k % 4, 1'b1, counter_line(PageCounterRetire + 1, k), 0, 6, BurstIncr));
    end
  end
  wait_idle();
  send_and_wait(make_txn(0, 1'b0, page_addr(PageCounterRetire), 15, 6, BurstIncr));
  send_and_wait(make_txn(1, 1'b0, page_addr(PageCounterRetire + 1), 7, 6, BurstIncr));
  if (model.nonce_checked == checked_before) begin
    report.fail("retired key: no write under the new key was checked");
  end
  apb.read(RegRetiredLo + 4, value);
  if (value[KeyCounterRetire-32]) report.fail("retired key: RETIRED still set after the new load");
  check_log("retired key, new key");
  check_image("retired key");
  monitor_summary("retired key");
endtask

task run_gap_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "write_once_race": test_write_once_race();
    "retry_pass_pair": test_retry_pass_pair();
    "retired_key_reuse": test_retired_key_reuse();
    default: found = 1'b0;
  endcase
endtask
