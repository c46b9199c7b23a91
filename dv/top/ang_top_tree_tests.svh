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
  bit [63:0] unused;
  require_tree();
  bring_up();
  ddr.set_stress();
  port.set_stress();
  pages = '{page_addr(PageCounterRetire), page_addr(PageCounterRetire + 1),
            page_addr(PageCounter)};
  active_generators = 3;
  fork
    generate_traffic(0, 60, pages, 0, 0);
    generate_traffic(1, 60, pages, 100, 0);
    generate_traffic(2, 60, pages, 50, 0);
  join_none
  cycles(400);
  start_retire(KeyCounterRetire);
  command(CmdKeyRetire, '0, '0, '0, KeyCounterRetire, 1'b0, CodeOk, unused);
  model.retire_key(KeyCounterRetire);
  model.retiring[KeyCounterRetire] = 1'b0;
  while (active_generators > 0) @(posedge ctl.clk);
  wait_idle();
  apb.expect_read(RegRetiredLo + 4, 32'h1 << (KeyCounterRetire - 32), 32'hffff_ffff,
                  "RETIRED_HI after retirement");
  drain_log_type(ErrKeyInvalid, KeyCounterRetire);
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

// Metadata share at m_axi AR. Bypass reads come from their own initiators
// and IDs, and a bypass read counts as waiting at the memory port once it
// was accepted at s_axi at least four cycles ago and has not reached m_axi.
// Over every 16 consecutive AR requests, metadata requests issued while a
// bypass read waited must not exceed SHARE. The memory holds AR low now
// and then, so that both classes queue inside the engine.
task test_mdcap_share();
  int counted[$];
  int in_window;
  int worst;
  int waited_meta;
  int meta_total;
  int user_total;
  int share;
  bit is_meta;
  bit waiting;
  addr_t pages[$];
  bit done;
  require_tree();
  bring_up();
  prepare_thrash();
  share = 4;
  apb.write(RegMdcap, share);
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = 96;
  for (int page = 0; page < ThrashPages; page += 3) begin
    pages.push_back(page_addr(ThrashFirst + page));
  end
  worst = 0;
  waited_meta = 0;
  meta_total = 0;
  user_total = 0;
  done = 1'b0;
  fork
    begin
      for (int n = 0; n < 800; n++) begin
        if (n % 2 == 0) begin
          send(make_txn(2 + n % 4 / 2, 1'b0,
                        pages[(n * 7) % pages.size()] + addr_t'(n % 16) * 256, 3, 6,
                        BurstIncr));
        end else begin
          send(make_txn(n % 4 / 2, 1'b0, BypassBase + addr_t'(n % 64) * 256, 3, 6,
                        BurstIncr));
        end
      end
      wait_idle();
      done = 1'b1;
    end
    begin
      cycles(300);
      while (!done) begin
        ddr.ar_ready_percent = 0;
        cycles(120);
        ddr.ar_ready_percent = 100;
        cycles(200);
      end
    end
    begin
      while (!done) begin
        @(posedge ctl.clk);
        if (m_vif.arvalid && m_vif.arready) begin
          is_meta = ((m_vif.arid >> sid_width) & 3) == 2;
          waiting = ddr.expect_ar.size() > 0 && ctl.cycle - ddr.expect_ar[0].accept_time >= 4;
          if (is_meta) meta_total++;
          else user_total++;
          if (is_meta && waiting) waited_meta++;
          counted.push_back(int'(is_meta && waiting));
          if (counted.size() > 16) void'(counted.pop_front());
          in_window = 0;
          foreach (counted[k]) in_window += counted[k];
          if (in_window > worst) worst = in_window;
        end
      end
    end
  join
  ddr.ar_ready_percent = 100;
  $display("measure: metadata share at m_axi AR, %0d of %0d requests, %0d issued while a bypass read waited, at most %0d of those in any 16 (MDCAP.SHARE %0d)",
           meta_total, meta_total + user_total, waited_meta, worst, share);
  if (meta_total == 0 || user_total == 0) begin
    report.fail($sformatf("metadata share: a class starved (%0d metadata, %0d user requests)",
                          meta_total, user_total));
  end
  if (waited_meta == 0) report.fail("metadata share: no metadata request met a waiting bypass read");
  if (worst > share) begin
    report.fail($sformatf("metadata share: %0d metadata requests issued while a bypass read waited in 16, SHARE %0d",
                          worst, share));
  end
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
    default: found = 1'b0;
  endcase
endtask
