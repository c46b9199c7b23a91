// forward progress under MAC-line write-back pressure, deep sets, reset in
// mid-traffic and requests that meet on one line

// requests of every phase are held to this limit; no bound is stated for them
localparam longint Progress2RequestLimit = 20000;
localparam longint Progress2PhaseLimit = 800000;

function bit is_mac_line(addr_t addr);
  return addr >= meta_base && addr < meta_base + (addr_t'(1) << (prot_log2 - 3));
endfunction

function int mac_writebacks();
  int total;
  total = 0;
  foreach (progress_meta_writes[addr]) if (is_mac_line(addr)) total += progress_meta_writes[addr];
  return total;
endfunction

task expect_counters(string what);
  expect_retry_count(what);
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff,
                  {what, ": FAILFAST_COUNT"});
endtask

// MAC-line write-back pressure. Each write of an initiator goes to a line of
// a new MAC line, so after the first 64 nearly every store allocates a MAC
// line in a full bank and evicts a dirty one. About a third of the writes
// are partial, and reads of lines written a few writes before follow them.
localparam int MacWbWrites = 120;
localparam int MacWbRecent = 8;

task macwb_stream(int initiator, int first);
  addr_t recent[$];
  addr_t line;
  int index;
  int page;
  ang_axi_txn txn;
  for (int n = 0; n < MacWbWrites; n++) begin
    index = first + initiator + 4 * n;
    page = ThrashFirst + index % ThrashPages;
    line = counter_line(page, 8 * ((index / ThrashPages) % 8) + (index / (8 * ThrashPages)) % 8);
    if (chance(35)) txn = make_txn(initiator, 1'b1, line, 0, 6, BurstIncr);
    else txn = full_write(initiator, line, 1);
    send_tracked(txn);
    recent.push_back(line);
    if (recent.size() > MacWbRecent) void'(recent.pop_front());
    if (recent.size() > 2 && chance(50)) begin
      send_tracked(make_txn(initiator, 1'b0, recent[$urandom_range(recent.size() - 2, 0)], 0, 6,
                            BurstIncr));
    end
  end
  active_generators--;
endtask

// slow write answers: few B per cycle, or a long latency, with AW and W
// backpressure in both
task macwb_memory(int phase);
  ddr.set_ideal();
  port.set_ideal();
  ddr.aw_ready_percent = 40;
  ddr.w_ready_percent = 40;
  if (phase % 2 == 0) begin
    ddr.b_valid_percent = 8;
  end else begin
    ddr.latency = 300;
    ddr.jitter = 100;
    ddr.b_valid_percent = 25;
  end
endtask

task macwb_phase(int phase, string label, output longint worst);
  longint start;
  int writebacks;
  int writes;
  macwb_memory(phase);
  max_outstanding = 48;
  phase_txns.delete();
  progress_meta_writes.delete();
  start_overdue_watch(Progress2RequestLimit, label);
  start = ctl.cycle;
  active_generators = 4;
  for (int i = 0; i < 4; i++) begin
    fork
      automatic int index = i;
      macwb_stream(index, 4 * MacWbWrites * phase);
    join_none
  end
  await_phase(Progress2PhaseLimit, label);
  wait_watching = 1'b0;
  writebacks = mac_writebacks();
  writes = 0;
  foreach (phase_txns[n]) writes += phase_txns[n].write;
  worst = worst_latency(phase_txns);
  $display("measure: %s, %0d requests (%0d writes) in %0d cycles, %0d MAC-line write-backs, longest %0d cycles from address handshake to last R or B (testbench limit %0d), median %0d",
           label, phase_txns.size(), writes, ctl.cycle - start, writebacks, worst,
           Progress2RequestLimit, median_latency(phase_txns));
  if (writebacks < writes / 2) begin
    report.fail($sformatf("%s: %0d MAC-line write-backs for %0d writes, so the bank was not under eviction pressure",
                          label, writebacks, writes));
  end
  ddr.set_ideal();
  wait_idle();
endtask

task macwb_read_back(string what);
  ddr.set_ideal();
  port.set_ideal();
  for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) begin
    send(make_txn(page % 4, 1'b0, page_addr(page), 63, 6, BurstIncr));
  end
  wait_idle();
  check_log(what);
  expect_counters(what);
  check_image(what);
  monitor_summary(what);
endtask

task macwb_start();
  require_tree();
  if (mcache_kib != 8) begin
    report.fail($sformatf("test %s needs the 8 KiB metadata cache", test_name));
    finish_test();
  end
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  start_progress_watch();
  check_log("MAC write-back pressure set-up");
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;
endtask

task test_mac_wb_pressure();
  longint worst;
  macwb_start();
  for (int phase = 0; phase < 2; phase++) begin
    macwb_phase(phase, $sformatf("MAC write-back pressure, %s", phase ? "long latency" : "slow B"),
                worst);
    check_log($sformatf("MAC write-back pressure, phase %0d", phase));
    expect_counters($sformatf("MAC write-back pressure, phase %0d", phase));
  end
  macwb_read_back("MAC write-back pressure");
endtask

// The same traffic while write-backs of six MAC lines of bring-up pages
// fail. The first three fail exactly twice. The other three fail until the
// phase is over, so the lines that reach the buffer stay there and keep it
// full. A failed line is logged once, kept or dropped by the rule of the
// four-entry buffer, and which of them is dropped is seen at m_axi: a kept
// line is written again from the buffer, a dropped one never.
localparam int MacFailLines = 6;
localparam int MacFailBudget = 3;
localparam int MacFailGroup = 5;

// A kept line is in the buffer from the B of its second failed write to
// the B of its write with OKAY. MAC lines take at most two entries, so no
// third kept line may be held when one enters; the margin covers the cycles
// between a B at m_axi and the move into the buffer.
task macfail_check_held(addr_t held[$]);
  meta_write_t list[$];
  longint enter[$];
  longint leave[$];
  int others;
  foreach (held[n]) begin
    writes_of_line(held[n], list);
    enter.push_back(list[1].b);
    leave.push_back(list[$].b);
  end
  foreach (held[n]) begin
    others = 0;
    foreach (held[m]) begin
      if (m != n && enter[m] < enter[n] && leave[m] > enter[n] + 16) others++;
    end
    if (others >= 2) begin
      report.fail($sformatf("failed MAC write-backs: MAC line %0h entered the buffer at cycle %0d while %0d other MAC lines were held",
                            held[n], enter[n], others));
    end
  end
endtask

task test_mac_wb_fail_pressure();
  addr_t lines[$];
  addr_t macs[$];
  addr_t kept[$];
  addr_t sticky_kept[$];
  addr_t dropped[$];
  meta_write_t list[$];
  longint worst;
  macwb_start();
  fork
    failed_write_monitor();
  join_none
  for (int n = 0; n < MacFailLines; n++) begin
    lines.push_back(counter_line(PageCounter + 1 + n, 8 * MacFailGroup + n));
    macs.push_back(model.mac_line_addr(lines[n]));
    failed_watch[macs[n]] = 1'b1;
    model.watched[line_idx_t'(macs[n] >> 6)] = 1'b1;
    if (n < MacFailBudget) model.write_error_budget[line_idx_t'(macs[n] >> 6)] = 2;
    else model.write_error[line_idx_t'(macs[n] >> 6)] = 1'b1;
  end

  // one store to each, then the pressure evicts them
  phase_txns.delete();
  foreach (lines[n]) send_tracked(full_write(n % 4, lines[n], 1));
  macwb_phase(0, "failed MAC write-backs under pressure, slow B", worst);
  macwb_phase(1, "failed MAC write-backs under pressure, long latency", worst);
  foreach (macs[n]) begin
    writes_of_line(macs[n], list);
    if (list.size() < 2) begin
      thrash(1);
      break;
    end
  end
  foreach (macs[n]) model.expect_log(ErrMetaWrite, 1'b1, 1'b0, 0, macs[n]);
  check_log_any("failed MAC write-backs under pressure");

  // memory takes every write again, and the kept lines leave the buffer
  for (int n = MacFailBudget; n < MacFailLines; n++) begin
    model.write_error.delete(line_idx_t'(macs[n] >> 6));
  end
  cycles(6 * BufferedRetryGap);
  foreach (macs[n]) begin
    writes_of_line(macs[n], list);
    if (list.size() < 2 || !list[0].failed || !list[1].failed) begin
      report.fail($sformatf("failed MAC write-backs: MAC line %0h written %0d times, expected two failed writes first",
                            macs[n], list.size()));
    end else if (list.size() == 2) begin
      dropped.push_back(macs[n]);
      model.line_bad[line_idx_t'(lines[n] >> 6)] = 1'b1;
    end else begin
      if (n < MacFailBudget) kept.push_back(macs[n]);
      else sticky_kept.push_back(macs[n]);
      if (list[$].failed || list[$].b < 0) begin
        report.fail($sformatf("failed MAC write-backs: kept MAC line %0h not written with OKAY at last",
                              macs[n]));
      end
      if (n < MacFailBudget && list.size() != 3) begin
        report.fail($sformatf("failed MAC write-backs: kept MAC line %0h written %0d times, expected three (the retry from the buffer takes OKAY)",
                              macs[n], list.size()));
      end
    end
  end
  if (sticky_kept.size() > 0) check_buffered_writes(sticky_kept, -1, "failed MAC write-backs");
  $display("measure: failed MAC write-backs under pressure, %0d of %0d failed MAC lines dropped, %0d kept failing twice, %0d kept failing until released",
           dropped.size(), MacFailLines, kept.size(), sticky_kept.size());
  if (dropped.size() == 0) begin
    report.fail("failed MAC write-backs: no failed MAC line found the buffer full, so no line was dropped");
  end
  macfail_check_held({kept, sticky_kept});

  // dropped lines fail their next check, kept ones serve their data
  foreach (lines[n]) access_line(1'b0, lines[n], n % 4);
  foreach (lines[n]) access_line(1'b0, lines[n] + 64, n % 4);
  check_log("lines under kept and dropped MAC lines");
  expect_contained(64'h0, "failed MAC write-backs under continue");

  // initialization recovers the dropped lines' pages
  foreach (lines[n]) begin
    if (!model.line_bad.exists(line_idx_t'(lines[n] >> 6))) continue;
    page_init(page_addr(PageCounter + 1 + n), 1'b0);
    access_line(1'b1, lines[n], n % 4);
    access_line(1'b0, lines[n], n % 4);
  end
  check_log("dropped MAC lines after initialization");
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;
  macwb_read_back("failed MAC write-backs under pressure");
endtask

// A deep path in one set. At RANGE.LOG2 = 36 the counter block of page p is
// line p after an aligned base, and its level-k node is line p >> 3k after
// another, so with the tree bank's set taken from the line index modulo
// the number of sets, octal digit k of p picks the set of level k. The page
// whose eight digits are all DeepSet has its block and seven nodes in one
// set. Page j of the others differs in digit j, so its block and its nodes
// below level j are other lines of the same set.
localparam int DeepSet = 5;
localparam int DeepOther = 2;
localparam int DeepRounds = 12;
localparam int DeepPairs = 3;

function int deep_page(int digit);
  int page;
  page = 0;
  for (int k = 0; k < 8; k++) page |= (k == digit ? DeepOther : DeepSet) << (3 * k);
  return page;
endfunction

task deep_setup(ref addr_t pages[$]);
  addr_t entry;
  addr_t table_pages[$];
  addr_t table_groups[$];
  bit [63:0] data;
  bit [BlockWidth-1:0] ki;
  prot_base = 48'h10_0000_0000;
  prot_log2 = 36;
  meta_base = 48'h20_0000_0000;
  table_base = prot_base + 48'h1_0000_0000;
  poll(RegStatus, 32'h1, 32'h0, 100, "STATUS.KEY_SWEEP");
  configure_range(1'b1);
  ki = random_block();
  for (int w = 0; w < 4; w++) apb.write(RegIkey + 4 * w, ki[32*w+:32]);
  apb.write(RegIkeyCtrl, 32'h8000_0000);
  poll(RegKeyStatus, 32'h100, 32'h100, 200, "KEY_STATUS.IKEY_VALID");
  model.load_integrity_key(ki);
  load_key(KeyCounter, 1'b0);

  // digit 8 is outside the page number, so it gives the deep page itself
  for (int digit = 8; digit >= 1; digit--) begin
    pages.push_back(prot_base + addr_t'(deep_page(digit)) * 4096);
  end
  page_init(table_base + (addr_t'(1) << (prot_log2 - 12)), 1'b1);
  // table pages of one 32 KiB group share a level-1 node, so only the
  // first of them is initialized with PAGE_INIT_FIRST
  foreach (pages[k]) begin
    entry = model.page_entry_addr(pages[k]) & ~addr_t'(4095);
    if (entry inside {table_pages}) continue;
    table_pages.push_back(entry);
    page_init(entry, !((entry >> 15) inside {table_groups}));
    table_groups.push_back(entry >> 15);
  end
  set_policy(KeyCounter, 1'b1, 1'b0, 1'b0, 4'b0100);
  foreach (pages[k]) begin
    entry = model.page_entry_addr(pages[k]);
    data = '0;
    data[8*(entry%8)+:8] = {2'd2, 6'(KeyCounter)};
    table_write(entry & ~addr_t'(7), data, 8'(1 << (entry % 8)));
  end
  foreach (pages[k]) page_init(pages[k], 1'b1);
  apb.write(RegCtrl, 32'h3);
  model.enable = 1'b1;
endtask

// lines of the set, and the fetches of them at m_axi
function void deep_lines(addr_t pages[$], ref addr_t lines[$]);
  addr_t line;
  lines.delete();
  foreach (pages[k]) begin
    for (int level = 0; level <= model.node_levels(); level++) begin
      line = level == 0 ? model.counter_block_addr(pages[k]) : model.node_addr(pages[k], level);
      if (metadata_set(line) == DeepSet && !(line inside {lines})) lines.push_back(line);
    end
  end
endfunction

task deep_traffic(int initiator, addr_t pages[$], int round);
  foreach (pages[k]) begin
    if (k % 4 != initiator) continue;
    for (int pair = 0; pair < DeepPairs; pair++) begin
      send_tracked(full_write(initiator, pages[k] + addr_t'((7 * round + 5 * pair + k) % 64) * 64,
                              1));
      send_tracked(make_txn(initiator, 1'b0,
                            pages[k] + addr_t'((11 * round + 3 * k + 13 * pair + 1) % 64) * 64, 0,
                            6, BurstIncr));
    end
  end
  active_generators--;
endtask

task test_deep_set_collide();
  addr_t pages[$];
  addr_t lines[$];
  addr_t order[$];
  addr_t line;
  int fetches;
  int deep_fetches;
  longint worst;
  longint start;
  require_tree();
  if (mcache_kib != 8) begin
    report.fail($sformatf("test %s needs the 8 KiB metadata cache", test_name));
    finish_test();
  end
  watchdog_cycles = LongWatchdog;
  deep_setup(pages);
  if (model.node_levels() != 7) begin
    report.fail($sformatf("deep set: %0d node levels at 64 GiB, expected 7", model.node_levels()));
  end
  for (int level = 0; level <= 7; level++) begin
    line = level == 0 ? model.counter_block_addr(pages[0]) : model.node_addr(pages[0], level);
    if (metadata_set(line) != DeepSet) begin
      report.fail($sformatf("deep set: level %0d of the deep page lies at %0h outside set %0d",
                            level, line, DeepSet));
    end
  end
  deep_lines(pages, lines);
  $display("deep set: %0d pages put %0d distinct counter blocks and nodes in set %0d of %0d ways",
           pages.size(), lines.size(), DeepSet, 8);
  check_log("deep set set-up");
  start_progress_watch();

  // the deep page last in one round and first in the next, so its path
  // has to come back into a set that the others have taken
  worst = 0;
  for (int round = 0; round < DeepRounds; round++) begin
    ddr.set_ideal();
    port.set_ideal();
    if (round % 2 == 1) begin
      ddr.set_stress();
      port.set_stress();
    end
    order = pages;
    if (round % 2 == 0) order.reverse();
    phase_txns.delete();
    max_outstanding = 32;
    start_overdue_watch(Progress2RequestLimit, $sformatf("deep set, round %0d", round));
    start = ctl.cycle;
    active_generators = 4;
    for (int i = 0; i < 4; i++) begin
      fork
        automatic int index = i;
        automatic int turn = round;
        deep_traffic(index, order, turn);
      join_none
    end
    await_phase(Progress2PhaseLimit, $sformatf("deep set, round %0d", round));
    wait_watching = 1'b0;
    if (worst_latency(phase_txns) > worst) worst = worst_latency(phase_txns);
    $display("measure: deep set, round %0d, %0d requests in %0d cycles, worst %0d cycles",
             round, phase_txns.size(), ctl.cycle - start, worst_latency(phase_txns));
    wait_idle();
    check_log($sformatf("deep set, round %0d", round));
  end

  fetches = 0;
  foreach (lines[n]) fetches += meta_reads_of(lines[n]);
  deep_fetches = 0;
  for (int level = 0; level <= 7; level++) begin
    deep_fetches += meta_reads_of(level == 0 ? model.counter_block_addr(pages[0])
                                             : model.node_addr(pages[0], level));
  end
  $display("measure: deep set, %0d rounds, worst request %0d cycles from address handshake to last R or B (testbench limit %0d), %0d fetches of the %0d lines of the set, %0d of the deep path",
           DeepRounds, worst, Progress2RequestLimit, fetches, lines.size(), deep_fetches);
  if (fetches <= lines.size()) begin
    report.fail($sformatf("deep set: %0d fetches of %0d lines, so no line of the set was evicted and fetched again",
                          fetches, lines.size()));
  end

  ddr.set_ideal();
  port.set_ideal();
  foreach (pages[k]) send(make_txn(k % 4, 1'b0, pages[k], 63, 6, BurstIncr));
  wait_idle();
  check_log("deep set, pages read back");
  check_image("deep set");
  monitor_summary("deep set");
endtask

// Reset in mid-traffic. Each kind of traffic runs against a slow memory
// until m_axi has the requests that the kind needs outstanding, and reset is
// asserted there. In the first cycle after reset a read and a write to an
// address that was protected before it, and an APB read of STATUS, are
// made. The range resets to 0, so both are forwarded as bypass, and STATUS
// reads its reset value. The memory model is reset with the block, as the
// specification requires, so no response to a pre-reset request arrives.
localparam int ResetSlowLatency = 400;

function int memory_open(int tag);
  int count;
  count = 0;
  foreach (ddr.arrived_ar[n]) count += ddr.arrived_ar[n].tag == tag;
  foreach (ddr.reads[n]) count += ddr.reads[n].tag == tag;
  foreach (ddr.arrived_aw[n]) count += ddr.arrived_aw[n].tag == tag;
  foreach (ddr.writes[n]) count += ddr.writes[n].tag == tag;
  foreach (ddr.b_waiting[n]) count += ddr.b_waiting[n].tag == tag;
  if (ddr.r_current != null) count += ddr.r_current.tag == tag;
  if (ddr.b_current != null) count += ddr.b_current.tag == tag;
  return count;
endfunction

task wait_open(int tag, int lowest, int limit, string what);
  int waited;
  waited = 0;
  while (memory_open(tag) < lowest && waited < limit) begin
    @(posedge ctl.clk);
    waited++;
  end
  if (memory_open(tag) < lowest) begin
    report.fail($sformatf("%s: %0d class %0d requests outstanding at m_axi, expected %0d before reset",
                          what, memory_open(tag), tag, lowest));
  end
endtask

task expect_power_on(string what);
  bit [11:0] offsets[$];
  bit [31:0] values[$];
  offsets = '{RegCtrl, RegPbaseLo, RegPbaseHi, RegRange, RegMbaseLo, RegMbaseHi, RegTbaseLo,
              RegTbaseHi, RegMdcap, RegCtrsrcLo, RegCtrsrcLo + 4, RegKeyStatus, RegKeyValidLo,
              RegKeyValidLo + 4, RegKeySizeLo, RegKeySizeLo + 4, RegContainedLo,
              RegContainedLo + 4, RegRetiredLo, RegRetiredLo + 4, RegFailfastCount,
              RegRetryCount, RegCmdAddrLo, RegCmdAddrHi, RegCmdDataLo, RegCmdDataHi, RegCmdArg,
              RegCmdStatus, RegCmdResult, RegCmdRdataLo, RegCmdRdataHi, RegErrStatus,
              RegErrOverflow, RegErrInfo, RegErrAddrLo, RegErrAddrHi, RegIrqStatus,
              RegIrqEnable};
  values = '{0, 0, 0, 0, 0, 0, 0, 0, 8, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
             0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  foreach (offsets[n]) begin
    apb.expect_read(offsets[n], values[n], 32'hffff_ffff,
                    $sformatf("%s: register %03h after reset", what, offsets[n]));
  end
  poll(RegStatus, 32'h1, 32'h0, 100, {what, ": STATUS.KEY_SWEEP"});
  apb.expect_read(RegStatus, 32'h4, 32'hffff_ffff, {what, ": STATUS after the key sweep"});
  if (apb_vif.irq !== 1'b0) report.fail({what, ": irq_o high after reset"});
endtask

task reset_first_cycle(string what);
  ang_axi_txn reader;
  ang_axi_txn writer;
  reader = make_txn(0, 1'b0, page_addr(PageXts128) + 12'h040, 0, 6, BurstIncr);
  writer = make_txn(1, 1'b1, page_addr(PageUnset) + 12'h080, 0, 6, BurstIncr);
  port.release_with = reader;
  port.release_write = writer;
  port.release_cycle = ctl.cycle + 2;
  do @(posedge ctl.clk); while (ctl.cycle != port.release_cycle);
  ctl.rst_n <= 1'b1;
  apb_vif.psel <= 1'b1;
  apb_vif.penable <= 1'b0;
  apb_vif.pwrite <= 1'b0;
  apb_vif.paddr <= RegStatus;
  @(posedge ctl.clk);
  if (s_vif.arready !== 1'b1 || s_vif.awready !== 1'b1) begin
    report.fail($sformatf("%s: arready %b awready %b in the first cycle after reset", what,
                          s_vif.arready, s_vif.awready));
  end
  apb_vif.penable <= 1'b1;
  @(posedge ctl.clk);
  // IDLE is left open here, because the two bypass requests of the first
  // cycle are in flight and IDLE need not ignore them
  if (apb_vif.pready !== 1'b1 || apb_vif.pslverr !== 1'b0 ||
      (apb_vif.prdata & 32'hffff_fffb) !== 32'h1) begin
    report.fail($sformatf("%s: APB read of STATUS in the first cycle after reset gave pready %b pslverr %b data %08h, expected KEY_SWEEP alone besides IDLE",
                          what, apb_vif.pready, apb_vif.pslverr, apb_vif.prdata));
  end
  $display("%s: STATUS.IDLE reads %0d in the first cycle after reset, with the first bypass read and write in flight",
           what, apb_vif.prdata[2]);
  apb_vif.psel <= 1'b0;
  apb_vif.penable <= 1'b0;
  while (reader.done_time < 0 || writer.done_time < 0) @(posedge ctl.clk);
  if (!reader.bypass || !writer.bypass) begin
    report.fail({what, ": the model decoded a first access after reset as protected"});
  end
  if (reader.rresp[0] != RespOkay || writer.bresp != RespOkay) begin
    report.fail($sformatf("%s: first accesses after reset answered %0d and %0d", what,
                          reader.rresp[0], writer.bresp));
  end
  $display("%s: first read accepted at %0d and write at %0d, released at %0d", what,
           reader.accept_time, writer.accept_time, port.release_cycle);
  wait_idle();

  // The model took the bypass read's ciphertext as the line's plaintext,
  // which it must not compare once the line is protected again.
  model.history.delete(line_idx_t'(reader.addr >> 6));
endtask

task reset_traffic(int initiator, addr_t pages[$]);
  int page;
  addr_t line;
  while (!stop_generators) begin
    page = $urandom_range(pages.size() - 1, 0);
    line = pages[page] + addr_t'($urandom_range(63, 0)) * 64;
    if (chance(50)) send(full_write(initiator, line, 1));
    else if (chance(30)) send(make_txn(initiator, 1'b1, line, 0, 6, BurstIncr));
    else send(make_txn(initiator, 1'b0, line, $urandom_range(3, 0), 6, BurstIncr));
    if (stop_generators) break;
  end
  active_generators--;
endtask

task reset_kind(string kind);
  addr_t pages[$];
  addr_t hot;
  bit [31:0] value;
  string what;
  what = {"reset under ", kind};
  if (kind == "counter metadata") prepare_thrash();
  check_log({what, " set-up"});
  ddr.set_ideal();
  port.set_ideal();
  ddr.latency = ResetSlowLatency;
  ddr.jitter = 100;
  ddr.b_valid_percent = 30;
  max_outstanding = 48;
  if (kind == "XTS traffic") begin
    for (int page = 0; page < 4; page++) pages.push_back(page_addr(PageXts128 + page));
    pages.push_back(page_addr(PageXts256));
  end else if (kind == "counter metadata") begin
    for (int page = 0; page < ThrashPages; page += 3) pages.push_back(page_addr(ThrashFirst + page));
  end
  if (pages.size() > 0) begin
    active_generators = 4;
    for (int i = 0; i < 4; i++) begin
      fork
        automatic int index = i;
        reset_traffic(index, pages);
      join_none
    end
  end

  if (kind == "XTS traffic") begin
    wait_open(1, 8, 20000, what);
  end else if (kind == "counter metadata") begin
    wait_open(2, 4, 20000, what);
    wait_open(1, 4, 20000, what);
  end else if (kind == "a command") begin
    stage_command(page_addr(PageWriteOnce), '0, '0, 1'b0);
    apb.write(RegCmdPush, 32'(CmdPageInitNext));
    wait_open(1, 4, 20000, what);
    apb.read(RegCmdStatus, value);
    if (value[9]) report.fail({what, ": the command completed before reset"});
  end else begin
    ddr.set_ideal();
    hot = counter_line(PageCounter + 3, 20);
    raise_minors('{hot});
    pages = '{page_addr(PageCounter + 3)};
    start_watch(pages);
    ddr.latency = ResetSlowLatency;
    send(full_write(2, hot, 1));
    while (moved_lines(pages[0]) < 4) @(posedge ctl.clk);
    watching = 1'b0;
    if (moved_lines(pages[0]) >= 64) report.fail({what, ": the sweep ended before reset"});
    wait_open(3, 1, 4000, what);
  end
  $display("%s: m_axi holds %0d data, %0d metadata and %0d sweep requests at reset", what,
           memory_open(1), memory_open(2), memory_open(3));
  reset_in_traffic(what);
  phase_txns.delete();
  wait_watching = 1'b0;
  thrash_ready = 1'b0;
  ddr.set_ideal();
  reset_first_cycle(what);
  expect_power_on(what);
  check_log({what, ", after reset"});

  // full service after a second bring-up
  bring_up();
  pages.delete();
  pages.push_back(BypassBase + 48'h3000);
  pages.push_back(page_addr(PageXts128 + 1));
  pages.push_back(page_addr(PageWriteOnce + 1));
  if (tree_build) pages.push_back(page_addr(PageCounter + 2));
  if (tree_build) pages.push_back(page_addr(PageCounter + 3));
  run_traffic(2, 40, pages, 50, 0);
  access_line(1'b1, page_addr(PageWriteOnce) + 12'h200);
  access_line(1'b0, page_addr(PageWriteOnce) + 12'h200);
  check_log_any({what, ", traffic after reset"});
  check_image(what);
endtask

// STATUS in the first cycle after a reset of an idle block, with no AXI
// request, so that a bypass request of the first cycle cannot explain it
task reset_quiet_status();
  ctl.rst_n <= 1'b0;
  apb_vif.psel <= 1'b0;
  apb_vif.penable <= 1'b0;
  cycles(4);
  model.reset();
  ctl.rst_n <= 1'b1;
  apb_vif.psel <= 1'b1;
  apb_vif.penable <= 1'b0;
  apb_vif.pwrite <= 1'b0;
  apb_vif.paddr <= RegStatus;
  @(posedge ctl.clk);
  apb_vif.penable <= 1'b1;
  @(posedge ctl.clk);
  if (apb_vif.pready !== 1'b1 || apb_vif.prdata !== 32'h5) begin
    report.fail($sformatf("quiet reset: APB read of STATUS in the first cycle after reset gave pready %b data %08h, expected 5",
                          apb_vif.pready, apb_vif.prdata));
  end
  apb_vif.psel <= 1'b0;
  apb_vif.penable <= 1'b0;
  @(posedge ctl.clk);
endtask

task test_reset_mid_traffic();
  watchdog_cycles = LongWatchdog;
  reset_quiet_status();
  bring_up();
  reset_kind("XTS traffic");
  reset_kind("a command");
  if (tree_build) begin
    reset_kind("counter metadata");
    reset_kind("a sweep");
    monitor_summary("reset in mid-traffic");
  end
endtask

// Requests that meet on one line, each rule of the ordering table checked
// at the ports. The model checks every read beat as well; the checks here
// name the rule.
localparam int RaceRounds = 24;

function bit is_line(ang_axi_txn txn, line_t value);
  return txn.rresp[0] == RespOkay && !txn.ruser[0] && txn.rdata[0] == value;
endfunction

task race_read_write(addr_t line, int round, ref int same_cycle, ref int saw_new);
  ang_axi_txn writer;
  ang_axi_txn reader;
  line_t old_value;
  send_and_wait(full_write(0, line, 1));
  old_value = model.latest(line_idx_t'(line >> 6)).data;
  writer = full_write(1, line, 1);
  reader = make_txn(2, 1'b0, line, 0, 6, BurstIncr);
  port.push(writer);
  port.push(reader);
  while (writer.done_time < 0 || reader.done_time < 0) @(posedge ctl.clk);
  if (writer.accept_time == reader.accept_time) same_cycle++;
  if (!is_line(reader, old_value) && !is_line(reader, writer.wdata[0])) begin
    report.fail($sformatf("same line, read and write: round %0d read returned neither the old nor the new line whole",
                          round));
  end
  if (reader.accept_time > writer.done_time && !is_line(reader, writer.wdata[0])) begin
    report.fail($sformatf("same line, read and write: round %0d read accepted after the write completed returned older data",
                          round));
  end
  if (is_line(reader, writer.wdata[0])) saw_new++;
endtask

task race_two_writes(addr_t line, int round);
  ang_axi_txn first;
  ang_axi_txn second;
  ang_axi_txn later;
  ang_axi_txn reader;
  first = full_write(0, line, 1);
  second = full_write(3, line, 1);
  port.push(first);
  port.push(second);
  while (first.done_time < 0 || second.done_time < 0) @(posedge ctl.clk);
  later = first.accept_time > second.accept_time ? first : second;
  reader = make_txn(1, 1'b0, line, 0, 6, BurstIncr);
  send_and_wait(reader);
  if (!is_line(reader, later.wdata[0])) begin
    report.fail($sformatf("same line, two writes: round %0d read after both returned other data than the write accepted last",
                          round));
  end
endtask

// reads of one line from different IDs while a write of it is in flight
task race_read_order(addr_t line, int round, ref int mixed);
  ang_axi_txn writer;
  ang_axi_txn readers[$];
  int newest;
  writer = full_write(0, line, 1);
  port.push(writer);
  for (int n = 0; n < 6; n++) begin
    readers.push_back(make_txn(1 + n % 3, 1'b0, line, 0, 6, BurstIncr));
    port.push(readers[n]);
    cycles($urandom_range(6, 0));
  end
  wait_idle();
  readers.sort() with (item.accept_time);
  newest = -1;
  foreach (readers[n]) begin
    if (is_line(readers[n], writer.wdata[0])) begin
      if (newest < 0) newest = n;
    end else if (newest >= 0) begin
      report.fail($sformatf("same line, reads: round %0d read accepted at %0d returned older data than a read accepted at %0d",
                            round, readers[n].accept_time, readers[newest].accept_time));
    end
  end
  if (newest > 0) mixed++;
endtask

// eight sibling lines of one MAC line, and in the default build of one
// counter block, written at once from four IDs
task race_siblings(addr_t base, string what);
  ang_axi_txn writes[$];
  for (int k = 0; k < 8; k++) begin
    writes.push_back(k % 2 ? make_txn(k % 4, 1'b1, base + addr_t'(k) * 64, 0, 6, BurstIncr)
                           : full_write(k % 4, base + addr_t'(k) * 64, 1));
    port.push(writes[k]);
  end
  wait_idle();
  send_and_wait(make_txn(0, 1'b0, base, 7, 6, BurstIncr));
  check_log(what);
endtask

// A write and a read of one line race PAGE_INIT of its page. The command
// clears the page either before or after each of them, so the read returns
// the line written before the push, the racing write's line or zeros, and
// after the command the line holds zeros or the racing write. A line that
// only completed a write before the push reads zeros. The model is told of
// the clearing only once the command is done, so it is kept off these lines
// until each is written again.
task race_page_init(addr_t page, int round);
  addr_t line;
  addr_t quiet;
  ang_axi_txn writer;
  ang_axi_txn reader;
  ang_axi_txn after[2];
  line_t earlier;
  longint done_cycle;
  line = page + addr_t'(round % 32) * 64;
  quiet = line + 12'h800;
  send_and_wait(full_write(0, line, 1));
  send_and_wait(full_write(1, quiet, 1));
  earlier = model.latest(line_idx_t'(line >> 6)).data;
  model.data_unchecked[line_idx_t'(line >> 6)] = 1'b1;
  model.data_unchecked[line_idx_t'(quiet >> 6)] = 1'b1;
  writer = full_write(2, line, 1);
  reader = make_txn(3, 1'b0, line, 0, 6, BurstIncr);
  stage_command(page, '0, '0, 1'b0);
  fork
    apb.write(RegCmdPush, 32'(CmdPageInitNext));
    begin
      cycles(round % 4);
      port.push(writer);
      port.push(reader);
    end
  join
  collect_command(CmdPageInitNext, $sformatf("same page, PAGE_INIT round %0d", round), done_cycle);
  while (writer.done_time < 0 || reader.done_time < 0) @(posedge ctl.clk);
  model.page_init(page, 1'b0);
  after[0] = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
  after[1] = make_txn(1, 1'b0, quiet, 0, 6, BurstIncr);
  send_and_wait(after[0]);
  send_and_wait(after[1]);
  if (!is_line(reader, earlier) && !is_line(reader, writer.wdata[0]) && !is_line(reader, '0)) begin
    report.fail($sformatf("same page, PAGE_INIT round %0d: racing read returned %0h with resp %0d, neither the old line, the racing write nor zeros",
                          round, reader.rdata[0], reader.rresp[0]));
  end
  if (writer.bresp != RespOkay) begin
    report.fail($sformatf("same page, PAGE_INIT round %0d: racing write answered %0d", round,
                          writer.bresp));
  end
  if (!is_line(after[0], '0) && !is_line(after[0], writer.wdata[0])) begin
    report.fail($sformatf("same page, PAGE_INIT round %0d: line read after the command holds neither zeros nor the racing write",
                          round));
  end
  if (!is_line(after[1], '0)) begin
    report.fail($sformatf("same page, PAGE_INIT round %0d: a line written before the push was not cleared",
                          round));
  end
  if (reader.accept_time > done_cycle && !is_line(reader, '0) &&
      !is_line(reader, writer.wdata[0])) begin
    report.fail($sformatf("same page, PAGE_INIT round %0d: read accepted after the command completed returned the old line",
                          round));
  end

  $display("same page, PAGE_INIT round %0d: racing read returned %s, the line then held %s", round,
           is_line(reader, earlier) ? "the old line" : is_line(reader, '0) ? "zeros" : "the racing write",
           is_line(after[0], '0) ? "zeros" : "the racing write");

  // written again, so that the model follows the lines once more
  send_and_wait(full_write(0, line, 1));
  send_and_wait(full_write(1, quiet, 1));
  model.data_unchecked.delete(line_idx_t'(line >> 6));
  model.data_unchecked.delete(line_idx_t'(quiet >> 6));
  send_and_wait(make_txn(2, 1'b0, line, 0, 6, BurstIncr));
  send_and_wait(make_txn(3, 1'b0, quiet, 0, 6, BurstIncr));
endtask

task test_same_line_race();
  addr_t line;
  ang_axi_txn wrap;
  int same_cycle;
  int saw_new;
  int mixed;
  bring_up();
  check_log("same line set-up");
  ddr.set_ideal();
  port.set_ideal();
  same_cycle = 0;
  saw_new = 0;
  mixed = 0;
  for (int round = 0; round < RaceRounds; round++) begin
    if (round == RaceRounds / 2) begin
      ddr.set_stress();
      port.set_stress();
    end
    line = page_addr(PageXts128 + 1) + addr_t'(round % 8) * 64;
    if (tree_build && round % 2) line = counter_line(PageCounter + 4, round % 8);
    race_read_write(line, round, same_cycle, saw_new);
    race_two_writes(line, round);
    race_read_order(line, round, mixed);
  end
  $display("measure: same line, %0d rounds, read and write accepted in one cycle %0d times, read saw the racing write %0d times, reads of one line returned old then new data in %0d rounds",
           RaceRounds, same_cycle, saw_new, mixed);
  check_log("same line races");

  // a WRAP burst that touches its first line at the start and at the end:
  // the later beat wins under its strobes
  ddr.set_ideal();
  port.set_ideal();
  line = page_addr(PageXts128 + 2) + 12'h100;
  wrap = lane_write(1, line + 12'h030, 7, 4, BurstWrap);
  send_and_wait(wrap);
  send_and_wait(make_txn(0, 1'b0, line, 1, 6, BurstIncr));
  check_log("same line, WRAP burst");

  for (int round = 0; round < 8; round++) begin
    if (round == 4) begin
      ddr.set_stress();
      port.set_stress();
    end
    race_page_init(page_addr(PageXts256 + 1), round);
  end
  ddr.set_ideal();
  port.set_ideal();
  check_log("same page, PAGE_INIT");

  race_siblings(page_addr(PageXts128 + 3) + 12'h200, "same MAC line siblings");
  if (tree_build) race_siblings(counter_line(PageCounter + 5, 24), "same counter block siblings");
  check_image("same line races");
  if (tree_build) monitor_summary("same line races");
endtask

task run_progress2_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "mac_wb_pressure": test_mac_wb_pressure();
    "mac_wb_fail_pressure": test_mac_wb_fail_pressure();
    "deep_set_collide": test_deep_set_collide();
    "reset_mid_traffic": test_reset_mid_traffic();
    "same_line_race": test_same_line_race();
    default: found = 1'b0;
  endcase
endtask
