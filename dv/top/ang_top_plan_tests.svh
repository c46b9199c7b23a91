// default build: tree levels, metadata faults and corner cases

// counter page groups under key 40, each under its own top-level node and clear
// of the bring-up, thrash and table pages
localparam int GroupSwapFirst = 576;
localparam int GroupSwapSecond = 584;
localparam int GroupLevelTwo = 1024;
localparam int GroupTopLevel = 1536;
localparam int GroupNodeByte = 2048;
localparam int GroupReplay = 2560;

// thrash-heavy cases run past the default overall watchdog
localparam longint LongWatchdog = 2000000;

task add_counter_group(int first);
  bit [63:0] data;
  for (int page = first; page < first + 8; page++) data[8*(page%8)+:8] = {2'd2, 6'(KeyCounter)};
  table_write(table_base + addr_t'(first), data, 8'hff);
  invalidate_pages();
  for (int page = first; page < first + 8; page++) page_init(page_addr(page), page == first);
endtask

// m_axi monitor: metadata reads in flight, metadata reads and write-backs by
// level, write-backs that leave while a user write under the same parent is
// outstanding, and the ciphertext of every XTS and write-once line written
bit meta_watch;
bit meta_monitor_started;
bit meta_in_flight[int];
int meta_peak;
int meta_reads_at[int];
int meta_writes_at[int];
int meta_written[addr_t];
int beside_update_at[int];
int cipher_checked;
addr_t aw_seen_addr[$];
int aw_seen_tag[$];
int aw_seen_beats[$];
line_t w_seen_data[$];

function void clear_meta_counts();
  meta_peak = 0;
  meta_reads_at.delete();
  meta_writes_at.delete();
  meta_written.delete();
  beside_update_at.delete();
  cipher_checked = 0;
endfunction

function int count_at(int counts[int], int level);
  return counts.exists(level) ? counts[level] : 0;
endfunction

// index of a counter block (level 0) or node within its level
function longint meta_index(addr_t addr, int level);
  if (level == 0) return longint'((addr - model.counter_block_addr(prot_base)) >> 6);
  return longint'((addr - model.level_base(level)) >> 6);
endfunction

