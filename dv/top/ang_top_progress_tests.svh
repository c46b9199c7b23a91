// forward progress, cover points that no other case reaches, and the register map

// metadata requests at m_axi by address, reads and writes apart
int progress_meta_reads[addr_t];
int progress_meta_writes[addr_t];
bit progress_watch_running;

task progress_meta_monitor();
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.arvalid && m_vif.arready && ((m_vif.arid >> sid_width) & 3) == 2) begin
      progress_meta_reads[m_vif.araddr] = meta_reads_of(m_vif.araddr) + 1;
    end
    if (m_vif.awvalid && m_vif.awready && ((m_vif.awid >> sid_width) & 3) == 2) begin
      progress_meta_writes[m_vif.awaddr] = meta_writes_of(m_vif.awaddr) + 1;
    end
  end
endtask

task start_progress_watch();
  progress_meta_reads.delete();
  progress_meta_writes.delete();
  if (progress_watch_running) return;
  progress_watch_running = 1'b1;
  fork
    progress_meta_monitor();
  join_none
endtask

function int meta_reads_of(addr_t addr);
  return progress_meta_reads.exists(addr) ? progress_meta_reads[addr] : 0;
endfunction

function int meta_writes_of(addr_t addr);
  return progress_meta_writes.exists(addr) ? progress_meta_writes[addr] : 0;
endfunction

// Requests of a phase must all complete before a deadline. A request that
// never completes would otherwise hang the run until the overall watchdog,
// with nothing to say which one it was.
ang_axi_txn phase_txns[$];

task send_tracked(ang_axi_txn txn);
  phase_txns.push_back(txn);
  send(txn);
endtask

function int phase_open();
  int open;
  open = 0;
  foreach (phase_txns[n]) if (phase_txns[n].done_time < 0) open++;
  return open;
endfunction

task await_phase(longint limit, string what);
  longint start;
  start = ctl.cycle;
  while ((active_generators > 0 || phase_open() > 0) && ctl.cycle - start <= limit) cycles(16);
  if (active_generators > 0 || phase_open() > 0) begin
    foreach (phase_txns[n]) begin
      if (phase_txns[n].done_time < 0) begin
        $display("progress: open %s accepted at %0d", phase_txns[n].describe(),
                 phase_txns[n].accept_time);
      end
    end
    dump_pending();
    finish_test($sformatf("%s: %0d requests still open %0d cycles after the phase began", what,
                          phase_open(), limit));
  end
endtask

function longint worst_latency(ang_axi_txn txns[$]);
  longint worst;
  worst = 0;
  foreach (txns[n]) begin
    if (txns[n].done_time - txns[n].accept_time > worst) begin
      worst = txns[n].done_time - txns[n].accept_time;
    end
  end
  return worst;
endfunction

// AES-128 and AES-256 lines meeting on the data lanes at full rate

// No bound is stated yet for an AES-128 step that waits on AES-256 results.
// The limit is far above the time to drain the 96 read lines that s_axi can
// hold at one beat a cycle behind a 60-cycle memory (under 200 cycles).
localparam longint LaneCompletionLimit = 4000;
localparam int LaneStreamCycles = 20000;

longint lane_overdue_seen;

function string lane_class(ang_axi_txn txn);
  int mode;
  key_id_t key_id;
  model.page_entry(txn.addr, mode, key_id);
  return $sformatf("%s %s AES-%0d", txn.write ? "write" : "read",
                   mode == ModeCounter ? "counter" : "XTS", model.key256[key_id] ? 256 : 128);
endfunction

bit lane_streaming;

