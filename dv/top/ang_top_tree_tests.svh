// default build: counter pages, metadata and the tree

function addr_t counter_line(int page, int line);
  return page_addr(page) + addr_t'(line) * 64;
endfunction

// every counter seen in memory came from the source before its current value
task monitor_summary(string what);
  bit [31:0] low;
  bit [31:0] high;
  bit [31:0] again;
  $display("%s: %0d counter-mode writes checked, %0d metadata write-backs paired, %0d unpaired, counters seen up to %0h",
           what, model.nonce_checked, model.meta_paired, model.meta_unpaired,
           model.counter_high);
  do begin
    apb.read(RegCtrsrcLo + 4, high);
    apb.read(RegCtrsrcLo, low);
    apb.read(RegCtrsrcLo + 4, again);
  end while (high != again);
  if (model.counter_high >= longint'({high, low})) begin
    report.fail($sformatf("%s: counter %0h seen in memory, CTRSRC is only %0h", what,
                          model.counter_high, {high, low}));
  end
endtask

task require_tree();
  if (!tree_build) begin
    report.fail($sformatf("test %s needs the default build", test_name));
    finish_test();
  end
endtask

// 96 more counter pages under key 40 (pages 64 to 159), whose traffic pushes
// earlier metadata out of the cache
localparam int ThrashFirst = 64;
localparam int ThrashPages = 96;

task prepare_thrash();
  bit [63:0] data;
  if (thrash_ready) return;
  for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) begin
    data[8*(page%8)+:8] = {2'd2, 6'(KeyCounter)};
    if (page % 8 == 7) table_write(table_base + addr_t'(page & ~7), data, 8'hff);
  end
  invalidate_pages();
  for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) begin
    page_init(page_addr(page), page % 8 == 0);
  end
  thrash_ready = 1'b1;
endtask

// The cache may prefer clean victims, so a pass of writes leaves no clean
// way for earlier dirty lines to hide behind, and a pass of reads follows.
task thrash(int rounds = 1, bit write = 1'b1);
  int saved;
  saved = max_outstanding;
  max_outstanding = 48;
  for (int round = 0; round < rounds; round++) begin
    if (write) begin
      for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) begin
        send(full_write(page % 4, counter_line(page, (page + round) % 64), 1));
      end
    end
    for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) begin
      send(make_txn(page % 4, 1'b0, counter_line(page, (page * 9 + round) % 64), 0, 6,
                    BurstIncr));
    end
  end
  wait_idle();
  max_outstanding = saved;
endtask

task expect_contained(bit [63:0] keys, string what);
  bit [31:0] low;
  bit [31:0] high;
  apb.read(RegContainedLo, low);
  apb.read(RegContainedLo + 4, high);
  if ({high, low} != keys) begin
    report.fail($sformatf("%s: CONTAINED reads %08h_%08h, expected %016h", what, high, low,
                          keys));
  end
endtask