// a protected write accepted at s_axi and not yet answered, under the parent
// of the metadata line
function bit update_under_parent(addr_t addr, int level);
  longint parent;
  ang_axi_txn txn;
  parent = meta_index(addr, level) >> 3;
  foreach (port.writes[id]) begin
    foreach (port.writes[id].items[n]) begin
      txn = port.writes[id].items[n];
      if (txn.bypass || txn.region != RegionProtected) continue;
      if (longint'(model.offset(txn.addr) >> (12 + 3 * (level + 1))) == parent) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// The line must be the XTS encryption of zero or of one of the last values
// written to it, the newest first.
function void check_cipher(addr_t addr, line_t stored);
  line_idx_t line;
  int mode;
  key_id_t key_id;
  ang_line_history lines;
  line = line_idx_t'(addr >> 6);
  if (model.region_of(addr) != RegionProtected) return;
  model.page_entry(addr, mode, key_id);
  if (!(mode inside {ModeXts, ModeWriteOnce}) || !model.key_valid[key_id]) return;
  if (model.history.exists(line)) begin
    lines = model.history[line];
    for (int v = lines.versions.size() - 1; v >= 0 && v >= lines.versions.size() - 16; v--) begin
      if (lines.versions[v].known == '1 &&
          model.xts_encrypt(key_id, line, lines.versions[v].data) == stored) begin
        cipher_checked++;
        return;
      end
    end
  end
  if (model.xts_encrypt(key_id, line, '0) == stored) begin
    cipher_checked++;
    return;
  end
  report.fail($sformatf("m_axi W: %s line %0h written as %0h, the encryption of none of its values",
                        mode == ModeXts ? "XTS" : "write-once", line, stored));
endfunction

function void match_seen_writes();
  while (aw_seen_addr.size() > 0 && w_seen_data.size() >= aw_seen_beats[0]) begin
    if (aw_seen_tag[0] == 1 || aw_seen_tag[0] == 3) check_cipher(aw_seen_addr[0], w_seen_data[0]);
    repeat (aw_seen_beats[0]) void'(w_seen_data.pop_front());
    void'(aw_seen_addr.pop_front());
    void'(aw_seen_tag.pop_front());
    void'(aw_seen_beats.pop_front());
  end
endfunction

task meta_monitor();
  int tag;
  int level;
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) begin
      aw_seen_addr.delete();
      aw_seen_tag.delete();
      aw_seen_beats.delete();
      w_seen_data.delete();
      meta_in_flight.delete();
      continue;
    end
    if (m_vif.rvalid && m_vif.rready && m_vif.rlast) meta_in_flight.delete(int'(m_vif.rid));
    if (m_vif.arvalid && m_vif.arready && ((m_vif.arid >> sid_width) & 3) == 2) begin
      meta_in_flight[int'(m_vif.arid)] = 1'b1;
      if (meta_watch) begin
        if (meta_in_flight.size() > meta_peak) meta_peak = meta_in_flight.size();
        level = model.meta_level(m_vif.araddr);
        meta_reads_at[level] = count_at(meta_reads_at, level) + 1;
      end
    end
    if (m_vif.awvalid && m_vif.awready) begin
      tag = int'((m_vif.awid >> sid_width) & 3);
      aw_seen_addr.push_back(m_vif.awaddr);
      aw_seen_tag.push_back(tag);
      aw_seen_beats.push_back(int'(m_vif.awlen) + 1);
      if (tag == 2 && meta_watch) begin
        level = model.meta_level(m_vif.awaddr);
        meta_writes_at[level] = count_at(meta_writes_at, level) + 1;
        meta_written[m_vif.awaddr] = meta_written.exists(m_vif.awaddr) ?
                                     meta_written[m_vif.awaddr] + 1 : 1;
        if (level >= 0 && level < model.node_levels() &&
            update_under_parent(m_vif.awaddr, level)) begin
          beside_update_at[level] = count_at(beside_update_at, level) + 1;
        end
      end
    end
    if (m_vif.wvalid && m_vif.wready) w_seen_data.push_back(m_vif.wdata);
    match_seen_writes();
  end
endtask

task start_meta_monitor();
  clear_meta_counts();
  meta_watch = 1'b1;
  if (meta_monitor_started) return;
  meta_monitor_started = 1'b1;
  fork
    meta_monitor();
  join_none
endtask

function string level_counts(int counts[int]);
  string text;
  text = $sformatf("MAC %0d, blocks %0d", count_at(counts, -1), count_at(counts, 0));
  for (int level = 1; level <= model.node_levels(); level++) begin
    text = {text, $sformatf(", level %0d %0d", level, count_at(counts, level))};
  end
  return text;
endfunction

function int written_count(addr_t addr);
  return meta_written.exists(addr) ? meta_written[addr] : 0;
endfunction

// the read that follows a tamper must have fetched the metadata line, or a
// cached copy answered and the case was not produced
function void expect_fetched(addr_t addr, int earlier, string what);
  if (fetches_of(addr) == earlier) begin
    report.fail($sformatf("%s: metadata line %0h was not fetched by the read, so the tampered copy was never checked",
                          what, addr));
  end
endfunction

// thrash until a write-back budget is used up
task evict_until_written(addr_t addr, int rounds, string what);
  line_idx_t index;
  index = line_idx_t'(addr >> 6);
  for (int round = 0; round < rounds && model.write_error_budget[index] != 0; round++) thrash(1);
  if (model.write_error_budget[index] != 0) begin
    report.fail($sformatf("%s: metadata line %0h was not written back often enough (%0d error responses unused)",
                          what, addr, model.write_error_budget[index]));
  end
  model.write_error_budget.delete(index);
endtask

function void swap_block_macs(addr_t first_page, addr_t second_page);
  line_t first;
  line_t second;
  bit [MacWidth-1:0] value;
  first = attacker.snapshot(model.mac_line_addr(first_page));
  second = attacker.snapshot(model.mac_line_addr(second_page));
  value = first[8*56+:MacWidth];
  first[8*56+:MacWidth] = second[8*56+:MacWidth];
  second[8*56+:MacWidth] = value;
  attacker.restore(model.mac_line_addr(first_page), first);
  attacker.restore(model.mac_line_addr(second_page), second);
endfunction

// Counter blocks swapped between pages, level-1 nodes swapped, and bit flips
// in byte 63 of a level-1 node, a counter of a level-2 node and the MAC of a
// top-level node, each read once its metadata has left the cache. The last
// two cannot be repaired by initialization, so they come last.
task test_node_tamper();
  int groups[5];
  addr_t first;
  addr_t second;
  addr_t target;
  int earlier;
  int other;
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  groups = '{GroupSwapFirst, GroupSwapSecond, GroupLevelTwo, GroupTopLevel, GroupNodeByte};
  foreach (groups[g]) add_counter_group(groups[g]);
  start_fill_watch();
  foreach (groups[g]) begin
    access_line(1'b1, counter_line(groups[g] + 1, 3), g % 4);
    access_line(1'b1, counter_line(groups[g] + 2, 9), g % 4);
  end
  access_line(1'b1, counter_line(PageCounter + 1, 3));
  access_line(1'b1, counter_line(PageCounter + 3, 20));
  thrash(2);
  check_log("set-up");

  // counter blocks of two pages swapped, each with its MAC
  first = model.counter_block_addr(page_addr(PageCounter + 1));
  second = model.counter_block_addr(page_addr(PageCounter + 3));
  attacker.swap_lines(first, second);
  swap_block_macs(page_addr(PageCounter + 1), page_addr(PageCounter + 3));
  model.meta_fail[page_addr(PageCounter + 1) >> 12] = ErrTree;
  model.meta_fail[page_addr(PageCounter + 3) >> 12] = ErrTree;
  earlier = fetches_of(first);
  other = fetches_of(second);
  access_line(1'b0, counter_line(PageCounter + 1, 3));
  access_line(1'b0, counter_line(PageCounter + 3, 20));
  expect_fetched(first, earlier, "counter blocks swapped");
  expect_fetched(second, other, "counter blocks swapped");
  check_log("counter blocks swapped between pages");
  page_init(page_addr(PageCounter + 1), 1'b0);
  page_init(page_addr(PageCounter + 3), 1'b0);
  access_line(1'b0, counter_line(PageCounter + 1, 3));
  access_line(1'b1, counter_line(PageCounter + 3, 20));
  access_line(1'b0, counter_line(PageCounter + 3, 20));
  check_log("after the counter-block swap");

  // two sibling level-1 nodes swapped
  first = model.node_addr(page_addr(GroupSwapFirst), 1);
  second = model.node_addr(page_addr(GroupSwapSecond), 1);
  attacker.swap_lines(first, second);
  model.meta_fail[page_addr(GroupSwapFirst + 1) >> 12] = ErrTree;
  model.meta_fail[page_addr(GroupSwapSecond + 2) >> 12] = ErrTree;
  earlier = fetches_of(first);
  other = fetches_of(second);
  access_line(1'b0, counter_line(GroupSwapFirst + 1, 3));
  access_line(1'b0, counter_line(GroupSwapSecond + 2, 9));
  expect_fetched(first, earlier, "level-1 nodes swapped");
  expect_fetched(second, other, "level-1 nodes swapped");
  check_log("level-1 nodes swapped");
  for (int page = GroupSwapFirst; page < GroupSwapSecond + 8; page++) begin
    page_init(page_addr(page), page % 8 == 0);
  end
  access_line(1'b0, counter_line(GroupSwapFirst + 1, 3));
  access_line(1'b1, counter_line(GroupSwapSecond + 2, 9));
  access_line(1'b0, counter_line(GroupSwapSecond + 2, 9));
  check_log("after the node swap");

  // byte 63 of a level-1 node, which the node's MAC covers
  target = model.node_addr(page_addr(GroupNodeByte), 1);
  attacker.flip_bit(target, 8 * 63 + 2);
  model.meta_fail[page_addr(GroupNodeByte + 1) >> 12] = ErrTree;
  earlier = fetches_of(target);
  access_line(1'b0, counter_line(GroupNodeByte + 1, 3));
  expect_fetched(target, earlier, "byte 63 of a level-1 node");
  check_log("byte 63 of a level-1 node");
  for (int page = GroupNodeByte; page < GroupNodeByte + 8; page++) begin
    page_init(page_addr(page), page == GroupNodeByte);
  end
  access_line(1'b0, counter_line(GroupNodeByte + 1, 3));
  check_log("after the level-1 node flip");

  // a counter of a level-2 node
  target = model.node_addr(page_addr(GroupLevelTwo), 2);
  attacker.flip_bit(target, 56 * ((model.offset(page_addr(GroupLevelTwo)) >> 15) & 7) + 3);
  model.meta_fail[page_addr(GroupLevelTwo + 1) >> 12] = ErrTree;
  earlier = fetches_of(target);
  access_line(1'b0, counter_line(GroupLevelTwo + 1, 3));
  expect_fetched(target, earlier, "level-2 node counter");
  check_log("level-2 node counter flip");

  // the MAC of a top-level node, checked against the root
  target = model.node_addr(page_addr(GroupTopLevel), model.node_levels());
  attacker.flip_bit(target, 8 * 56 + 4);
  model.meta_fail[page_addr(GroupTopLevel + 2) >> 12] = ErrTree;
  earlier = fetches_of(target);
  access_line(1'b0, counter_line(GroupTopLevel + 2, 9));
  expect_fetched(target, earlier, "top-level node MAC");
  check_log("top-level node MAC flip");
  expect_contained(64'h0, "node tampering under continue");

  // the other subtrees are untouched
  thrash(1);
  check_log("after node tampering");
  check_image("node tamper");
  monitor_summary("node tamper");
endtask

// Metadata errors beyond the counter block: a level-1 node write-back that
// fails once and twice, and level-1 node and MAC-line fetches that fail once
// and twice.
task test_node_meta_errors();
  addr_t node;
  addr_t mac;
  addr_t line;
  line_idx_t index;
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  add_counter_group(GroupSwapFirst);
  add_counter_group(GroupSwapSecond);
  add_counter_group(GroupLevelTwo);
  start_fill_watch();
  access_line(1'b1, counter_line(GroupLevelTwo + 1, 5));
  access_line(1'b1, counter_line(GroupLevelTwo + 2, 20));
  thrash(2);
  check_log("set-up");

  // write-back fails once and passes on the retry
  node = model.node_addr(page_addr(GroupSwapFirst), 1);
  model.watched[line_idx_t'(node >> 6)] = 1'b1;
  model.write_error_budget[line_idx_t'(node >> 6)] = 1;
  access_line(1'b1, counter_line(GroupSwapFirst + 1, 6));
  evict_until_written(node, 3, "node write-back error once");
  thrash(1);
  access_line(1'b0, counter_line(GroupSwapFirst + 1, 6));
  access_line(1'b0, counter_line(GroupSwapFirst + 3, 6));
  check_log("node write-back error once");

  // Fails twice. The node moves to the failed-write-back buffer and still
  // serves its pages, and a later write takes it back into the cache.
  node = model.node_addr(page_addr(GroupSwapSecond), 1);
  model.watched[line_idx_t'(node >> 6)] = 1'b1;
  model.write_error_budget[line_idx_t'(node >> 6)] = 2;
  access_line(1'b1, counter_line(GroupSwapSecond + 1, 6));
  evict_until_written(node, 4, "node write-back error twice");
  model.expect_log(ErrMetaWrite, 1'b1, 1'b0, 0, node);
  access_line(1'b0, counter_line(GroupSwapSecond + 1, 6));
  thrash(1);
  access_line(1'b0, counter_line(GroupSwapSecond + 1, 6));
  access_line(1'b0, counter_line(GroupSwapSecond + 4, 0));
  check_log("node write-back error twice");
  access_line(1'b1, counter_line(GroupSwapSecond + 1, 7));
  thrash(2);
  access_line(1'b0, counter_line(GroupSwapSecond + 1, 7));
  access_line(1'b0, counter_line(GroupSwapSecond + 1, 6));
  check_log("node back from the buffer");

  // The specification counts checks and fetches in RETRY_COUNT, not
  // write-backs, so the count restarts here.
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;

  // node fetch fails once, then twice
  node = model.node_addr(page_addr(GroupLevelTwo), 1);
  index = line_idx_t'(node >> 6);
  model.watched[index] = 1'b1;
  thrash(1);
  model.read_error_budget[index] = 1;
  access_line(1'b0, counter_line(GroupLevelTwo + 1, 5));
  if (model.read_error_budget[index] != 0) begin
    report.fail("node read error once: the level-1 node was not fetched");
  end
  model.retry_count++;
  expect_retry_count("node read error once");
  check_log("node read error once");
  thrash(1);
  model.read_error_budget[index] = 2;
  model.meta_fail[page_addr(GroupLevelTwo + 1) >> 12] = ErrMetaRead;
  access_line(1'b0, counter_line(GroupLevelTwo + 1, 5));
  model.meta_fail.delete();
  if (model.read_error_budget[index] != 0) begin
    report.fail("node read error twice: the level-1 node was not fetched twice");
  end
  model.read_error_budget.delete(index);
  access_line(1'b0, counter_line(GroupLevelTwo + 1, 5));
  check_log("node read error twice");

  // MAC-line fetch fails once, then twice
  line = counter_line(GroupLevelTwo + 2, 20);
  mac = model.mac_line_addr(line);
  index = line_idx_t'(mac >> 6);
  thrash(1);
  model.read_error_budget[index] = 1;
  access_line(1'b0, line);
  if (model.read_error_budget[index] != 0) begin
    report.fail("MAC-line read error once: the MAC line was not fetched");
  end
  model.retry_count++;
  expect_retry_count("MAC-line read error once");
  check_log("MAC-line read error once");
  thrash(1);
  model.read_error_budget[index] = 2;
  model.meta_fail[page_addr(GroupLevelTwo + 2) >> 12] = ErrMetaRead;
  access_line(1'b0, line);
  model.meta_fail.delete();
  if (model.read_error_budget[index] != 0) begin
    report.fail("MAC-line read error twice: the MAC line was not fetched twice");
  end
  model.read_error_budget.delete(index);
  access_line(1'b0, line);
  expect_contained(64'h0, "metadata errors under continue");
  check_log("MAC-line read error twice");
  check_image("node and MAC-line errors");
  monitor_summary("node and MAC-line errors");
endtask

// Two writes to sibling lines are accepted while memory holds their counter
// block's fetch, so both wait on the one miss. Each round then writes both
// lines again and reads them back from memory, which shows a lost minor as
// a MAC failure or a repeated counter.
task test_sibling_miss_held();
  addr_t page;
  addr_t block;
  addr_t first_line;
  addr_t second_line;
  ang_axi_txn first;
  ang_axi_txn second;
  int earlier;
  longint start;
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  start_fill_watch();
  for (int round = 0; round < 6; round++) begin
    page = page_addr(PageCounter + 1 + round);
    block = model.counter_block_addr(page);
    first_line = page + addr_t'(4 * round) * 64;
    second_line = first_line + 64;
    thrash(1);
    earlier = fetches_of(block);
    ddr.held_lines[line_idx_t'(block >> 6)] = 1'b1;
    first = full_write(0, first_line, 1);
    if (round % 2 == 0) begin
      second = full_write(1, second_line, 1);
    end else begin
      second = make_txn(1, 1'b1, second_line, 0, 6, BurstIncr);
      second.wstrb[0] = 64'h0f0f_0000_ffff_00f0;
    end
    port.push(first);
    port.push(second);
    start = ctl.cycle;
    while ((first.accept_time < 0 || second.accept_time < 0 || fetches_of(block) == earlier) &&
           ctl.cycle - start < 3000) begin
      @(posedge ctl.clk);
    end
    if (fetches_of(block) == earlier) begin
      report.fail($sformatf("sibling writes, round %0d: counter block %0h was not fetched, so no miss was outstanding",
                            round, block));
    end
    cycles(100);
    if (first.done_time >= 0 || second.done_time >= 0) begin
      report.fail($sformatf("sibling writes, round %0d: a write completed while its counter block was still in memory",
                            round));
    end
    ddr.release_held(ctl.cycle);
    while (first.done_time < 0 || second.done_time < 0) @(posedge ctl.clk);
    $display("sibling writes: round %0d, counter block fetched %0d times for the two writes",
             round, fetches_of(block) - earlier);

    send_and_wait(make_txn(2, 1'b0, first_line, 1, 6, BurstIncr));
    access_line(1'b1, first_line, 3);
    access_line(1'b1, second_line, 2);
    thrash(1);
    send_and_wait(make_txn(2, 1'b0, first_line, 1, 6, BurstIncr));
  end
  check_log("sibling writes on a held miss");
  check_image("sibling writes on a held miss");
  monitor_summary("sibling writes on a held miss");
endtask

// Every metadata line on one path replayed together. The test checks that
// the read fetched the replayed top-level node, so that only the root could
// catch it.
task test_replay_subtree_root();
  addr_t page;
  addr_t line;
  addr_t top;
  addr_t addresses[$];
  line_t old_lines[$];
  int earlier;
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  add_counter_group(GroupReplay);
  start_fill_watch();
  start_meta_monitor();
  page = page_addr(GroupReplay + 2);
  line = counter_line(GroupReplay + 2, 30);
  top = model.node_addr(page, model.node_levels());
  access_line(1'b1, line);
  thrash(2);
  addresses = '{line, model.mac_line_addr(line), model.counter_block_addr(page),
                model.mac_line_addr(page)};
  for (int level = 1; level <= model.node_levels(); level++) begin
    addresses.push_back(model.node_addr(page, level));
  end
  foreach (addresses[n]) begin
    if (n >= 2 && written_count(addresses[n]) == 0) begin
      report.fail($sformatf("subtree replay: metadata line %0h was not written back before the snapshot",
                            addresses[n]));
    end
  end
  foreach (addresses[n]) model.watched[line_idx_t'(addresses[n] >> 6)] = 1'b1;
  foreach (addresses[n]) old_lines.push_back(attacker.snapshot(addresses[n]));
  clear_meta_counts();
  access_line(1'b1, line, 1);
  thrash(2);
  foreach (addresses[n]) begin
    if (n >= 2 && written_count(addresses[n]) == 0) begin
      report.fail($sformatf("subtree replay: metadata line %0h was not written back after the second write",
                            addresses[n]));
    end
  end
  foreach (addresses[n]) attacker.restore(addresses[n], old_lines[n]);
  model.meta_fail[page >> 12] = ErrTree;
  earlier = fetches_of(top);
  access_line(1'b0, line);
  expect_fetched(top, earlier, "subtree replay");
  access_line(1'b0, page + 12'h100);
  check_log("subtree replay up to the root");
  expect_contained(64'h0, "subtree replay under continue");
  thrash(1);
  check_log("after the subtree replay");
  monitor_summary("subtree replay up to the root");
endtask

// Cold reads over the thrash pages fill every metadata fetch slot, then
// writes and evictions push dirty counter blocks and nodes out of the cache
// while user writes under their parents are in flight.
localparam int MetaFetches = 16;

task test_metadata_pressure();
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  thrash(1);
  start_meta_monitor();
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = 96;
  for (int page = 0; page < ThrashPages; page++) begin
    send(make_txn(page % 4, 1'b0, counter_line(ThrashFirst + page, (page * 13 + 5) % 64), 0, 6,
                  BurstIncr));
  end
  wait_idle();
  $display("measure: metadata pressure, at most %0d metadata reads in flight at m_axi (%0d fetch slots)",
           meta_peak, MetaFetches);
  if (meta_peak != MetaFetches) begin
    report.fail($sformatf("metadata pressure: at most %0d metadata reads in flight, expected exactly %0d",
                          meta_peak, MetaFetches));
  end
  check_log("cold reads");

  clear_meta_counts();
  ddr.set_stress();
  port.set_stress();
  max_outstanding = 48;
  active_generators = 2;
  fork
    thrash(2, 1'b1);
    begin
      for (int n = 0; n < 300; n++) begin
        send(full_write(n % 4, counter_line(PageCounter + n % 8, (n * 7) % 64), 1));
      end
      active_generators--;
    end
    begin
      for (int n = 0; n < 300; n++) begin
        send(full_write(n % 4, counter_line(ThrashFirst + (n * 11) % ThrashPages, n % 64), 1));
      end
      active_generators--;
    end
  join
  wait_idle();
  thrash(1);
  for (int page = 0; page < 8; page++) begin
    send(make_txn(page % 4, 1'b0, page_addr(PageCounter + page), 63, 6, BurstIncr));
  end
  wait_idle();
  $display("measure: metadata pressure, write-backs by level: %s", level_counts(meta_writes_at));
  $display("measure: metadata pressure, fetches by level: %s", level_counts(meta_reads_at));
  $display("measure: metadata pressure, write-backs while a user write under the parent was in flight: %s",
           level_counts(beside_update_at));
  for (int level = 0; level < model.node_levels(); level++) begin
    if (count_at(meta_writes_at, level) == 0 || count_at(meta_reads_at, level) == 0) begin
      report.fail($sformatf("metadata pressure: no write-back or no fetch at level %0d", level));
    end
  end
  for (int level = 0; level < model.node_levels(); level++) begin
    if (count_at(beside_update_at, level) == 0) begin
      report.fail($sformatf("metadata pressure: no level-%0d write-back while a write under its parent was in flight",
                            level));
    end
  end
  check_log("metadata pressure");
  check_image("metadata pressure");
  monitor_summary("metadata pressure");
endtask

// Mixed traffic from six initiators over every page kind, with the ciphertext
// of every XTS and write-once line checked as it reaches memory
task test_mixed_checked();
  addr_t pages[$];
  require_tree();
  bring_up();
  add_write_once_pages();
  check_log("set-up");
  start_meta_monitor();
  ddr.set_stress();
  port.set_stress();
  for (int page = 0; page < 2; page++) pages.push_back(BypassBase + addr_t'(page) * 4096);
  for (int page = 0; page < 2; page++) pages.push_back(page_addr(PageXts128 + page));
  pages.push_back(page_addr(PageXts256));
  for (int page = 1; page < 4; page++) pages.push_back(page_addr(PageWoFresh + page));
  pages.push_back(page_addr(PageBypassMode));
  for (int page = 0; page < 4; page++) pages.push_back(page_addr(PageCounter + page));
  pages.push_back(page_addr(PageCounter256));
  max_outstanding = 48;
  run_traffic(6, 120, pages, 55, 2);
  $display("measure: mixed traffic, %0d XTS and write-once lines checked at m_axi W, %0d counter-mode lines",
           cipher_checked, model.nonce_checked);
  if (cipher_checked == 0 || model.nonce_checked == 0) begin
    report.fail("mixed traffic: the per-write checks never ran");
  end
  check_image("mixed traffic");
  check_log_any("mixed traffic");
  monitor_summary("mixed traffic");
endtask

// Review row 23: PAGE_INIT_FIRST on one page of a group that was never
// initialized, while reads and writes of its siblings walk the zero path
// over the same level-1 node. The siblings stay uninitialized throughout.
localparam int GroupInitRace = 3072;

bit racing_siblings;

task sibling_traffic(int initiator, int group);
  ang_axi_txn mine[$];
  ang_axi_txn txn;
  addr_t line;
  while (racing_siblings) begin
    share_prune(mine);
    if (mine.size() < 6) begin
      line = counter_line(group + 1 + $urandom_range(6, 0), $urandom_range(63, 0));
      if (chance(30)) txn = full_write(initiator, line, 1);
      else txn = make_txn(initiator, 1'b0, line, 0, 6, BurstIncr);
      port.push(txn);
      mine.push_back(txn);
    end
    @(posedge ctl.clk);
  end
  while (mine.size() > 0) begin
    share_prune(mine);
    @(posedge ctl.clk);
  end
  active_generators--;
endtask

task test_init_first_race();
  bit [63:0] data;
  int group;
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  for (int round = 0; round < 4; round++) begin
    group = GroupInitRace + 8 * round;
    for (int page = group; page < group + 8; page++) data[8*(page%8)+:8] = {2'd2, 6'(KeyCounter)};
    table_write(table_base + addr_t'(group), data, 8'hff);
    invalidate_pages();
    check_log($sformatf("init race, round %0d set-up", round));

    racing_siblings = 1'b1;
    active_generators = 3;
    for (int i = 0; i < 3; i++) begin
      fork
        automatic int index = i;
        sibling_traffic(index, group);
      join_none
    end
    cycles($urandom_range(150, 20));
    page_init(page_addr(group), 1'b1);
    cycles(100);
    racing_siblings = 1'b0;
    while (active_generators > 0) @(posedge ctl.clk);
    wait_idle();
    check_log_any($sformatf("init race, round %0d", round));

    // the fresh page and a sibling initialized after it hold their data,
    // also once their metadata comes back from memory
    send_and_wait(make_txn(3, 1'b0, page_addr(group), 15, 6, BurstIncr));
    for (int k = 0; k < 4; k++) access_line(1'b1, counter_line(group, 10 + k), k);
    page_init(page_addr(group + 1), 1'b0);
    access_line(1'b1, counter_line(group + 1, 3));
    thrash(1);
    send_and_wait(make_txn(3, 1'b0, page_addr(group), 15, 6, BurstIncr));
    access_line(1'b0, counter_line(group + 1, 3));
    access_line(1'b0, counter_line(group + 2, 3));
    check_log($sformatf("init race, round %0d, after initialization", round));
  end
  check_image("init race");
  monitor_summary("init race");
endtask

// Review row 26: a MAC line whose write-back failed twice, and a read of one
// of its lines whose first response is corrupted. The retry fetches the
// older MAC line from memory and must keep the MAC written since.
task test_mac_buffer_retry();
  addr_t line;
  addr_t mac;
  int written;
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  prepare_thrash();
  start_meta_monitor();
  for (int round = 0; round < 3; round++) begin
    line = counter_line(PageCounter + 2 + round, 12 + round);
    mac = model.mac_line_addr(line);
    model.watched[line_idx_t'(mac >> 6)] = 1'b1;
    access_line(1'b1, line);
    thrash(1);
    access_line(1'b1, line, 1);
    model.write_error_budget[line_idx_t'(mac >> 6)] = 2;
    evict_until_written(mac, 3, $sformatf("MAC line write-back, round %0d", round));
    model.expect_log(ErrMetaWrite, 1'b1, 1'b0, 0, mac);
    written = written_count(mac);
    apb.write(RegRetryCount, 32'h0);
    model.retry_count = 0;
    model.read_corrupt_budget[line_idx_t'(line >> 6)] = 1;
    access_line(1'b0, line, 2);
    expect_retry_count($sformatf("MAC line write-back, round %0d", round));
    $display("MAC line write-back: round %0d, %0d further write-backs of %0h before the retried read",
             round, written_count(mac) - written, mac);
    check_log($sformatf("MAC line write-back, round %0d", round));
  end
  thrash(1);
  for (int round = 0; round < 3; round++) begin
    access_line(1'b0, counter_line(PageCounter + 2 + round, 12 + round), round);
  end
  check_log("MAC lines after eviction");
  check_image("MAC line write-back failures");
  monitor_summary("MAC line write-back failures");
endtask

// 64 GiB range with an 8 KiB cache: eight sparse pages, each under its own
// top-level node, and a block of 64 pages whose traffic evicts every level of
// their paths. Every level must be fetched and written back, and flips in a
// top-level and a level-5 node are caught on the next read.
localparam addr_t LargeBlockOffset = 48'h9_0000_0000;

task large_range_setup(ref addr_t pages[$], ref addr_t block[$]);
  addr_t page;
  addr_t entry;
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
  for (int k = 0; k < 8; k++) begin
    pages.push_back(prot_base + (addr_t'(k) << 33) + addr_t'(k) * 48'h3_5000 + 48'h1000);
  end
  for (int k = 0; k < 64; k++) block.push_back(prot_base + LargeBlockOffset + addr_t'(k) * 4096);
  page_init(table_base + (addr_t'(1) << (prot_log2 - 12)), 1'b1);
  foreach (pages[k]) page_init(model.page_entry_addr(pages[k]) & ~addr_t'(4095), 1'b1);
  page_init(model.page_entry_addr(block[0]) & ~addr_t'(4095), 1'b1);
  set_policy(KeyCounter, 1'b1, 1'b0, 1'b0, 4'b0100);
  foreach (pages[k]) begin
    entry = model.page_entry_addr(pages[k]);
    data = '0;
    data[8*(entry%8)+:8] = {2'd2, 6'(KeyCounter)};
    table_write(entry & ~addr_t'(7), data, 8'(1 << (entry % 8)));
  end
  for (int k = 0; k < 64; k += 8) begin
    for (int b = 0; b < 8; b++) data[8*b+:8] = {2'd2, 6'(KeyCounter)};
    table_write(model.page_entry_addr(block[k]), data, 8'hff);
  end
  foreach (pages[k]) page_init(pages[k], 1'b1);
  foreach (block[k]) page_init(block[k], k % 8 == 0);
  apb.write(RegCtrl, 32'h3);
  model.enable = 1'b1;
endtask

task large_block_pass(addr_t block[$], int round);
  foreach (block[k]) begin
    send(full_write(k % 4, block[k] + addr_t'((k * 3 + round) % 64) * 64, 1));
    send(make_txn((k + 1) % 4, 1'b0, block[k] + addr_t'((k * 5 + 2 * round + 17) % 64) * 64, 0,
                  6, BurstIncr));
  end
  wait_idle();
endtask

// metadata lines whose last m_axi access was a write-back; a same-cycle
// fetch counts as the later access
bit written_last[addr_t];
bit written_last_started;

task written_last_monitor();
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.awvalid && m_vif.awready && ((m_vif.awid >> sid_width) & 3) == 2) begin
      written_last[m_vif.awaddr] = 1'b1;
    end
    if (m_vif.arvalid && m_vif.arready && ((m_vif.arid >> sid_width) & 3) == 2) begin
      written_last.delete(m_vif.araddr);
    end
  end
endtask

task start_written_last_watch();
  written_last.delete();
  if (written_last_started) return;
  written_last_started = 1'b1;
  fork
    written_last_monitor();
  join_none
endtask

function bit off_chip(addr_t node);
  return written_last.exists(node);
endfunction

// A node leaves the cache only after its cached children, and a dirty one
// only once its set has no empty or clean way, so two passes are not always
// enough. A write-back after the node's last fetch shows that the node and
// every line under it are off chip. A clean node leaves unseen, so the caller
// first writes under each node to dirty its path.
localparam int LargeEvictPasses = 12;

task large_evict_nodes(addr_t block[$], addr_t nodes[$], ref int round);
  bit all_off;
  int passes;
  for (passes = 0; passes < LargeEvictPasses; passes++) begin
    all_off = 1'b1;
    foreach (nodes[n]) all_off &= off_chip(nodes[n]);
    if (all_off) break;
    large_block_pass(block, round++);
  end
  $display("measure: large range node evictions, %0d further block passes", passes);
  foreach (nodes[n]) begin
    if (!off_chip(nodes[n])) begin
      report.fail($sformatf("large range: node %0h not written back after its last fetch within %0d block passes",
                            nodes[n], LargeEvictPasses));
    end
  end
endtask

function void expect_off_chip(addr_t node, string what);
  if (!off_chip(node)) begin
    report.fail($sformatf("%s: node %0h fetched again before the flip, so it may be on chip", what, node));
  end
endfunction

task test_large_range_evict();
  addr_t pages[$];
  addr_t block[$];
  addr_t target;
  addr_t targets[$];
  int earlier;
  int round;
  require_tree();
  watchdog_cycles = LongWatchdog;
  large_range_setup(pages, block);
  check_log("bring-up at 64 GiB");
  start_fill_watch();
  start_meta_monitor();
  start_written_last_watch();
  ddr.set_stress();
  port.set_stress();
  max_outstanding = 48;
  for (int round = 0; round < 3; round++) begin
    run_traffic(4, 30, pages, 60, 0);
    large_block_pass(block, round);
    large_block_pass(block, round + 1);
  end
  foreach (pages[k]) send_and_wait(make_txn(k % 4, 1'b0, pages[k], 63, 6, BurstIncr));
  $display("measure: large range evictions, write-backs by level: %s", level_counts(meta_writes_at));
  $display("measure: large range evictions, fetches by level: %s", level_counts(meta_reads_at));
  for (int level = 0; level <= model.node_levels(); level++) begin
    if (count_at(meta_writes_at, level) == 0 || count_at(meta_reads_at, level) == 0) begin
      report.fail($sformatf("large range: no write-back or no fetch at level %0d", level));
    end
  end
  check_log("large range evictions");

  // flips in a top-level node and a level-5 node, each made off chip
  targets = '{model.node_addr(pages[3], model.node_levels()), model.node_addr(pages[6], 5)};
  send_and_wait(full_write(1, pages[3] + 12'h400, 1));
  send_and_wait(full_write(2, pages[6] + 12'h400, 1));
  large_block_pass(block, 5);
  large_block_pass(block, 6);
  round = 7;
  large_evict_nodes(block, targets, round);
  target = targets[0];
  expect_off_chip(target, "large range, top-level node");
  attacker.flip_bit(target, 56 * 2 + 11);
  model.meta_fail[pages[3] >> 12] = ErrTree;
  earlier = fetches_of(target);
  access_line(1'b0, pages[3] + 12'h240);
  expect_fetched(target, earlier, "large range, top-level node");
  target = targets[1];
  expect_off_chip(target, "large range, level-5 node");
  attacker.flip_bit(target, 8 * 56 + 30);
  model.meta_fail[pages[6] >> 12] = ErrTree;
  earlier = fetches_of(target);
  access_line(1'b0, pages[6] + 12'h700, 1);
  expect_fetched(target, earlier, "large range, level-5 node");
  check_log("large range node flips");
  check_image("large range evictions");
  monitor_summary("large range evictions");
endtask

// Review row 29: a tampered line of the page-table page when TABLE_WRITEs
// overflow that page. The sweep leaves the line unswept and logs it as a
// table line without a key ID, nothing is contained, and the next walk of
// the line fails.
localparam int TableLineTampered = 40;

task test_table_sweep_fail();
  addr_t tampered;
  require_tree();
  watchdog_cycles = LongWatchdog;
  bring_up();
  check_log("bring-up");
  start_data_watch();
  ddr.set_ideal();
  port.set_ideal();
  tampered = table_base + addr_t'(TableLineTampered) * 64;
  attacker.flip_bit(tampered, 77);

  // bring-up left the first page-table line at minor 5, so the 123rd write
  // overflows the table page
  for (int n = 0; n < 126; n++) table_write(table_entry_63(), 64'(n), 8'h80);
  wait_idle();
  poll(RegStatus, 32'h4, 32'h4, 4000, "STATUS.IDLE after the table page's sweep");
  $display("table sweep: %0d lines of the table page rewritten", table_page_writes(0));
  if (table_page_writes(0) < 62) begin
    report.fail($sformatf("table sweep: %0d lines of the table page rewritten, expected 62 besides the tampered one",
                          table_page_writes(0)));
  end
  model.expect_log(ErrTableWalk, 1'b1, 1'b0, 0, tampered);
  check_log("table page swept with a tampered line");
  expect_contained(64'h0, "table page swept with a tampered line");

  // the tampered line fails its next walk, and the other table lines serve
  access_line(1'b0, page_addr(TableLineTampered * 64 + 3));
  access_line(1'b1, counter_line(PageCounter + 1, 4));
  access_line(1'b0, counter_line(PageCounter + 1, 4));
  access_line(1'b0, page_addr(PageXts128) + 12'h100);
  check_log("walks after the table sweep");
  expect_contained(64'h0, "walks after the table sweep");
  check_image("table sweep with a tampered line");
  monitor_summary("table sweep with a tampered line");
endtask

task run_plan_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "node_tamper": test_node_tamper();
    "node_meta_errors": test_node_meta_errors();
    "sibling_miss_held": test_sibling_miss_held();
    "replay_subtree_root": test_replay_subtree_root();
    "metadata_pressure": test_metadata_pressure();
    "mixed_checked": test_mixed_checked();
    "init_first_race": test_init_first_race();
    "mac_buffer_retry": test_mac_buffer_retry();
    "large_range_evict": test_large_range_evict();
    "table_sweep_fail": test_table_sweep_fail();
    default: found = 1'b0;
  endcase
endtask