// Long full-line bursts, enough of them in flight that the initiator's
// channel never idles. Streams of reads and writes together ask the data
// lanes for more than one line a cycle.
task lane_stream(int initiator, addr_t pages[$], bit write, int lines, int in_flight);
  ang_axi_txn mine[$];
  ang_axi_txn txn;
  addr_t addr;
  int turn;
  turn = 0;
  while (lane_streaming) begin
    for (int n = mine.size() - 1; n >= 0; n--) if (mine[n].done_time >= 0) mine.delete(n);
    if (mine.size() < in_flight) begin
      addr = pages[turn % pages.size()] + addr_t'(turn % (64 / lines)) * lines * 64;
      if (write) txn = full_write(initiator, addr, lines);
      else txn = make_txn(initiator, 1'b0, addr, lines - 1, 6, BurstIncr);
      port.push(txn);
      phase_txns.push_back(txn);
      mine.push_back(txn);
      turn++;
    end
    @(posedge ctl.clk);
  end
  active_generators--;
endtask

// short requests now and then, a tenth of the writes partial
task lane_sprinkle(int initiator, addr_t pages[$], int write_percent, int gap);
  ang_axi_txn txn;
  addr_t page;
  int lines;
  int first;
  while (lane_streaming) begin
    page = pages[$urandom_range(pages.size() - 1, 0)];
    lines = $urandom_range(4, 1);
    first = $urandom_range(64 - lines, 0);
    if (chance(write_percent)) begin
      txn = full_write(initiator, page + addr_t'(first) * 64, lines);
      if (chance(10)) txn.wstrb[$urandom_range(lines - 1, 0)] = {$urandom(), $urandom()};
    end else begin
      txn = make_txn(initiator, 1'b0, page + addr_t'(first) * 64, lines - 1, 6, BurstIncr);
    end
    phase_txns.push_back(txn);
    port.push(txn);
    cycles($urandom_range(gap, gap / 4));
  end
  active_generators--;
endtask

// every request open past the limit is reported once
task lane_overdue_watch();
  forever begin
    cycles(64);
    foreach (phase_txns[n]) begin
      if (phase_txns[n].accept_time >= 0 && phase_txns[n].done_time < 0 &&
          phase_txns[n].accept_time > lane_overdue_seen &&
          ctl.cycle - phase_txns[n].accept_time > LaneCompletionLimit) begin
        lane_overdue_seen = phase_txns[n].accept_time;
        report.fail($sformatf("lanes: %s (%s) accepted at %0d still open after %0d cycles",
                              phase_txns[n].describe(), lane_class(phase_txns[n]),
                              phase_txns[n].accept_time, LaneCompletionLimit));
      end
    end
  end
endtask

// AES-256 XTS reads, with AES-256 XTS writes and counter-mode reads if
// asked, fill the lanes, and other initiators send AES-128 work into them
task lane_phase(string label, bit writes256, bit counter256, addr_t xts128[$],
                addr_t xts256[$], addr_t ctr128[$], addr_t ctr256[$]);
  ang_axi_txn classes[string][$];
  longint start;
  longint cycles_run;
  ddr.set_ideal();
  port.set_ideal();
  port.clear_measurements();
  lane_overdue_seen = -1;
  phase_txns.delete();
  start = ctl.cycle;
  lane_streaming = 1'b1;
  active_generators = 2 + 2 * writes256 + 3 * counter256;
  fork
    lane_stream(0, xts256[0:1], 1'b0, 16, writes256 ? 5 : 6);
    lane_sprinkle(4, xts128, 50, 30);
  join_none
  if (writes256) begin
    fork
      lane_stream(1, xts256[2:3], 1'b1, 8, 4);
      lane_sprinkle(5, ctr128, 40, 30);
    join_none
  end
  if (counter256) begin
    fork
      lane_stream(2, ctr256, 1'b0, 4, 6);
      lane_sprinkle(3, ctr256, 40, 40);
      lane_sprinkle(6, {xts128, ctr128, xts256}, 50, 40);
    join_none
  end
  cycles(LaneStreamCycles);
  lane_streaming = 1'b0;
  await_phase(LaneStreamCycles, {"lanes, ", label});
  cycles_run = ctl.cycle - start;
  wait_idle();

  foreach (phase_txns[n]) classes[lane_class(phase_txns[n])].push_back(phase_txns[n]);
  foreach (classes[name]) begin
    $display("measure: lanes, %s, %0d %s requests, worst %0d cycles from address handshake to last R or B (limit %0d)",
             label, classes[name].size(), name, worst_latency(classes[name]),
             LaneCompletionLimit);
    if (worst_latency(classes[name]) > LaneCompletionLimit) begin
      report.fail($sformatf("lanes, %s: a %s request took %0d cycles, limit %0d", label, name,
                            worst_latency(classes[name]), LaneCompletionLimit));
    end
  end
  $display("measure: lanes, %s, %0d R and %0d W beats in %0d cycles, %0.3f and %0.3f a cycle",
           label, port.r_beats, port.w_beats, cycles_run, real'(port.r_beats) / real'(cycles_run),
           real'(port.w_beats) / real'(cycles_run));
  check_log({"lanes, ", label});
endtask

task test_lanes_mixed_aes();
  addr_t xts128[$];
  addr_t xts256[$];
  addr_t ctr128[$];
  addr_t ctr256[$];
  addr_t every[$];
  require_tree();
  bring_up();
  for (int page = 0; page < 4; page++) begin
    xts128.push_back(page_addr(PageXts128 + page));
    xts256.push_back(page_addr(PageXts256 + page));
    ctr256.push_back(page_addr(PageCounter256 + page));
  end
  for (int page = 0; page < 8; page++) ctr128.push_back(page_addr(PageCounter + page));
  every = {xts128, xts256, ctr128, ctr256};

  // metadata of the counter pages cached before the stream
  foreach (ctr128[n]) send(make_txn(n % 4, 1'b0, ctr128[n], 63, 6, BurstIncr));
  foreach (ctr256[n]) send(make_txn(n % 4, 1'b0, ctr256[n], 63, 6, BurstIncr));
  wait_idle();
  check_log("lanes set-up");
  fork
    lane_overdue_watch();
  join_none

  lane_phase("XTS read stream", 1'b0, 1'b0, xts128, xts256, ctr128, ctr256);
  lane_phase("XTS streams", 1'b1, 1'b0, xts128, xts256, ctr128, ctr256);
  lane_phase("XTS and counter streams", 1'b1, 1'b1, xts128, xts256, ctr128, ctr256);
  foreach (every[n]) send(make_txn(n % 4, 1'b0, every[n], 63, 6, BurstIncr));
  wait_idle();
  check_log("lanes");
  check_image("lanes");
  monitor_summary("lanes");
endtask

// Livelock in the metadata cache: sets full of dirty and pinned ways, with
// competing installs into the one way left.
//
// Sets of a bank follow the low bits of the metadata line index (8 sets of
// 8 ways a bank at 8 KiB). With a 16 MiB range every structure starts on a
// multiple of 512 bytes, so counter block p and level-k node n sit in set
// p % 8 and n % 8 of the tree bank, and the MAC line of lines 8g to 8g+7 of
// a page sits in set g of the MAC bank.
localparam int LiveSet = 3;
localparam int LiveMacSet = 5;
localparam longint LivePhaseLimit = 15000;

int live_pinned[$];
int live_dirty[$];
int live_walk[$];

function int metadata_set(addr_t addr);
  return int'((addr >> 6) % mcache_kib);
endfunction

// Pinned pages are alone in a group whose level-1 node lies in the set,
// with their own counter block elsewhere. Dirty and walk pages have their
// counter block in the set and their nodes elsewhere. Pages stay below 512,
// so level 3 is node 0, and away from the pages of bring-up.
task live_pages();
  live_pinned.delete();
  live_dirty.delete();
  live_walk.delete();
  for (int i = 1; i < 8; i++) begin
    if (i != LiveSet) live_pinned.push_back(8 * (LiveSet + 8 * i) + i);
  end
  live_dirty = '{LiveSet + 8 * 6, LiveSet + 8 * 7, LiveSet + 8 * 9, LiveSet + 8 * 10,
                 LiveSet + 8 * 12, LiveSet + 8 * 13, LiveSet + 8 * 14};
  for (int j = 15; j < 24; j++) begin
    if (j % 8 != LiveSet) live_walk.push_back(LiveSet + 8 * j);
  end
endtask

task live_check_geometry();
  foreach (live_pinned[n]) begin
    if (metadata_set(model.node_addr(page_addr(live_pinned[n]), 1)) != LiveSet ||
        metadata_set(model.counter_block_addr(page_addr(live_pinned[n]))) == LiveSet ||
        metadata_set(model.node_addr(page_addr(live_pinned[n]), 2)) == LiveSet) begin
      report.fail($sformatf("livelock: pinned page %0d does not fit the set plan", live_pinned[n]));
    end
  end
  foreach (live_dirty[n]) begin
    if (metadata_set(model.counter_block_addr(page_addr(live_dirty[n]))) != LiveSet ||
        metadata_set(model.node_addr(page_addr(live_dirty[n]), 1)) == LiveSet) begin
      report.fail($sformatf("livelock: dirty page %0d does not fit the set plan", live_dirty[n]));
    end
  end
  foreach (live_walk[n]) begin
    if (metadata_set(model.counter_block_addr(page_addr(live_walk[n]))) != LiveSet ||
        metadata_set(model.node_addr(page_addr(live_walk[n]), 1)) == LiveSet ||
        metadata_set(model.node_addr(page_addr(live_walk[n]), 2)) == LiveSet) begin
      report.fail($sformatf("livelock: walk page %0d does not fit the set plan", live_walk[n]));
    end
  end
  if (metadata_set(model.mac_line_addr(page_addr(live_walk[0]) + 64 * 8 * LiveMacSet)) !=
      LiveMacSet) begin
    report.fail("livelock: MAC lines do not fit the set plan");
  end
endtask

// walk pages first, so that the later pages push their blocks out
task live_setup();
  int pages[$];
  pages = {live_walk, live_pinned, live_dirty};
  foreach (pages[n]) set_page_entry(pages[n], 2, KeyCounter);
  invalidate_pages();
  foreach (pages[n]) page_init(page_addr(pages[n]), 1'b1);
endtask

// Seven ways of the set written, some pinned and the rest dirty, from
// lines 0 to 31. A pinned node stays pinned while its child is cached, so
// later rounds can hold more pinned ways than they write.
task live_dirty_ways(int round, int pinned);
  for (int n = 0; n < pinned; n++) begin
    send(full_write(n % 4, counter_line(live_pinned[n], (round + n) % 32), 1));
  end
  for (int n = 0; n < 7 - pinned; n++) begin
    send(full_write(n % 4, counter_line(live_dirty[n], (round + n) % 32), 1));
  end
  wait_idle();
endtask

// four initiators read every walk page in turn, three passes each
task live_walk_reads(int initiator, int round);
  for (int pass = 0; pass < 3; pass++) begin
    for (int k = 0; k < live_walk.size(); k++) begin
      send_tracked(make_txn(initiator, 1'b0,
                            counter_line(live_walk[(k + 2 * initiator) % live_walk.size()],
                                         (initiator * 8 + pass * 3 + k + round) % 32),
                            0, 6, BurstIncr));
    end
  end
  active_generators--;
endtask

task test_mcache_livelock();
  int most;
  int fetches;
  longint start;
  addr_t block;
  ang_axi_txn held[$];
  addr_t held_macs[$];
  addr_t mac;
  require_tree();
  if (mcache_kib != 8) begin
    report.fail($sformatf("test %s needs the 8 KiB metadata cache", test_name));
    finish_test();
  end
  watchdog_cycles = LongWatchdog;
  bring_up();
  live_pages();
  live_check_geometry();
  live_setup();
  start_progress_watch();
  check_log("livelock set-up");

  // tree bank: pinned level-1 nodes and dirty counter blocks in seven ways
  // of one set, and walks of eight pages competing for the eighth
  for (int round = 0; round < 3; round++) begin
    live_dirty_ways(round, 6 - 3 * round);
    progress_meta_reads.delete();
    ddr.set_ideal();
    port.set_ideal();
    phase_txns.delete();
    max_outstanding = 64;
    start = ctl.cycle;
    active_generators = 4;
    for (int i = 0; i < 4; i++) begin
      fork
        automatic int index = i;
        live_walk_reads(index, round);
      join_none
    end
    await_phase(LivePhaseLimit, $sformatf("livelock, tree bank round %0d", round));
    most = 0;
    fetches = 0;
    foreach (live_walk[n]) begin
      block = model.counter_block_addr(page_addr(live_walk[n]));
      fetches += meta_reads_of(block);
      if (meta_reads_of(block) > most) most = meta_reads_of(block);
    end
    $display("measure: livelock, tree bank round %0d, %0d reads in %0d cycles, worst %0d cycles, %0d counter-block fetches of the walk pages, at most %0d of one",
             round, phase_txns.size(), ctl.cycle - start, worst_latency(phase_txns), fetches,
             most);
    if (fetches < live_walk.size()) begin
      report.fail($sformatf("livelock: tree bank round %0d fetched %0d counter blocks of %0d walk pages, so the walks did not compete",
                            round, fetches, live_walk.size()));
    end
    wait_idle();
    check_log($sformatf("livelock, tree bank round %0d", round));
  end

  // MAC bank: stores dirty five lines of one set, two fills are held in
  // memory, and reads of eight more pages fill into the set meanwhile
  for (int round = 0; round < 2; round++) begin
    for (int n = 0; n < 5; n++) begin
      send(full_write(n % 4, counter_line(live_dirty[n], 8 * LiveMacSet + round), 1));
    end
    wait_idle();
    held.delete();
    held_macs.delete();
    progress_meta_reads.delete();
    for (int n = 0; n < 2; n++) begin
      mac = model.mac_line_addr(counter_line(live_pinned[n + 2 * round], 8 * LiveMacSet));
      held_macs.push_back(mac);
      ddr.held_lines[line_idx_t'(mac >> 6)] = 1'b1;
      // IDs of their own, because a later read of the same ID would wait
      // for the held one
      held.push_back(make_txn(4 + n, 1'b0,
                              counter_line(live_pinned[n + 2 * round], 8 * LiveMacSet + 1), 0, 6,
                              BurstIncr));
      send(held[n]);
    end
    cycles(200);
    foreach (held_macs[n]) begin
      if (meta_reads_of(held_macs[n]) == 0) begin
        report.fail($sformatf("livelock: MAC bank round %0d, MAC line %0h was cached, so no fill was held",
                              round, held_macs[n]));
      end
    end
    phase_txns.delete();
    start = ctl.cycle;
    for (int pass = 0; pass < 3; pass++) begin
      foreach (live_walk[n]) begin
        send_tracked(make_txn((n + pass) % 4, 1'b0,
                              counter_line(live_walk[n], 8 * LiveMacSet + 2 + pass + 3 * round), 0,
                              6, BurstIncr));
      end
    end
    await_phase(LivePhaseLimit, $sformatf("livelock, MAC bank round %0d", round));
    most = 0;
    fetches = 0;
    foreach (live_walk[n]) begin
      mac = model.mac_line_addr(counter_line(live_walk[n], 8 * LiveMacSet));
      fetches += meta_reads_of(mac);
      if (meta_reads_of(mac) > most) most = meta_reads_of(mac);
    end
    $display("measure: livelock, MAC bank round %0d, %0d reads in %0d cycles with two fills held, worst %0d cycles, %0d MAC-line fetches, at most %0d of one",
             round, phase_txns.size(), ctl.cycle - start, worst_latency(phase_txns), fetches, most);
    if (fetches < live_walk.size() - 1) begin
      report.fail($sformatf("livelock: MAC bank round %0d fetched %0d MAC lines for %0d walk pages, so the fills did not compete",
                            round, fetches, live_walk.size()));
    end
    foreach (held[n]) begin
      if (held[n].done_time >= 0) begin
        report.fail($sformatf("livelock: read %s completed while its MAC line was held",
                              held[n].describe()));
      end
    end
    foreach (held_macs[n]) release_line(line_idx_t'(held_macs[n] >> 6));
    wait_idle();
    check_log($sformatf("livelock, MAC bank round %0d", round));
  end

  // every page read back whole
  foreach (live_walk[n]) send(make_txn(n % 4, 1'b0, page_addr(live_walk[n]), 63, 6, BurstIncr));
  foreach (live_dirty[n]) send(make_txn(n % 4, 1'b0, page_addr(live_dirty[n]), 63, 6, BurstIncr));
  foreach (live_pinned[n]) send(make_txn(n % 4, 1'b0, page_addr(live_pinned[n]), 63, 6, BurstIncr));
  wait_idle();
  check_log("livelock");
  check_image("livelock");
  monitor_summary("livelock");
endtask

// Three MAC lines of one set whose write-backs memory refuses, then fills
// into that set. Each failed line is written twice and logged once. MAC lines
// take at most two entries of the failed-write-back buffer, so the first two
// to fail stay readable and are written again from the buffer, while the third
// is dropped, after which its stale field fails the check of its data line
// until the page is initialized again. Lines under the buffered ones are never
// written again, because a change would take them back into the cache and make
// a new write-back.
localparam int FailMacGroup = 6;
localparam longint FailPhaseLimit = 60000;

// Pops the log, which may hold only type 6 entries of the failed lines,
// each at most once, and adds them to the order of failure.
task take_failed_macs(addr_t failed[$], ref addr_t logged[$], input string what);
  bit [31:0] count;
  bit [31:0] info;
  bit [31:0] low;
  bit [31:0] high;
  addr_t addr;
  if (model.log_all.size() != 0) begin
    report.fail($sformatf("%s: %0d other log events expected before the failed MAC lines",
                          what, model.log_all.size()));
  end
  apb.read(RegErrStatus, count);
  for (int n = 0; n < int'(count[4:0]); n++) begin
    apb.read(RegErrInfo, info);
    apb.read(RegErrAddrLo, low);
    apb.read(RegErrAddrHi, high);
    addr = {high[15:0], low};
    if (info[31] != 1'b1 || info[3:0] != ErrMetaWrite || info[4] != 1'b1 || info[15] != 1'b0 ||
        !(addr inside {failed}) || addr inside {logged}) begin
      report.fail($sformatf("%s: log entry type %0d cause %0d key %0d addr %0h, expected type 6 once for each failed MAC line",
                            what, info[3:0], info[4], info[15], addr));
    end else begin
      logged.push_back(addr);
    end
    apb.write(RegErrPop, 32'h1);
  end
  model.log_emptied();
endtask

// metadata writes of the watched MAC lines at m_axi, in AW order
typedef struct {
  addr_t addr;
  longint aw;
  lanes_t strb;
  bit has_strb;
  longint b;
  bit failed;
} meta_write_t;

localparam int BufferedRetryGap = 1023;

meta_write_t failed_writes[$];
bit failed_watch[addr_t];

task failed_write_monitor();
  int aw_record[$];
  int aw_beats[$];
  lanes_t w_strb[$];
  int by_id[int];
  int index;
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.awvalid && m_vif.awready) begin
      index = -1;
      if (((m_vif.awid >> sid_width) & 3) == 2 && failed_watch.exists(m_vif.awaddr)) begin
        failed_writes.push_back('{addr: m_vif.awaddr, aw: ctl.cycle, strb: '0, has_strb: 1'b0,
                                  b: -1, failed: 1'b0});
        index = failed_writes.size() - 1;
        by_id[int'(m_vif.awid)] = index;
      end
      aw_record.push_back(index);
      aw_beats.push_back(int'(m_vif.awlen) + 1);
    end
    if (m_vif.wvalid && m_vif.wready) w_strb.push_back(m_vif.wstrb);
    while (aw_record.size() > 0 && w_strb.size() > 0) begin
      if (aw_record[0] >= 0 && !failed_writes[aw_record[0]].has_strb) begin
        failed_writes[aw_record[0]].strb = w_strb[0];
        failed_writes[aw_record[0]].has_strb = 1'b1;
      end
      void'(w_strb.pop_front());
      aw_beats[0]--;
      if (aw_beats[0] == 0) begin
        void'(aw_record.pop_front());
        void'(aw_beats.pop_front());
      end
    end
    if (m_vif.bvalid && m_vif.bready && by_id.exists(int'(m_vif.bid))) begin
      failed_writes[by_id[int'(m_vif.bid)]].b = ctl.cycle;
      failed_writes[by_id[int'(m_vif.bid)]].failed = m_vif.bresp != RespOkay;
      by_id.delete(int'(m_vif.bid));
    end
  end
endtask

function void writes_of_line(addr_t addr, ref meta_write_t list[$]);
  list.delete();
  foreach (failed_writes[n]) if (failed_writes[n].addr == addr) list.push_back(failed_writes[n]);
endfunction

// Writes of a buffered MAC line after its first two are retries, each
// issued once more if it fails. After a failed second issue no buffered MAC
// line is retried for 1,023 cycles, counted here from that write's B. Every
// write carries the mask of the line's first write-back.
task check_buffered_writes(addr_t failed[$], int dropped, string what);
  meta_write_t list[$];
  meta_write_t retries[$];
  meta_write_t reissues[$];
  foreach (failed[n]) begin
    writes_of_line(failed[n], list);
    if (list.size() < 2 || !list[0].failed || !list[1].failed) begin
      report.fail($sformatf("%s: MAC line %0h has %0d writes, expected two failed ones first",
                            what, failed[n], list.size()));
      continue;
    end
    if (n == dropped && list.size() != 2) begin
      report.fail($sformatf("%s: dropped MAC line %0h written %0d times, expected twice", what,
                            failed[n], list.size()));
    end
    foreach (list[k]) begin
      if (!list[k].has_strb || list[k].strb != list[0].strb) begin
        report.fail($sformatf("%s: write %0d of MAC line %0h has strobes %0h, the first %0h",
                              what, k + 1, failed[n], list[k].strb, list[0].strb));
      end
      if (k >= 2 && (k % 2) == 0) retries.push_back(list[k]);
      if (k >= 2 && (k % 2) == 1) reissues.push_back(list[k]);
      if (k >= 2 && (k % 2) == 0 && list[k].failed &&
          (k == list.size() - 1 || list[k].b < 0) && ctl.cycle - list[k].b > 500) begin
        report.fail($sformatf("%s: failed retry of MAC line %0h at cycle %0d was not issued once more",
                              what, failed[n], list[k].aw));
      end
      if (list[k].failed && k < list.size() - 1 && k >= 1 && (k % 2) == 1 &&
          list[k + 1].aw < list[k].b) begin
        report.fail($sformatf("%s: MAC line %0h retried at cycle %0d before its failed write ended at %0d",
                              what, failed[n], list[k + 1].aw, list[k].b));
      end
    end
  end
  foreach (reissues[r]) begin
    if (!reissues[r].failed || reissues[r].b < 0) continue;
    foreach (retries[w]) begin
      if (retries[w].aw > reissues[r].b && retries[w].aw - reissues[r].b < BufferedRetryGap) begin
        report.fail($sformatf("%s: MAC line %0h retried at cycle %0d, %0d cycles after the failed retry of %0h ended",
                              what, retries[w].addr, retries[w].aw,
                              retries[w].aw - reissues[r].b, reissues[r].addr));
      end
    end
  end
  $display("measure: %s, %0d retries and %0d second issues of buffered MAC lines", what,
           retries.size(), reissues.size());
endtask

task test_mac_writeback_twice();
  addr_t failed[$];
  addr_t logged[$];
  int pages[$];
  addr_t stale;
  int dropped;
  int writes;
  meta_write_t list[$];
  longint start;
  int settled;
  int counts[$];
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  start_progress_watch();
  check_log("set-up");

  pages = '{PageCounter + 1, PageCounter + 2, PageCounter + 5};
  foreach (pages[n]) begin
    failed.push_back(model.mac_line_addr(counter_line(pages[n], 8 * FailMacGroup)));
    model.watched[line_idx_t'(failed[n] >> 6)] = 1'b1;
    failed_watch[failed[n]] = 1'b1;
  end
  fork
    failed_write_monitor();
  join_none
  foreach (pages[n]) access_line(1'b1, counter_line(pages[n], 8 * FailMacGroup + n), n);
  foreach (failed[n]) model.write_error[line_idx_t'(failed[n] >> 6)] = 1'b1;
  dropped = -1;

  // fills and stores in the same set of the MAC bank, with the rest of the
  // working set evicting dirty lines around them
  for (int round = 0; round < 3; round++) begin
    phase_txns.delete();
    max_outstanding = 48;
    for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) begin
      if (page % 3 == round) begin
        send_tracked(full_write(page % 4, counter_line(page, 8 * FailMacGroup + round), 1));
      end
      send_tracked(make_txn(page % 4, 1'b0, counter_line(page, 8 * FailMacGroup + 4 + round), 0,
                            6, BurstIncr));
    end
    await_phase(FailPhaseLimit, $sformatf("failed MAC write-back, round %0d", round));
    thrash(1);

    // The third type 6 entry names the line that found both MAC entries
    // taken. Only the field that its write-back carried is stale in memory.
    if (dropped < 0) begin
      take_failed_macs(failed, logged, $sformatf("failed MAC write-back, round %0d", round));
    end
    if (dropped < 0 && logged.size() == failed.size()) begin
      foreach (failed[n]) if (failed[n] == logged[failed.size()-1]) dropped = n;
      $display("failed MAC write-back: lines logged in the order %p, page %0d dropped", logged,
               pages[dropped]);
      stale = counter_line(pages[dropped], 8 * FailMacGroup + dropped);
      model.line_bad[line_idx_t'(stale >> 6)] = 1'b1;
    end

    foreach (pages[n]) begin
      for (int k = 0; k < 8; k++) begin
        send(make_txn(k % 4, 1'b0, counter_line(pages[n], 8 * FailMacGroup + k), 0, 6, BurstIncr));
      end
    end
    wait_idle();
    writes = 0;
    foreach (failed[n]) writes += meta_writes_of(failed[n]);
    $display("measure: failed MAC write-back, round %0d, %0d writes of the %0d failed MAC lines so far, worst fill-phase request %0d cycles",
             round, writes, failed.size(), worst_latency(phase_txns));
  end

  check_log_any("failed MAC write-backs");
  if (dropped < 0) begin
    finish_test($sformatf("failed MAC write-back: %0d of %0d failed MAC lines logged",
                          logged.size(), failed.size()));
  end
  cycles(600);
  check_buffered_writes(failed, dropped, "failed MAC write-back under errors");

  // Once memory takes them, each buffered line leaves the buffer on its
  // first write with OKAY and is written no more. The specification gives
  // no bound for the idle engine's retry, so the limit only stops a hang.
  foreach (failed[n]) model.write_error.delete(line_idx_t'(failed[n] >> 6));
  start = ctl.cycle;
  do begin
    cycles(16);
    settled = 0;
    foreach (failed[n]) begin
      writes_of_line(failed[n], list);
      if (n == dropped || (list.size() > 0 && !list[$].failed && list[$].b >= 0)) settled++;
    end
  end while (settled < failed.size() && ctl.cycle - start < FailPhaseLimit);
  if (settled < failed.size()) begin
    finish_test($sformatf("failed MAC write-back: %0d of %0d buffered MAC lines still unwritten %0d cycles after memory took writes again",
                          failed.size() - settled, failed.size() - 1, FailPhaseLimit));
  end
  foreach (failed[n]) begin
    writes_of_line(failed[n], list);
    counts.push_back(list.size());
  end
  cycles(4 * BufferedRetryGap);
  foreach (failed[n]) begin
    writes_of_line(failed[n], list);
    if (list.size() != counts[n]) begin
      report.fail($sformatf("failed MAC write-back: MAC line %0h written %0d more times after its write with OKAY",
                            failed[n], list.size() - counts[n]));
    end
  end
  check_buffered_writes(failed, dropped, "failed MAC write-back after memory recovered");
  check_log("buffered MAC lines written back");

  // initialization recovers the dropped line's page
  page_init(page_addr(pages[dropped]), 1'b0);
  for (int k = 0; k < 8; k++) access_line(1'b0, counter_line(pages[dropped], 8 * FailMacGroup + k));
  access_line(1'b1, stale);
  access_line(1'b0, stale);
  check_log("dropped MAC line after initialization");
  check_image("failed MAC write-backs");
  monitor_summary("failed MAC write-backs");
endtask

// Eight commands pushed without a pop fill the queue, and a ninth is
// refused with PSLVERR and never runs.
localparam int QueuePage = 56;

task push_raw(int opcode, addr_t addr, bit [63:0] data, bit [7:0] mask, int key_id, bit all,
              output bit slverr);
  bit [31:0] rdata;
  stage_command(addr, data, mask, all);
  apb.write(RegCmdArg, {15'h0, all, 2'b00, 6'(key_id), mask});
  apb.access(1'b1, RegCmdPush, 32'(opcode), 4'hf, rdata, slverr);
endtask

task test_command_queue_full();
  addr_t entry;
  addr_t policy;
  bit [63:0] entries;
  bit [63:0] refused_entries;
  bit [63:0] rdata;
  bit slverr;
  bit [31:0] value;
  int opcodes[$];
  int codes[$];
  bit [63:0] reads[$];
  bring_up();
  entry = table_base + addr_t'(QueuePage);
  policy = table_base + (addr_t'(1) << (prot_log2 - 12)) + 8;
  entries = {8{2'd1, 6'd1}};
  refused_entries = {8{2'd1, 6'd2}};
  apb.write(RegIrqEnable, 32'h2);
  apb.expect_read(RegCmdStatus, 32'h0, 32'h30f, "CMD_STATUS before the pushes");

  // eight commands, each checked against COUNT as it is pushed
  opcodes = '{CmdTableWrite, CmdTableRead, CmdInvalidatePages, CmdInvalidatePolicies, 9,
              CmdTableWrite, CmdTableRead, CmdInvalidatePages};
  codes = '{CodeOk, CodeOk, CodeOk, CodeOk, CodeBadArg, CodeBadArg, CodeOk, CodeOk};
  reads = '{64'h0, entries, 64'h0, 64'h0, 64'h0, 64'h0, model.table_read(policy), 64'h0};
  foreach (opcodes[n]) begin
    case (n)
      0: push_raw(opcodes[n], entry, entries, 8'hff, 0, 1'b0, slverr);
      1: push_raw(opcodes[n], entry + 3, '0, '0, 0, 1'b0, slverr);
      2: push_raw(opcodes[n], '0, '0, '0, 0, 1'b1, slverr);
      3: push_raw(opcodes[n], '0, '0, '0, 1, 1'b0, slverr);
      4: push_raw(opcodes[n], entry, '0, '0, 0, 1'b0, slverr);
      5: push_raw(opcodes[n], entry, refused_entries, 8'h00, 0, 1'b0, slverr);
      6: push_raw(opcodes[n], policy, '0, '0, 0, 1'b0, slverr);
      default: push_raw(opcodes[n], page_addr(QueuePage), '0, '0, 0, 1'b0, slverr);
    endcase
    if (slverr) report.fail($sformatf("command queue: push %0d got PSLVERR", n + 1));
    apb.expect_read(RegCmdStatus, 32'(n + 1), 32'hf, $sformatf("CMD_STATUS.COUNT after push %0d",
                                                               n + 1));
  end
  model.table_write(entry, entries, 8'hff);

  // the ninth push is refused and leaves the queue as it was
  push_raw(CmdTableWrite, entry, refused_entries, 8'hff, 0, 1'b0, slverr);
  if (!slverr) report.fail("command queue: a push to a full queue completed without PSLVERR");
  apb.expect_read(RegCmdStatus, 32'h8, 32'hf, "CMD_STATUS.COUNT after the refused push");
  poll(RegCmdStatus, 32'h300, 32'h200, 2000, "command queue: CMD_STATUS.BUSY clear");
  apb.expect_read(RegCmdStatus, 32'h208, 32'h30f, "CMD_STATUS with eight commands done");
  apb.expect_read(RegIrqStatus, 32'h2, 32'h2, "IRQ_STATUS.CMD with eight results");
  if (apb_vif.irq !== 1'b1) report.fail("command queue: irq_o low with results waiting");

  // results in push order
  foreach (opcodes[n]) begin
    apb.read(RegCmdResult, value);
    if (value[3:0] != opcodes[n] || value[11:8] != codes[n]) begin
      report.fail($sformatf("command queue: result %0d is opcode %0d code %0d, expected %0d code %0d",
                            n + 1, value[3:0], value[11:8], opcodes[n], codes[n]));
    end
    if (opcodes[n] == CmdTableRead) begin
      apb.read(RegCmdRdataLo, value);
      rdata[31:0] = value;
      apb.read(RegCmdRdataHi, value);
      rdata[63:32] = value;
      if (rdata != reads[n]) begin
        report.fail($sformatf("command queue: TABLE_READ %0d returned %016h, expected %016h",
                              n + 1, rdata, reads[n]));
      end
    end
    apb.write(RegCmdPop, 32'h1);
    apb.expect_read(RegCmdStatus, 32'(7 - n), 32'hf, $sformatf("CMD_STATUS.COUNT after pop %0d",
                                                               n + 1));
  end
  apb.expect_read(RegCmdStatus, 32'h0, 32'h30f, "CMD_STATUS after every pop");
  apb.write(RegCmdPop, 32'h1);
  apb.expect_read(RegCmdStatus, 32'h0, 32'h30f, "CMD_STATUS after a pop of an empty queue");
  apb.expect_read(RegIrqStatus, 32'h0, 32'h2, "IRQ_STATUS.CMD after every pop");

  // the refused TABLE_WRITE never ran, and the pages follow the first one
  command(CmdTableRead, entry, '0, '0, 0, 1'b0, CodeOk, rdata);
  if (rdata != entries) begin
    report.fail($sformatf("command queue: page entries read %016h, expected %016h", rdata,
                          entries));
  end
  for (int page = QueuePage; page < QueuePage + 8; page++) begin
    access_line(1'b1, page_addr(page) + addr_t'(page % 64) * 64, page % 4);
    access_line(1'b0, page_addr(page) + addr_t'(page % 64) * 64, (page + 1) % 4);
  end
  apb.write(RegIrqEnable, 32'h0);
  check_log("command queue");
  check_image("command queue");
endtask

// Commands refused by the result-code table: NOT_READY before the lock and
// before Ki, BAD_ARG for addresses outside the protected range, REFUSED by
// the page's policy or key, MEMORY for a page initialization whose line
// write fails, and KEY_RETIRE held behind the reset sweep and behind a key
// load into its slot. Only MEMORY is logged.
localparam int CodeNotReady = 1;
localparam int CodeRefused = 3;
localparam int CodeMemoryError = 5;
localparam int RefusalKey = 12;
localparam int RefusalLine = 5;

// memory requests of the engine classes seen so far at m_axi
function int engine_requests();
  return ddr.ar_count[1] + ddr.ar_count[2] + ddr.ar_count[3] + ddr.aw_count[1] +
         ddr.aw_count[2] + ddr.aw_count[3];
endfunction

// A command refused before its walk touches no memory. REFUSED comes from
// the page entry and policy, which the walk may have to fetch.
task refused_command(int opcode, addr_t addr, bit [63:0] data, bit [7:0] mask, bit all,
                     int code, string what);
  bit [63:0] rdata;
  int requests;
  requests = engine_requests();
  command(opcode, addr, data, mask, RefusalKey, all, code, rdata);
  if (rdata != '0) report.fail($sformatf("%s: CMD_RDATA reads %016h, expected zero", what, rdata));
  if (code != CodeRefused && engine_requests() != requests) begin
    report.fail($sformatf("%s: %0d memory requests from a refused command", what,
                          engine_requests() - requests));
  end
endtask

// Pushes KEY_RETIRE right after the given trigger and checks that it does
// not complete while the busy bit of the step it has to wait for is set.
task retire_behind(bit [11:0] busy_reg, bit [31:0] busy_bit, int limit, string what,
                   output int waited);
  bit [31:0] status;
  bit [31:0] busy;
  bit done;
  waited = 0;
  apb.write(RegCmdPush, 32'(CmdKeyRetire));
  do begin
    apb.read(RegCmdStatus, status);
    apb.read(busy_reg, busy);
    done = status[9];
    if (done && (busy & busy_bit) != 0) begin
      report.fail($sformatf("%s: KEY_RETIRE completed while %03h still reads %08h", what,
                            busy_reg, busy));
    end
    if (!done && (busy & busy_bit) != 0) waited++;
  end while (!done && waited < limit);
  poll(RegCmdStatus, 32'h200, 32'h200, 2000, what);
  apb.read(RegCmdResult, status);
  if (status[3:0] != CmdKeyRetire || status[11:8] != CodeOk) begin
    report.fail($sformatf("%s: result opcode %0d code %0d, expected %0d OK", what, status[3:0],
                          status[11:8], CmdKeyRetire));
  end
  apb.write(RegCmdPop, 32'h1);
endtask

task expect_key_state(bit valid, bit retired, string what);
  bit [31:0] value;
  apb.read(RegKeyValidLo, value);
  if (value[RefusalKey] != valid) begin
    report.fail($sformatf("%s: KEY_VALID of key %0d is %0d, expected %0d", what, RefusalKey,
                          value[RefusalKey], valid));
  end
  apb.read(RegRetiredLo, value);
  if (value[RefusalKey] != retired) begin
    report.fail($sformatf("%s: RETIRED of key %0d is %0d, expected %0d", what, RefusalKey,
                          value[RefusalKey], retired));
  end
endtask

// A page initialization whose line RefusalLine gets an error B ends with
// MEMORY and logs type 5 for that line. The page is initialized again and
// then read and written.
task init_with_write_error(int page, bit first, int key_id, string what);
  addr_t line;
  bit [63:0] rdata;
  line = page_addr(page) + addr_t'(RefusalLine) * 64;
  model.write_error[line_idx_t'(line >> 6)] = 1'b1;
  command(first ? CmdPageInitFirst : CmdPageInitNext, page_addr(page) + 12'h2c0, '0, '0, 0,
          1'b0, CodeMemoryError, rdata);
  model.write_error.delete(line_idx_t'(line >> 6));
  model.expect_log(ErrDataWrite, 1'b1, 1'b1, key_id_t'(key_id), line);
  check_log(what);
  page_init(page_addr(page), first);
  access_line(1'b0, line);
  access_line(1'b1, line);
  access_line(1'b0, line, 1);
  access_line(1'b1, page_addr(page) + 12'hfc0, 2);
  access_line(1'b0, page_addr(page) + 12'hfc0, 3);
  check_log({what, ", page initialized again"});
endtask

task test_command_refusals();
  bit [31:0] value;
  int waited;
  addr_t policy;
  addr_t outside[$];
  bit [KeyWidth-1:0] k1;
  bit [KeyWidth-1:0] k2;

  // KEY_RETIRE pushed during the reset sweep waits for it
  apb.write(RegCmdArg, 32'(RefusalKey) << 8);
  retire_behind(RegStatus, 32'h1, 1000, "retire during the reset sweep", waited);
  if (waited == 0) report.fail("retire during the reset sweep: the sweep had ended before the push");
  expect_key_state(1'b0, 1'b1, "retire after the reset sweep");

  // unlocked
  policy = table_base + (addr_t'(1) << (prot_log2 - 12));
  refused_command(CmdPageInitFirst, page_addr(PageXts128), '0, '0, 1'b0, CodeNotReady,
                  "PAGE_INIT_FIRST unlocked");
  refused_command(CmdPageInitNext, page_addr(PageXts128), '0, '0, 1'b0, CodeNotReady,
                  "PAGE_INIT_NEXT unlocked");
  refused_command(CmdTableRead, table_base, '0, '0, 1'b0, CodeNotReady, "TABLE_READ unlocked");
  refused_command(CmdTableWrite, policy, 64'h1, 8'h01, 1'b0, CodeNotReady,
                  "TABLE_WRITE unlocked");

  // locked, Ki not loaded
  configure_range(1'b1);
  refused_command(CmdPageInitFirst, table_base, '0, '0, 1'b0, CodeNotReady,
                  "PAGE_INIT_FIRST before Ki");
  refused_command(CmdPageInitNext, page_addr(PageXts128), '0, '0, 1'b0, CodeNotReady,
                  "PAGE_INIT_NEXT before Ki");
  refused_command(CmdTableRead, table_base, '0, '0, 1'b0, CodeNotReady, "TABLE_READ before Ki");
  refused_command(CmdTableWrite, policy, 64'h1, 8'h01, 1'b0, CodeNotReady,
                  "TABLE_WRITE before Ki");
  check_log("commands before Ki");

  bring_up();
  check_log("bring-up");

  // addresses outside the protected range
  outside = '{BypassBase, prot_base - 64, prot_base + (addr_t'(1) << prot_log2), meta_base};
  foreach (outside[n]) begin
    refused_command(CmdPageInitFirst, outside[n], '0, '0, 1'b0, CodeBadArg,
                    $sformatf("PAGE_INIT_FIRST at %0h", outside[n]));
    refused_command(CmdPageInitNext, outside[n], '0, '0, 1'b0, CodeBadArg,
                    $sformatf("PAGE_INIT_NEXT at %0h", outside[n]));
    refused_command(CmdInvalidatePages, outside[n], '0, '0, 1'b0, CodeBadArg,
                    $sformatf("INVALIDATE_PAGES at %0h", outside[n]));
  end

  // refused by the page's policy or key
  refused_command(CmdPageInitNext, page_addr(PagePolicyOff), '0, '0, 1'b0, CodeRefused,
                  "PAGE_INIT_NEXT under a disabled policy");
  refused_command(CmdPageInitNext, page_addr(PageNoKey), '0, '0, 1'b0, CodeRefused,
                  "PAGE_INIT_NEXT under a key never loaded");
  check_log("refused commands");

  // memory error on one line of an initialization
  init_with_write_error(PageXts128 + 1, 1'b0, 1, "XTS page initialization with a write error");
  init_with_write_error(PageWriteOnce + 1, 1'b0, 3,
                        "write-once page initialization with a write error");
  if (tree_build) begin
    init_with_write_error(PageCounter + 2, 1'b0, KeyCounter,
                          "counter page initialization with a write error");
  end

  // KEY_RETIRE pushed right behind a key load into its slot retires the
  // loaded key
  k1 = random_key(1'b0);
  do k2 = random_key(1'b0); while (k2 == k1);
  for (int w = 0; w < 8; w++) begin
    apb.write(RegKeyK1 + 4 * w, k1[32*w+:32]);
    apb.write(RegKeyK2 + 4 * w, k2[32*w+:32]);
  end
  apb.write(RegCmdArg, 32'(RefusalKey) << 8);
  apb.write(RegKeyCtrl, {1'b1, 22'h0, 1'b0, 2'b00, 6'(RefusalKey)});
  retire_behind(RegKeyStatus, 32'h1, 1000, "retire behind a key load", waited);
  apb.expect_read(RegKeyStatus, 32'h0, 32'h3, "KEY_STATUS after the load and retirement");
  expect_key_state(1'b0, 1'b1, "retire behind a key load");
  $display("measure: command refusals, KEY_RETIRE seen waiting on the key load in %0d polls",
           waited);
  load_key(RefusalKey, 1'b0);
  expect_key_state(1'b1, 1'b0, "load after the retirement");

  // the other pages still work
  access_line(1'b1, page_addr(PageXts128) + 12'h040);
  access_line(1'b0, page_addr(PageXts128) + 12'h040, 1);
  access_line(1'b1, page_addr(PageWriteOnce) + 12'h080, 2);
  access_line(1'b0, page_addr(PageWriteOnce) + 12'h080, 3);
  check_log("command refusals");
  check_image("command refusals");
endtask

// More failed write-backs at once than the failed-write-back buffer holds.
// The fifth to fail is dropped, and the type 6 entries in the log come in
// the order of the failures, so the last one names the dropped block.
localparam int DropPages = 5;

task test_write_back_dropped();
  addr_t blocks[$];
  addr_t logged[$];
  addr_t dropped;
  int dropped_page;
  bit [31:0] count;
  bit [31:0] info;
  bit [31:0] low;
  bit [31:0] high;
  bit settled;
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  check_log("set-up");
  for (int k = 0; k < DropPages; k++) begin
    blocks.push_back(model.counter_block_addr(page_addr(PageCounter + 1 + k)));
    model.watched[line_idx_t'(blocks[k] >> 6)] = 1'b1;
    model.write_error_budget[line_idx_t'(blocks[k] >> 6)] = 2;
  end

  // all five dirty, then evicted in one pass
  for (int k = 0; k < DropPages; k++) begin
    send(full_write(k % 4, counter_line(PageCounter + 1 + k, 9), 1));
  end
  wait_idle();
  for (int round = 0; round < 3; round++) begin
    settled = 1'b1;
    foreach (blocks[k]) begin
      if (model.write_error_budget[line_idx_t'(blocks[k] >> 6)] != 0) settled = 1'b0;
    end
    if (settled) break;
    thrash(1);
  end
  foreach (blocks[k]) begin
    if (model.write_error_budget[line_idx_t'(blocks[k] >> 6)] != 0) begin
      report.fail($sformatf("write-back drop: counter block %0h written back %0d times, expected twice",
                            blocks[k], 2 - model.write_error_budget[line_idx_t'(blocks[k] >> 6)]));
    end
    model.write_error_budget.delete(line_idx_t'(blocks[k] >> 6));
  end

  // five type 6 entries, one per block
  apb.read(RegErrStatus, count);
  if (count[4:0] != DropPages) begin
    report.fail($sformatf("write-back drop: %0d log entries, expected %0d", count[4:0], DropPages));
  end
  for (int n = 0; n < int'(count[4:0]); n++) begin
    apb.read(RegErrInfo, info);
    apb.read(RegErrAddrLo, low);
    apb.read(RegErrAddrHi, high);
    if (info[31] != 1'b1 || info[3:0] != ErrMetaWrite || info[4] != 1'b1 || info[15] != 1'b0 ||
        !({high[15:0], low} inside {blocks})) begin
      report.fail($sformatf("write-back drop: log entry %0d is type %0d cause %0d key %0d addr %0h, expected type 6 for one of the five blocks",
                            n, info[3:0], info[4], info[15], {high[15:0], low}));
    end
    logged.push_back({high[15:0], low});
    apb.write(RegErrPop, 32'h1);
  end
  model.log_emptied();
  if (logged.size() == 0) finish_test("write-back drop: nothing logged");
  dropped = logged[logged.size()-1];
  dropped_page = -1;
  foreach (blocks[k]) if (blocks[k] == dropped) dropped_page = PageCounter + 1 + k;
  $display("write-back drop: blocks logged in the order %p, the last at %0h (page %0d)", logged,
           dropped, dropped_page);
  if (dropped_page < 0) finish_test("write-back drop: the last entry names no block of the case");

  // the four buffered blocks serve their pages, the dropped one fails
  for (int k = 0; k < DropPages; k++) begin
    if (PageCounter + 1 + k == dropped_page) begin
      model.meta_fail[page_addr(dropped_page) >> 12] = ErrTree;
    end
    access_line(1'b0, counter_line(PageCounter + 1 + k, 9), k % 4);
    access_line(1'b0, counter_line(PageCounter + 1 + k, 30), (k + 1) % 4);
  end
  check_log("buffered and dropped blocks");
  expect_contained(64'h0, "write-back drop under continue");

  // initialization recovers the dropped page
  page_init(page_addr(dropped_page), 1'b0);
  access_line(1'b0, counter_line(dropped_page, 9));
  access_line(1'b1, counter_line(dropped_page, 9));
  access_line(1'b0, counter_line(dropped_page, 9));

  // the buffered blocks go back to the cache when written, and leave again
  for (int k = 0; k < DropPages; k++) begin
    access_line(1'b1, counter_line(PageCounter + 1 + k, 11), k % 4);
  end
  thrash(1);
  for (int k = 0; k < DropPages; k++) begin
    send(make_txn(k % 4, 1'b0, page_addr(PageCounter + 1 + k), 63, 6, BurstIncr));
  end
  wait_idle();
  check_log("write-back drop");
  check_image("write-back drop");
  monitor_summary("write-back drop");
endtask

// A counter block or node that fails its check is fetched once more. One
// corrupted response passes on the refetch, two fail with type 2.
task corrupt_next_fetch(addr_t addr, int bit_index, int times);
  model.read_corrupt_budget[line_idx_t'(addr >> 6)] = times;
  model.read_corrupt_bit[line_idx_t'(addr >> 6)] = bit_index;
  model.watched[line_idx_t'(addr >> 6)] = 1'b1;
endtask

task expect_refetched(addr_t addr, int earlier, int times, string what);
  if (model.read_corrupts_left(line_idx_t'(addr >> 6)) != 0) begin
    report.fail($sformatf("%s: metadata line %0h was not fetched %0d times", what, addr, times));
  end
  if (meta_reads_of(addr) - earlier < 2) begin
    report.fail($sformatf("%s: metadata line %0h fetched %0d times for the read, expected at least two",
                          what, addr, meta_reads_of(addr) - earlier));
  end
  model.read_corrupt_budget.delete(line_idx_t'(addr >> 6));
endtask

task test_metadata_refetch();
  addr_t line;
  addr_t block;
  addr_t node;
  addr_t mac;
  int earlier;
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  start_progress_watch();
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;
  line = counter_line(PageCounter + 3, 5);
  block = model.counter_block_addr(line);
  node = model.node_addr(line, 1);
  access_line(1'b1, line);
  check_log("set-up");

  // counter block corrupted once
  thrash(1);
  corrupt_next_fetch(block, 64 + 7 * 5 + 2, 1);
  earlier = meta_reads_of(block);
  access_line(1'b0, line);
  expect_refetched(block, earlier, 1, "counter block corrupted once");
  model.retry_count++;
  expect_retry_count("counter block corrupted once");
  check_log("counter block corrupted once");

  // level-1 node corrupted once
  thrash(2);
  corrupt_next_fetch(node, 7 * 8 * 4 + 3, 1);
  earlier = meta_reads_of(node);
  access_line(1'b0, line, 1);
  expect_refetched(node, earlier, 1, "level-1 node corrupted once");
  model.retry_count++;
  expect_retry_count("level-1 node corrupted once");
  check_log("level-1 node corrupted once");

  // the counter block's MAC, held in the page's first MAC line, corrupted once
  thrash(1);
  mac = model.mac_line_addr(page_addr(PageCounter + 3));
  corrupt_next_fetch(mac, 8 * 56 + 9, 1);
  earlier = meta_reads_of(mac);
  access_line(1'b0, line, 2);
  expect_refetched(mac, earlier, 1, "counter-block MAC corrupted once");
  model.retry_count++;
  expect_retry_count("counter-block MAC corrupted once");
  check_log("counter-block MAC corrupted once");

  // counter block corrupted twice: the read fails, and the next one passes
  thrash(1);
  corrupt_next_fetch(block, 17, 2);
  earlier = meta_reads_of(block);
  model.meta_fail[line >> 12] = ErrTree;
  access_line(1'b0, line, 2);
  model.meta_fail.delete();
  expect_refetched(block, earlier, 2, "counter block corrupted twice");
  expect_retry_count("counter block corrupted twice");
  access_line(1'b0, line, 3);
  access_line(1'b1, line + 64, 3);
  access_line(1'b0, line + 64, 0);
  expect_contained(64'h0, "metadata refetch under continue");
  check_log("counter block corrupted twice");
  check_image("metadata refetch");
  monitor_summary("metadata refetch");
endtask

// Every register's reset value through APB, at the offsets of the register
// header, which must agree with the specification's map.
typedef struct {
  string name;
  bit [11:0] offset;
  bit [31:0] reset;
  bit [31:0] writable;
} reg_spec_t;

function void add_reg(ref reg_spec_t specs[$], input string name, input bit [11:0] offset,
                      input bit [31:0] reset, input bit [31:0] writable = 32'h0);
  reg_spec_t spec;
  spec.name = name;
  spec.offset = offset;
  spec.reset = reset;
  spec.writable = writable;
  specs.push_back(spec);
endfunction

// the map as the specification gives it; write-only registers read zero, and
// writable gives the fields of the RW and RWL registers that the test writes
function void reg_map(ref reg_spec_t specs[$]);
  add_reg(specs, "STATUS", 12'h00C, 32'h5);
  add_reg(specs, "ID", 12'h000, 32'h414E_4701);
  add_reg(specs, "BUILD", 12'h004, {8'h0, 8'(tree_build ? mcache_kib : 0), 3'h0, 5'(sid_width),
                                    6'h0, aes256_build, tree_build});
  add_reg(specs, "CTRL", 12'h008, 32'h0);
  add_reg(specs, "PBASE_LO", 12'h010, 32'h0, 32'hFF00_0000);
  add_reg(specs, "PBASE_HI", 12'h014, 32'h0, 32'h0000_FFFF);
  add_reg(specs, "RANGE", 12'h018, 32'h0, 32'h0000_003F);
  add_reg(specs, "MBASE_LO", 12'h020, 32'h0, 32'hFF00_0000);
  add_reg(specs, "MBASE_HI", 12'h024, 32'h0, 32'h0000_FFFF);
  add_reg(specs, "TBASE_LO", 12'h028, 32'h0, 32'hFFFF_F000);
  add_reg(specs, "TBASE_HI", 12'h02C, 32'h0, 32'h0000_FFFF);
  add_reg(specs, "MDCAP", 12'h030, 32'h8, 32'h0000_000F);
  add_reg(specs, "CTRSRC_LO", 12'h034, 32'h1);
  add_reg(specs, "CTRSRC_HI", 12'h038, 32'h0);
  for (int w = 0; w < 8; w++) begin
    add_reg(specs, $sformatf("KEY_K1_%0d", w), 12'h040 + 12'(4 * w), 32'h0);
  end
  for (int w = 0; w < 8; w++) begin
    add_reg(specs, $sformatf("KEY_K2_%0d", w), 12'h060 + 12'(4 * w), 32'h0);
  end
  add_reg(specs, "KEY_CTRL", 12'h080, 32'h0);
  add_reg(specs, "KEY_STATUS", 12'h084, 32'h0);
  add_reg(specs, "IKEY_CTRL", 12'h088, 32'h0);
  for (int w = 0; w < 4; w++) add_reg(specs, $sformatf("IKEY_%0d", w), 12'h090 + 12'(4 * w), 32'h0);
  add_reg(specs, "KEY_VALID_LO", 12'h0A0, 32'h0);
  add_reg(specs, "KEY_VALID_HI", 12'h0A4, 32'h0);
  add_reg(specs, "KEY_SIZE_LO", 12'h0A8, 32'h0);
  add_reg(specs, "KEY_SIZE_HI", 12'h0AC, 32'h0);
  add_reg(specs, "CONTAINED_LO", 12'h0B0, 32'h0);
  add_reg(specs, "CONTAINED_HI", 12'h0B4, 32'h0);
  add_reg(specs, "RETIRED_LO", 12'h0B8, 32'h0);
  add_reg(specs, "RETIRED_HI", 12'h0BC, 32'h0);
  add_reg(specs, "FAILFAST_COUNT", 12'h0C0, 32'h0);
  add_reg(specs, "RETRY_COUNT", 12'h0C4, 32'h0);
  add_reg(specs, "CMD_ADDR_LO", 12'h100, 32'h0, 32'hFFFF_FFFF);
  add_reg(specs, "CMD_ADDR_HI", 12'h104, 32'h0, 32'h0000_FFFF);
  add_reg(specs, "CMD_DATA_LO", 12'h108, 32'h0, 32'hFFFF_FFFF);
  add_reg(specs, "CMD_DATA_HI", 12'h10C, 32'h0, 32'hFFFF_FFFF);
  add_reg(specs, "CMD_ARG", 12'h110, 32'h0, 32'h0001_3FFF);
  add_reg(specs, "CMD_PUSH", 12'h114, 32'h0);
  add_reg(specs, "CMD_STATUS", 12'h118, 32'h0);
  add_reg(specs, "CMD_RESULT", 12'h11C, 32'h0);
  add_reg(specs, "CMD_RDATA_LO", 12'h120, 32'h0);
  add_reg(specs, "CMD_RDATA_HI", 12'h124, 32'h0);
  add_reg(specs, "CMD_POP", 12'h128, 32'h0);
  add_reg(specs, "ERR_STATUS", 12'h180, 32'h0);
  add_reg(specs, "ERR_OVERFLOW", 12'h184, 32'h0);
  add_reg(specs, "ERR_INFO", 12'h188, 32'h0);
  add_reg(specs, "ERR_ADDR_LO", 12'h18C, 32'h0);
  add_reg(specs, "ERR_ADDR_HI", 12'h190, 32'h0);
  add_reg(specs, "ERR_POP", 12'h194, 32'h0);
  add_reg(specs, "IRQ_STATUS", 12'h1A0, 32'h0);
  add_reg(specs, "IRQ_ENABLE", 12'h1A4, 32'h0, 32'h0000_0003);
endfunction

task test_register_map();
  reg_spec_t specs[$];
  bit listed[bit [11:0]];
  longint header;
  bit [31:0] value;
  bit slverr;
  int mismatches;
  int unlisted;
  longint started;
  started = ctl.cycle;
  reg_map(specs);
  foreach (specs[n]) listed[specs[n].offset] = 1'b1;

  // STATUS first, because KEY_SWEEP reads 1 only in the first 64 cycles
  mismatches = 0;
  foreach (specs[n]) begin
    header = ang_reg_offset(specs[n].name);
    if (header != longint'(specs[n].offset)) begin
      mismatches++;
      report.fail($sformatf("register map: %s is at %03h in the header and at %03h in the specification",
                            specs[n].name, header, specs[n].offset));
      if (header < 0 || header > 12'hFFC) continue;
    end
    apb.access(1'b0, 12'(header), 32'h0, 4'h0, value, slverr);
    if (slverr || value != specs[n].reset) begin
      report.fail($sformatf("register map: %s at %03h reads %08h%s after reset, expected %08h",
                            specs[n].name, 12'(header), value, slverr ? " with PSLVERR" : "",
                            specs[n].reset));
    end
    if (specs[n].name == "STATUS" && ctl.cycle - started > 64) begin
      report.fail("register map: STATUS was read too late to see KEY_SWEEP");
    end
  end

  // reset values and writable fields of the header
  foreach (specs[n]) begin
    header = ang_reg_reset(specs[n].name);
    if (specs[n].name == "BUILD" ? header != -1 : header != longint'(specs[n].reset)) begin
      report.fail($sformatf("register map: the header's reset value of %s is %0h, the specification's %08h",
                            specs[n].name, header, specs[n].reset));
    end
    header = ang_reg_writable(specs[n].name);
    if (header != longint'(specs[n].writable)) begin
      report.fail($sformatf("register map: the header's fields of %s are %08h, the specification's %08h",
                            specs[n].name, header, specs[n].writable));
    end
  end
  if (ang_reg_constant("ID_VALUE") != 64'h414E_4701) begin
    report.fail($sformatf("register map: the header's ID value is %0h, the specification's 414e4701",
                          ang_reg_constant("ID_VALUE")));
  end
  if (ang_reg_constant("MDCAP_SHARE_RESET") != 8) begin
    report.fail($sformatf("register map: the header's MDCAP.SHARE reset is %0d, the specification's 8",
                          ang_reg_constant("MDCAP_SHARE_RESET")));
  end
  if (ang_reg_constant("CMD_QUEUE_DEPTH") != CmdQueueDepth) begin
    report.fail($sformatf("register map: the header's command queue depth is %0d, the specification's 8",
                          ang_reg_constant("CMD_QUEUE_DEPTH")));
  end

  // every header offset is one the specification lists
  if (ang_reg_count() != specs.size()) begin
    report.fail($sformatf("register map: the header has %0d registers, the specification %0d",
                          ang_reg_count(), specs.size()));
  end
  for (int n = 0; n < ang_reg_count(); n++) begin
    header = ang_reg_offset_at(n);
    if (header < 0 || header > 12'hFFC || !listed.exists(12'(header))) begin
      report.fail($sformatf("register map: header offset %0h is not in the specification's map",
                            header));
    end
  end

  // the RW and RWL fields take all ones and read back only their own bits
  foreach (specs[n]) begin
    if (specs[n].writable == '0) continue;
    apb.access(1'b1, specs[n].offset, 32'hFFFF_FFFF, 4'hF, value, slverr);
    apb.access(1'b0, specs[n].offset, 32'h0, 4'h0, value, slverr);
    if (slverr || value != specs[n].writable) begin
      report.fail($sformatf("register map: %s reads %08h after a write of all ones, expected %08h",
                            specs[n].name, value, specs[n].writable));
    end
    apb.access(1'b1, specs[n].offset, specs[n].reset, 4'hF, value, slverr);
  end

  // every other word offset of the port
  unlisted = 0;
  for (int word = 0; word < 1024; word++) begin
    if (listed.exists(12'(4 * word))) continue;
    unlisted++;
    apb.access(1'b0, 12'(4 * word), 32'h0, 4'h0, value, slverr);
    if (!slverr || value != 0) begin
      report.fail($sformatf("register map: unlisted offset %03h reads %08h with PSLVERR %0d, expected zero with PSLVERR",
                            4 * word, value, slverr));
    end
  end

  // writes there are refused and change nothing; KEY_SWEEP has ended by now
  for (int word = 0; word < 1024; word++) begin
    if (listed.exists(12'(4 * word))) continue;
    apb.access(1'b1, 12'(4 * word), 32'hFFFF_FFFF, 4'hF, value, slverr);
    if (!slverr) begin
      report.fail($sformatf("register map: a write to unlisted offset %03h completed without PSLVERR",
                            4 * word));
    end
  end
  foreach (specs[n]) begin
    apb.access(1'b0, specs[n].offset, 32'h0, 4'h0, value, slverr);
    if (specs[n].name == "STATUS") value[0] = 1'b1;
    if (slverr || value != specs[n].reset) begin
      report.fail($sformatf("register map: %s reads %08h after writes to unlisted offsets, expected %08h",
                            specs[n].name, value, specs[n].reset));
    end
  end
  $display("measure: register map, %0d registers read at reset, %0d unlisted offsets read and written, %0d header offsets differ from the specification",
           specs.size(), unlisted, mismatches);
endtask

task run_progress_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "lanes_mixed_aes": test_lanes_mixed_aes();
    "mcache_livelock": test_mcache_livelock();
    "mac_writeback_twice": test_mac_writeback_twice();
    "command_queue_full": test_command_queue_full();
    "command_refusals": test_command_refusals();
    "write_back_dropped": test_write_back_dropped();
    "metadata_refetch": test_metadata_refetch();
    "register_map": test_register_map();
    default: found = 1'b0;
  endcase
endtask