task test_counter_smoke();
  ang_axi_txn txn;
  addr_t page;
  require_tree();
  bring_up();
  check_log("bring-up");
  page = page_addr(PageCounter);

  // initialized lines read as zero, then full, partial and narrow writes
  send_and_wait(make_txn(0, 1'b0, page, 7, 6, BurstIncr));
  access_line(1'b1, page);
  access_line(1'b0, page);
  txn = make_txn(1, 1'b1, page + 12'h040, 0, 6, BurstIncr);
  txn.wstrb[0] = 64'h00ff_0000_ffff_0f0f;
  send_and_wait(txn);
  access_line(1'b0, page + 12'h040);
  send_and_wait(lane_write(2, page + 12'h090, 3, 2, BurstIncr));
  send_and_wait(lane_write(3, page + 12'h0a3, 0, 0, BurstIncr));
  send_and_wait(lane_write(1, page + 12'h330, 7, 4, BurstWrap));
  send_and_wait(full_write(2, page + 12'h400, 16));
  send_and_wait(make_txn(0, 1'b0, page, 63, 6, BurstIncr));
  send_and_wait(make_txn(0, 1'b0, page + 12'h080, 15, 2, BurstIncr));
  send_and_wait(make_txn(0, 1'b0, page + 12'h300, 3, 3, BurstFixed));

  // the same line many times, so its minor climbs
  for (int n = 0; n < 20; n++) access_line(1'b1, page + 12'h500, n % 4);
  access_line(1'b0, page + 12'h500);

  // AES-256 pages, a page never initialized, an empty write
  send_and_wait(full_write(0, page_addr(PageCounter256), 8));
  send_and_wait(make_txn(1, 1'b0, page_addr(PageCounter256), 7, 6, BurstIncr));
  access_line(1'b0, page_addr(PageCounterUninit));
  access_line(1'b1, page_addr(PageCounterUninit) + 12'h040);
  txn = make_txn(1, 1'b1, page + 12'h600, 0, 6, BurstIncr);
  txn.wstrb[0] = '0;
  send_and_wait(txn);
  wait_idle();
  check_log("counter pages");

  // one corrupted response passes on the retry, two fail the read
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;
  model.read_corrupt_budget[line_idx_t'((page + 12'h700) >> 6)] = 1;
  access_line(1'b0, page + 12'h700);
  expect_retry_count("corrupted counter-mode line");
  model.read_corrupt_budget[line_idx_t'((page + 12'h740) >> 6)] = 2;
  access_line(1'b0, page + 12'h740);
  access_line(1'b0, page + 12'h740);
  expect_retry_count("counter-mode line corrupted twice");
  check_log("corrupted counter-mode lines");
  check_image("counter smoke");
  monitor_summary("counter smoke");
endtask

// mixed traffic on every page kind
task test_counter_random();
  addr_t pages[$];
  require_tree();
  bring_up();
  add_write_once_pages();
  check_log("set-up");
  ddr.set_stress();
  port.set_stress();
  for (int page = 0; page < 2; page++) pages.push_back(BypassBase + addr_t'(page) * 4096);
  pages.push_back(page_addr(PageXts128));
  pages.push_back(page_addr(PageXts256));
  pages.push_back(page_addr(PageWoFresh + 1));
  pages.push_back(page_addr(PageWoFresh + 2));
  pages.push_back(page_addr(PageBypassMode));
  for (int page = 0; page < 4; page++) pages.push_back(page_addr(PageCounter + page));
  pages.push_back(page_addr(PageCounter256));
  pages.push_back(page_addr(PageCounter256 + 1));
  max_outstanding = 40;
  run_traffic(4, 150, pages, 50, 2);
  check_image("counter random");
  check_log_any("counter random");
  monitor_summary("counter random");
  $display("counter random: %0d bursts completed, m_axi AR by class %0d/%0d/%0d/%0d, AW %0d/%0d/%0d/%0d",
           port.completed, ddr.ar_count[0], ddr.ar_count[1], ddr.ar_count[2],
           ddr.ar_count[3], ddr.aw_count[0], ddr.aw_count[1], ddr.aw_count[2],
           ddr.aw_count[3]);
endtask

// 64 GiB range, eight in-memory levels, pages spread 8 GiB apart. Only the
// table pages that hold their entries and the policy page are initialized,
// to keep the run short.
task test_large_range();
  addr_t pages[$];
  addr_t page;
  addr_t entry;
  bit [63:0] data;
  bit [BlockWidth-1:0] ki;
  require_tree();
  prot_base = 48'h10_0000_0000;
  prot_log2 = 36;
  meta_base = 48'h20_0000_0000;
  table_base = prot_base + 48'h1_0000_0000;
  poll(RegStatus, 32'h1, 32'h0, 100, "STATUS.KEY_SWEEP");
  configure_range(1'b1);
  if (model.node_levels() != 7) report.fail($sformatf("model gives %0d node levels at 64 GiB",
                                                     model.node_levels()));
  ki = random_block();
  for (int w = 0; w < 4; w++) apb.write(RegIkey + 4 * w, ki[32*w+:32]);
  apb.write(RegIkeyCtrl, 32'h8000_0000);
  poll(RegKeyStatus, 32'h100, 32'h100, 200, "KEY_STATUS.IKEY_VALID");
  model.load_integrity_key(ki);
  load_key(KeyCounter, 1'b0);
  load_key(KeyCounter256, aes256_build);

  for (int k = 0; k < 8; k++) begin
    page = prot_base + (addr_t'(k) << 33) + addr_t'(k) * 48'h3_5000 + 48'h1000;
    pages.push_back(page);
  end
  page_init(table_base + (addr_t'(1) << (prot_log2 - 12)), 1'b1);
  foreach (pages[k]) begin
    entry = model.page_entry_addr(pages[k]);
    page_init(entry & ~addr_t'(4095), 1'b1);
  end
  set_policy(KeyCounter, 1'b1, 1'b0, 1'b0, 4'b0100);
  set_policy(KeyCounter256, 1'b1, 1'b0, aes256_build, 4'b0100);
  foreach (pages[k]) begin
    entry = model.page_entry_addr(pages[k]);
    data = '0;
    data[8*(entry%8)+:8] = {2'd2, 6'(k % 2 ? KeyCounter256 : KeyCounter)};
    table_write(entry & ~addr_t'(7), data, 8'(1 << (entry % 8)));
  end
  foreach (pages[k]) page_init(pages[k], 1'b1);
  apb.write(RegCtrl, 32'h3);
  model.enable = 1'b1;
  check_log("bring-up at 64 GiB");

  ddr.set_stress();
  port.set_stress();
  run_traffic(4, 80, pages, 50, 0);
  foreach (pages[k]) send_and_wait(make_txn(k % 4, 1'b0, pages[k], 63, 6, BurstIncr));
  check_image("large range");
  check_log("large range");
  monitor_summary("large range");
endtask

// a cache of 8 KiB under traffic over 128 pages, with 16 misses at once
task test_mcache_thrash();
  addr_t pages[$];
  require_tree();
  bring_up();
  prepare_thrash();
  ddr.set_stress();
  port.set_stress();
  for (int page = 0; page < 24; page++) pages.push_back(page_addr(ThrashFirst + page * 4));
  for (int page = 0; page < 4; page++) pages.push_back(page_addr(PageCounter + page));
  max_outstanding = 64;
  run_traffic(4, 120, pages, 40, 0);
  thrash(2, 1'b1);
  thrash(1, 1'b0);
  foreach (pages[n]) send(make_txn(n % 4, 1'b0, pages[n], 15, 6, BurstIncr));
  wait_idle();
  check_image("metadata cache thrash");
  check_log("metadata cache thrash");
  monitor_summary("metadata cache thrash");
endtask

// bit flips in data, MAC line, counter block and node, each read after
// the metadata left the cache
task test_counter_tamper();
  addr_t line;
  addr_t target;
  require_tree();
  bring_up();
  prepare_thrash();
  for (int k = 0; k < 8; k++) access_line(1'b1, counter_line(PageCounter + 1, k));
  for (int k = 0; k < 8; k++) access_line(1'b1, counter_line(PageCounter + 2, k));
  for (int k = 0; k < 8; k++) access_line(1'b1, counter_line(PageCounter256 + 1, k));
  thrash(1);
  check_log("set-up");

  // data line
  line = counter_line(PageCounter + 1, 0);
  attacker.flip_bit(line, 141);
  access_line(1'b0, line);
  access_line(1'b1, line + 12'h010);
  check_log("data bit flip");

  // MAC slot of a line in a MAC group that the first read did not fetch
  line = counter_line(PageCounter + 1, 10);
  target = model.mac_line_addr(line);
  attacker.flip_bit(target, MacWidth * model.mac_slot(line) + 9);
  model.line_bad[line_idx_t'(line >> 6)] = 1'b1;
  access_line(1'b0, line);
  check_log("MAC bit flip");

  // counter block
  target = model.counter_block_addr(page_addr(PageCounter + 2));
  model.watched[line_idx_t'(target >> 6)] = 1'b1;
  attacker.flip_bit(target, 64 + 7 * 3 + 1);
  model.meta_fail[page_addr(PageCounter + 2) >> 12] = ErrTree;
  access_line(1'b0, counter_line(PageCounter + 2, 3));
  access_line(1'b0, counter_line(PageCounter + 2, 9));
  check_log("counter block bit flip");

  // level-1 node over pages 40 to 47
  thrash(1);
  target = model.node_addr(page_addr(PageCounter256 + 1), 1);
  model.watched[line_idx_t'(target >> 6)] = 1'b1;
  attacker.flip_bit(target, 56 * 1 + 5);
  for (int page = PageCounter256; page < PageCounter256 + 8; page++) begin
    if (page != PageCounterUninit) model.meta_fail[page_addr(page) >> 12] = ErrTree;
  end
  access_line(1'b0, counter_line(PageCounter256 + 1, 4));
  check_log("node bit flip");
  apb.expect_read(RegContainedLo + 4, 32'h0, 32'hffff_ffff, "CONTAINED_HI under continue");

  // initialization recovers the counter block, and PAGE_INIT_FIRST the node
  page_init(page_addr(PageCounter + 2), 1'b0);
  access_line(1'b1, counter_line(PageCounter + 2, 3));
  access_line(1'b0, counter_line(PageCounter + 2, 3));
  for (int page = PageCounter256; page < PageCounterUninit; page++) begin
    page_init(page_addr(page), page == PageCounter256);
  end
  access_line(1'b0, counter_line(PageCounter256 + 1, 4));
  check_log("after initialization");
  check_image("counter tamper");
  monitor_summary("counter tamper");
endtask

// lines swapped or moved with and without their MACs
task test_counter_splice();
  addr_t page;
  addr_t other;
  require_tree();
  bring_up();
  prepare_thrash();
  page = page_addr(PageCounter + 3);
  other = page_addr(PageCounter + 4);
  for (int k = 0; k < 16; k++) access_line(1'b1, page + addr_t'(k) * 64, k % 4);
  for (int k = 0; k < 8; k++) access_line(1'b1, other + addr_t'(k) * 64, k % 4);
  thrash(1);
  check_log("set-up");
  attacker.swap_lines(page + 12'h040, page + 12'h080);
  access_line(1'b0, page + 12'h040);
  access_line(1'b0, page + 12'h080);
  attacker.swap_with_macs(page + 12'h0c0, page + 12'h100);
  access_line(1'b0, page + 12'h0c0);
  access_line(1'b0, page + 12'h100);
  attacker.swap_with_macs(page + 12'h140, other + 12'h140);
  access_line(1'b0, other + 12'h140);
  access_line(1'b0, page + 12'h140);
  attacker.relocate(page + 12'h180, page + 12'h3c0);
  access_line(1'b0, page + 12'h3c0);
  access_line(1'b0, page + 12'h180);
  attacker.relocate(page + 12'h1c0, other + 12'h1c0);
  access_line(1'b0, other + 12'h1c0);
  check_log("splicing and relocation");

  // a full-line write needs no read, so it repairs a spliced line
  access_line(1'b1, page + 12'h040, 1);
  access_line(1'b0, page + 12'h040);
  check_log("repaired line");
  check_image("counter splice");
  monitor_summary("counter splice");
endtask

// Old data with its old MAC line, after the line was written again. The
// line lies outside the page's first MAC line, which also holds the
// counter block's MAC and would turn this into a counter-block replay.
task test_counter_replay_data();
  addr_t line;
  line_t old_data;
  line_t old_mac;
  require_tree();
  bring_up();
  prepare_thrash();
  line = counter_line(PageCounter + 5, 12);
  access_line(1'b1, line);
  thrash(1);
  old_data = attacker.snapshot(line);
  old_mac = attacker.snapshot(model.mac_line_addr(line));
  access_line(1'b1, line, 1);
  thrash(1);
  attacker.restore(line, old_data);
  attacker.restore(model.mac_line_addr(line), old_mac);
  attacker.resync_group(line);
  access_line(1'b0, line);
  access_line(1'b0, line + 12'h040);
  check_log("data replay");
  access_line(1'b1, line, 2);
  access_line(1'b0, line);
  check_log("after the replay");
  check_image("data replay");
  monitor_summary("data replay");
endtask

// a counter block with its MAC line and the data and MAC of one of its
// lines, all as they were before a write; only the parent's counter differs
task test_counter_replay_block();
  addr_t page;
  addr_t line;
  addr_t block;
  addr_t addresses[$];
  line_t old_lines[$];
  require_tree();
  bring_up();
  prepare_thrash();
  page = page_addr(PageCounter + 6);
  line = counter_line(PageCounter + 6, 12);
  block = model.counter_block_addr(page);
  access_line(1'b1, line);
  thrash(1);
  addresses = '{line, model.mac_line_addr(line), block, model.mac_line_addr(page)};
  foreach (addresses[n]) model.watched[line_idx_t'(addresses[n] >> 6)] = 1'b1;
  foreach (addresses[n]) old_lines.push_back(attacker.snapshot(addresses[n]));
  access_line(1'b1, line, 1);
  thrash(1);
  foreach (addresses[n]) attacker.restore(addresses[n], old_lines[n]);
  model.meta_fail[page >> 12] = ErrTree;
  access_line(1'b0, line);
  access_line(1'b0, page);
  access_line(1'b1, page + 12'h080);
  check_log("counter block replay");
  expect_contained(64'h1 << KeyCounter, "after a failed counter update");
  monitor_summary("counter block replay");
endtask

// every metadata line on one path, from the data line up to the top level
task test_counter_replay_subtree();
  addr_t page;
  addr_t line;
  addr_t addresses[$];
  line_t old_lines[$];
  require_tree();
  bring_up();
  prepare_thrash();
  page = page_addr(PageCounter256 + 2);
  line = counter_line(PageCounter256 + 2, 30);
  access_line(1'b1, line);
  thrash(1);
  addresses = '{line, model.mac_line_addr(line), model.counter_block_addr(page),
                model.mac_line_addr(page)};
  for (int level = 1; level <= model.node_levels(); level++) begin
    addresses.push_back(model.node_addr(page, level));
  end
  foreach (addresses[n]) model.watched[line_idx_t'(addresses[n] >> 6)] = 1'b1;
  foreach (addresses[n]) old_lines.push_back(attacker.snapshot(addresses[n]));
  access_line(1'b1, line, 1);
  thrash(1);
  foreach (addresses[n]) attacker.restore(addresses[n], old_lines[n]);
  model.meta_fail[page >> 12] = ErrTree;
  access_line(1'b0, line);
  access_line(1'b0, page + 12'h100);
  check_log("subtree replay");
  expect_contained(64'h0, "after read failures under continue");
  monitor_summary("subtree replay");
endtask

// two writes to sibling lines while their counter block misses
task test_sibling_miss();
  ang_axi_txn first;
  ang_axi_txn second;
  ang_axi_txn third;
  require_tree();
  bring_up();
  prepare_thrash();
  for (int round = 0; round < 6; round++) begin
    thrash(1);
    first = full_write(0, counter_line(PageCounter + round % 6, round), 1);
    second = full_write(1, counter_line(PageCounter + round % 6, round + 1), 1);
    third = make_txn(2, 1'b1, counter_line(PageCounter + round % 6, round + 8), 0, 6,
                     BurstIncr);
    port.push(first);
    port.push(second);
    port.push(third);
    while (first.done_time < 0 || second.done_time < 0 || third.done_time < 0) begin
      @(posedge ctl.clk);
    end
    send_and_wait(make_txn(3, 1'b0, counter_line(PageCounter + round % 6, round), 8, 6,
                           BurstIncr));
  end
  thrash(1);
  for (int page = 0; page < 6; page++) begin
    send_and_wait(make_txn(3, 1'b0, page_addr(PageCounter + page), 15, 6, BurstIncr));
  end
  check_log("sibling writes");
  check_image("sibling writes");
  monitor_summary("sibling writes");
endtask

// writes that dirty counter blocks under one level-1 node while the
// cache evicts, so dirty nodes leave while their parents change
task test_dirty_evict();
  require_tree();
  bring_up();
  prepare_thrash();
  max_outstanding = 48;
  active_generators = 2;
  fork
    thrash(3, 1'b1);
    begin
      for (int n = 0; n < 200; n++) begin
        send(full_write(n % 4, counter_line(PageCounter + n % 8, n % 64), 1));
      end
      active_generators--;
    end
    begin
      for (int n = 0; n < 200; n++) begin
        send(full_write(n % 4, counter_line(ThrashFirst + (n * 8) % ThrashPages, n % 64), 1));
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
  check_log("dirty evictions");
  check_image("dirty evictions");
  monitor_summary("dirty evictions");
endtask

// a counter block whose write-back fails once, then one that fails twice
task test_writeback_error();
  addr_t block;
  require_tree();
  bring_up();
  prepare_thrash();
  block = model.counter_block_addr(page_addr(PageCounter + 1));
  model.write_error_budget[line_idx_t'(block >> 6)] = 1;
  access_line(1'b1, counter_line(PageCounter + 1, 5));
  thrash(1);
  if (model.write_error_budget[line_idx_t'(block >> 6)] != 0) begin
    report.fail("write-back error once: the counter block was never written back");
  end
  access_line(1'b0, counter_line(PageCounter + 1, 5));
  check_log("write-back error once");

  block = model.counter_block_addr(page_addr(PageCounter + 2));
  model.write_error_budget[line_idx_t'(block >> 6)] = 2;
  access_line(1'b1, counter_line(PageCounter + 2, 6));
  thrash(1);
  if (model.write_error_budget[line_idx_t'(block >> 6)] != 0) begin
    report.fail("write-back error twice: the counter block was not written back twice");
  end
  // the line stays on chip, so data under it stays readable
  model.expect_log(ErrMetaWrite, 1'b1, 1'b0, 0, block);
  access_line(1'b0, counter_line(PageCounter + 2, 6));
  access_line(1'b1, counter_line(PageCounter + 2, 7));
  access_line(1'b0, counter_line(PageCounter + 2, 7));
  check_log("write-back error twice");
  check_image("write-back errors");
  monitor_summary("write-back errors");
endtask

// a counter-block fetch that gets an error response once, then twice
task test_meta_read_error();
  addr_t block;
  addr_t line;
  require_tree();
  bring_up();
  prepare_thrash();
  apb.write(RegRetryCount, 32'h0);
  line = counter_line(PageCounter + 3, 2);
  access_line(1'b1, line);
  thrash(1);
  block = model.counter_block_addr(page_addr(PageCounter + 3));
  model.read_error_budget[line_idx_t'(block >> 6)] = 1;
  model.watched[line_idx_t'(block >> 6)] = 1'b1;
  access_line(1'b0, line);
  if (model.read_error_budget[line_idx_t'(block >> 6)] != 0) begin
    report.fail("metadata read error once: the counter block was not fetched");
  end
  apb.expect_read(RegRetryCount, 32'h1, 32'hffff, "RETRY_COUNT after one fetch error");
  check_log("metadata read error once");

  thrash(1);
  model.read_error_budget[line_idx_t'(block >> 6)] = 2;
  model.meta_fail[page_addr(PageCounter + 3) >> 12] = ErrMetaRead;
  access_line(1'b0, line);
  model.meta_fail.delete();
  if (model.read_error_budget[line_idx_t'(block >> 6)] != 0) begin
    report.fail("metadata read error twice: the counter block was not fetched twice");
  end
  access_line(1'b0, line);
  expect_contained(64'h0, "after a metadata read error under continue");
  check_log("metadata read error twice");
  check_image("metadata read errors");
endtask

// a write whose counter-block verify fails is dropped and contains its key
task test_write_verify_fail();
  addr_t page;
  addr_t block;
  line_t old_data;
  require_tree();
  bring_up();
  prepare_thrash();
  page = page_addr(PageCounterContain);
  access_line(1'b1, page + 12'h100);
  thrash(1);
  block = model.counter_block_addr(page);
  attacker.flip_bit(block, 3);
  old_data = attacker.snapshot(page + 12'h140);
  model.meta_fail[page >> 12] = ErrTree;
  access_line(1'b1, page + 12'h140);
  if (attacker.snapshot(page + 12'h140) != old_data) begin
    report.fail("failed verify during a write: the data line was written");
  end
  expect_contained(64'h1 << KeyCounterContain, "after a failed verify during a write");
  apb.write(RegFailfastCount, 32'h0);
  model.failfast_count = 0;
  access_line(1'b0, page + 12'h100);
  access_line(1'b1, page + 12'h180);
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
  check_log("failed verify during a write");
endtask

// counter-mode traffic on key 43 while it is retired
task test_key_retire_counter();
  addr_t pages[$];
  longint running;
  longint done;
  require_tree();
  bring_up();
  ddr.set_stress();
  port.set_stress();
  pages = '{page_addr(PageCounterRetire), page_addr(PageCounterRetire + 1),
            page_addr(PageCounter)};
  keep_sent = 1'b1;
  active_generators = 3;
  fork
    generate_traffic(0, 60, pages, 0, 0);
    generate_traffic(1, 60, pages, 100, 0);
    generate_traffic(2, 60, pages, 50, 0);
  join_none
  cycles(400);
  start_retire(KeyCounterRetire);
  retire_timed(KeyCounterRetire, running, done);
  model.retire_key(KeyCounterRetire);
  model.retiring[KeyCounterRetire] = 1'b0;
  while (active_generators > 0) @(posedge ctl.clk);
  wait_idle();
  keep_sent = 1'b0;
  apb.expect_read(RegRetiredLo + 4, 32'h1 << (KeyCounterRetire - 32), 32'hffff_ffff,
                  "RETIRED_HI after retirement");
  drain_retire_log(KeyCounterRetire, running, done);
  sent.delete();
  apb.write(RegFailfastCount, 32'h0);
  model.failfast_count = 0;
  access_line(1'b0, page_addr(PageCounterRetire) + 12'h100);
  access_line(1'b1, page_addr(PageCounterRetire) + 12'h140);
  access_line(1'b0, page_addr(PageCounter) + 12'h100);
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
  check_log("after retirement");
  check_image("key retire under counter traffic");
  monitor_summary("key retire under counter traffic");
endtask

task test_page_init_counter();
  addr_t neighbours[$];
  int lines[$];
  require_tree();
  bring_up();
  ddr.set_stress();
  ddr.latency = 40;
  ddr.jitter = 30;
  port.set_stress();
  neighbours = '{page_addr(PageCounter + 4), page_addr(PageCounter + 6)};
  lines = '{3, 9, 17, 22, 30, 36, 41, 47, 55, 60};
  init_under_traffic(PageCounter + 5, neighbours, 1'b0, lines);
  monitor_summary("page init under counter traffic");
endtask

// Metadata share at the m_axi address channels, index 0 for AR and 1 for AW.
// Bypass requests are followed from their s_axi handshake to their m_axi
// handshake. The oldest one counts as waiting at the memory port once the
// bypass path's idle latency has passed since its acceptance and the one
// ahead of it has left. A bypass write also needs every W beat of the
// writes accepted before it to have passed s_axi, because its AW is held
// until its own beats are next. The monitor sees neither that check nor
// the hand-over behind it, so a write counts as waiting only four cycles
// later than the latencies alone would give.
localparam int ShareWriteMargin = 4;

int share_limit;
bit share_running;
bit share_stop;
int share_busy;
longint share_latency[2] = '{-1, -1};
longint share_fastest[2];
longint share_pending[2][$];
int share_first_beat[$];
int share_beats;
longint share_left[2];
longint share_w_times[$];
bit share_flags[2][$];
int share_worst[2];
int share_met[2];
int share_meta[2];
int share_bypass[2];
int share_requests[2];
int share_passed[2];
int share_most_passed[2];
string share_window[2];
string share_recent[2][$];

function void share_clear();
  for (int channel = 0; channel < 2; channel++) begin
    share_pending[channel].delete();
    share_flags[channel].delete();
    share_left[channel] = 0;
    share_worst[channel] = 0;
    share_met[channel] = 0;
    share_meta[channel] = 0;
    share_bypass[channel] = 0;
    share_requests[channel] = 0;
    share_passed[channel] = 0;
    share_most_passed[channel] = 0;
    share_window[channel] = "";
  end
  share_first_beat.delete();
  share_beats = 0;
  share_w_times.delete();
endfunction

// cycle from which the oldest bypass request waits at the port, or -1
function longint share_ready(int channel);
  longint ready;
  int first;
  if (share_pending[channel].size() == 0 || share_latency[channel] < 0) return -1;
  ready = share_pending[channel][0] + share_latency[channel] + 1;
  if (share_left[channel] + 2 > ready) ready = share_left[channel] + 2;
  if (channel == 1) begin
    first = share_first_beat[0];
    if (first > 0) begin
      if (share_w_times.size() < first) return -1;
      if (share_w_times[first-1] + share_latency[1] + 1 > ready) begin
        ready = share_w_times[first-1] + share_latency[1] + 1;
      end
    end
    ready += ShareWriteMargin;
  end
  return ready;
endfunction

function void share_take(int channel, int tag, addr_t addr);
  longint ready;
  bit waiting;
  bit counted;
  int in_window;
  ready = share_ready(channel);
  waiting = ready >= 0 && ctl.cycle >= ready;
  counted = tag == 2 && waiting;
  share_requests[channel]++;
  if (tag == 2) share_meta[channel]++;
  if (counted) begin
    share_met[channel]++;
    share_passed[channel]++;
    if (share_passed[channel] > share_most_passed[channel]) begin
      share_most_passed[channel] = share_passed[channel];
    end
  end
  share_flags[channel].push_back(counted);
  if (share_flags[channel].size() > 16) void'(share_flags[channel].pop_front());
  share_recent[channel].push_back($sformatf("%0d class %0d to %0h%s", ctl.cycle, tag, addr,
                                            waiting ? $sformatf(", bypass waiting from %0d", ready)
                                                    : ""));
  if (share_recent[channel].size() > 16) void'(share_recent[channel].pop_front());
  in_window = 0;
  for (int k = 0; k < share_flags[channel].size(); k++) in_window += share_flags[channel][k];
  if (in_window > share_limit && in_window > share_worst[channel]) begin
    share_window[channel] = $sformatf("cycle %0d, metadata request to %0h, bypass request accepted at %0d waiting from %0d",
                                     ctl.cycle, addr, share_pending[channel][0], ready);
    for (int k = 0; k < share_recent[channel].size(); k++) begin
      $display("metadata share: %s window, %s", channel ? "AW" : "AR", share_recent[channel][k]);
    end
  end
  if (in_window > share_worst[channel]) share_worst[channel] = in_window;
  if (tag != 0) return;
  if (share_pending[channel].size() == 0) begin
    report.fail($sformatf("metadata share: bypass %s to %0h on m_axi that the monitor never saw accepted",
                          channel ? "AW" : "AR", addr));
    return;
  end
  if (ctl.cycle - share_pending[channel][0] < share_fastest[channel]) begin
    share_fastest[channel] = ctl.cycle - share_pending[channel][0];
  end
  void'(share_pending[channel].pop_front());
  if (channel == 1) void'(share_first_beat.pop_front());
  share_left[channel] = ctl.cycle;
  share_passed[channel] = 0;
  share_bypass[channel]++;
endfunction

// s_axi handshakes are taken before m_axi ones of the same edge, because a
// bypass request can pass straight through
task share_monitor();
  forever begin
    @(posedge ctl.clk);
    if (!share_running || !ctl.rst_n) continue;
    if (s_vif.arvalid && s_vif.arready && model.region_of(s_vif.araddr) == RegionBypass) begin
      share_pending[0].push_back(ctl.cycle);
    end
    if (s_vif.awvalid && s_vif.awready) begin
      if (model.region_of(s_vif.awaddr) == RegionBypass) begin
        share_pending[1].push_back(ctl.cycle);
        share_first_beat.push_back(share_beats);
      end
      share_beats += int'(s_vif.awlen) + 1;
    end
    if (s_vif.wvalid && s_vif.wready) share_w_times.push_back(ctl.cycle);
    if (m_vif.arvalid && m_vif.arready) begin
      share_take(0, int'((m_vif.arid >> sid_width) & 3), m_vif.araddr);
    end
    if (m_vif.awvalid && m_vif.awready) begin
      share_take(1, int'((m_vif.awid >> sid_width) & 3), m_vif.awaddr);
    end
  end
endtask

function void share_prune(ref ang_axi_txn txns[$]);
  for (int k = txns.size() - 1; k >= 0; k--) begin
    if (txns[k].done_time >= 0) txns.delete(k);
  end
endfunction

// one-line bypass requests, up to 24 in flight, until share_stop
task share_bypass_stream(int initiator, bit write);
  ang_axi_txn txns[$];
  ang_axi_txn txn;
  int n;
  n = 0;
  while (!share_stop) begin
    share_prune(txns);
    if (txns.size() < 24) begin
      txn = make_txn(initiator, write, BypassBase + addr_t'(initiator) * 48'h1_0000 +
                     addr_t'(n % 256) * 64, 0, 6, BurstIncr);
      if (write) txn.wstrb[0] = '1;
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
  share_busy--;
endtask

// Full-line counter-mode writes spread over the thrash pages, up to 16 in
// flight. Lines change from one write to the next, so no minor comes near
// overflow.
task share_counter_writes(int initiator, int count);
  ang_axi_txn txns[$];
  ang_axi_txn txn;
  for (int n = 0; n < count; n++) begin
    while (txns.size() >= 16) begin
      @(posedge ctl.clk);
      share_prune(txns);
    end
    txn = full_write(initiator, counter_line(ThrashFirst + (n * 7 + initiator * 5) % ThrashPages,
                                             (n * 5 + initiator * 29 + n / ThrashPages) % 64),
                     1);
    port.push(txn);
    txns.push_back(txn);
  end
  while (txns.size() > 0) begin
    share_prune(txns);
    @(posedge ctl.clk);
  end
  share_busy--;
endtask

// The memory holds both address channels low now and then, so that every
// class queues inside the engine, and takes half the requests otherwise.
task share_ready_pulses();
  while (!share_stop) begin
    ddr.ar_ready_percent = 0;
    ddr.aw_ready_percent = 0;
    cycles(100);
    ddr.ar_ready_percent = 50;
    ddr.aw_ready_percent = 50;
    cycles(150);
  end
  ddr.ar_ready_percent = 100;
  ddr.aw_ready_percent = 100;
endtask

task share_check(int channel, string label);
  $display("measure: metadata share at m_axi %s, %s: %0d requests, %0d metadata, %0d bypass, %0d metadata issued while a bypass request waited, at most %0d of those in any 16 (limit %0d) and %0d while one bypass request waited",
           channel ? "AW" : "AR", label, share_requests[channel], share_meta[channel],
           share_bypass[channel], share_met[channel], share_worst[channel], share_limit,
           share_most_passed[channel]);
  if (share_meta[channel] == 0 || share_bypass[channel] == 0) begin
    report.fail($sformatf("metadata share at %s, %s: a class starved (%0d metadata, %0d bypass requests)",
                          channel ? "AW" : "AR", label, share_meta[channel],
                          share_bypass[channel]));
  end
  if (share_met[channel] == 0) begin
    report.fail($sformatf("metadata share at %s, %s: no metadata request met a waiting bypass request",
                          channel ? "AW" : "AR", label));
  end
  if (share_worst[channel] > share_limit) begin
    report.fail($sformatf("metadata share at %s, %s: %0d metadata requests issued while a bypass request waited in 16, limit %0d, worst at %s",
                          channel ? "AW" : "AR", label, share_worst[channel], share_limit,
                          share_window[channel]));
  end
endtask

// Counter-mode writes miss in the cache, so their verify walks read
// metadata and their fills evict dirty lines, while four other initiators
// send only bypass reads and bypass writes.
task share_phase(int share, int count);
  apb.write(RegMdcap, share);
  share_limit = share == 0 ? 1 : share;
  share_clear();
  share_running = 1'b1;
  share_stop = 1'b0;
  share_busy = 2;
  fork
    share_counter_writes(2, count);
    share_counter_writes(3, count);
    share_bypass_stream(0, 1'b0);
    share_bypass_stream(1, 1'b0);
    share_bypass_stream(4, 1'b1);
    share_bypass_stream(5, 1'b1);
    share_ready_pulses();
  join_none
  while (share_busy > 0) @(posedge ctl.clk);
  share_busy = 4;
  share_stop = 1'b1;
  while (share_busy > 0) @(posedge ctl.clk);
  wait_idle();
  share_running = 1'b0;
  share_check(0, $sformatf("SHARE %0d", share));
  share_check(1, $sformatf("SHARE %0d", share));
endtask

// MDCAP.SHARE with bypass requests waiting at the memory port. Protected
// reads stay off s_axi AR, so nothing holds the bypass reads in the front
// end. SHARE 0 shows that metadata still progresses.
task test_mdcap_share();
  require_tree();
  bring_up();
  prepare_thrash();
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = 128;

  // idle latency of the bypass path on each channel
  share_clear();
  share_fastest = '{1000, 1000};
  share_running = 1'b1;
  fork
    share_monitor();
  join_none
  for (int n = 0; n < 4; n++) begin
    send_and_wait(make_txn(n % 2, 1'b0, BypassBase + addr_t'(n) * 64, 0, 6, BurstIncr));
    send_and_wait(full_write(n % 2, BypassBase + 48'h8_0000 + addr_t'(n) * 64, 1));
  end
  wait_idle();
  share_running = 1'b0;
  share_latency = share_fastest;
  $display("metadata share: bypass path %0d cycles on AR and %0d on AW when idle",
           share_latency[0], share_latency[1]);

  share_phase(4, 400);
  share_phase(0, 150);
  check_image("metadata share");
  check_log("metadata share");
  monitor_summary("metadata share");
endtask

// first beat with counter and MAC hits, and page streams two reads per write
task test_counter_perf();
  real rate;
  int beats;
  require_tree();
  bring_up();
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = 64;
  for (int page = 0; page < 6; page++) begin
    send(make_txn(0, 1'b0, page_addr(PageCounter + page), 63, 6, BurstIncr));
  end
  wait_idle();
  first_beat(PageCounter, "counter read with hits", 8);

  // two read streams over pages 32 to 35 and one write stream over 36 and 37
  port.clear_measurements();
  for (int round = 0; round < 6; round++) begin
    send(make_txn(0, 1'b0, page_addr(PageCounter + (2 * round) % 4), 63, 6, BurstIncr));
    send(make_txn(1, 1'b0, page_addr(PageCounter + (2 * round + 1) % 4), 63, 6, BurstIncr));
    send(full_write(2, page_addr(PageCounter + 4 + round % 2), 64));
  end
  wait_idle();
  beats = port.r_beats + port.w_beats;
  rate = real'(beats) / real'((port.last_r > port.last_w ? port.last_r : port.last_w) -
                              (port.first_r < port.first_w ? port.first_r : port.first_w) + 1);
  $display("measure: counter page streams %0.3f user beats per cycle over %0d beats, two reads per write (target at least 0.60)",
           rate, beats);
  if (rate < 0.60) report.fail($sformatf("counter streams: %0.3f beats per cycle, target 0.60",
                                         rate));
  check_image("counter perf");
  check_log("counter perf");
  monitor_summary("counter perf");
endtask

// one line written past minor 127 while the rest of its page has traffic
task test_minor_overflow();
  addr_t page;
  addr_t pages[$];
  require_tree();
  bring_up();
  ddr.set_stress();
  port.set_stress();
  page = page_addr(PageCounter + 7);
  send_and_wait(full_write(0, page, 64));
  pages = '{page};
  active_generators = 3;
  fork
    begin
      for (int n = 0; n < 300; n++) begin
        send(full_write(0, page + 12'h140, 1));
        if (n % 50 == 0) $display("minor overflow: %0d writes to line 5 sent", n);
      end
      active_generators--;
    end
    generate_traffic(1, 120, pages, 50, 0);
    generate_traffic(2, 120, pages, 30, 0);
  join_none
  while (active_generators > 0) @(posedge ctl.clk);
  wait_idle();
  send_and_wait(make_txn(3, 1'b0, page, 63, 6, BurstIncr));
  check_log("minor overflow");
  check_image("minor overflow");
  monitor_summary("minor overflow");
endtask

// reset in mid counter traffic, then a second bring-up
task test_counter_reset();
  addr_t pages[$];
  require_tree();
  bring_up();
  ddr.set_stress();
  port.set_stress();
  pages = '{page_addr(PageCounter), page_addr(PageCounter + 1), BypassBase};
  active_generators = 2;
  fork
    generate_traffic(0, 400, pages, 50, 0);
    generate_traffic(1, 400, pages, 50, 0);
  join_none
  cycles(1500);
  reset_in_traffic("counter reset");
  ctl.rst_n <= 1'b1;
  @(posedge ctl.clk);
  apb.expect_read(RegCtrsrcLo, 32'h1, 32'hffff_ffff, "CTRSRC_LO after reset");

  // the tree reads as zero, so every counter page is uninitialized
  bring_up();
  run_traffic(2, 60, pages, 50, 0);
  check_image("after reset");
  check_log("after reset");
  monitor_summary("counter reset");
endtask

// review row 5 in counter mode: a read whose first response is corrupted is
// retried while a write to its line waits behind it, under a key whose
// policy contains, so that a false error would show
task test_counter_retry_write();
  addr_t line;
  ang_axi_txn reader;
  ang_axi_txn writer;
  ang_axi_txn later;
  line_t old_data;
  line_t new_data;
  line_t seen;
  int beat;
  int kept_old;
  require_tree();
  bring_up();
  for (int k = 0; k < 8; k++) access_line(1'b1, counter_line(PageCounterContain, 16 + k), k % 4);
  check_log("set-up");
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;
  kept_old = 0;

  // Rounds 4 to 7 stress the memory, and their writes are full lines, so
  // that no read of the write can take the corrupted response first.
  for (int round = 0; round < 8; round++) begin
    if (round == 4) ddr.set_stress();
    line = counter_line(PageCounterContain, 16 + round);
    old_data = model.latest(line_idx_t'(line >> 6)).data;
    model.read_corrupt_budget[line_idx_t'(line >> 6)] = 1;
    model.read_corrupt_bit[line_idx_t'(line >> 6)] = 61 * round + 7;
    if (round % 4 == 3) reader = make_txn(0, 1'b0, line & ~addr_t'(255), 3, 6, BurstIncr);
    else reader = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
    port.push(reader);
    while (reader.accept_time < 0) @(posedge ctl.clk);
    cycles(2);
    if (round == 1) begin
      writer = lane_write(1, line + 12'h010, 1, 4, BurstIncr);
    end else if (round == 2) begin
      writer = make_txn(1, 1'b1, line, 0, 6, BurstIncr);
      writer.wstrb[0] = 64'h00ff_ff00_0000_ffff;
    end else begin
      writer = full_write(1, line, 1);
    end
    port.push(writer);
    while (writer.accept_time < 0) @(posedge ctl.clk);
    new_data = model.latest(line_idx_t'(line >> 6)).data;
    while (reader.done_time < 0 || writer.done_time < 0) @(posedge ctl.clk);

    if (writer.accept_time >= reader.done_time) begin
      report.fail($sformatf("retry with a write, round %0d: the write was accepted at %0d, after the read completed at %0d",
                            round, writer.accept_time, reader.done_time));
    end
    if (model.read_corrupts_left(line_idx_t'(line >> 6)) != 0) begin
      report.fail($sformatf("retry with a write, round %0d: the corrupted response of %0h was never sent",
                            round, line));
    end
    beat = int'((line - reader.addr) >> 6);
    seen = reader.rdata[beat];
    if (reader.rresp[beat] != RespOkay || reader.ruser[beat] ||
        (seen != old_data && seen != new_data)) begin
      report.fail($sformatf("retry with a write, round %0d: read of %0h returned resp %0d poison %0d data %0h, expected %0h or %0h",
                            round, line, reader.rresp[beat], reader.ruser[beat], seen, old_data,
                            new_data));
    end
    if (seen == old_data) kept_old++;
    if (writer.bresp != RespOkay) begin
      report.fail($sformatf("retry with a write, round %0d: write got bresp %0d", round,
                            writer.bresp));
    end

    // the write is kept
    later = make_txn(2, 1'b0, line, 0, 6, BurstIncr);
    send_and_wait(later);
    expect_line(later, new_data, $sformatf("read after the retried read, round %0d", round));
  end
  ddr.set_ideal();
  wait_idle();
  $display("retry with a write: %0d of 8 retried reads returned the data from before the write",
           kept_old);
  expect_retry_count("retries with a waiting write");
  expect_contained(64'h0, "retries with a waiting write");
  check_log("retries with a waiting write");
  check_image("retries with a waiting write");
  monitor_summary("retries with a waiting write");
endtask

// Metadata reads in flight by m_axi ID, with counts of every metadata
// fetch by address and of counter-block write-backs that left while the
// first MAC line of their page was being fetched.
addr_t fill_addr[int];
int meta_fetches[addr_t];
int block_writebacks;
int block_during_fill;
bit fill_watch;

task fill_monitor();
  addr_t page;
  addr_t mac_line;
  forever begin
    @(posedge ctl.clk);
    if (!fill_watch || !ctl.rst_n) continue;
    if (m_vif.rvalid && m_vif.rready && m_vif.rlast) fill_addr.delete(int'(m_vif.rid));
    if (m_vif.arvalid && m_vif.arready && ((m_vif.arid >> sid_width) & 3) == 2) begin
      fill_addr[int'(m_vif.arid)] = m_vif.araddr;
      if (meta_fetches.exists(m_vif.araddr)) meta_fetches[m_vif.araddr]++;
      else meta_fetches[m_vif.araddr] = 1;
    end
    if (m_vif.awvalid && m_vif.awready && ((m_vif.awid >> sid_width) & 3) == 2 &&
        model.meta_level(m_vif.awaddr) == 0) begin
      block_writebacks++;
      page = prot_base + (((m_vif.awaddr - model.counter_block_addr(prot_base)) >> 6) << 12);
      mac_line = model.mac_line_addr(page);
      foreach (fill_addr[id]) begin
        if (fill_addr[id] == mac_line) begin
          block_during_fill++;
          break;
        end
      end
    end
  end
endtask

function int fetches_of(addr_t addr);
  return meta_fetches.exists(addr) ? meta_fetches[addr] : 0;
endfunction

task start_fill_watch();
  fill_addr.delete();
  meta_fetches.delete();
  block_writebacks = 0;
  block_during_fill = 0;
  fill_watch = 1'b1;
  fork
    fill_monitor();
  join_none
endtask

// Reads of a page's first eight lines keep fetching its first MAC line,
// which holds the counter block's MAC, while writes to its other lines
// dirty the block and the working set evicts it.
task block_fill_traffic(int initiator, int count, addr_t pages[$]);
  addr_t page;
  for (int n = 0; n < count; n++) begin
    page = pages[$urandom_range(pages.size() - 1, 0)];
    if (chance(30)) begin
      send(make_txn(initiator, 1'b0, page + addr_t'($urandom_range(7, 0)) * 64, 0, 6,
                    BurstIncr));
    end else if (chance(85)) begin
      send(full_write(initiator, page + addr_t'($urandom_range(63, 8)) * 64, 1));
    end else begin
      send(full_write(initiator, page + addr_t'($urandom_range(7, 0)) * 64, 1));
    end
  end
  active_generators--;
endtask

// Memory sits on the fills of every first MAC line for a while, then lets
// them go, so that evictions meet fills in flight far more often.
bit holding;

task hold_first_mac_lines(addr_t pages[$]);
  while (holding) begin
    foreach (pages[n]) ddr.held_lines[line_idx_t'(model.mac_line_addr(pages[n]) >> 6)] = 1'b1;
    cycles(300);
    ddr.release_held(ctl.cycle);
    cycles(200);
  end
endtask

// review row 16: counter blocks written back while the first MAC line of
// their page is being filled, then every block verified again from memory
task test_block_mac_fill();
  addr_t pages[$];
  require_tree();
  bring_up();
  prepare_thrash();
  for (int page = 0; page < ThrashPages; page++) pages.push_back(page_addr(ThrashFirst + page));
  thrash(1);
  ddr.set_stress();
  port.set_stress();
  start_fill_watch();
  max_outstanding = 48;
  holding = 1'b1;
  fork
    hold_first_mac_lines(pages);
  join_none
  active_generators = 4;
  for (int i = 0; i < 4; i++) begin
    fork
      automatic int index = i;
      block_fill_traffic(index, 300, pages);
    join_none
  end
  while (active_generators > 0) @(posedge ctl.clk);
  holding = 1'b0;
  ddr.release_held(ctl.cycle);
  wait_idle();
  fill_watch = 1'b0;
  $display("measure: block write-back during a MAC-line fill, %0d of %0d counter-block write-backs left while their page's first MAC line was being fetched",
           block_during_fill, block_writebacks);
  if (block_during_fill == 0) begin
    report.fail("block write-back during a MAC-line fill: the traffic never produced the case");
  end
  check_log("block write-back during a MAC-line fill");

  // every block leaves the cache and is checked against its MAC in memory
  thrash(2);
  foreach (pages[n]) send(make_txn(n % 4, 1'b0, pages[n], 63, 6, BurstIncr));
  wait_idle();
  check_log("blocks verified again");
  check_image("block write-back during a MAC-line fill");
  monitor_summary("block write-back during a MAC-line fill");
endtask

// a counter block dirtied, then evicted with both its write-backs failing
task fail_writeback(int page, addr_t block, string what);
  line_idx_t index;
  index = line_idx_t'(block >> 6);
  model.write_error_budget[index] = 2;
  access_line(1'b1, counter_line(page, 5));
  thrash(1);
  if (model.write_error_budget[index] != 0) thrash(1);
  if (model.write_error_budget[index] != 0) begin
    report.fail($sformatf("%s: counter block %0h written back %0d times, expected twice", what,
                          block, 2 - model.write_error_budget[index]));
  end
  model.write_error_budget.delete(index);
  model.expect_log(ErrMetaWrite, 1'b1, 1'b0, 0, block);
endtask

// review row 17: five counter blocks fail their write-back twice against a
// buffer of four, so the fifth is dropped
task test_writeback_buffer_full();
  addr_t blocks[$];
  addr_t dropped;
  require_tree();
  bring_up();
  prepare_thrash();
  check_log("set-up");
  for (int k = 0; k < 6; k++) begin
    blocks.push_back(model.counter_block_addr(page_addr(PageCounter + 1 + k)));
    model.watched[line_idx_t'(blocks[k] >> 6)] = 1'b1;
  end
  for (int k = 0; k < 5; k++) begin
    fail_writeback(PageCounter + 1 + k, blocks[k], $sformatf("failed write-back %0d", k + 1));
  end
  check_log("five failed write-backs");

  // the first four stay on chip and serve their pages
  for (int k = 0; k < 4; k++) begin
    access_line(1'b0, counter_line(PageCounter + 1 + k, 5), k);
    access_line(1'b0, counter_line(PageCounter + 1 + k, 20), k);
  end
  thrash(1);
  for (int k = 0; k < 4; k++) access_line(1'b0, counter_line(PageCounter + 1 + k, 5), k);
  check_log("blocks in the failed-write-back buffer");

  // the fifth was dropped, and its stale copy fails every check
  dropped = page_addr(PageCounter + 5);
  model.meta_fail[dropped >> 12] = ErrTree;
  access_line(1'b0, counter_line(PageCounter + 5, 5));
  access_line(1'b0, counter_line(PageCounter + 5, 40), 1);
  check_log("dropped counter block");
  send_and_wait(make_txn(2, 1'b0, counter_line(PageCounter + 5, 8), 3, 6, BurstIncr));
  check_log_any("burst on the dropped counter block");
  expect_contained(64'h0, "dropped counter block under continue");

  // initialization recovers the page
  page_init(dropped, 1'b0);
  access_line(1'b0, counter_line(PageCounter + 5, 5));
  access_line(1'b1, counter_line(PageCounter + 5, 5));
  access_line(1'b0, counter_line(PageCounter + 5, 5));
  check_log("after initialization");

  // a buffered block that changes goes back to the cache, so a sixth
  // failure finds room
  access_line(1'b1, counter_line(PageCounter + 1, 7));
  fail_writeback(PageCounter + 6, blocks[5], "failed write-back 6");
  check_log("sixth failed write-back");
  thrash(1);
  for (int k = 0; k < 6; k++) begin
    send(make_txn(k % 4, 1'b0, page_addr(PageCounter + 1 + k), 15, 6, BurstIncr));
  end
  wait_idle();
  check_log("after the sixth");
  check_image("failed-write-back buffer full");
  monitor_summary("failed-write-back buffer full");
endtask

// corrupts the next response of a MAC line in one line's slot
function void corrupt_mac_fill(addr_t line);
  line_idx_t index;
  index = line_idx_t'(model.mac_line_addr(line) >> 6);
  model.read_corrupt_budget[index] = 1;
  model.read_corrupt_bit[index] = MacWidth * model.mac_slot(line) + 5;
endfunction

function void expect_fill_taken(addr_t line, string what);
  if (model.read_corrupts_left(line_idx_t'(model.mac_line_addr(line) >> 6)) != 0) begin
    report.fail($sformatf("%s: the MAC line of %0h was never fetched", what, line));
  end
endfunction

// review row 18: a MAC line corrupted on its way into the cache, under a
// key whose policy contains. The model leaves MAC-line faults to the test
// in this build, so the test counts the retries itself.
task test_mac_fill_corrupt();
  addr_t group;
  addr_t mac_line;
  int fetched;
  require_tree();
  bring_up();
  prepare_thrash();
  group = counter_line(PageCounterContain, 8);
  mac_line = model.mac_line_addr(group);
  for (int k = 0; k < 8; k++) access_line(1'b1, group + addr_t'(k) * 64, k % 4);
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;
  start_fill_watch();
  check_log("set-up");

  // the bad MAC is the read line's own
  thrash(1);
  corrupt_mac_fill(group + 12'h040);
  fetched = fetches_of(mac_line);
  access_line(1'b0, group + 12'h040);
  model.retry_count++;
  expect_fill_taken(group + 12'h040, "own MAC corrupted");
  if (fetches_of(mac_line) - fetched < 2) begin
    report.fail($sformatf("own MAC corrupted: MAC line %0h fetched %0d times for the read, expected a fill and a retry",
                          mac_line, fetches_of(mac_line) - fetched));
  end
  expect_retry_count("own MAC corrupted");
  check_log("own MAC corrupted");

  // The bad MAC is a sibling's. Its read is retried later, and a MAC
  // written after the fill survives the refetch.
  thrash(1);
  corrupt_mac_fill(group + 12'h080);
  access_line(1'b0, group + 12'h040);
  expect_fill_taken(group + 12'h080, "sibling MAC corrupted");
  access_line(1'b1, group + 12'h0c0, 1);
  fetched = fetches_of(mac_line);
  access_line(1'b0, group + 12'h080, 2);
  model.retry_count++;
  if (fetches_of(mac_line) == fetched) begin
    report.fail("sibling MAC corrupted: the retry did not fetch the MAC line again");
  end
  access_line(1'b0, group + 12'h0c0, 3);
  send_and_wait(make_txn(0, 1'b0, group, 7, 6, BurstIncr));
  expect_retry_count("sibling MAC corrupted");
  expect_contained(64'h0, "MAC line corrupted on its fill");
  check_log("sibling MAC corrupted");

  // the MAC written after the fill also reaches memory
  thrash(1);
  send_and_wait(make_txn(1, 1'b0, group, 7, 6, BurstIncr));
  fill_watch = 1'b0;
  expect_retry_count("after eviction");
  check_log("after eviction");
  check_image("MAC line corrupted on its fill");
  monitor_summary("MAC line corrupted on its fill");
endtask

// one-line reads of a line from one initiator, up to eight in flight,
// until polling stops
bit polling;
ang_axi_txn polls[$];

task poll_line(int initiator, addr_t line);
  ang_axi_txn mine[$];
  ang_axi_txn txn;
  while (polling) begin
    share_prune(mine);
    if (mine.size() < 8) begin
      txn = make_txn(initiator, 1'b0, line, 0, 6, BurstIncr);
      port.push(txn);
      mine.push_back(txn);
      polls.push_back(txn);
    end
    @(posedge ctl.clk);
  end
  active_generators--;
endtask

task start_polling(addr_t line);
  polls.delete();
  polling = 1'b1;
  active_generators = 4;
  for (int i = 0; i < 4; i++) begin
    fork
      automatic int index = i;
      poll_line(index, line);
    join_none
  end
endtask

task stop_polling();
  polling = 1'b0;
  while (active_generators > 0) @(posedge ctl.clk);
  wait_idle();
endtask

// Polls accepted after a write completed return its data. Those accepted
// while it was in flight may return either value.
function int check_polls(longint written_at, line_t data, string what);
  int count;
  count = 0;
  foreach (polls[n]) begin
    if (polls[n].accept_time <= written_at) continue;
    count++;
    if (polls[n].rresp[0] != RespOkay || polls[n].rdata[0] != data) begin
      report.fail($sformatf("%s: poll accepted at %0d, after the write's B at %0d, returned resp %0d data %0h, expected %0h",
                            what, polls[n].accept_time, written_at, polls[n].rresp[0],
                            polls[n].rdata[0], data));
      break;
    end
  end
  return count;
endfunction

// Review row 20: four initiators poll one counter-mode line, so that a
// read of it is in flight at every cycle, and writes to the line must still
// get through. A write that waits for reads of its line goes ahead of every
// read that reaches the lock after it, so only the reads already in flight
// hold it back. The test keeps at most 32 in flight. Even served one at a
// time, each a 60-cycle memory round trip plus at most 20 cycles of check,
// they take 2,560 cycles, and the write's own round trip comes on top, so
// the write gets 3,000 cycles from its acceptance to its B. A sweep of the
// page gets two round trips for each of its 64 lines on top of that wait,
// 13,000 cycles from the overflowing write's B.
localparam int PollBound = 3000;
localparam int PollSweepBound = 13000;

task test_polled_line();
  addr_t page;
  addr_t line;
  addr_t other;
  addr_t pages[$];
  ang_axi_txn writer;
  ang_axi_txn overflow;
  line_t data;
  longint start;
  longint span;
  longint worst;
  int least;
  int after;
  require_tree();
  bring_up();
  page = page_addr(PageCounter + 1);
  line = page + 12'h300;
  other = page + 12'h5c0;
  access_line(1'b1, line);
  access_line(1'b0, line);
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = 128;
  worst = 0;

  for (int round = 0; round < 6; round++) begin
    start_polling(line);
    cycles(50);
    least = 1 << 20;
    repeat (250) begin
      if (port.reads_outstanding < least) least = port.reads_outstanding;
      @(posedge ctl.clk);
    end
    if (round % 3 == 1) begin
      writer = make_txn(4, 1'b1, line, 0, 6, BurstIncr);
      writer.wstrb[0] = 64'h0000_ffff_ffff_0000;
    end else begin
      writer = full_write(4, line, 1);
    end
    port.push(writer);
    while (writer.accept_time < 0) begin
      if (port.reads_outstanding < least) least = port.reads_outstanding;
      @(posedge ctl.clk);
    end
    data = model.latest(line_idx_t'(line >> 6)).data;
    while (writer.done_time < 0 && ctl.cycle - writer.accept_time <= 20 * PollBound) begin
      if (port.reads_outstanding < least) least = port.reads_outstanding;
      @(posedge ctl.clk);
    end
    cycles(200);
    stop_polling();

    if (least == 0) begin
      report.fail($sformatf("polled line, round %0d: no read of the line was in flight at some cycle, so the lock was free",
                            round));
    end
    if (writer.done_time < 0) begin
      report.fail($sformatf("polled line, round %0d: write accepted at %0d had no B after %0d cycles",
                            round, writer.accept_time, 20 * PollBound));
      break;
    end
    span = writer.done_time - writer.accept_time;
    if (span > worst) worst = span;
    if (span > PollBound) begin
      report.fail($sformatf("polled line, round %0d: write took %0d cycles from acceptance to B, bound %0d",
                            round, span, PollBound));
    end
    after = check_polls(writer.done_time, data, $sformatf("polled line, round %0d", round));
    $display("polled line: round %0d, write accepted at %0d with at least %0d reads in flight, B after %0d cycles, %0d polls accepted after the B",
             round, writer.accept_time, least, span, after);
    if (after == 0) report.fail($sformatf("polled line, round %0d: no poll followed the write", round));
  end
  $display("measure: polled line, slowest write %0d cycles from acceptance to B (bound %0d)",
           worst, PollBound);
  check_log("polled line");

  // a sweep of the page, whose line for the polled address waits for the
  // polls the same way
  raise_minors('{other});
  pages = '{page};
  start_watch(pages);
  data = model.latest(line_idx_t'(line >> 6)).data;
  start_polling(line);
  cycles(200);
  overflow = full_write(4, other, 1);
  port.push(overflow);
  while (overflow.done_time < 0) @(posedge ctl.clk);
  start = ctl.cycle;
  while (moved_lines(page) < 64 && ctl.cycle - start <= 5 * PollSweepBound) @(posedge ctl.clk);
  span = ctl.cycle - start;
  cycles(200);
  stop_polling();
  watching = 1'b0;
  $display("measure: polled line, sweep of its page %0d cycles from the overflowing write's B until all 64 lines were under the new major (bound %0d), line under the new major at %0d",
           span, PollSweepBound, moved_at.exists(line_idx_t'(line >> 6)) ? moved_at[line_idx_t'(line >> 6)] : -1);
  if (moved_lines(page) < 64 || span > PollSweepBound) begin
    report.fail($sformatf("polled line: sweep of the page moved %0d lines in %0d cycles, bound %0d",
                          moved_lines(page), span, PollSweepBound));
  end
  void'(check_polls(overflow.done_time, data, "polled line under sweep"));
  send_and_wait(make_txn(0, 1'b0, page, 63, 6, BurstIncr));
  check_log("polled line under sweep");
  check_image("polled line");
  monitor_summary("polled line");
endtask

// Review row 31: counter-mode reads, and a sweep, beside an XTS write stream
// that keeps the data lanes busy in every cycle. The waits come from the
// tracker's launch rules: a keystream launches within 9k cycles while k are
// due, a finished line completes within CompletionWaitMax, and the pad
// channel serves the trackers round robin, so a pad waits at most one turn
// of every other tracker that asks, twice over when the tree shares the pad
// lane. A read waits for the later of its keystream and its pad on top of
// the first-beat figure and the memory latency. A read of a page under sweep
// may also wait for the sweep line that holds its line: a read and check, a
// write issued within one share window of AW slots after its keystream, and
// a memory round trip. Served one line at a time, the sweep takes 64 such
// lines.
localparam int CounterFirstBeat = 8;
localparam int KeystreamWaitMax = 8;
localparam int CompletionWaitMax = 16;
localparam int WriteTrackers = 32;
localparam int SweepTags = 16;
localparam int ShareWindow = 16;
localparam int Aes128LaneCycles = 11;

function longint launch_wait(int keystreams, int pad_turns);
  longint keystream;
  keystream = longint'(KeystreamWaitMax + 1) * keystreams;
  return keystream > pad_turns ? keystream : longint'(pad_turns);
endfunction

bit streaming;

// full-page XTS writes, four bursts in flight so W never idles
task xts_write_stream(int initiator);
  ang_axi_txn mine[$];
  ang_axi_txn txn;
  int page;
  page = 0;
  while (streaming) begin
    share_prune(mine);
    if (mine.size() < 4) begin
      txn = full_write(initiator, page_addr(PageXts128 + page % 4), 64);
      port.push(txn);
      mine.push_back(txn);
      page++;
    end
    @(posedge ctl.clk);
  end
  active_generators--;
endtask

task start_stream();
  streaming = 1'b1;
  active_generators = 1;
  fork
    xts_write_stream(0);
  join_none
  cycles(300);
  port.clear_measurements();
endtask

task stop_stream(string what);
  real rate;
  rate = real'(port.w_beats) / real'(port.last_w - port.first_w + 1);
  $display("measure: %s, XTS write stream %0.3f W beats per cycle over %0d beats", what, rate,
           port.w_beats);
  streaming = 1'b0;
  while (active_generators > 0) @(posedge ctl.clk);
  wait_idle();
endtask

// One line of the page, read alone. The latency runs from the AR handshake
// to the R beat, and is -1 when the read is not accepted within the bound or
// not answered within the limit.
task timed_read(addr_t page, longint bound, longint limit, output longint latency);
  ang_axi_txn txn;
  longint pushed;
  txn = make_txn(1, 1'b0, page + addr_t'($urandom_range(63, 0)) * 64, 0, 6, BurstIncr);
  pushed = ctl.cycle;
  port.push(txn);
  latency = -1;
  while (txn.accept_time < 0 && ctl.cycle - pushed <= bound) @(posedge ctl.clk);
  if (txn.accept_time < 0) begin
    report.fail($sformatf("keystream bound: read of %0h pushed at %0d not accepted within %0d cycles",
                          txn.addr, pushed, bound));
    return;
  end
  while (txn.done_time < 0 && ctl.cycle - txn.accept_time <= limit) @(posedge ctl.clk);
  if (txn.done_time >= 0) latency = txn.done_time - txn.accept_time;
  else report.fail($sformatf("keystream bound: read of %0h accepted at %0d has no R beat after %0d cycles",
                             txn.addr, txn.accept_time, limit));
endtask

task test_keystream_bound();
  addr_t read_page;
  addr_t sweep_page;
  addr_t hot;
  addr_t pages[$];
  ang_axi_txn overflow;
  longint read_bound;
  longint sweep_wait;
  longint sweep_own;
  longint sweep_line;
  longint sweep_read_bound;
  longint sweep_bound;
  longint latency;
  longint worst;
  longint start;
  int reads;
  require_tree();
  bring_up();
  read_page = page_addr(PageCounter + 1);
  sweep_page = page_addr(PageCounter + 3);
  hot = sweep_page + 12'h140;

  // data on both pages, the overflow line at minor 127, metadata cached
  send_and_wait(full_write(0, sweep_page, 64));
  raise_minors('{hot});
  send_and_wait(make_txn(1, 1'b0, read_page, 63, 6, BurstIncr));
  send_and_wait(make_txn(1, 1'b0, sweep_page, 63, 6, BurstIncr));
  wait_idle();
  check_log("keystream bound set-up");

  ddr.set_ideal();
  port.set_ideal();
  read_bound = ddr.latency + CounterFirstBeat + launch_wait(1, WriteTrackers) +
               CompletionWaitMax;
  sweep_wait = launch_wait(SweepTags + 1, 2 * (WriteTrackers + SweepTags));
  sweep_own = ddr.latency + CounterFirstBeat + sweep_wait + CompletionWaitMax;
  sweep_line = sweep_own + ShareWindow + sweep_wait + Aes128LaneCycles + CompletionWaitMax +
               ddr.latency;
  sweep_read_bound = sweep_line + sweep_own;
  sweep_bound = 64 * sweep_line;

  // counter-mode reads beside the stream
  start_stream();
  worst = 0;
  reads = 0;
  for (int n = 0; n < 16; n++) begin
    cycles($urandom_range(200, 100));
    timed_read(read_page, read_bound, 20 * read_bound, latency);
    if (latency < 0) break;
    reads++;
    if (latency > worst) worst = latency;
    if (latency > read_bound) begin
      report.fail($sformatf("keystream bound: counter-mode read took %0d cycles beside the stream, bound %0d",
                            latency, read_bound));
    end
  end
  if (port.w_beats < 0.95 * real'(port.last_w - port.first_w + 1)) begin
    report.fail("keystream bound: the XTS write stream fell below 0.95 W beats per cycle, so the lanes were not kept busy");
  end
  $display("measure: keystream bound, %0d counter-mode reads beside the XTS write stream, slowest %0d cycles from AR to R (bound %0d)",
           reads, worst, read_bound);
  stop_stream("keystream bound, reads");
  check_log("keystream bound, reads");

  // the same beside a sweep of another page, started by an overflow
  pages = '{sweep_page};
  start_watch(pages);
  start_stream();
  overflow = full_write(2, hot, 1);
  port.push(overflow);
  while (overflow.accept_time < 0) @(posedge ctl.clk);
  start = overflow.accept_time;
  worst = 0;
  reads = 0;
  while (moved_lines(sweep_page) < 64 && ctl.cycle - start <= sweep_bound) begin
    cycles($urandom_range(120, 60));
    timed_read(sweep_page, read_bound, 20 * sweep_read_bound, latency);
    if (latency < 0) break;
    reads++;
    if (latency > worst) worst = latency;
    if (latency > sweep_read_bound) begin
      report.fail($sformatf("keystream bound: read of the page under sweep took %0d cycles beside the stream, bound %0d",
                            latency, sweep_read_bound));
    end
  end
  while (moved_lines(sweep_page) < 64 && ctl.cycle - start <= sweep_bound) @(posedge ctl.clk);
  $display("measure: keystream bound, %0d reads of the page under sweep, slowest %0d cycles from AR to R (bound %0d); sweep from the overflow's AW at %0d to its last line at %0d, %0d lines moved (bound %0d cycles)",
           reads, worst, sweep_read_bound, start, last_moved(sweep_page),
           moved_lines(sweep_page), sweep_bound);
  if (moved_lines(sweep_page) < 64) begin
    report.fail($sformatf("keystream bound: sweep moved %0d lines in %0d cycles beside the stream, bound %0d",
                          moved_lines(sweep_page), ctl.cycle - start, sweep_bound));
  end
  stop_stream("keystream bound, sweep");
  watching = 1'b0;
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweep");

  send_and_wait(make_txn(3, 1'b0, read_page, 63, 6, BurstIncr));
  send_and_wait(make_txn(3, 1'b0, sweep_page, 63, 6, BurstIncr));
  check_log("keystream bound, sweep");
  check_image("keystream bound");
  monitor_summary("keystream bound");
endtask

task run_tree_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "counter_smoke": test_counter_smoke();
    "counter_random": test_counter_random();
    "large_range": test_large_range();
    "mcache_thrash": test_mcache_thrash();
    "counter_tamper": test_counter_tamper();
    "counter_splice": test_counter_splice();
    "counter_replay_data": test_counter_replay_data();
    "counter_replay_block": test_counter_replay_block();
    "counter_replay_subtree": test_counter_replay_subtree();
    "sibling_miss": test_sibling_miss();
    "dirty_evict": test_dirty_evict();
    "writeback_error": test_writeback_error();
    "meta_read_error": test_meta_read_error();
    "write_verify_fail": test_write_verify_fail();
    "key_retire_counter": test_key_retire_counter();
    "page_init_counter": test_page_init_counter();
    "mdcap_share": test_mdcap_share();
    "counter_perf": test_counter_perf();
    "counter_reset": test_counter_reset();
    "minor_overflow": test_minor_overflow();
    "counter_retry_write": test_counter_retry_write();
    "block_mac_fill": test_block_mac_fill();
    "writeback_buffer_full": test_writeback_buffer_full();
    "mac_fill_corrupt": test_mac_fill_corrupt();
    "polled_line": test_polled_line();
    "keystream_bound": test_keystream_bound();
    default: found = 1'b0;
  endcase
endtask
