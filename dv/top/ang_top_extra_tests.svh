// failures on a table page under sweep, and the metadata share on AW

// sweep reads of table-page lines at m_axi, by line
longint table_sweep_reads[line_idx_t];

task watch_table_sweep_reads();
  line_idx_t line;
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n || !m_vif.arvalid || !m_vif.arready) continue;
    line = line_idx_t'(m_vif.araddr >> 6);
    if (((m_vif.arid >> sid_width) & 3) == 3 &&
        ((addr_t'(line) << 6) & ~addr_t'(4095)) == table_base) begin
      table_sweep_reads[line] = ctl.cycle;
    end
  end
endtask

// reads of one line held in memory are answered after the usual latency
function void release_line(line_idx_t line);
  ddr.held_lines.delete(line);
  foreach (ddr.arrived_ar[n]) begin
    if (line_idx_t'(ddr.arrived_ar[n].addr >> 6) == line && ddr.arrived_ar[n].ready == Never) begin
      ddr.arrived_ar[n].ready = ctl.cycle + ddr.latency;
    end
  end
  foreach (ddr.reads[n]) begin
    if (line_idx_t'(ddr.reads[n].addr >> 6) == line && ddr.reads[n].ready == Never) begin
      ddr.reads[n].ready = ctl.cycle + ddr.latency;
    end
  end
endfunction

function bit line_rewritten(line_idx_t line, longint since);
  foreach (data_writes[n]) begin
    if (data_writes[n].aw >= since && data_writes[n].line == line) return 1'b1;
  end
  return 1'b0;
endfunction

// random traffic of several initiators, finished without waiting for memory
// to go idle, because the sweep's reads are still held there
task traffic_beside_sweep(addr_t pages[$], int count);
  active_generators = 3;
  fork
    generate_traffic(0, count, pages, 0, 0);
    generate_traffic(1, count, pages, 100, 0);
    generate_traffic(2, count, pages, 50, 0);
  join_none
  while (active_generators > 0 || port.pending() > 0) @(posedge ctl.clk);
endtask

// KEY_RETIRE pushed while the table page's sweep is held in memory
task retire_beside_sweep(int key_id, string what);
  bit [31:0] status;
  int tries;
  bit done;
  apb.write(RegCmdArg, {18'h0, 6'(key_id), 8'h0});
  apb.write(RegCmdPush, 32'(CmdKeyRetire));
  tries = 0;
  do begin
    apb.read(RegCmdStatus, status);
    tries++;
  end while (!status[9] && tries < 1000);
  done = status[9];
  if (!done) begin
    report.fail($sformatf("%s: KEY_RETIRE of key %0d still open after %0d polls while the table page was under sweep",
                          what, key_id, tries));
    ddr.release_held(ctl.cycle);
  end
  collect_result(CmdKeyRetire, $sformatf("%s: KEY_RETIRE of key %0d", what, key_id));
  model.retire_key(key_id_t'(key_id));
endtask

// A table write overflows the page-table page. While its sweep is held in
// memory, the attacker corrupts one line of the page, which the sweep and
// table walks then meet. Table lines hold no key ID, so the failures are
// type 13 without one, nothing is contained, and KEY_RETIRE does not wait
// for the sweep. The overflowing write and the table page's own entry name
// key 42, whose policy contains, so a copied key ID would show.
task test_sweep_table_fail();
  localparam int BadLine = 9;
  addr_t bad_addr;
  line_idx_t bad_line;
  addr_t held[$];
  addr_t pages[$];
  line_t corrupted;
  longint since;
  longint released;
  bit [63:0] rdata;
  bit [31:0] value;
  require_tree();
  bring_up();
  check_log("bring-up");
  start_data_watch();
  fork
    watch_table_sweep_reads();
  join_none
  ddr.set_ideal();
  port.set_ideal();
  apb.write(RegRetryCount, 32'h0);
  apb.write(RegFailfastCount, 32'h0);
  model.retry_count = 0;
  model.failfast_count = 0;
  bad_addr = table_base + addr_t'(BadLine) * 64;
  bad_line = line_idx_t'(bad_addr >> 6);

  // entries of the two table pages name key 42 in counter mode
  table_write(table_base + ((table_base - prot_base) >> 12),
              {48'h0, {2'd2, 6'(KeyCounterContain)}, {2'd2, 6'(KeyCounterContain)}}, 8'h03);

  // bring-up wrote the page-table line five times, and 122 more take it to
  // minor 127 without an overflow
  since = ctl.cycle;
  for (int n = 0; n < 122; n++) table_write(table_entry_63(), 64'h0, 8'h80);
  wait_idle();
  if (table_page_writes(since) != 0) begin
    report.fail($sformatf("table fail: %0d lines of the table page rewritten before its line reached minor 127",
                          table_page_writes(since)));
  end

  // the overflowing write, with key 42 in CMD_ARG
  held.push_back(table_base);
  hold_sweep_reads(held);
  since = ctl.cycle;
  command(CmdTableWrite, table_entry_63(), 64'h0, 8'h80, KeyCounterContain, 1'b0, CodeOk, rdata);
  model.table_write(table_entry_63(), 64'h0, 8'h80);
  while (table_page_writes(since) < 7 && ctl.cycle - since < 20000) @(posedge ctl.clk);
  if (table_page_writes(since) < 7) begin
    report.fail($sformatf("table fail: %0d lines of the table page rewritten after the overflowing write, expected lines 1 to 7",
                          table_page_writes(since)));
  end

  // The attacker corrupts a held line, and memory then answers its reads.
  // The sweep meets the corruption whenever it reads the line.
  attacker.flip_bit(bad_addr, 131);
  corrupted = attacker.snapshot(bad_addr);
  released = ctl.cycle;
  release_line(bad_line);
  model.expect_log(ErrTableWalk, 1'b1, 1'b0, 0, bad_addr);
  if (table_sweep_reads.exists(bad_line)) begin
    while (ctl.cycle < released + ddr.latency + 200) @(posedge ctl.clk);
    $display("table fail: line %0d released at cycle %0d and read by the sweep at %0d", BadLine,
             released, table_sweep_reads[bad_line]);
  end else begin
    $display("table fail: the sweep had not read line %0d when it was released", BadLine);
  end

  // table walks of the corrupted line fail, a read and a write
  access_line(1'b0, prot_base + addr_t'(BadLine * 64) * 4096 + 12'h0c0, 3);
  access_line(1'b1, prot_base + addr_t'(BadLine * 64 + 1) * 4096, 3);

  // traffic of every key ID keeps running while the sweep is held
  pages = '{page_addr(PageXts128), page_addr(PageXts256 + 1), page_addr(PageRetire),
            page_addr(PageCounter + 1), page_addr(PageCounter256), page_addr(PageCounterContain),
            page_addr(PageCounterRetire), BypassBase};
  traffic_beside_sweep(pages, 40);
  expect_contained(64'h0, "table fail: traffic beside the sweep");
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff,
                  "table fail: FAILFAST_COUNT beside the sweep");

  // No key ID waits for the table page's sweep: key 10, which the table
  // write never named, key 0 and key 42. Memory answers the sweep once one
  // of them waits.
  retire_beside_sweep(10, "table fail");
  retire_beside_sweep(0, "table fail");
  retire_beside_sweep(KeyCounterContain, "table fail");
  $display("table fail: %0d sweep reads held and %0d lines of the table page rewritten after the KEY_RETIRE commands",
           held_reads(), table_page_writes(since));
  if (ddr.held_lines.size() > 0) begin
    if (held_reads() == 0 || table_page_writes(since) >= 62) begin
      report.fail("table fail: the sweep ended while its reads were held");
    end
    apb.expect_read(RegStatus, 32'h0, 32'h4, "table fail: STATUS.IDLE while the sweep is held");
  end
  apb.expect_read(RegRetiredLo, 32'h401, 32'h401, "table fail: RETIRED bits 0 and 10");
  apb.expect_read(RegRetiredLo + 4, 32'h1 << (KeyCounterContain - 32),
                  32'h1 << (KeyCounterContain - 32), "table fail: RETIRED bit 42");

  // the sweep ends, with the corrupted line left as it was
  ddr.release_held(ctl.cycle);
  while (table_page_writes(since) < 62 && ctl.cycle - since < 100000) @(posedge ctl.clk);
  poll(RegStatus, 32'h4, 32'h4, 2000, "table fail: STATUS.IDLE after the sweep");
  wait_idle();
  $display("table fail: %0d lines of the table page rewritten by the sweep", table_page_writes(since));
  if (table_page_writes(since) != 62 || line_rewritten(bad_line, since)) begin
    report.fail($sformatf("table fail: %0d lines of the table page rewritten and the corrupted line %s, expected 62 and not",
                          table_page_writes(since), line_rewritten(bad_line, since) ? "was" : "was not"));
  end
  if (attacker.snapshot(bad_addr) != corrupted) begin
    report.fail("table fail: the corrupted table line changed in memory");
  end
  if (!table_sweep_reads.exists(bad_line)) begin
    report.fail("table fail: the sweep never read the corrupted line");
  end

  // the line fails its next walk and TABLE_READ
  access_line(1'b0, prot_base + addr_t'(BadLine * 64 + 2) * 4096 + 12'h040, 1);
  command(CmdTableRead, bad_addr + 8, '0, '0, 0, 1'b0, CodeIntegrity, rdata);
  model.expect_log(ErrTableWalk, 1'b0, 1'b0, 0, bad_addr);

  // other keys run on, key 42 fails fast until its slot is loaded again
  pages = '{page_addr(PageXts128 + 1), page_addr(PageXts256), page_addr(PageCounter + 2), page_addr(PageCounter256 + 1),
            page_addr(PageCounterRetire + 1), BypassBase + 48'h1000};
  run_traffic(3, 30, pages, 50, 0);
  access_line(1'b0, page_addr(PageCounterContain) + 12'h100);
  load_key(KeyCounterContain, 1'b0);
  page_init(page_addr(PageCounterContain), 1'b0);
  access_line(1'b1, page_addr(PageCounterContain) + 12'h100, 2);
  access_line(1'b0, page_addr(PageCounterContain) + 12'h100);

  check_log_any("table fail");
  apb.read(RegErrStatus, value);
  if (value[4:0] != 0) report.fail("table fail: log not empty after the check");
  expect_contained(64'h0, "table fail: end");
  expect_retry_count("table fail");
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff,
                  "table fail: FAILFAST_COUNT");
  check_image("table fail");
  monitor_summary("table fail");
endtask

// Metadata share on m_axi AW with protected and bypass writes. A bypass
// AW counts as waiting at the memory port from its idle-path latency after
// the last of its holds: its own handshake, the last W beat of the burst
// before it on s_axi W, and the m_axi AW of every older protected write,
// which is the latest point at which a write tracker took that write. Each
// window is also counted with later starts, and with the cycles left out in
// which m_axi W still owes beats, so that the report shows how far the port
// is from the rule.
localparam int WsMargins = 9;
localparam int WsExtraRounds = 6;

int ws_limit;
bit ws_running;
bit ws_saturated;
bit ws_stop;
bit ws_xts_hold;
int ws_extra;
int ws_busy;
longint ws_latency = -1;
longint ws_fastest;
longint ws_bypass[$];
int ws_first_beat[$];
int ws_beats;
longint ws_w_times[$];
longint ws_protected_accept[$];
line_idx_t ws_protected_line[$];
longint ws_protected_issue[$];
longint ws_release_floor;
int ws_w_owed;
longint ws_left;
bit ws_flags[2][WsMargins][$];
int ws_worst[2][WsMargins];
string ws_recent[$];
int ws_tags[4];
int ws_saturated_tags[4];
int ws_capped;
int ws_passed;
int ws_most_passed;
int ws_since_meta;
int ws_meta_gap;
longint ws_bypass_slowest;

function void ws_clear();
  ws_bypass.delete();
  ws_first_beat.delete();
  ws_beats = 0;
  ws_w_times.delete();
  ws_protected_accept.delete();
  ws_protected_line.delete();
  ws_protected_issue.delete();
  ws_release_floor = 0;
  ws_left = 0;
  for (int variant = 0; variant < 2; variant++) begin
    for (int margin = 0; margin < WsMargins; margin++) begin
      ws_flags[variant][margin].delete();
      ws_worst[variant][margin] = 0;
    end
  end
  ws_recent.delete();
  for (int tag = 0; tag < 4; tag++) begin
    ws_tags[tag] = 0;
    ws_saturated_tags[tag] = 0;
  end
  ws_capped = 0;
  ws_passed = 0;
  ws_most_passed = 0;
  ws_since_meta = 0;
  ws_meta_gap = 0;
  ws_bypass_slowest = 0;
endfunction

// first cycle at which the oldest bypass AW waits at the port, or -1
function longint ws_ready();
  longint accept;
  longint ready;
  longint freed;
  int first;
  if (ws_bypass.size() == 0 || ws_latency < 0) return -1;
  accept = ws_bypass[0];
  first = ws_first_beat[0];
  ready = accept + ws_latency + 1;
  if (ws_left + 2 > ready) ready = ws_left + 2;

  // an older protected AW holds it until a write tracker takes that AW,
  // which is seen only when the protected write's own AW leaves
  freed = ws_release_floor;
  foreach (ws_protected_accept[k]) begin
    if (ws_protected_accept[k] >= accept) break;
    if (ws_protected_issue[k] < 0) return -1;
    if (ws_protected_issue[k] > freed) freed = ws_protected_issue[k];
  end
  if (freed + ws_latency + 1 > ready) ready = freed + ws_latency + 1;

  if (first > 0) begin
    if (ws_w_times.size() < first) return -1;
    if (ws_w_times[first-1] + ws_latency + 1 > ready) ready = ws_w_times[first-1] + ws_latency + 1;
  end
  return ready;
endfunction

// issued protected writes older than every bypass AW still to come
function void ws_prune();
  while (ws_protected_issue.size() > 0 && ws_protected_issue[0] >= 0 &&
         (ws_bypass.size() == 0 || ws_protected_accept[0] < ws_bypass[0])) begin
    if (ws_protected_issue[0] > ws_release_floor) ws_release_floor = ws_protected_issue[0];
    void'(ws_protected_accept.pop_front());
    void'(ws_protected_line.pop_front());
    void'(ws_protected_issue.pop_front());
  end
endfunction

function void ws_take(int tag, addr_t addr);
  longint ready;
  bit held;
  bit waiting;
  bit counted;
  int in_window;
  ready = ws_ready();
  held = ws_w_owed > 0;
  waiting = ready >= 0 && ctl.cycle >= ready;
  ws_tags[tag]++;
  if (ws_saturated) ws_saturated_tags[tag]++;

  // windows of 16, strict first
  for (int variant = 0; variant < 2; variant++) begin
    for (int margin = 0; margin < WsMargins; margin++) begin
      counted = tag inside {2, 3} && ready >= 0 && ctl.cycle >= ready + margin &&
                !(variant == 1 && held);
      ws_flags[variant][margin].push_back(counted);
      if (ws_flags[variant][margin].size() > 16) void'(ws_flags[variant][margin].pop_front());
      in_window = 0;
      foreach (ws_flags[variant][margin][k]) in_window += ws_flags[variant][margin][k];
      if (variant == 0 && margin == 0) begin
        if (counted) ws_capped++;
        if (in_window > ws_limit && in_window > ws_worst[0][0]) begin
          foreach (ws_recent[k]) $display("write share: AW window, %s", ws_recent[k]);
          report.fail($sformatf("write share: %0d metadata AWs in 16 while a bypass AW waited, limit %0d, at cycle %0d (bypass accepted at %0d, waiting from %0d)",
                                in_window, ws_limit, ctl.cycle, ws_bypass[0], ready));
        end
      end
      if (in_window > ws_worst[variant][margin]) ws_worst[variant][margin] = in_window;
    end
  end
  ws_recent.push_back($sformatf("%0d class %0d to %0h%s%s", ctl.cycle, tag, addr,
                                waiting ? $sformatf(", bypass waiting from %0d", ready) : "",
                                held ? $sformatf(", %0d W beats owed", ws_w_owed) : ""));
  if (ws_recent.size() > 16) void'(ws_recent.pop_front());

  // round robin over the four classes
  if (tag != 0 && waiting) begin
    ws_passed++;
    if (ws_passed > ws_most_passed) ws_most_passed = ws_passed;
    if (ws_passed == 4) begin
      report.fail($sformatf("write share: fourth AW (class %0d to %0h) at cycle %0d while a bypass AW waited from %0d",
                            tag, addr, ctl.cycle, ready));
    end
  end

  if (tag == 2) ws_since_meta = 0;
  else ws_since_meta++;
  if (ws_saturated && ws_since_meta > ws_meta_gap) ws_meta_gap = ws_since_meta;

  if (tag == 1) begin
    foreach (ws_protected_line[k]) begin
      if (ws_protected_issue[k] < 0 && ws_protected_line[k] == line_idx_t'(addr >> 6)) begin
        ws_protected_issue[k] = ctl.cycle;
        break;
      end
    end
  end
  if (tag == 0) begin
    if (ws_bypass.size() == 0) begin
      report.fail($sformatf("write share: bypass AW to %0h on m_axi that the monitor never saw accepted",
                            addr));
      return;
    end
    if (ctl.cycle - ws_bypass[0] < ws_fastest) ws_fastest = ctl.cycle - ws_bypass[0];
    if (ctl.cycle - ws_bypass[0] > ws_bypass_slowest) ws_bypass_slowest = ctl.cycle - ws_bypass[0];
    void'(ws_bypass.pop_front());
    void'(ws_first_beat.pop_front());
    ws_left = ctl.cycle;
    ws_passed = 0;
  end
  ws_prune();
endfunction

// s_axi handshakes are taken before m_axi ones of the same edge
task ws_monitor();
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.wvalid && m_vif.wready) ws_w_owed--;
    if (!ws_running) begin
      if (m_vif.awvalid && m_vif.awready) ws_w_owed += int'(m_vif.awlen) + 1;
      continue;
    end
    if (s_vif.awvalid && s_vif.awready) begin
      if (model.region_of(s_vif.awaddr) == RegionBypass) begin
        ws_bypass.push_back(ctl.cycle);
        ws_first_beat.push_back(ws_beats);
      end else if (model.region_of(s_vif.awaddr) == RegionProtected) begin
        ws_protected_accept.push_back(ctl.cycle);
        ws_protected_line.push_back(line_idx_t'(s_vif.awaddr >> 6));
        ws_protected_issue.push_back(-1);
      end
      ws_beats += int'(s_vif.awlen) + 1;
    end
    if (s_vif.wvalid && s_vif.wready) ws_w_times.push_back(ctl.cycle);
    if (m_vif.awvalid && m_vif.awready) begin
      ws_take(int'((m_vif.awid >> sid_width) & 3), m_vif.awaddr);
      ws_w_owed += int'(m_vif.awlen) + 1;
    end
  end
endtask

// full-line XTS writes, one line each, up to 16 in flight, on four pages
// of the initiator's own key
task ws_xts_writes(int initiator, int first_page);
  ang_axi_txn txns[$];
  ang_axi_txn txn;
  int n;
  n = 0;
  while (!ws_stop) begin
    share_prune(txns);
    if (txns.size() < 16 && !ws_xts_hold) begin
      txn = full_write(initiator, page_addr(first_page + (n / 64) % 4) + addr_t'(n % 64) * 64, 1);
      port.push(txn);
      txns.push_back(txn);
      n++;
    end
    @(posedge ctl.clk);
  end
  while (txns.size() > 0) begin
    share_prune(txns);
    @(posedge ctl.clk);
  end
  ws_busy--;
endtask

// Counter-mode writes dirty the metadata of half the thrash pages, and
// reads of every thrash page then evict it from the 8 KiB cache, so that
// write-backs also leave on AW while no counter-mode write is in flight.
// A bypass AW counts as waiting only once every older protected write has
// left on m_axi AW, and with 32 XTS writes in flight there is nearly always
// one still inside. Up to WsExtraRounds more rounds therefore run with the
// XTS writers held, until a metadata AW has met a waiting bypass AW.
task ws_counter_rounds(int rounds);
  ang_axi_txn txns[$];
  int half;
  for (int round = 0; round < rounds + WsExtraRounds; round++) begin
    if (round >= rounds) begin
      if (ws_capped > 0) break;
      ws_xts_hold = 1'b1;
      ws_extra++;
    end
    half = (ThrashPages / 2) * (round % 2);
    for (int k = 0; k < ThrashPages / 2; k++) begin
      while (txns.size() >= 16) begin
        @(posedge ctl.clk);
        share_prune(txns);
      end
      txns.push_back(full_write(2 + k % 2,
                                counter_line(ThrashFirst + half + k, (round * 11 + k) % 64), 1));
      port.push(txns[$]);
    end
    for (int k = 0; k < ThrashPages; k++) begin
      while (txns.size() >= 16) begin
        @(posedge ctl.clk);
        share_prune(txns);
      end
      txns.push_back(make_txn(2 + k % 2, 1'b0,
                              counter_line(ThrashFirst + (half + ThrashPages / 2 + k) % ThrashPages,
                                           (round * 7 + k * 3) % 64), 0, 6, BurstIncr));
      port.push(txns[$]);
    end
  end
  while (txns.size() > 0) begin
    share_prune(txns);
    @(posedge ctl.clk);
  end
  ws_busy--;
endtask

// XTS, counter-mode and bypass writes on AW, with the memory's AW ready
// pulsed so that every class queues at the port
task ws_phase(int share, int rounds);
  string label;
  label = $sformatf("SHARE %0d", share);
  apb.write(RegMdcap, share);
  ws_limit = share == 0 ? 1 : share;
  ws_clear();
  ws_running = 1'b1;
  ws_saturated = 1'b1;
  ws_stop = 1'b0;
  ws_xts_hold = 1'b0;
  ws_extra = 0;
  share_stop = 1'b0;
  share_busy = 2;
  ws_busy = 1;
  fork
    ws_counter_rounds(rounds);
    ws_xts_writes(0, PageXts128);
    ws_xts_writes(1, PageXts256);
    share_bypass_stream(4, 1'b1);
    share_bypass_stream(5, 1'b1);
    share_ready_pulses();
  join_none
  while (ws_busy > 0) @(posedge ctl.clk);
  ws_saturated = 1'b0;
  ws_busy = 2;
  ws_stop = 1'b1;
  share_stop = 1'b1;
  while (share_busy > 0 || ws_busy > 0) @(posedge ctl.clk);
  wait_idle();
  ws_running = 1'b0;
  ws_xts_hold = 1'b0;

  $display("measure: write share at m_axi AW, %s: AWs by class %0d/%0d/%0d/%0d, while the counter traffic ran %0d/%0d/%0d/%0d, %0d metadata AWs issued while a bypass AW waited, at most %0d of those in any 16 (limit %0d), at most %0d AWs passed a waiting bypass AW",
           label, ws_tags[0], ws_tags[1], ws_tags[2], ws_tags[3], ws_saturated_tags[0],
           ws_saturated_tags[1], ws_saturated_tags[2], ws_saturated_tags[3], ws_capped,
           ws_worst[0][0], ws_limit, ws_most_passed);
  for (int variant = 0; variant < 2; variant++) begin
    $display("measure: write share at m_axi AW, %s, worst window by cycles added to the wait start (0 to %0d)%s: %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             label, WsMargins - 1, variant ? ", cycles with m_axi W beats owed left out" : "",
             ws_worst[variant][0], ws_worst[variant][1], ws_worst[variant][2],
             ws_worst[variant][3], ws_worst[variant][4], ws_worst[variant][5],
             ws_worst[variant][6], ws_worst[variant][7], ws_worst[variant][8]);
  end
  $display("measure: write share at m_axi AW, %s: longest run of %0d AWs without a metadata AW while the counter traffic ran, slowest bypass AW %0d cycles from s_axi to m_axi",
           label, ws_meta_gap, ws_bypass_slowest);
  $display("measure: write share at m_axi AW, %s: %0d counter rounds, %0d more with the XTS writers held (at most %0d)",
           label, rounds, ws_extra, WsExtraRounds);

  // every class progressed while AW was saturated
  for (int tag = 0; tag < 3; tag++) begin
    if (ws_saturated_tags[tag] == 0) begin
      report.fail($sformatf("write share, %s: no class %0d AW while the counter traffic ran", label,
                            tag));
    end
  end
  if (ws_capped == 0) begin
    report.fail($sformatf("write share, %s: no metadata AW met a waiting bypass AW", label));
  end
  if (ws_protected_issue.size() > 0) begin
    report.fail($sformatf("write share, %s: %0d protected writes never seen on m_axi AW", label,
                          ws_protected_issue.size()));
  end
endtask

task test_mdcap_share_writes();
  require_tree();
  bring_up();
  check_log("bring-up");
  prepare_thrash();
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = 128;

  // idle latency of the bypass AW path
  ws_clear();
  ws_latency = -1;
  ws_fastest = 1000;
  ws_running = 1'b1;
  fork
    ws_monitor();
  join_none
  for (int n = 0; n < 4; n++) send_and_wait(full_write(4, BypassBase + addr_t'(n) * 64, 1));
  wait_idle();
  ws_running = 1'b0;
  ws_latency = ws_fastest;
  $display("write share: bypass AW path %0d cycles when idle", ws_latency);

  ws_phase(4, 4);
  ws_phase(0, 2);
  ws_phase(8, 2);
  check_image("write share");
  check_log("write share");
  monitor_summary("write share");
endtask

task run_extra_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "sweep_table_fail": test_sweep_table_fail();
    "mdcap_share_writes": test_mdcap_share_writes();
    default: found = 1'b0;
  endcase
endtask
