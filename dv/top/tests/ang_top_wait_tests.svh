// waits of the metadata cache under pressure: MSHRs, full tree sets and the
// failed-write-back buffer

// every open request of the phase is held to a cycle limit and reported once
bit wait_watching;
int wait_watch_turn;
bit wait_overdue_seen[int];

task wait_overdue_watch(longint limit, string label, int turn);
  while (wait_watching && turn == wait_watch_turn) begin
    cycles(64);
    foreach (phase_txns[n]) begin
      if (phase_txns[n].accept_time >= 0 && phase_txns[n].done_time < 0 &&
          !wait_overdue_seen.exists(n) && ctl.cycle - phase_txns[n].accept_time > limit) begin
        wait_overdue_seen[n] = 1'b1;
        report.fail($sformatf("%s: %s accepted at %0d still open after %0d cycles", label,
                              phase_txns[n].describe(), phase_txns[n].accept_time, limit));
      end
    end
  end
endtask

// A watch ends when a newer one starts, because requests are found by their
// place in the phase, which starts again with each phase.
task start_overdue_watch(longint limit, string label);
  wait_overdue_seen.delete();
  wait_watching = 1'b1;
  wait_watch_turn++;
  fork
    wait_overdue_watch(limit, label, wait_watch_turn);
  join_none
endtask

// metadata reads in flight at m_axi, and the cycles in which as many are in
// flight as the metadata cache has MSHRs
bit wait_meta_started;
bit wait_meta_open[int];
longint wait_meta_full_cycles;
longint wait_meta_full_run;
longint wait_meta_longest_run;

