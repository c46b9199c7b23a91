function void expect_bresp(ang_axi_txn txn, bit [1:0] expected, string what);
  if (txn.bresp != expected) begin
    report.fail($sformatf("%s: write of %0h answered %0d, expected %0d", what, txn.addr,
                          txn.bresp, expected));
  end
endfunction

// Memory answers the data write of a write-once line with SLVERR and its
// MAC-line write with OKAY. The line does not count as written, so the next
// full-line write is taken.
task test_write_once_failed_data();
  addr_t page;
  addr_t line;
  ang_axi_txn first;
  ang_axi_txn second;
  ang_axi_txn third;
  ang_axi_txn reader;
  int data_writes;
  int meta_writes;
  bring_up();
  check_log("bring-up");
  page = page_addr(PageWriteOnce);
  page_init(page, 1'b0);
  line = page + 12'h0c0;

  data_writes = ddr.aw_count[1];
  meta_writes = ddr.aw_count[2];
  model.write_error[line_idx_t'(line >> 6)] = 1'b1;
  first = full_write(0, line, 1);
  send_and_wait(first);
  wait_idle();
  model.write_error.delete();
  expect_bresp(first, RespSlvErr, "first write");
  if (ddr.aw_count[1] == data_writes || ddr.aw_count[2] == meta_writes) begin
    report.fail($sformatf("first write: %0d data and %0d MAC-line writes at m_axi, expected both",
                          ddr.aw_count[1] - data_writes, ddr.aw_count[2] - meta_writes));
  end
  check_log("failed data write");

  second = full_write(1, line, 1);
  send_and_wait(second);
  expect_bresp(second, RespOkay, "second write");
  reader = make_txn(2, 1'b0, line, 0, 6, BurstIncr);
  send_and_wait(reader);
  expect_line(reader, second.wdata[0], "after the second write");
  check_log("second write");

  // the line now counts as written
  third = full_write(3, line, 1);
  send_and_wait(third);
  expect_bresp(third, RespSlvErr, "third write");
  check_log("third write");
  check_image("write-once failed data write");
endtask

// Writes whose merged strobes are empty on written and unwritten
// write-once lines, next to a partial write that the written line refuses.
task test_write_once_no_strobe();
  addr_t page;
  addr_t written;
  addr_t fresh;
  ang_axi_txn full;
  ang_axi_txn txn;
  ang_axi_txn reader;
  bring_up();
  check_log("bring-up");
  page = page_addr(PageWriteOnce);
  page_init(page, 1'b0);
  written = page + 12'h080;
  fresh = page + 12'h140;

  full = full_write(0, written, 1);
  send_and_wait(full);
  expect_bresp(full, RespOkay, "full-line write");
  check_log("full-line write");

  // one beat with WSTRB 0
  txn = make_txn(1, 1'b1, written, 0, 6, BurstIncr);
  txn.wstrb[0] = '0;
  send_and_wait(txn);
  expect_bresp(txn, RespOkay, "empty beat on a written line");
  check_log("empty beat on a written line");

  // narrow beats whose strobes lie outside their active lanes
  txn = make_txn(2, 1'b1, written + 12'h010, 0, 2, BurstIncr);
  txn.wstrb[0] = ~beat_lanes(written + 12'h010, 2);
  send_and_wait(txn);
  expect_bresp(txn, RespOkay, "narrow beat outside its lanes");
  txn = make_txn(3, 1'b1, written + 12'h020, 3, 3, BurstIncr);
  foreach (txn.wstrb[beat]) begin
    txn.wstrb[beat] = ~beat_lanes(beat_address(txn.addr, 3, 3, BurstIncr, beat), 3);
  end
  send_and_wait(txn);
  expect_bresp(txn, RespOkay, "narrow burst outside its lanes");
  check_log("narrow writes outside their lanes");

  // a strobe on an active lane is a second write
  txn = make_txn(1, 1'b1, written + 12'h010, 0, 2, BurstIncr);
  txn.wstrb[0] = beat_lanes(written + 12'h010, 2) & 64'h0001_0000;
  send_and_wait(txn);
  expect_bresp(txn, RespSlvErr, "second write with one strobe");
  check_log("second write with one strobe");
  reader = make_txn(0, 1'b0, written, 0, 6, BurstIncr);
  send_and_wait(reader);
  expect_line(reader, full.wdata[0], "written line");

  // an empty write is not the line's one write
  txn = make_txn(2, 1'b1, fresh, 0, 6, BurstIncr);
  txn.wstrb[0] = '0;
  send_and_wait(txn);
  expect_bresp(txn, RespOkay, "empty beat on an unwritten line");
  full = full_write(3, fresh, 1);
  send_and_wait(full);
  expect_bresp(full, RespOkay, "full-line write after an empty one");
  reader = make_txn(0, 1'b0, fresh, 0, 6, BurstIncr);
  send_and_wait(reader);
  expect_line(reader, full.wdata[0], "line written after an empty write");
  check_log("unwritten line");
  check_image("write-once empty writes");
endtask

// 32 MiB range whose second page-table page is never initialized. A
// PAGE_INIT_NEXT of a page with its entry there fails its walk once.
task test_page_init_walk_fail();
  bit [BlockWidth-1:0] ki;
  bit [31:0] overflow_before;
  bit [31:0] overflow_after;
  bit [63:0] unused;
  addr_t page;
  addr_t entry;
  prot_log2 = 25;
  meta_base = 48'h1_0200_0000;
  poll(RegStatus, 32'h1, 32'h0, 100, "STATUS.KEY_SWEEP");
  configure_range(1'b1);
  ki = random_block();
  for (int w = 0; w < 4; w++) apb.write(RegIkey + 4 * w, ki[32*w+:32]);
  apb.write(RegIkeyCtrl, 32'h8000_0000);
  poll(RegKeyStatus, 32'h100, 32'h100, 200, "KEY_STATUS.IKEY_VALID");
  model.load_integrity_key(ki);
  load_key(1, 1'b0);

  // table pages 0 and 2 only; page 2 holds the policies
  page_init(table_base, 1'b1);
  page_init(table_base + 48'h2000, 1'b0);
  set_policy(1, 1'b1, 1'b0, 1'b0, 4'b0010);
  apb.write(RegCtrl, 32'h3);
  model.enable = 1'b1;
  check_log("bring-up at 32 MiB");

  page = prot_base + 48'h100_5000;
  entry = model.page_entry_addr(page);
  if ((entry & ~addr_t'(4095)) != table_base + 48'h1000) begin
    report.fail($sformatf("page %0h has its entry at %0h, outside the second table page", page,
                          entry));
  end
  apb.read(RegErrOverflow, overflow_before);
  start_page_watch(page, entry);
  command(CmdPageInitNext, page, '0, '0, 0, 1'b0, CodeIntegrity, unused);
  wait_idle();
  cycles(200);
  $display("measure: page init walk failure, %0d reads of the entry's table line and %0d data-class writes to the page at m_axi",
           rules_entry_reads, rules_page_writes);

  model.expect_log(ErrTableWalk, 1'b1, 1'b0, 0, page);
  apb.read(RegErrOverflow, overflow_after);
  if (overflow_after[15:0] != overflow_before[15:0]) begin
    report.fail($sformatf("page init walk failure: ERR_OVERFLOW went from %0d to %0d",
                          overflow_before[15:0], overflow_after[15:0]));
  end
  check_log("page init walk failure");
endtask

// m_axi reads of one table line and data-class writes to one page
int rules_entry_reads;
int rules_page_writes;
addr_t rules_watch_page;
addr_t rules_watch_entry;
bit rules_watch_running;

task rules_page_monitor();
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.arvalid && m_vif.arready &&
        (m_vif.araddr & ~addr_t'(63)) == (rules_watch_entry & ~addr_t'(63))) begin
      rules_entry_reads++;
    end
    if (m_vif.awvalid && m_vif.awready && ((m_vif.awid >> sid_width) & 3) == 1 &&
        (m_vif.awaddr & ~addr_t'(4095)) == rules_watch_page) begin
      rules_page_writes++;
    end
  end
endtask

task start_page_watch(addr_t page, addr_t entry);
  rules_watch_page = page;
  rules_watch_entry = entry;
  rules_entry_reads = 0;
  rules_page_writes = 0;
  if (!rules_watch_running) begin
    rules_watch_running = 1'b1;
    fork
      rules_page_monitor();
    join_none
  end
endtask

// m_axi B offered while BREADY is low, and data-class reads of table lines
longint bready_low_cycles;
longint bready_first_low;
longint bvalid_cycles;
int table_line_reads;
bit b_watch_running;

task b_ready_monitor();
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.bvalid) begin
      bvalid_cycles++;
      if (!m_vif.bready) begin
        if (bready_low_cycles == 0) bready_first_low = ctl.cycle;
        bready_low_cycles++;
      end
    end
    if (m_vif.arvalid && m_vif.arready && ((m_vif.arid >> sid_width) & 3) == 1 &&
        model.region_of(m_vif.araddr) == RegionTable) begin
      table_line_reads++;
    end
  end
endtask

// XTS writes that mostly need a walk, with memory answering every B a few
// cycles after the last W. Without bypass traffic no queue of the memory
// port may hold m_axi B.
localparam int WalkPages = 70;
localparam int WalkKeys = 18;
localparam int WalkFirstKey = 20;

task test_write_walks_b_ready();
  addr_t pages[$];
  int page;
  int lines;
  int first;
  ang_axi_txn txn;
  longint start;
  prot_log2 = 28;
  meta_base = 48'h1_1000_0000;
  bring_up();
  check_log("bring-up at 256 MiB");

  // 70 pages over 68 table lines, 18 key IDs
  for (int key = WalkFirstKey; key < WalkFirstKey + WalkKeys; key++) begin
    load_key(key, 1'b0);
    set_policy(key, 1'b1, 1'b0, 1'b0, 4'b0010);
  end
  for (int k = 0; k < WalkPages; k++) begin
    page = k < 68 ? k * 64 + 48 + k % 16 : (k - 67) * 64 + 40;
    set_page_entry(page, 1, WalkFirstKey + k % WalkKeys);
    pages.push_back(page_addr(page));
  end
  check_log("page entries");

  ddr.set_ideal();
  ddr.latency = 7;
  ddr.jitter = 2;
  port.set_ideal();
  max_outstanding = 32;
  bready_low_cycles = 0;
  bvalid_cycles = 0;
  table_line_reads = 0;
  if (!b_watch_running) begin
    b_watch_running = 1'b1;
    fork
      b_ready_monitor();
    join_none
  end
  start = ctl.cycle;
  for (int n = 0; n < 250; n++) begin
    lines = $urandom_range(8, 1);
    first = $urandom_range(64 - lines, 0);
    txn = make_txn(n % 8, 1'b1, pages[$urandom_range(WalkPages - 1, 0)] + addr_t'(first) * 64,
                   lines - 1, 6, BurstIncr);
    txn.id = TbIdWidth'(n % 8);
    send(txn);
  end
  wait_idle();
  $display("measure: write walks, %0d bursts in %0d cycles, %0d data-class table-line reads, m_axi B offered %0d cycles, BREADY low in %0d of them",
           port.completed, ctl.cycle - start, table_line_reads, bvalid_cycles,
           bready_low_cycles);
  if (bready_low_cycles != 0) begin
    report.fail($sformatf("write walks: m_axi BREADY low in %0d cycles with a B offered and no bypass traffic, first at cycle %0d",
                          bready_low_cycles, bready_first_low));
  end
  if (table_line_reads < 60) begin
    report.fail($sformatf("write walks: only %0d table-line reads for 250 bursts, too few walks",
                          table_line_reads));
  end
  check_log("write walks");
  check_image("write walks");
endtask

// Metadata and sweep reads at m_axi AR. A sweep read is counted as able to
// wait at the port while its page is under sweep and fewer than TurnTags
// sweep lines are between their AR and their B, so a tag is free.
localparam int TurnTags = 12;
localparam int TurnBound = 16;
localparam int TurnPages = 20;
localparam int TurnFirst = 64;

addr_t turn_pages[$];
bit turn_read[line_idx_t];
bit turn_open[line_idx_t];
line_idx_t turn_write_line[int];
int turn_run;
int turn_longest;
longint turn_longest_at;
int turn_counted;
int turn_meta;
int turn_sweep;
bit turn_stop;
int turn_busy;
bit turn_watch_running;

function bit turn_sweep_open();
  int count;
  foreach (turn_pages[p]) begin
    count = 0;
    for (int k = 0; k < 64; k++) count += turn_read.exists(line_idx_t'((turn_pages[p] >> 6) + k));
    if (count > 0 && count < 63) return 1'b1;
  end
  return 1'b0;
endfunction

task turn_monitor();
  int tag;
  line_idx_t line;
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.arvalid && m_vif.arready) begin
      tag = int'((m_vif.arid >> sid_width) & 3);
      line = line_idx_t'(m_vif.araddr >> 6);
      if (tag == 3) begin
        turn_read[line] = 1'b1;
        turn_open[line] = 1'b1;
        turn_sweep++;
        turn_run = 0;
      end else if (tag == 2) begin
        turn_meta++;
        if (turn_sweep_open() && turn_open.size() < TurnTags) begin
          turn_counted++;
          turn_run++;
          if (turn_run > turn_longest) begin
            turn_longest = turn_run;
            turn_longest_at = ctl.cycle;
          end
        end else begin
          turn_run = 0;
        end
      end
    end
    if (m_vif.awvalid && m_vif.awready && ((m_vif.awid >> sid_width) & 3) == 3) begin
      turn_write_line[int'(m_vif.awid)] = line_idx_t'(m_vif.awaddr >> 6);
    end
    if (m_vif.bvalid && m_vif.bready && turn_write_line.exists(int'(m_vif.bid))) begin
      turn_open.delete(turn_write_line[int'(m_vif.bid)]);
      turn_write_line.delete(int'(m_vif.bid));
    end
  end
endtask

// full-line writes over the pages whose metadata share cache sets
task turn_counter_writes(int initiator);
  ang_axi_txn txns[$];
  ang_axi_txn txn;
  while (!turn_stop) begin
    for (int k = txns.size() - 1; k >= 0; k--) if (txns[k].done_time >= 0) txns.delete(k);
    if (txns.size() < 6) begin
      txn = full_write(initiator, counter_line(TurnFirst + 32 * $urandom_range(TurnPages - 1, 0),
                                               $urandom_range(63, 0)), 1);
      port.push(txn);
      txns.push_back(txn);
    end
    @(posedge ctl.clk);
  end
  while (txns.size() > 0) begin
    if (txns[0].done_time >= 0) void'(txns.pop_front());
    else @(posedge ctl.clk);
  end
  turn_busy--;
endtask

task turn_bypass_reads(int initiator);
  ang_axi_txn txns[$];
  ang_axi_txn txn;
  int n;
  n = 0;
  while (!turn_stop) begin
    for (int k = txns.size() - 1; k >= 0; k--) if (txns[k].done_time >= 0) txns.delete(k);
    if (txns.size() < 24) begin
      txn = make_txn(initiator, 1'b0, BypassBase + addr_t'(initiator) * 48'h1_0000 +
                     addr_t'(n % 256) * 64, 0, 6, BurstIncr);
      port.push(txn);
      txns.push_back(txn);
      n++;
    end
    @(posedge ctl.clk);
  end
  while (txns.size() > 0) begin
    if (txns[0].done_time >= 0) void'(txns.pop_front());
    else @(posedge ctl.clk);
  end
  turn_busy--;
endtask

// MDCAP.SHARE 2 with two pages under sweep, counter-mode writes whose
// metadata misses keep the metadata class requesting, and bypass reads
// waiting at an AR port that is ready one cycle in four. The two capped
// classes must take turns, so a sweep read that waits sees at most one
// metadata read before its own; TurnBound leaves room for the sweep line's
// path from a free tag to the port.
task test_capped_turns();
  addr_t hots[$];
  longint start;
  longint span;
  require_tree();
  bring_up();
  for (int k = 0; k < TurnPages; k++) set_page_entry(TurnFirst + 32 * k, 2, KeyCounter);
  for (int k = 0; k < TurnPages; k++) page_init(page_addr(TurnFirst + 32 * k), 1'b1);
  check_log("bring-up");
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = 128;
  turn_pages = '{page_addr(PageCounter + 5), page_addr(PageCounter + 7)};
  hots = '{turn_pages[0] + 12'h140, turn_pages[1] + 12'h2c0};
  foreach (turn_pages[p]) send(full_write(p, turn_pages[p], 64));
  wait_idle();
  raise_minors(hots);
  start_watch(turn_pages);

  apb.write(RegMdcap, 2);
  ddr.ar_ready_percent = 25;
  turn_read.delete();
  turn_open.delete();
  turn_write_line.delete();
  turn_run = 0;
  turn_longest = 0;
  turn_counted = 0;
  turn_meta = 0;
  turn_sweep = 0;
  if (!turn_watch_running) begin
    turn_watch_running = 1'b1;
    fork
      turn_monitor();
    join_none
  end
  turn_stop = 1'b0;
  turn_busy = 5;
  fork
    turn_counter_writes(2);
    turn_counter_writes(3);
    turn_counter_writes(5);
    turn_bypass_reads(0);
    turn_bypass_reads(1);
  join_none

  // both pages overflow once the queues have filled
  cycles(600);
  start = ctl.cycle;
  $display("capped turns: both pages overflow from cycle %0d", start);
  foreach (hots[p]) send(full_write(p, hots[p], 1));
  foreach (turn_pages[p]) wait_moved(turn_pages[p], 64, "capped turns");
  span = ctl.cycle - start;
  turn_stop = 1'b1;
  while (turn_busy > 0) @(posedge ctl.clk);
  wait_idle();
  ddr.ar_ready_percent = 100;
  watching = 1'b0;

  $display("measure: capped turns, SHARE 2, sweeps of two pages took %0d cycles, %0d sweep and %0d metadata reads at m_axi AR, %0d metadata reads while a sweep read could wait, at most %0d of them in a row (bound %0d) at cycle %0d",
           span, turn_sweep, turn_meta, turn_counted, turn_longest, TurnBound, turn_longest_at);
  if (turn_counted < 20) begin
    report.fail($sformatf("capped turns: only %0d metadata reads while a sweep read could wait",
                          turn_counted));
  end
  if (turn_longest > TurnBound) begin
    report.fail($sformatf("capped turns: %0d metadata reads in a row at m_axi AR while a sweep read could wait, bound %0d, at cycle %0d",
                          turn_longest, TurnBound, turn_longest_at));
  end
  check_log("capped turns");
  check_image("capped turns");
  monitor_summary("capped turns");
endtask

task run_port_rules_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "write_once_failed_data": test_write_once_failed_data();
    "write_once_no_strobe": test_write_once_no_strobe();
    "page_init_walk_fail": test_page_init_walk_fail();
    "write_walks_b_ready": test_write_walks_b_ready();
    "capped_turns": test_capped_turns();
    default: found = 1'b0;
  endcase
endtask