task wait_meta_monitor();
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) begin
      wait_meta_open.delete();
      continue;
    end
    if (m_vif.rvalid && m_vif.rready && m_vif.rlast) wait_meta_open.delete(int'(m_vif.rid));
    if (m_vif.arvalid && m_vif.arready && ((m_vif.arid >> sid_width) & 3) == 2) begin
      wait_meta_open[int'(m_vif.arid)] = 1'b1;
    end
    if (wait_meta_open.size() >= MetaFetches) begin
      wait_meta_full_cycles++;
      wait_meta_full_run++;
      if (wait_meta_full_run > wait_meta_longest_run) wait_meta_longest_run = wait_meta_full_run;
    end else begin
      wait_meta_full_run = 0;
    end
  end
endtask

task start_wait_meta_monitor();
  wait_meta_full_cycles = 0;
  wait_meta_full_run = 0;
  wait_meta_longest_run = 0;
  if (wait_meta_started) return;
  wait_meta_started = 1'b1;
  fork
    wait_meta_monitor();
  join_none
endtask

function longint median_latency(ang_axi_txn txns[$]);
  longint latencies[$];
  foreach (txns[n]) latencies.push_back(txns[n].done_time - txns[n].accept_time);
  latencies.sort();
  return latencies.size() > 0 ? latencies[latencies.size() / 2] : 0;
endfunction

function int latency_over(ang_axi_txn txns[$], longint limit);
  int count;
  count = 0;
  foreach (txns[n]) if (txns[n].done_time - txns[n].accept_time > limit) count++;
  return count;
endfunction

// MSHR starvation. Counter-mode reads of random lines of the thrash pages
// miss their counter blocks and MAC lines, and a slow memory keeps every
// MSHR taken by walks and fills. Now and then a second group of reads has
// its MAC-line fills held in memory, so that few MSHRs stay free, ten of
// the 16 in the first phase and 14 in the second. A read that its walk
// woke and that keeps losing a free MSHR to other fills has no bound
// stated, so every read is held to the testbench's limit and the longest
// is reported.
localparam longint StarveReadLimit = 20000;
localparam int StarveLatency = 240;
localparam int StarveJitter = 60;
localparam int StarveReads = 400;
localparam longint StarveFullMin = 2000;

bit starve_running;
ang_axi_txn starve_blockers[$];

task starve_reads(int initiator, int count, int pages[$]);
  int page;
  int line;
  for (int n = 0; n < count; n++) begin
    page = pages[$urandom_range(pages.size() - 1, 0)];
    line = $urandom_range(63, 0);
    send_tracked(make_txn(initiator, 1'b0, counter_line(page, line), chance(25) && line < 63, 6,
                          BurstIncr));
  end
  active_generators--;
endtask

// Fills of MAC lines of the bring-up counter pages held in memory, from
// initiators of their own so that no read of the flood waits behind them
// in its ID's order.
task starve_hold_fills(int blockers, int hold_cycles);
  int round;
  int page;
  int group;
  addr_t mac;
  addr_t held[$];
  ang_axi_txn txn;
  round = 0;
  while (starve_running) begin
    held.delete();
    for (int n = 0; n < blockers; n++) begin
      page = PageCounter + (n + round) % 8;
      group = (n / 8 + 3 * round) % 8;
      mac = model.mac_line_addr(counter_line(page, 8 * group));
      if (mac inside {held}) continue;
      held.push_back(mac);
      ddr.held_lines[line_idx_t'(mac >> 6)] = 1'b1;
      txn = make_txn(4 + n % 2, 1'b0, counter_line(page, 8 * group + n % 8), 0, 6, BurstIncr);
      starve_blockers.push_back(txn);
      port.push(txn);
    end
    cycles(hold_cycles);
    foreach (held[n]) release_line(line_idx_t'(held[n] >> 6));
    cycles(hold_cycles / 3);
    round++;
  end
  active_generators--;
endtask

task starve_phase(int pages[$], int blockers, int hold_cycles);
  string label;
  longint start;
  longint cycles_run;
  label = $sformatf("MSHR starvation, %0d fills held", blockers);
  start_wait_meta_monitor();
  ddr.set_ideal();
  ddr.latency = StarveLatency;
  ddr.jitter = StarveJitter;
  port.set_ideal();
  max_outstanding = 96;
  phase_txns.delete();
  starve_blockers.delete();
  start_overdue_watch(StarveReadLimit, label);
  start = ctl.cycle;
  starve_running = 1'b1;
  active_generators = 5;
  fork
    starve_hold_fills(blockers, hold_cycles);
  join_none
  for (int i = 0; i < 4; i++) begin
    fork
      automatic int index = i;
      starve_reads(index, StarveReads, pages);
    join_none
  end
  while (active_generators > 1) cycles(16);
  starve_running = 1'b0;
  await_phase(4 * StarveReadLimit, label);
  cycles_run = ctl.cycle - start;
  wait_idle();
  wait_watching = 1'b0;

  foreach (starve_blockers[n]) begin
    if (starve_blockers[n].done_time < 0) begin
      report.fail($sformatf("%s: held read %s never completed", label,
                            starve_blockers[n].describe()));
    end
  end
  $display("measure: %s, %0d reads in %0d cycles, longest %0d cycles from AR to last R (testbench limit %0d), median %0d, %0d over 5000",
           label, phase_txns.size(), cycles_run, worst_latency(phase_txns), StarveReadLimit,
           median_latency(phase_txns), latency_over(phase_txns, 5000));
  $display("measure: %s, %0d reads with their MAC-line fill held %0d cycles, longest %0d cycles",
           label, starve_blockers.size(), hold_cycles, worst_latency(starve_blockers));
  $display("measure: %s, %0d metadata reads in flight at m_axi in %0d cycles, at most %0d in a row",
           label, MetaFetches, wait_meta_full_cycles, wait_meta_longest_run);
  if (worst_latency(phase_txns) > StarveReadLimit) begin
    report.fail($sformatf("%s: a read took %0d cycles, limit %0d", label,
                          worst_latency(phase_txns), StarveReadLimit));
  end
  if (wait_meta_full_cycles < StarveFullMin) begin
    report.fail($sformatf("%s: %0d metadata reads were in flight for only %0d cycles, so the MSHRs were not kept busy",
                          label, MetaFetches, wait_meta_full_cycles));
  end
  check_log(label);
endtask

task test_mshr_starve();
  int pages[$];
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  thrash(1);
  check_log("MSHR starvation set-up");
  for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) pages.push_back(page);
  starve_phase(pages, 10, 1500);
  starve_phase(pages, 14, 3000);

  // every page read back whole
  ddr.set_ideal();
  foreach (pages[n]) send(make_txn(n % 4, 1'b0, page_addr(pages[n]), 63, 6, BurstIncr));
  for (int page = PageCounter; page < PageCounter + 8; page++) begin
    send(make_txn(page % 4, 1'b0, page_addr(page), 63, 6, BurstIncr));
  end
  wait_idle();
  check_log("MSHR starvation, pages read back");
  check_image("MSHR starvation");
  monitor_summary("MSHR starvation");
endtask

// Full sets of the tree bank. Writes to eight pages whose counter blocks
// share a set dirty every way of it, in three sets at once, while reads of
// four more pages of each set walk their blocks into it, and reads of other
// lines of the written pages start MAC-line fills that hold their blocks.
// The level-1 and upper nodes of these pages pin more ways of the same sets,
// so installs find every way dirty, held or pinned and retry. Rounds take
// turns between a stressed memory, a slow one that keeps the write-back
// slots busy, and one that sits on the written pages' MAC-line fills, so
// that their holds keep the sets full while the walks retry.
localparam int SetFullRounds = 9;
localparam int SetFullHoldCycles = 1500;
localparam int SetFullPasses = 3;
localparam int SetFullDirty = 8;
localparam int SetFullWalk = 4;
localparam longint SetFullRequestLimit = 20000;
localparam longint SetFullPhaseLimit = 60000;
localparam int SetFullSlowLatency = 200;

int set_full_sets[$] = '{0, 2, 5};
string set_full_memory[3] = '{"stressed", "slow", "held fills"};
addr_t set_full_held[$];

function int set_full_page(int set, int k);
  return ThrashFirst + set + 8 * k;
endfunction

task set_full_check_geometry();
  foreach (set_full_sets[n]) begin
    for (int k = 0; k < SetFullDirty + SetFullWalk; k++) begin
      if (metadata_set(model.counter_block_addr(page_addr(set_full_page(set_full_sets[n], k)))) !=
          set_full_sets[n]) begin
        report.fail($sformatf("tree set full: page %0d has its counter block outside set %0d",
                              set_full_page(set_full_sets[n], k), set_full_sets[n]));
      end
    end
  end
endtask

// One initiator's share of a pass. The writes of a pass dirty the sets
// again and push the walk pages' blocks out, so the reads of the next pass
// walk them back in.
task set_full_traffic(int initiator, int turn, bit hold);
  ang_axi_txn txns[$];
  int page;
  addr_t line;
  foreach (set_full_sets[n]) begin
    for (int k = initiator; k < SetFullDirty + SetFullWalk; k += 4) begin
      page = set_full_page(set_full_sets[n], k);
      if (k < SetFullDirty) begin
        txns.push_back(full_write(initiator, counter_line(page, (5 * turn + k) % 64), 1));
        line = counter_line(page, (5 * turn + k + 8 * (1 + turn % 7)) % 64);
        if (hold) begin
          ddr.held_lines[line_idx_t'(model.mac_line_addr(line) >> 6)] = 1'b1;
          set_full_held.push_back(model.mac_line_addr(line));
        end
        txns.push_back(make_txn(initiator, 1'b0, line, 0, 6, BurstIncr));
      end else begin
        for (int line = 0; line < 2; line++) begin
          txns.push_back(make_txn(initiator, 1'b0,
                                  counter_line(page, (7 * turn + 13 * line + k) % 64), 0, 6,
                                  BurstIncr));
        end
      end
    end
  end
  txns.shuffle();
  foreach (txns[n]) send_tracked(txns[n]);
  active_generators--;
endtask

function int set_full_meta_count(bit writes, int first_k, int last_k);
  int total;
  addr_t block;
  total = 0;
  foreach (set_full_sets[n]) begin
    for (int k = first_k; k <= last_k; k++) begin
      block = model.counter_block_addr(page_addr(set_full_page(set_full_sets[n], k)));
      total += writes ? meta_writes_of(block) : meta_reads_of(block);
    end
  end
  return total;
endfunction

task test_tree_set_full();
  longint start;
  longint worst;
  int walk_fetches;
  int all_walk_fetches;
  int dirty_writebacks;
  int held_fetched;
  require_tree();
  if (mcache_kib != 8) begin
    report.fail($sformatf("test %s needs the 8 KiB metadata cache", test_name));
    finish_test();
  end
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  set_full_check_geometry();
  start_progress_watch();
  check_log("tree set full set-up");

  worst = 0;
  all_walk_fetches = 0;
  for (int round = 0; round < SetFullRounds; round++) begin
    progress_meta_reads.delete();
    progress_meta_writes.delete();
    ddr.set_ideal();
    port.set_ideal();
    if (round % 3 == 0) begin
      ddr.set_stress();
      port.set_stress();
    end else if (round % 3 == 1) begin
      ddr.latency = SetFullSlowLatency;
    end
    phase_txns.delete();
    set_full_held.delete();
    max_outstanding = 64;
    start_overdue_watch(SetFullRequestLimit, $sformatf("tree set full, round %0d", round));
    start = ctl.cycle;
    for (int pass = 0; pass < SetFullPasses; pass++) begin
      active_generators = 4;
      for (int i = 0; i < 4; i++) begin
        fork
          automatic int index = i;
          automatic int turn = SetFullPasses * round + pass;
          set_full_traffic(index, turn, round % 3 == 2);
        join_none
      end
      if (round % 3 == 2) begin
        fork
          begin
            cycles(SetFullHoldCycles);
            ddr.release_held(ctl.cycle);
          end
        join_none
      end
      await_phase(SetFullPhaseLimit, $sformatf("tree set full, round %0d pass %0d", round, pass));
    end
    wait_watching = 1'b0;
    walk_fetches = set_full_meta_count(1'b0, SetFullDirty, SetFullDirty + SetFullWalk - 1);
    dirty_writebacks = set_full_meta_count(1'b1, 0, SetFullDirty - 1);
    if (worst_latency(phase_txns) > worst) worst = worst_latency(phase_txns);
    $display("measure: tree set full, round %0d (%s), %0d requests in %0d cycles, worst %0d cycles, %0d counter-block fetches of the walk pages, %0d write-backs of the written pages' blocks",
             round, set_full_memory[round % 3], phase_txns.size(), ctl.cycle - start,
             worst_latency(phase_txns), walk_fetches, dirty_writebacks);
    all_walk_fetches += walk_fetches;
    if (round % 3 == 2) begin
      held_fetched = 0;
      foreach (set_full_held[n]) if (meta_reads_of(set_full_held[n]) > 0) held_fetched++;
      $display("measure: tree set full, round %0d, %0d of the %0d MAC lines held in memory fetched for the written pages",
               round, held_fetched, set_full_held.size());
      if (held_fetched == 0) begin
        report.fail($sformatf("tree set full, round %0d: no MAC line of the written pages was fetched, so no fill held its block",
                              round));
      end
    end
    wait_idle();
    if (round > 0 && dirty_writebacks == 0) begin
      report.fail($sformatf("tree set full, round %0d: no written counter block was written back, so the sets never evicted a dirty way",
                            round));
    end
    check_log($sformatf("tree set full, round %0d", round));
  end
  $display("measure: tree set full, %0d rounds, worst request %0d cycles from address handshake to last R or B (testbench limit %0d)",
           SetFullRounds, worst, SetFullRequestLimit);
  if (all_walk_fetches < SetFullRounds * SetFullPasses * SetFullWalk * set_full_sets.size() / 2)
  begin
    report.fail($sformatf("tree set full: %0d counter-block fetches of the walk pages in %0d rounds, so the walks did not compete for the sets",
                          all_walk_fetches, SetFullRounds));
  end

  // every page of the sets read back whole, after the cache has let go
  ddr.set_ideal();
  port.set_ideal();
  thrash(1);
  foreach (set_full_sets[n]) begin
    for (int k = 0; k < SetFullDirty + SetFullWalk; k++) begin
      send(make_txn(k % 4, 1'b0, page_addr(set_full_page(set_full_sets[n], k)), 63, 6,
                    BurstIncr));
    end
  end
  wait_idle();
  check_log("tree set full, pages read back");
  check_image("tree set full");
  monitor_summary("tree set full");
endtask

// Failed write-backs of MAC lines, more of them than the failed-write-back
// buffer holds, and then of counter blocks. MAC lines take at most two of
// the four entries, so the first two MAC lines to fail stay on chip and
// serve their data lines, and every later one is dropped. The field that a
// dropped line's write-back carried is then stale in memory, and its data
// line fails its check (type 1) until the page is initialized again. Two
// entries remain for tree lines, so the first two counter blocks to fail
// are kept and the third is dropped (type 2 on its page). Each failed line
// is logged once, and fills into the MAC set of the failed lines go on
// throughout. A dropped MAC line is written twice. A kept one is then
// retried from the buffer, in pairs of failed writes while memory refuses
// it, so its count is open and only the retry rule is checked. Memory keeps
// refusing the kept lines until a store has taken each back into the cache,
// because a retry with OKAY would let it leave the buffer first.
localparam int FwbGroup = 3;
localparam int FwbMacLines = 5;
localparam int FwbKeptMacs = 2;
localparam int FwbEvictRounds = 6;
localparam longint FwbPhaseLimit = 60000;

addr_t fwb_macs[$];
addr_t fwb_lines[$];

function int fwb_page(int n);
  return PageCounter + 1 + n;
endfunction

// thrash until every listed MAC line has been written twice
task fwb_evict_twice(addr_t macs[$], bit kept, string what);
  bit settled;
  for (int round = 0; round < FwbEvictRounds; round++) begin
    settled = 1'b1;
    foreach (macs[n]) if (meta_writes_of(macs[n]) < 2) settled = 1'b0;
    if (settled) break;
    thrash(1);
  end
  fwb_check_writes(macs, kept, what);
  foreach (macs[n]) model.expect_log(ErrMetaWrite, 1'b1, 1'b0, 0, macs[n]);
endtask

// kept lines by the retry rule, dropped lines exactly twice
task fwb_check_writes(addr_t macs[$], bit kept, string what);
  meta_write_t list[$];
  if (kept) begin
    check_buffered_writes(macs, -1, what);
    return;
  end
  foreach (macs[n]) begin
    writes_of_line(macs[n], list);
    if (list.size() != 2 || !list[0].failed || !list[1].failed) begin
      report.fail($sformatf("%s: dropped MAC line %0h written %0d times, expected twice with errors",
                            what, macs[n], list.size()));
    end
  end
endtask

// reads that fill MAC lines into the set of the failed ones
task fwb_fill_phase(string what);
  longint start;
  phase_txns.delete();
  start = ctl.cycle;
  for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) begin
    send_tracked(make_txn(page % 4, 1'b0, counter_line(page, 8 * FwbGroup + page % 8), 0, 6,
                          BurstIncr));
  end
  for (int n = 0; n < FwbMacLines; n++) begin
    send_tracked(make_txn(n % 4, 1'b0, counter_line(fwb_page(n), 8 * FwbGroup + 7), 0, 6,
                          BurstIncr));
  end
  await_phase(FwbPhaseLimit, what);
  $display("measure: %s, %0d reads filling the MAC set of the failed lines in %0d cycles, worst %0d cycles",
           what, phase_txns.size(), ctl.cycle - start, worst_latency(phase_txns));
  wait_idle();
endtask

task test_fwb_mac_only();
  int tree_pages[$];
  addr_t blocks[$];
  addr_t later[$];
  addr_t kept[$];
  meta_write_t list[$];
  int stored[$];
  int settled;
  require_tree();
  if (mcache_kib != 8) begin
    report.fail($sformatf("test %s needs the 8 KiB metadata cache", test_name));
    finish_test();
  end
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  start_progress_watch();
  check_log("failed MAC write-backs set-up");
  fwb_macs.delete();
  fwb_lines.delete();
  for (int n = 0; n < FwbMacLines; n++) begin
    fwb_lines.push_back(counter_line(fwb_page(n), 8 * FwbGroup + n));
    fwb_macs.push_back(model.mac_line_addr(fwb_lines[n]));
    model.watched[line_idx_t'(fwb_macs[n] >> 6)] = 1'b1;
    failed_watch[fwb_macs[n]] = 1'b1;
    if (n < FwbKeptMacs) kept.push_back(fwb_macs[n]);
    if (metadata_set(fwb_macs[n]) != metadata_set(fwb_macs[0])) begin
      report.fail($sformatf("failed MAC write-backs: MAC line %0h lies outside the set of %0h",
                            fwb_macs[n], fwb_macs[0]));
    end
  end
  fork
    failed_write_monitor();
  join_none

  // the first two fail one at a time and take the two MAC entries
  for (int n = 0; n < FwbKeptMacs; n++) begin
    model.write_error[line_idx_t'(fwb_macs[n] >> 6)] = 1'b1;
    access_line(1'b1, fwb_lines[n], n % 4);
    fwb_evict_twice({fwb_macs[n]}, 1'b1, $sformatf("kept MAC line %0d", n));
    check_log($sformatf("kept MAC line %0d", n));
    fwb_fill_phase($sformatf("failed MAC write-backs, after kept MAC line %0d", n));
    check_log($sformatf("fills after kept MAC line %0d", n));
  end

  // the rest fail together and find no entry
  for (int n = FwbKeptMacs; n < FwbMacLines; n++) begin
    later.push_back(fwb_macs[n]);
    model.write_error[line_idx_t'(fwb_macs[n] >> 6)] = 1'b1;
    send(full_write(n % 4, fwb_lines[n], 1));
  end
  wait_idle();
  fwb_evict_twice(later, 1'b0, "dropped MAC lines");
  check_log_any("dropped MAC lines");
  for (int n = FwbKeptMacs; n < FwbMacLines; n++) model.line_bad[line_idx_t'(fwb_lines[n] >> 6)] = 1'b1;
  fwb_fill_phase("failed MAC write-backs, after the dropped MAC lines");
  check_log("fills after the dropped MAC lines");

  // kept lines pass, dropped lines fail their check after the retry
  for (int n = 0; n < FwbMacLines; n++) access_line(1'b0, fwb_lines[n], n % 4);
  check_log("lines under kept and dropped MAC lines");

  // two counter blocks take the entries left, and a third is dropped
  tree_pages = '{PageCounter + 6, PageCounter + 7, PageCounter};
  foreach (tree_pages[n]) begin
    blocks.push_back(model.counter_block_addr(page_addr(tree_pages[n])));
    model.watched[line_idx_t'(blocks[n] >> 6)] = 1'b1;
    fail_writeback(tree_pages[n], blocks[n], $sformatf("failed counter block %0d", n));
    check_log($sformatf("failed counter block %0d", n));
    fwb_fill_phase($sformatf("failed MAC write-backs, after failed counter block %0d", n));
    check_log($sformatf("fills after failed counter block %0d", n));
  end
  model.meta_fail[page_addr(tree_pages[2]) >> 12] = ErrTree;
  for (int n = 0; n < 3; n++) begin
    access_line(1'b0, counter_line(tree_pages[n], 5), n % 4);
    access_line(1'b0, counter_line(tree_pages[n], 44), (n + 1) % 4);
  end
  for (int n = 0; n < FwbKeptMacs; n++) access_line(1'b0, fwb_lines[n], n % 4);
  check_log("kept and dropped counter blocks");
  expect_contained(64'h0, "failed write-backs under continue");
  fwb_check_writes(kept, 1'b1, "failed MAC write-backs, kept lines in all");
  fwb_check_writes(later, 1'b0, "failed MAC write-backs, dropped lines in all");

  // initialization recovers the dropped lines' pages
  for (int n = FwbKeptMacs; n < FwbMacLines; n++) begin
    model.write_error.delete(line_idx_t'(fwb_macs[n] >> 6));
    page_init(page_addr(fwb_page(n)), 1'b0);
    access_line(1'b0, fwb_lines[n], n % 4);
    access_line(1'b1, fwb_lines[n], n % 4);
    access_line(1'b0, fwb_lines[n], n % 4);
  end
  page_init(page_addr(tree_pages[2]), 1'b0);
  access_line(1'b0, counter_line(tree_pages[2], 5));
  access_line(1'b1, counter_line(tree_pages[2], 5));
  access_line(1'b0, counter_line(tree_pages[2], 5));
  check_log("dropped lines after initialization");

  // Each kept line must have been retried by now, because the engine has had
  // long idle stretches since it failed. A store takes a kept MAC line back
  // into the cache with its fields, and a write-back after it with OKAY
  // carries both. A retry still in flight at the store may end either way,
  // so only the last write is checked.
  fwb_check_writes(kept, 1'b1, "failed MAC write-backs, kept lines before the stores");
  foreach (kept[n]) begin
    writes_of_line(kept[n], list);
    stored.push_back(list.size());
    if (list.size() < 3) begin
      report.fail($sformatf("failed MAC write-backs: kept MAC line %0h never retried from the buffer, %0d writes",
                            kept[n], list.size()));
    end
  end
  for (int n = 0; n < FwbKeptMacs; n++) access_line(1'b1, fwb_lines[n] + 64 * 4, n % 4);
  foreach (kept[n]) model.write_error.delete(line_idx_t'(kept[n] >> 6));
  for (int round = 0; round < FwbEvictRounds; round++) begin
    settled = 0;
    foreach (kept[n]) begin
      writes_of_line(kept[n], list);
      if (list.size() > stored[n] && !list[$].failed && list[$].b >= 0) settled++;
    end
    if (settled == kept.size()) break;
    thrash(1);
  end
  foreach (kept[n]) begin
    writes_of_line(kept[n], list);
    if (list.size() <= stored[n] || list[$].failed || list[$].b < 0) begin
      report.fail($sformatf("failed MAC write-backs: kept MAC line %0h not written back with OKAY after a store took it back",
                            kept[n]));
    end
  end
  thrash(1);
  for (int page = PageCounter; page < PageCounter + 8; page++) begin
    send(make_txn(page % 4, 1'b0, page_addr(page), 63, 6, BurstIncr));
  end
  wait_idle();
  check_log("failed MAC write-backs");
  check_image("failed MAC write-backs");
  monitor_summary("failed MAC write-backs");
endtask

task run_wait_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "mshr_starve": test_mshr_starve();
    "tree_set_full": test_tree_set_full();
    "fwb_mac_only": test_fwb_mac_only();
    default: found = 1'b0;
  endcase
endtask
