// re-encryption sweeps

// cycle at which each watched line was first seen in memory under a new major
longint moved_at[line_idx_t];
bit watching;

// data-line writes at m_axi, with the cycles of their AW and B
typedef struct {
  line_idx_t line;
  longint aw;
  longint b;
} data_write_t;

data_write_t data_writes[$];
int open_writes[int];
bit data_watch_running;

task watch_data_writes();
  int tag;
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.awvalid && m_vif.awready) begin
      tag = int'((m_vif.awid >> sid_width) & 3);
      if (tag == 1 || tag == 3) begin
        open_writes[int'(m_vif.awid)] = data_writes.size();
        data_writes.push_back('{line: line_idx_t'(m_vif.awaddr >> 6), aw: ctl.cycle, b: Never});
      end
    end
    if (m_vif.bvalid && m_vif.bready && open_writes.exists(int'(m_vif.bid))) begin
      data_writes[open_writes[int'(m_vif.bid)]].b = ctl.cycle;
      open_writes.delete(int'(m_vif.bid));
    end
  end
endtask

task start_data_watch();
  if (data_watch_running) return;
  data_watch_running = 1'b1;
  fork
    watch_data_writes();
  join_none
endtask

function int minor_of(addr_t line);
  line_idx_t index;
  index = line_idx_t'(line >> 6);
  return model.written_minor.exists(index) ? int'(model.written_minor[index]) : 0;
endfunction

function bit [MajorWidth-1:0] major_of(addr_t line);
  line_idx_t index;
  index = line_idx_t'(line >> 6);
  return model.written_major.exists(index) ? model.written_major[index] : '0;
endfunction

function int moved_lines(addr_t page);
  int count;
  count = 0;
  for (int k = 0; k < 64; k++) count += moved_at.exists(line_idx_t'((page >> 6) + k));
  return count;
endfunction

// cycles at which the first and the last line of a page reached its new
// major, -1 if none did
function longint first_moved(addr_t page);
  longint first;
  line_idx_t line;
  first = -1;
  for (int k = 0; k < 64; k++) begin
    line = line_idx_t'((page >> 6) + k);
    if (moved_at.exists(line) && (first < 0 || moved_at[line] < first)) first = moved_at[line];
  end
  return first;
endfunction

function longint last_moved(addr_t page);
  longint last;
  line_idx_t line;
  last = -1;
  for (int k = 0; k < 64; k++) begin
    line = line_idx_t'((page >> 6) + k);
    if (moved_at.exists(line) && moved_at[line] > last) last = moved_at[line];
  end
  return last;
endfunction

task watch_majors(addr_t pages[$], bit [MajorWidth-1:0] old_majors[$]);
  line_idx_t line;
  while (watching) begin
    @(posedge ctl.clk);
    foreach (pages[p]) begin
      for (int k = 0; k < 64; k++) begin
        line = line_idx_t'((pages[p] >> 6) + k);
        if (!moved_at.exists(line) && model.written_major.exists(line) &&
            model.written_major[line] != old_majors[p]) begin
          moved_at[line] = ctl.cycle;
        end
      end
    end
  end
endtask

task start_watch(addr_t pages[$]);
  bit [MajorWidth-1:0] old_majors[$];
  foreach (pages[p]) old_majors.push_back(major_of(pages[p]));
  watching = 1'b1;
  fork
    watch_majors(pages, old_majors);
  join_none
endtask

task wait_moved(addr_t page, int lines, string what);
  longint start;
  start = ctl.cycle;
  while (moved_lines(page) < lines && ctl.cycle - start < 60000) @(posedge ctl.clk);
  if (moved_lines(page) < lines) begin
    report.fail($sformatf("%s: %0d lines of page %0h under the new major, expected %0d",
                          what, moved_lines(page), page, lines));
  end
endtask

// Full-line writes until each line's minor is 127, so that its next write
// overflows the page. Writes to different lines overlap.
task raise_minors(addr_t lines[$]);
  int needed[$];
  int most;
  most = 0;
  foreach (lines[k]) begin
    needed.push_back(127 - minor_of(lines[k]));
    if (needed[k] > most) most = needed[k];
  end
  for (int n = 0; n < most; n++) begin
    foreach (lines[k]) begin
      if (n < needed[k]) send(full_write(k % 4, lines[k], 1));
    end
  end
  wait_idle();
  foreach (lines[k]) begin
    if (minor_of(lines[k]) != 127) begin
      report.fail($sformatf("line %0h last written under minor %0d, expected 127", lines[k],
                            minor_of(lines[k])));
    end
  end
endtask

// A page overflows while reads and writes to it are in flight, to lines
// that the sweep has passed and lines that it has not. Requests count as
// swept when memory held their line under the new major at acceptance.
task test_sweep_traffic();
  addr_t page;
  addr_t hot;
  addr_t pages[$];
  addr_t target;
  addr_t others[$];
  ang_axi_txn overflow;
  ang_axi_txn directed[$];
  ang_axi_txn txn;
  int counts[2][2];
  line_idx_t line;
  longint sweep_end;
  bit swept;
  require_tree();
  bring_up();
  ddr.set_stress();
  port.set_stress();
  page = page_addr(PageCounter + 3);
  hot = page + 12'h140;
  send_and_wait(full_write(0, page, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{page};
  start_watch(pages);

  // Single-line reads and writes go to both ends of the page, clear of the
  // overflowing line, from before the overflow until the sweep is over.
  // The sweep runs in address order, so the low lines are swept early and
  // the high ones late. Random traffic on the page and two others adds
  // load, and one of its writes may overflow the page first.
  others = '{page, page_addr(PageCounter), page_addr(PageCounter + 2)};
  max_outstanding = 32;
  active_generators = 3;
  fork
    generate_traffic(0, 60, others, 50, 0);
    generate_traffic(1, 60, others, 50, 0);
    begin
      for (int n = 0; n < 400 && moved_lines(page) < 64; n++) begin
        if (n == 10) begin
          overflow = full_write(2, hot, 1);
          port.push(overflow);
        end
        if (n % 2) target = page + addr_t'(n / 2 % 5) * 64;
        else target = page + addr_t'(63 - n / 2 % 24) * 64;
        txn = make_txn(3, n % 4 >= 2, target, 0, 6, BurstIncr);
        directed.push_back(txn);
        send(txn);
        cycles(8);
      end
      active_generators--;
    end
  join_none
  while (active_generators > 0) @(posedge ctl.clk);
  wait_idle();
  wait_moved(page, 64, "sweep under traffic");
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweep");
  watching = 1'b0;

  // directed requests accepted while the page was under sweep
  sweep_end = last_moved(page);
  foreach (directed[n]) begin
    line = directed[n].ops[0].line;
    if (directed[n].accept_time < first_moved(page) ||
        directed[n].accept_time >= sweep_end) continue;
    swept = moved_at.exists(line) && moved_at[line] <= directed[n].accept_time;
    counts[directed[n].write][swept]++;
  end
  $display("sweep traffic: the test's own write to the line at minor 127 accepted at cycle %0d, B at %0d, page under the new major from %0d to %0d",
           overflow.accept_time, overflow.done_time, first_moved(page), sweep_end);
  $display("sweep traffic: during the sweep, reads to %0d unswept and %0d swept lines, writes to %0d unswept and %0d swept lines",
           counts[0][0], counts[0][1], counts[1][0], counts[1][1]);
  if (counts[0][0] == 0 || counts[0][1] == 0 || counts[1][0] == 0 || counts[1][1] == 0) begin
    report.fail("sweep traffic: the directed requests missed a kind of line during the sweep");
  end

  send_and_wait(make_txn(3, 1'b0, page, 63, 6, BurstIncr));
  check_log("sweep under traffic");
  check_image("sweep under traffic");
  monitor_summary("sweep under traffic");
endtask

// random bursts on a page while one of their writes overflows it, with
// single-line requests at both ends of the page once the sweep has begun
task test_sweep_random();
  addr_t page;
  addr_t hot;
  addr_t target;
  addr_t pages[$];
  ang_axi_txn overflow;
  ang_axi_txn txn;
  require_tree();
  bring_up();
  ddr.set_stress();
  port.set_stress();
  page = page_addr(PageCounter + 3);
  hot = page + 12'h140;
  send_and_wait(full_write(0, page, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{page};
  start_watch(pages);

  max_outstanding = 40;
  active_generators = 3;
  fork
    generate_traffic(0, 60, pages, 50, 0);
    generate_traffic(1, 60, pages, 50, 0);
    begin
      cycles(150);
      overflow = full_write(2, hot, 1);
      send(overflow);
      while (!moved_at.exists(line_idx_t'(hot >> 6))) @(posedge ctl.clk);
      for (int n = 0; n < 200 && moved_lines(page) < 64; n++) begin
        if (n % 2) target = page + addr_t'(n / 2 % 16) * 64;
        else target = page + addr_t'(63 - n / 2 % 40) * 64;
        if (n % 4 < 2) txn = make_txn(3, 1'b0, target, 0, 6, BurstIncr);
        else txn = full_write(3, target, 1);
        send(txn);
        cycles(10);
      end
      active_generators--;
    end
  join_none
  while (active_generators > 0) @(posedge ctl.clk);
  wait_idle();
  wait_moved(page, 64, "sweep under random bursts");
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweep");
  watching = 1'b0;
  $display("sweep random: page under the new major from cycle %0d to %0d", first_moved(page),
           last_moved(page));
  send_and_wait(make_txn(3, 1'b0, page, 63, 6, BurstIncr));
  check_log("sweep under random bursts");
  check_image("sweep under random bursts");
  monitor_summary("sweep under random bursts");
endtask

// Three pages overflow back to back. Two take the contexts, and the third
// page's write waits until one frees, so its lines change major only then.
task test_sweep_two_pages();
  addr_t pages[$];
  addr_t hots[$];
  longint latest_start;
  longint earliest_end;
  require_tree();
  bring_up();
  ddr.set_stress();
  port.set_stress();
  pages = '{page_addr(PageCounter + 1), page_addr(PageCounter256 + 1),
            page_addr(PageCounter + 6)};
  hots = '{pages[0] + 12'h240, pages[1] + 12'h500, pages[2] + 12'h0c0};
  foreach (pages[p]) send(full_write(p, pages[p], 64));
  wait_idle();
  raise_minors(hots);
  start_watch(pages);

  foreach (hots[p]) send(full_write(p, hots[p], 1));
  for (int round = 0; round < 3; round++) begin
    foreach (pages[p]) send(make_txn(3, 1'b0, pages[p], 63, 6, BurstIncr));
    cycles(150);
  end
  wait_idle();
  foreach (pages[p]) wait_moved(pages[p], 64, "three overflows");
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweeps");
  watching = 1'b0;

  latest_start = 0;
  earliest_end = -1;
  foreach (pages[p]) begin
    $display("sweep two pages: page %0h changed major from cycle %0d to %0d", pages[p],
             first_moved(pages[p]), last_moved(pages[p]));
    if (first_moved(pages[p]) > latest_start) latest_start = first_moved(pages[p]);
    if (earliest_end < 0 || last_moved(pages[p]) < earliest_end) begin
      earliest_end = last_moved(pages[p]);
    end
  end
  if (latest_start < earliest_end) begin
    report.fail($sformatf("three pages under sweep at once, from cycle %0d to %0d",
                          latest_start, earliest_end));
  end

  foreach (pages[p]) send_and_wait(make_txn(p, 1'b0, pages[p], 63, 6, BurstIncr));
  check_log("three overflows");
  check_image("three overflows");
  monitor_summary("three overflows");
endtask

// a data line changed in memory just before its page overflows
task test_sweep_tamper();
  addr_t page;
  addr_t hot;
  addr_t target;
  addr_t pages[$];
  line_t tampered;
  require_tree();
  bring_up();
  check_log("bring-up");
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;
  page = page_addr(PageCounter + 5);
  hot = page + 12'h080;
  target = page + 12'hc40;
  send_and_wait(full_write(0, page, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{page};
  start_watch(pages);

  attacker.flip_bit(target, 300);
  tampered = attacker.snapshot(target);
  access_line(1'b1, hot, 1);
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweep");
  wait_moved(page, 63, "sweep over a tampered line");
  watching = 1'b0;
  model.expect_log(ErrDataMac, 1'b1, 1'b1, KeyCounter, target);
  check_log("sweep over a tampered line");
  if (attacker.snapshot(target) != tampered || moved_at.exists(line_idx_t'(target >> 6))) begin
    report.fail("sweep over a tampered line: the line was rewritten");
  end
  expect_contained(64'h0, "sweep over a tampered line under continue");

  // the tampered line fails its next reads, the others hold their data
  access_line(1'b0, target);
  send_and_wait(make_txn(2, 1'b0, page, 63, 6, BurstIncr));
  check_log("reads after the sweep");
  expect_retry_count("reads after the sweep");

  // a full-line write needs no read, so it replaces the line
  access_line(1'b1, target, 3);
  access_line(1'b0, target);
  check_log("line written again");
  check_image("sweep over a tampered line");
  monitor_summary("sweep over a tampered line");
endtask

// the same under a policy with contain set, so the sweep's failure
// contains the key ID and later accesses fail fast
task test_sweep_tamper_contain();
  addr_t page;
  addr_t hot;
  addr_t target;
  addr_t pages[$];
  require_tree();
  bring_up();
  check_log("bring-up");
  page = page_addr(PageCounterContain);
  hot = page + 12'h080;
  target = page + 12'h800;
  send_and_wait(full_write(0, page, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{page};
  start_watch(pages);
  attacker.flip_bit(target, 77);
  access_line(1'b1, hot, 1);
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweep");
  cycles(4);
  watching = 1'b0;
  $display("sweep tamper contain: %0d lines of the page rewritten under the new major",
           moved_lines(page));

  // containment does not stop the sweep, whose lines make no policy check
  if (moved_lines(page) != 63 || moved_at.exists(line_idx_t'(target >> 6))) begin
    report.fail($sformatf("sweep over a tampered line under contain: %0d lines rewritten, expected every line but the tampered one",
                          moved_lines(page)));
  end
  model.expect_log(ErrDataMac, 1'b1, 1'b1, KeyCounterContain, target);
  model.contained[KeyCounterContain] = 1'b1;
  model.failfast_logged[KeyCounterContain] = 1'b0;
  check_log("sweep over a tampered line under contain");
  expect_contained(64'h1 << KeyCounterContain, "sweep over a tampered line under contain");
  apb.write(RegFailfastCount, 32'h0);
  model.failfast_count = 0;
  access_line(1'b0, page + 12'h100);
  access_line(1'b1, page + 12'h140);
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
  check_log("fail fast after the sweep");
  check_image("sweep over a tampered line under contain");
  monitor_summary("sweep over a tampered line under contain");
endtask

// KEY_RETIRE while a page under that key is being swept, with traffic on
// it, on its neighbour under the same key and on a page of another key
task test_sweep_retire();
  addr_t page;
  addr_t hot;
  addr_t pages[$];
  line_t frozen[64];
  int moved_at_push;
  longint running;
  longint done;
  require_tree();
  bring_up();
  ddr.set_stress();
  port.set_stress();
  page = page_addr(PageCounterRetire);
  hot = page + 12'h1c0;
  send_and_wait(full_write(0, page, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{page};
  start_watch(pages);

  pages = '{page, page_addr(PageCounterRetire + 1), page_addr(PageCounter)};
  keep_sent = 1'b1;
  active_generators = 3;
  fork
    generate_traffic(0, 50, pages, 0, 0);
    generate_traffic(1, 50, pages, 100, 0);
    generate_traffic(2, 50, pages, 50, 0);
  join_none
  cycles(200);
  access_line(1'b1, hot, 3);
  moved_at_push = moved_lines(page);
  start_retire(KeyCounterRetire);
  retire_timed(KeyCounterRetire, running, done);
  if (moved_at_push >= 64) report.fail("sweep retire: the sweep ended before KEY_RETIRE was pushed");
  if (moved_lines(page) != 64) begin
    report.fail($sformatf("KEY_RETIRE completed with %0d lines of the page under the new major",
                          moved_lines(page)));
  end
  for (int k = 0; k < 64; k++) frozen[k] = attacker.snapshot(page + addr_t'(k) * 64);
  model.retire_key(KeyCounterRetire);
  model.retiring[KeyCounterRetire] = 1'b0;
  while (active_generators > 0) @(posedge ctl.clk);
  wait_idle();
  keep_sent = 1'b0;
  watching = 1'b0;
  for (int k = 0; k < 64; k++) begin
    if (attacker.snapshot(page + addr_t'(k) * 64) != frozen[k]) begin
      report.fail($sformatf("line %0h written after KEY_RETIRE completed", page + k * 64));
    end
  end
  $display("sweep retire: %0d lines of the page under the new major at the push",
           moved_at_push);

  apb.expect_read(RegRetiredLo + 4, 32'h1 << (KeyCounterRetire - 32), 32'hffff_ffff,
                  "RETIRED_HI after retirement");
  apb.expect_read(RegKeyValidLo + 4, 32'h0, 32'h1 << (KeyCounterRetire - 32),
                  "KEY_VALID_HI after retirement");
  expect_contained(64'h0, "after retirement");
  drain_retire_log(KeyCounterRetire, running, done);
  sent.delete();
  apb.write(RegFailfastCount, 32'h0);
  model.failfast_count = 0;
  access_line(1'b0, page + 12'h100);
  access_line(1'b1, hot);
  access_line(1'b0, page_addr(PageCounter) + 12'h100);
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff, "FAILFAST_COUNT");
  check_log("after retirement");

  // the slot takes a new key, and both its pages are initialized again
  load_key(KeyCounterRetire, 1'b0);
  page_init(page, 1'b0);
  page_init(page_addr(PageCounterRetire + 1), 1'b0);
  access_line(1'b1, hot, 1);
  send_and_wait(make_txn(2, 1'b0, page, 63, 6, BurstIncr));
  check_log("new key");
  check_image("sweep under retirement");
  monitor_summary("sweep under retirement");
endtask

// A swept line reaches minor 127 again while its page is still under
// sweep. Memory holds the sweep's read of the last line meanwhile, so the
// second overflow has to wait for the context while it holds its line.
task test_sweep_overflow_again();
  addr_t page;
  addr_t hot;
  addr_t last;
  addr_t pages[$];
  bit [MajorWidth-1:0] middle[$];
  ang_axi_txn second;
  ang_axi_txn read;
  require_tree();
  bring_up();
  page = page_addr(PageCounter + 6);
  hot = page + 12'h080;
  last = page + 12'hfc0;
  send_and_wait(full_write(0, page, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{page};
  start_watch(pages);
  ddr.held_lines[line_idx_t'(last >> 6)] = 1'b1;
  access_line(1'b1, hot, 1);

  // 126 more writes bring the swept line to minor 127 under the new major
  for (int n = 0; n < 126; n++) send(full_write(n % 4, hot, 1));
  while (port.pending() > 0) @(posedge ctl.clk);
  if (minor_of(hot) != 127 || moved_lines(page) >= 64) begin
    report.fail($sformatf("overflow again: line at minor %0d with %0d lines swept, expected 127 with the sweep still running",
                          minor_of(hot), moved_lines(page)));
  end
  middle = '{major_of(hot)};
  second = full_write(1, hot, 1);
  port.push(second);
  read = make_txn(2, 1'b0, page + 12'h400, 15, 6, BurstIncr);
  send_and_wait(read);
  cycles(400);
  if (second.done_time >= 0) report.fail("overflow again: the write completed while its page was still under sweep");
  if (moved_lines(page) >= 64) report.fail("overflow again: the sweep ended while its read was held");

  // the sweep ends once memory answers, and the waiting write overflows the page anew
  $display("overflow again: second overflowing write accepted at cycle %0d, still waiting when memory answers at %0d",
           second.accept_time, ctl.cycle);
  ddr.release_held(ctl.cycle);
  while (second.done_time < 0) @(posedge ctl.clk);
  wait_moved(page, 64, "first sweep");
  watching = 1'b0;
  cycles(2);
  for (int k = 0; k < 64; k++) moved_at.delete(line_idx_t'((page >> 6) + k));
  watching = 1'b1;
  fork
    watch_majors(pages, middle);
  join_none
  wait_moved(page, 64, "second sweep");
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the second sweep");
  watching = 1'b0;
  send_and_wait(make_txn(3, 1'b0, page, 63, 6, BurstIncr));
  check_log("overflow again");
  check_image("overflow again");
  monitor_summary("overflow again");
endtask

// PAGE_INIT_NEXT pushed while its page is under sweep. The zero-fill must
// not reuse a counter that a sweep line took under the same major.
task test_sweep_page_init();
  addr_t page;
  addr_t hot;
  addr_t pages[$];
  int moved_at_push;
  bit [MajorWidth-1:0] old_major;
  bit [MajorWidth-1:0] new_major;
  require_tree();
  bring_up();
  page = page_addr(PageCounter + 7);
  hot = page + 12'h300;
  send_and_wait(full_write(0, page, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{page};
  start_watch(pages);
  old_major = major_of(page + 12'hfc0);
  access_line(1'b1, hot, 1);
  moved_at_push = moved_lines(page);
  new_major = major_of(hot);
  page_init(page, 1'b0);
  watching = 1'b0;
  $display("sweep page init: major %0h before the overflow, %0h after it and %0h after the command, %0d lines under the second at the push and %0d at completion",
           old_major, new_major, major_of(hot), moved_at_push, moved_lines(page));
  if (moved_at_push >= 64) report.fail("sweep page init: the sweep ended before the push");

  send_and_wait(make_txn(2, 1'b0, page, 63, 6, BurstIncr));
  access_line(1'b1, hot, 3);
  access_line(1'b0, hot);
  check_log("page init under sweep");
  check_image("page init under sweep");
  monitor_summary("page init under sweep");
endtask

// Memory answers the sweep's read of one line with an error, once and then
// twice. One error is retried and the line is swept like the others. After
// two the line keeps its old counters, so it fails its next read, and no key
// ID is contained.
task sweep_read_error_run(addr_t page, addr_t hot, addr_t target, int errors);
  addr_t pages[$];
  line_idx_t line;
  line_t stored;
  bit [31:0] retries;
  line = line_idx_t'(target >> 6);
  send_and_wait(full_write(0, page, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{page};
  start_watch(pages);
  apb.write(RegRetryCount, 32'h0);
  stored = attacker.snapshot(target);
  model.read_error_budget[line] = errors;
  access_line(1'b1, hot, 1);
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweep");
  wait_moved(page, errors < 2 ? 64 : 63, $sformatf("sweep with %0d read errors", errors));
  watching = 1'b0;
  if (model.read_errors_left(line) != 0) begin
    report.fail($sformatf("sweep read error: %0d of %0d error responses for line %0h never sent",
                          model.read_errors_left(line), errors, target));
  end
  model.read_error_budget.delete(line);
  apb.read(RegRetryCount, retries);
  $display("sweep read error: %0d error responses, %0d lines under the new major, RETRY_COUNT %0d",
           errors, moved_lines(page), retries[15:0]);
  if (retries[15:0] != (errors < 2 ? 16'd1 : 16'd0)) begin
    report.fail($sformatf("sweep read error: RETRY_COUNT %0d after %0d error responses, expected %0d",
                          retries[15:0], errors, errors < 2 ? 1 : 0));
  end

  if (errors < 2) begin
    check_log("sweep read retried");
    send_and_wait(make_txn(2, 1'b0, page, 63, 6, BurstIncr));
    check_log("reads after a retried sweep read");
    return;
  end

  // the line stays under its old counters and fails its next read
  model.expect_log(ErrDataRead, 1'b1, 1'b1, KeyCounter, target);
  check_log("sweep read failed twice");
  expect_contained(64'h0, "sweep read failed twice");
  if (attacker.snapshot(target) != stored || moved_at.exists(line)) begin
    report.fail("sweep read failed twice: the line was rewritten");
  end
  model.line_bad[line] = 1'b1;
  model.history.delete(line);
  model.start_history(line, '0, '0);
  access_line(1'b0, target);
  send_and_wait(make_txn(2, 1'b0, page, 63, 6, BurstIncr));
  check_log("reads after a failed sweep read");
  expect_contained(64'h0, "reads after a failed sweep read");

  // a full-line write needs no read, so it restores the line
  access_line(1'b1, target, 3);
  access_line(1'b0, target);
  check_log("line written again");
endtask

task test_sweep_read_error();
  require_tree();
  bring_up();
  check_log("bring-up");
  sweep_read_error_run(page_addr(PageCounter + 2), page_addr(PageCounter + 2) + 12'h0c0,
                       page_addr(PageCounter + 2) + 12'h9c0, 1);
  sweep_read_error_run(page_addr(PageCounter + 4), page_addr(PageCounter + 4) + 12'h0c0,
                       page_addr(PageCounter + 4) + 12'h9c0, 2);
  check_image("sweep read errors");
  monitor_summary("sweep read errors");
endtask

// Memory answers the sweep's write of one line with an error B, once and
// then twice. One error is written again and passes. After two the line
// keeps its old data in memory, so it fails its next read, and no key ID is
// contained.
task sweep_write_error_run(addr_t page, addr_t hot, addr_t target, int errors);
  addr_t pages[$];
  line_idx_t line;
  line_t stored;
  bit [31:0] retries;
  line = line_idx_t'(target >> 6);
  send_and_wait(full_write(0, page, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{page};
  start_watch(pages);
  apb.write(RegRetryCount, 32'h0);
  stored = attacker.snapshot(target);
  model.write_error_budget[line] = errors;
  access_line(1'b1, hot, 1);
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweep");
  wait_moved(page, 64, $sformatf("sweep with %0d write errors", errors));
  watching = 1'b0;
  if (model.write_error_budget[line] != 0) begin
    report.fail($sformatf("sweep write error: %0d of %0d error responses for line %0h never sent",
                          model.write_error_budget[line], errors, target));
  end
  model.write_error_budget.delete(line);
  apb.read(RegRetryCount, retries);
  $display("sweep write error: %0d error responses, RETRY_COUNT %0d, line %s in memory", errors,
           retries[15:0], attacker.snapshot(target) == stored ? "unchanged" : "rewritten");
  if (retries[15:0] != (errors < 2 ? 16'd1 : 16'd0)) begin
    report.fail($sformatf("sweep write error: RETRY_COUNT %0d after %0d error responses, expected %0d",
                          retries[15:0], errors, errors < 2 ? 1 : 0));
  end

  if (errors < 2) begin
    if (attacker.snapshot(target) == stored) begin
      report.fail("sweep write error: the line was not written again");
    end
    check_log("sweep write retried");
    send_and_wait(make_txn(2, 1'b0, page, 63, 6, BurstIncr));
    check_log("reads after a retried sweep write");
    return;
  end

  // memory keeps the line under its old counters, so its next read fails
  model.expect_log(ErrDataWrite, 1'b1, 1'b1, KeyCounter, target);
  check_log("sweep write failed twice");
  expect_contained(64'h0, "sweep write failed twice");
  if (attacker.snapshot(target) != stored) begin
    report.fail("sweep write failed twice: the line changed in memory");
  end
  model.line_bad[line] = 1'b1;
  model.history.delete(line);
  model.start_history(line, '0, '0);
  access_line(1'b0, target);
  send_and_wait(make_txn(2, 1'b0, page, 63, 6, BurstIncr));
  check_log("reads after a failed sweep write");
  expect_contained(64'h0, "reads after a failed sweep write");

  // a full-line write needs no read, so it restores the line
  access_line(1'b1, target, 3);
  access_line(1'b0, target);
  check_log("line written again");
endtask

task test_sweep_write_error();
  require_tree();
  bring_up();
  check_log("bring-up");
  sweep_write_error_run(page_addr(PageCounter + 2), page_addr(PageCounter + 2) + 12'h0c0,
                        page_addr(PageCounter + 2) + 12'h9c0, 1);
  sweep_write_error_run(page_addr(PageCounter + 4), page_addr(PageCounter + 4) + 12'h0c0,
                        page_addr(PageCounter + 4) + 12'h9c0, 2);
  check_image("sweep write errors");
  monitor_summary("sweep write errors");
endtask

// PAGE_INIT_FIRST on a page of a group whose other page is under sweep.
// The sweep must end before the command clears the group, so the last B of
// the sweep precedes the first write of the zero-fill.
function void check_group_order(addr_t target, addr_t sibling, addr_t hot, longint since,
                                string what, output longint sweep_end,
                                output longint fill_start);
  addr_t page;
  sweep_end = -1;
  fill_start = Never;
  foreach (data_writes[n]) begin
    if (data_writes[n].aw < since) continue;
    page = (addr_t'(data_writes[n].line) << 6) & ~addr_t'(4095);
    if (page == target && data_writes[n].aw < fill_start) fill_start = data_writes[n].aw;
    if (page == sibling && data_writes[n].line != line_idx_t'(hot >> 6) &&
        data_writes[n].b > sweep_end) begin
      sweep_end = data_writes[n].b;
    end
  end
  if (fill_start == Never) begin
    report.fail($sformatf("%s: no zero-fill write of page %0h seen", what, target));
  end else if (sweep_end >= fill_start) begin
    report.fail($sformatf("%s: sweep of page %0h wrote until cycle %0d, zero-fill of page %0h began at %0d",
                          what, sibling, sweep_end, target, fill_start));
  end
endfunction

task stage_init_first(addr_t target);
  apb.write(RegCmdAddrLo, target[31:0]);
  apb.write(RegCmdAddrHi, 32'(target[47:32]));
  apb.write(RegCmdDataLo, 32'h0);
  apb.write(RegCmdDataHi, 32'h0);
  apb.write(RegCmdArg, 32'h0);
endtask

task finish_init_first(addr_t target, string what);
  bit [31:0] value;
  poll(RegCmdStatus, 32'h200, 32'h200, 4000, what);
  apb.read(RegCmdResult, value);
  if (value[3:0] != CmdPageInitFirst || value[11:8] != CodeOk) begin
    report.fail($sformatf("%s: result opcode %0d code %0d, expected %0d OK", what, value[3:0],
                          value[11:8], CmdPageInitFirst));
  end
  apb.write(RegCmdPop, 32'h1);
  model.page_init(target, 1'b1);
endtask

// the cleared page reads as zeros, and the sibling is uninitialized
task check_after_init_first(addr_t target, addr_t sibling, string what);
  send_and_wait(make_txn(2, 1'b0, target, 63, 6, BurstIncr));
  access_line(1'b0, sibling + 12'h440, 3);
  check_log(what);
endtask

// The sibling's sweep is kept running by holding its read of the last line,
// so the command has to wait for it.
task init_first_held(addr_t target, addr_t sibling, addr_t hot);
  addr_t pages[$];
  longint since;
  longint sweep_end;
  longint fill_start;
  longint pushed;
  bit [31:0] value;
  send(full_write(0, target, 64));
  send_and_wait(full_write(1, sibling, 64));
  wait_idle();
  raise_minors('{hot});
  pages = '{sibling};
  start_watch(pages);
  since = ctl.cycle;
  ddr.held_lines[line_idx_t'((sibling + 12'hfc0) >> 6)] = 1'b1;
  access_line(1'b1, hot, 1);
  wait_moved(sibling, 8, "sibling sweep before the command");

  stage_init_first(target);
  apb.write(RegCmdPush, 32'(CmdPageInitFirst));
  pushed = ctl.cycle;
  cycles(600);
  apb.read(RegCmdStatus, value);
  if (value[9]) report.fail("init first: command completed while a sibling page was under sweep");
  ddr.release_held(ctl.cycle);
  finish_init_first(target, "init first beside a held sweep");
  wait_idle();
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the command");
  watching = 1'b0;
  check_group_order(target, sibling, hot, since, "init first beside a held sweep", sweep_end,
                    fill_start);
  $display("init first: pushed at cycle %0d, sibling sweep with %0d lines ended at %0d, zero-fill from %0d",
           pushed, moved_lines(sibling), sweep_end, fill_start);
  if (moved_lines(sibling) != 64) begin
    report.fail($sformatf("init first: %0d lines of the sibling swept before the command",
                          moved_lines(sibling)));
  end
  check_after_init_first(target, sibling, "init first beside a held sweep");
endtask

// One run of the race: the overflowing write to the sibling is pushed
// `offset` cycles after PAGE_INIT_FIRST (before it if negative).
task init_first_race(addr_t target, addr_t sibling, addr_t hot, int offset,
                     ref int outcomes[2], ref int failed[$]);
  ang_axi_txn overflow;
  longint since;
  longint pushed;
  longint sweep_end;
  longint fill_start;
  int errors;
  string what;
  what = $sformatf("init first race at offset %0d", offset);
  errors = report.errors;
  stage_init_first(target);
  overflow = full_write(1, hot, 1);
  overflow.either = 1'b1;
  since = ctl.cycle;
  fork
    begin
      if (offset > 0) cycles(offset);
      port.push(overflow);
    end
    begin
      if (offset < 0) cycles(-offset);
      apb.write(RegCmdPush, 32'(CmdPageInitFirst));
      pushed = ctl.cycle;
    end
  join
  while (overflow.done_time < 0) @(posedge ctl.clk);
  finish_init_first(target, what);
  wait_idle();
  poll(RegStatus, 32'h4, 32'h4, 2000, {what, ": STATUS.IDLE"});

  // A write ordered after the command finds its page uninitialized and
  // leaves the line as it was.
  if (overflow.bresp == RespSlvErr) begin
    model.expect_log(ErrUninitialized, 1'b1, 1'b1, KeyCounter, hot);
    model.history.delete(line_idx_t'(hot >> 6));
    model.start_history(line_idx_t'(hot >> 6), '0, '0);
  end
  outcomes[overflow.bresp == RespSlvErr]++;
  check_group_order(target, sibling, hot, since, what, sweep_end, fill_start);
  check_after_init_first(target, sibling, what);
  if (report.errors != errors) failed.push_back(offset);
  $display("init first race: offset %0d, write accepted %0d cycles after the push, %s, last sibling B %0d, zero-fill from %0d, %0d errors",
           offset, overflow.accept_time - pushed,
           overflow.bresp == RespSlvErr ? "refused" : "written", sweep_end, fill_start,
           report.errors - errors);
endtask

// Counter pages 64 to 255 under key 40 form 24 groups. Each group's first
// page is initialized with PAGE_INIT_FIRST and its fourth with
// PAGE_INIT_NEXT. The other pages stay uninitialized.
task prepare_race_groups(output addr_t targets[$], output addr_t siblings[$]);
  bit [63:0] data;
  for (int page = 64; page < 256; page++) begin
    data[8*(page%8)+:8] = {2'd2, 6'(KeyCounter)};
    if (page % 8 == 7) table_write(table_base + addr_t'(page & ~7), data, 8'hff);
  end
  invalidate_pages();
  for (int page = 64; page < 256; page += 8) begin
    targets.push_back(page_addr(page));
    siblings.push_back(page_addr(page + 3));
    page_init(targets[$], 1'b1);
    page_init(siblings[$], 1'b0);
  end
endtask

task test_sweep_init_first();
  addr_t targets[$];
  addr_t siblings[$];
  addr_t hots[$];
  int offsets[$];
  int outcomes[2];
  int failed[$];
  string listed;
  longint start;
  require_tree();
  bring_up();
  check_log("bring-up");
  start_data_watch();
  init_first_held(page_addr(PageCounter + 6), page_addr(PageCounter + 3),
                  page_addr(PageCounter + 3) + 12'h0c0);

  // One run in each group. The offsets place the write from before the
  // command to well after it, one cycle apart where the outcome changes.
  prepare_race_groups(targets, siblings);
  foreach (siblings[group]) hots.push_back(siblings[group] + 12'h0c0);
  offsets = '{-4, -2, 0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 14, 16, 18, 20, 22, 23, 24, 25, 26,
              28, 32};
  outcomes = '{0, 0};
  foreach (targets[group]) send(full_write(group % 4, targets[group], 64));
  wait_idle();
  start = ctl.cycle;
  max_outstanding = 96;
  raise_minors(hots);
  $display("init first race: %0d lines brought to minor 127 in %0d cycles", hots.size(),
           ctl.cycle - start);
  foreach (offsets[n]) begin
    init_first_race(targets[n], siblings[n], hots[n], offsets[n], outcomes, failed);
  end
  foreach (failed[n]) listed = {listed, $sformatf(" %0d", failed[n])};
  $display("init first race: %0d runs, overflowing write taken before the command in %0d, refused after it in %0d, failed at offsets%s",
           offsets.size(), outcomes[0], outcomes[1], failed.size() > 0 ? listed : " none");
  if (outcomes[0] == 0 || outcomes[1] == 0) begin
    report.fail("init first race: the offsets did not reach both orders of write and command");
  end
  check_image("init first beside sweeps");
  monitor_summary("init first beside sweeps");
endtask

// PAGE_INIT_FIRST whose counter step fails, because memory answers every
// fetch of the group's level-2 node with an error, while a write that would
// overflow a sibling page waits for that step. The command ends with MEMORY,
// the write fails as its own path does, and nothing hangs.
task test_sweep_init_first_fail();
  localparam int CodeMemory = 5;
  addr_t target;
  addr_t sibling;
  addr_t hot;
  addr_t node;
  ang_axi_txn overflow;
  bit [31:0] value;
  require_tree();
  bring_up();
  check_log("bring-up");
  prepare_thrash();
  target = page_addr(PageCounter);
  sibling = page_addr(PageCounter + 3);
  hot = sibling + 12'h0c0;
  send_and_wait(full_write(0, target, 64));
  raise_minors('{hot});

  // the group's path leaves the metadata cache, and its level-2 node then
  // fails every fetch
  thrash(1);
  node = model.node_addr(target, 2);
  model.read_error[line_idx_t'(node >> 6)] = 1'b1;
  model.watched[line_idx_t'(node >> 6)] = 1'b1;
  for (int page = PageCounter; page < PageCounter + 8; page++) begin
    model.meta_fail[page_addr(page) >> 12] = ErrMetaRead;
  end

  stage_init_first(target);
  apb.write(RegCmdPush, 32'(CmdPageInitFirst));
  cycles(20);
  overflow = full_write(1, hot, 1);
  send_and_wait(overflow);
  poll(RegCmdStatus, 32'h200, 32'h200, 4000, "failed init first");
  apb.read(RegCmdResult, value);
  if (value[3:0] != CmdPageInitFirst || value[11:8] != CodeMemory) begin
    report.fail($sformatf("failed init first: result opcode %0d code %0d, expected %0d MEMORY",
                          value[3:0], value[11:8], CmdPageInitFirst));
  end
  apb.write(RegCmdPop, 32'h1);
  model.expect_log(ErrMetaRead, 1'b1, 1'b1, KeyCounter, target);
  wait_idle();
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the failed command");
  $display("init first fail: overflowing write accepted at cycle %0d, B %0d at %0d", overflow.accept_time,
           overflow.bresp, overflow.done_time);

  // A write whose counter update fails contains its key ID, and the next
  // access under it fails fast.
  model.read_error.delete(line_idx_t'(node >> 6));
  model.meta_fail.delete();
  check_log_any("failed init first");
  expect_contained(64'h1 << KeyCounter, "failed init first");
  access_line(1'b0, page_addr(PageCounter + 5) + 12'h100);
  check_log("access after the failed init first");
  check_image("failed init first");
  monitor_summary("failed init first");
endtask

// Table line of pages 0 to 63 and the entry of page 63 in it, which no test uses
function addr_t table_entry_63();
  return table_base + addr_t'(56);
endfunction

// lines of the table page seen written at m_axi since a cycle, apart from
// the line that TABLE_WRITE itself writes
function int table_page_writes(longint since);
  int count;
  count = 0;
  foreach (data_writes[n]) begin
    if (data_writes[n].aw >= since &&
        ((addr_t'(data_writes[n].line) << 6) & ~addr_t'(4095)) == table_base &&
        data_writes[n].line != line_idx_t'(table_base >> 6)) begin
      count++;
    end
  end
  return count;
endfunction

// TABLE_WRITE to the page-table line of the swept pages, behind
// INVALIDATE_PAGES or behind a first TABLE_WRITE that drops the cached line,
// so that the sweeps have to walk for their page entries again
task push_table_write(bit invalidate);
  if (invalidate) begin
    apb.write(RegCmdArg, 32'h1_0000);
    apb.write(RegCmdPush, 32'(CmdInvalidatePages));
  end
  apb.write(RegCmdAddrLo, table_entry_63()[31:0]);
  apb.write(RegCmdAddrHi, 32'(table_entry_63()[47:32]));
  apb.write(RegCmdDataLo, 32'h0);
  apb.write(RegCmdDataHi, 32'h0);
  apb.write(RegCmdArg, 32'h80);
  if (!invalidate) apb.write(RegCmdPush, 32'(CmdTableWrite));
  apb.write(RegCmdPush, 32'(CmdTableWrite));
endtask

task collect_result(int opcode, string what);
  bit [31:0] value;
  poll(RegCmdStatus, 32'h200, 32'h200, 4000, what);
  apb.read(RegCmdResult, value);
  if (value[3:0] != opcode || value[11:8] != CodeOk) begin
    report.fail($sformatf("%s: result opcode %0d code %0d, expected %0d OK", what, value[3:0],
                          value[11:8], opcode));
  end
  apb.write(RegCmdPop, 32'h1);
endtask

// reads of these pages from line 8 on wait in memory
function void hold_sweep_reads(addr_t pages[$]);
  foreach (pages[p]) begin
    for (int k = 8; k < 64; k++) ddr.held_lines[line_idx_t'((pages[p] >> 6) + k)] = 1'b1;
  end
endfunction

function int held_reads();
  int count;
  count = 0;
  foreach (ddr.reads[n]) count += ddr.reads[n].ready == Never;
  foreach (ddr.arrived_ar[n]) count += ddr.arrived_ar[n].ready == Never;
  return count;
endfunction

// Both sweeps and the table write complete, and the table write's change
// is seen afterwards.
task finish_table_write(addr_t pages[$], bit invalidate, string what);
  bit [63:0] rdata;
  collect_result(invalidate ? CmdInvalidatePages : CmdTableWrite, {what, ": first command"});
  collect_result(CmdTableWrite, {what, ": TABLE_WRITE"});
  model.table_write(table_entry_63(), 64'h0, 8'h80);
  foreach (pages[p]) wait_moved(pages[p], 64, what);
  poll(RegStatus, 32'h4, 32'h4, 2000, {what, ": STATUS.IDLE"});
  command(CmdTableRead, table_entry_63(), '0, '0, 0, 1'b0, CodeOk, rdata);
  if (rdata != model.table_read(table_entry_63())) begin
    report.fail($sformatf("%s: TABLE_READ returned %016h, expected %016h", what, rdata,
                          model.table_read(table_entry_63())));
  end
  foreach (pages[p]) send_and_wait(make_txn(p, 1'b0, pages[p], 63, 6, BurstIncr));
  check_log(what);
endtask

// Sweeps of the given pages are started and kept running by held reads,
// and the table write is pushed beside them.
task table_write_beside(addr_t pages[$], int hot_line, bit invalidate, string what);
  addr_t hots[$];
  bit [31:0] value;
  foreach (pages[p]) begin
    hots.push_back(pages[p] + addr_t'(hot_line) * 64);
    send(full_write(p, pages[p], 64));
  end
  wait_idle();
  raise_minors(hots);
  start_watch(pages);
  hold_sweep_reads(pages);
  foreach (hots[p]) send(full_write(p, hots[p], 1));
  foreach (pages[p]) wait_moved(pages[p], 4, what);
  push_table_write(invalidate);
  cycles(600);
  apb.read(RegCmdStatus, value);
  $display("%s: %0d sweep reads held and %0d commands open 600 cycles after the push", what,
           held_reads(), value[3:0]);
  ddr.release_held(ctl.cycle);
  finish_table_write(pages, invalidate, what);
  watching = 1'b0;
  wait_idle();
endtask

task test_sweep_table_write();
  longint since;
  require_tree();
  bring_up();
  check_log("bring-up");
  start_data_watch();
  ddr.set_ideal();
  port.set_ideal();

  // Bring-up wrote the page-table line five times since its page was
  // initialized, and this is the sixth.
  table_write_beside('{page_addr(PageCounter + 5)}, 1, 1'b1, "table write beside one sweep");

  // 120 more writes take the table line to minor 126, and none may overflow
  // its page
  since = ctl.cycle;
  for (int n = 0; n < 120; n++) table_write(table_entry_63(), 64'h0, 8'h80);
  wait_idle();
  if (table_page_writes(since) != 0) begin
    report.fail($sformatf("table write: %0d lines of the table page rewritten before its line reached minor 127",
                          table_page_writes(since)));
  end

  // Both contexts are busy when the second of two table writes overflows
  // the table page. It waits for a context while it holds its line, and the
  // first one has dropped the cached copy that the sweeps would walk for.
  since = ctl.cycle;
  table_write_beside('{page_addr(PageCounter + 1), page_addr(PageCounter256 + 1)}, 4, 1'b0,
                     "overflowing table write beside two sweeps");
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the table page's sweep");
  $display("table write: %0d lines of the table page rewritten after the overflowing table write",
           table_page_writes(since));
  if (table_page_writes(since) < 63) begin
    report.fail($sformatf("table write: the overflowing table write left %0d lines of its page swept, expected 63",
                          table_page_writes(since)));
  end

  // With the page cache emptied first, every sweep line left has to walk
  // the line that the table write then takes.
  table_write_beside('{page_addr(PageCounter + 2), page_addr(PageCounter256 + 2)}, 4, 1'b1,
                     "table write after invalidation beside two sweeps");
  check_log("table write beside sweeps");
  check_image("table write beside sweeps");
  monitor_summary("table write beside sweeps");
endtask

// Sweep traffic at m_axi under saturated user traffic. Bypass requests come
// from initiators that send nothing else, so a bypass request is waiting at
// the memory port from its idle-path latency after its s_axi handshake until
// it appears on m_axi, as in test-top-mdcap-share. A waiting bypass AW is
// held, not waiting, while m_axi W still owes beats of AWs already issued,
// and no engine AW may leave then.
int reenc_limit;
bit reenc_running;
int reenc_w_owed;
int reenc_hold_cycles;
int reenc_passed;
int reenc_most_passed;
longint reenc_protected_aw[$];
line_idx_t reenc_protected_line[$];
longint reenc_protected_left;
bit reenc_stop;
int reenc_busy;
addr_t reenc_page;
longint reenc_latency[2];
longint reenc_fastest[2];
longint reenc_pending[2][$];
int reenc_first_beat[$];
int reenc_beats;
longint reenc_w_times[$];
longint reenc_left[2];
bit reenc_flags[2][$];
string reenc_recent[2][$];
int reenc_worst[2];
int reenc_capped[2];
int reenc_met[2];
int reenc_tags[2][4];
int reenc_page_tags[2][4];
int reenc_bypass_done;
longint reenc_bypass_slowest;

function void reenc_clear();
  for (int channel = 0; channel < 2; channel++) begin
    reenc_pending[channel].delete();
    reenc_flags[channel].delete();
    reenc_left[channel] = 0;
    reenc_worst[channel] = 0;
    reenc_capped[channel] = 0;
    reenc_met[channel] = 0;
    for (int tag = 0; tag < 4; tag++) begin
      reenc_tags[channel][tag] = 0;
      reenc_page_tags[channel][tag] = 0;
    end
  end
  reenc_first_beat.delete();
  reenc_beats = 0;
  reenc_w_times.delete();
  reenc_bypass_done = 0;
  reenc_bypass_slowest = 0;
  reenc_hold_cycles = 0;
  reenc_passed = 0;
  reenc_most_passed = 0;
  reenc_protected_aw.delete();
  reenc_protected_line.delete();
  reenc_protected_left = 0;
endfunction

// cycle from which the oldest bypass request waits at the port, or -1; a
// bypass AW also waits for the W beat before its own
function longint reenc_ready(int channel);
  longint ready;
  int first;
  if (reenc_pending[channel].size() == 0) return -1;
  ready = reenc_pending[channel][0] + reenc_latency[channel] + 1;
  if (reenc_left[channel] + 2 > ready) ready = reenc_left[channel] + 2;
  if (channel == 1) begin
    // A protected AW accepted earlier holds the bypass AW until a write
    // tracker takes it. That is not seen from outside, so the hold is taken
    // to last until the protected write's own AW has left on m_axi.
    if (reenc_protected_aw.size() > 0 && reenc_protected_aw[0] < reenc_pending[1][0]) return -1;
    if (reenc_protected_left + reenc_latency[1] + 1 > ready) begin
      ready = reenc_protected_left + reenc_latency[1] + 1;
    end
    first = reenc_first_beat[0];
    if (first > 0) begin
      if (reenc_w_times.size() < first) return -1;
      if (reenc_w_times[first-1] + reenc_latency[1] + 1 > ready) begin
        ready = reenc_w_times[first-1] + reenc_latency[1] + 1;
      end
    end
    ready += ShareWriteMargin;
  end
  return ready;
endfunction

function void reenc_take(int channel, int tag, addr_t addr);
  longint ready;
  bit waiting;
  bit held;
  bit counted;
  int in_window;
  string name;
  name = channel ? "AW" : "AR";
  ready = reenc_ready(channel);
  waiting = ready >= 0 && ctl.cycle >= ready;
  held = channel == 1 && waiting && reenc_w_owed > 0;
  counted = tag inside {2, 3} && waiting && !held;
  if (held && tag != 0) begin
    report.fail($sformatf("sweep share: class %0d AW to %0h at cycle %0d while a bypass AW waited for %0d W beats of earlier AWs",
                          tag, addr, ctl.cycle, reenc_w_owed));
  end
  reenc_tags[channel][tag]++;
  if (channel == 1 && tag == 1) begin
    foreach (reenc_protected_line[k]) begin
      if (reenc_protected_line[k] == line_idx_t'(addr >> 6)) begin
        reenc_protected_aw.delete(k);
        reenc_protected_line.delete(k);
        reenc_protected_left = ctl.cycle;
        break;
      end
    end
  end
  if ((addr & ~addr_t'(4095)) == reenc_page) reenc_page_tags[channel][tag]++;
  if (tag == 3 && (addr & ~addr_t'(4095)) != reenc_page) begin
    report.fail($sformatf("sweep share: re-encryption %s to %0h outside the page under sweep",
                          name, addr));
  end
  // round robin over the four classes lets at most three AWs pass a
  // waiting bypass AW
  if (channel == 1 && tag != 0 && waiting) begin
    reenc_passed++;
    if (reenc_passed > reenc_most_passed) reenc_most_passed = reenc_passed;
    if (reenc_passed == 4) begin
      report.fail($sformatf("sweep share: fourth AW (class %0d to %0h) at cycle %0d while a bypass AW waited from %0d",
                            tag, addr, ctl.cycle, ready));
    end
  end
  if (counted) reenc_capped[channel]++;
  if (counted && tag == 3) reenc_met[channel]++;
  reenc_flags[channel].push_back(counted);
  if (reenc_flags[channel].size() > 16) void'(reenc_flags[channel].pop_front());
  reenc_recent[channel].push_back($sformatf("%0d class %0d to %0h%s%s", ctl.cycle, tag, addr,
                                            waiting ? $sformatf(", bypass waiting from %0d", ready)
                                                    : "",
                                            held ? ", held for the W drain" : ""));
  if (reenc_recent[channel].size() > 16) void'(reenc_recent[channel].pop_front());
  in_window = 0;
  foreach (reenc_flags[channel][k]) in_window += reenc_flags[channel][k];
  if (in_window > reenc_limit && in_window > reenc_worst[channel]) begin
    foreach (reenc_recent[channel][k]) begin
      $display("sweep share: %s window, %s", name, reenc_recent[channel][k]);
    end
    report.fail($sformatf("sweep share: %0d metadata and re-encryption requests in 16 on %s while a bypass request waited, limit %0d, at cycle %0d",
                          in_window, name, reenc_limit, ctl.cycle));
  end
  if (in_window > reenc_worst[channel]) reenc_worst[channel] = in_window;
  if (tag != 0) return;
  if (reenc_pending[channel].size() == 0) begin
    report.fail($sformatf("sweep share: bypass %s to %0h that the monitor never saw accepted",
                          name, addr));
    return;
  end
  if (ctl.cycle - reenc_pending[channel][0] < reenc_fastest[channel]) begin
    reenc_fastest[channel] = ctl.cycle - reenc_pending[channel][0];
  end
  void'(reenc_pending[channel].pop_front());
  if (channel == 1) begin
    void'(reenc_first_beat.pop_front());
    reenc_passed = 0;
  end
  reenc_left[channel] = ctl.cycle;
endfunction

task reenc_monitor();
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (!reenc_running) begin
      if (m_vif.wvalid && m_vif.wready) reenc_w_owed--;
      if (m_vif.awvalid && m_vif.awready) reenc_w_owed += int'(m_vif.awlen) + 1;
      continue;
    end
    if (s_vif.arvalid && s_vif.arready && model.region_of(s_vif.araddr) == RegionBypass) begin
      reenc_pending[0].push_back(ctl.cycle);
    end
    if (s_vif.awvalid && s_vif.awready) begin
      if (model.region_of(s_vif.awaddr) == RegionBypass) begin
        reenc_pending[1].push_back(ctl.cycle);
        reenc_first_beat.push_back(reenc_beats);
      end else if (model.region_of(s_vif.awaddr) == RegionProtected) begin
        reenc_protected_aw.push_back(ctl.cycle);
        reenc_protected_line.push_back(line_idx_t'(s_vif.awaddr >> 6));
      end
      reenc_beats += int'(s_vif.awlen) + 1;
    end
    if (s_vif.wvalid && s_vif.wready) reenc_w_times.push_back(ctl.cycle);
    if (m_vif.wvalid && m_vif.wready) reenc_w_owed--;
    if (reenc_ready(1) >= 0 && ctl.cycle >= reenc_ready(1) && reenc_w_owed > 0) begin
      reenc_hold_cycles++;
    end
    if (m_vif.arvalid && m_vif.arready) begin
      reenc_take(0, int'((m_vif.arid >> sid_width) & 3), m_vif.araddr);
    end
    if (m_vif.awvalid && m_vif.awready) begin
      reenc_take(1, int'((m_vif.awid >> sid_width) & 3), m_vif.awaddr);
      reenc_w_owed += int'(m_vif.awlen) + 1;
    end
  end
endtask

// one-line bypass requests, up to 24 in flight, until reenc_stop
task reenc_bypass_stream(int initiator, bit write);
  ang_axi_txn txns[$];
  ang_axi_txn txn;
  int n;
  n = 0;
  while (!reenc_stop) begin
    for (int k = txns.size() - 1; k >= 0; k--) begin
      if (txns[k].done_time < 0) continue;
      if (txns[k].done_time - txns[k].accept_time > reenc_bypass_slowest) begin
        reenc_bypass_slowest = txns[k].done_time - txns[k].accept_time;
      end
      reenc_bypass_done++;
      txns.delete(k);
    end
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
    if (txns[0].done_time >= 0) void'(txns.pop_front());
    else @(posedge ctl.clk);
  end
  reenc_busy--;
endtask

// full-line counter-mode writes to pages beside the swept one, up to 16 in
// flight, each line written a few times at most
task reenc_counter_writes(int initiator, addr_t pages[$]);
  ang_axi_txn txns[$];
  ang_axi_txn txn;
  int n;
  n = 0;
  while (!reenc_stop) begin
    for (int k = txns.size() - 1; k >= 0; k--) begin
      if (txns[k].done_time >= 0) txns.delete(k);
    end
    if (txns.size() < 16) begin
      txn = full_write(initiator, pages[n % pages.size()] +
                       addr_t'((n / pages.size() * 7 + initiator * 32) % 64) * 64, 1);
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
  reenc_busy--;
endtask

// The memory holds both address channels low now and then, so that every
// class queues inside the engine, and takes half the requests otherwise.
task reenc_ready_pulses();
  while (!reenc_stop) begin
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

task sweep_share_phase(int share, addr_t page, addr_t hot, addr_t others[$], bit data);
  addr_t pages[$];
  longint span;
  int done_before;
  string label;
  label = $sformatf("SHARE %0d%s", share, data ? " with data writes" : "");
  apb.write(RegMdcap, share);
  reenc_limit = share == 0 ? 1 : share;
  reenc_page = page;
  reenc_clear();
  pages = '{page};
  start_watch(pages);
  reenc_running = 1'b1;
  reenc_stop = 1'b0;
  reenc_busy = data ? 7 : 5;
  fork
    reenc_bypass_stream(0, 1'b0);
    reenc_bypass_stream(1, 1'b0);
    reenc_bypass_stream(4, 1'b1);
    reenc_bypass_stream(5, 1'b1);
    reenc_ready_pulses();
  join_none
  if (data) begin
    fork
      reenc_counter_writes(2, others);
      reenc_counter_writes(3, others);
    join_none
  end

  // the page overflows once the traffic has filled the queues
  cycles(600);
  done_before = reenc_bypass_done;
  access_line(1'b1, hot, 6);
  wait_moved(page, 64, {"sweep under saturated traffic, ", label});
  span = last_moved(page) - first_moved(page);
  reenc_stop = 1'b1;
  while (reenc_busy > 1) @(posedge ctl.clk);
  wait_idle();
  reenc_running = 1'b0;
  watching = 1'b0;
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweep");

  for (int channel = 0; channel < 2; channel++) begin
    $display("measure: sweep share at m_axi %s, %s: requests by class %0d/%0d/%0d/%0d, to the swept page %0d/%0d/%0d/%0d, %0d capped requests while a bypass request waited (%0d re-encryption), at most %0d in any 16 (limit %0d)",
             channel ? "AW" : "AR", label, reenc_tags[channel][0], reenc_tags[channel][1],
             reenc_tags[channel][2], reenc_tags[channel][3], reenc_page_tags[channel][0],
             reenc_page_tags[channel][1], reenc_page_tags[channel][2],
             reenc_page_tags[channel][3], reenc_capped[channel], reenc_met[channel],
             reenc_worst[channel], reenc_limit);
  end
  $display("measure: sweep share, %s: %0d cycles with a bypass AW held for the W drain, at most %0d AWs passed a waiting bypass AW",
           label, reenc_hold_cycles, reenc_most_passed);
  $display("measure: sweep share, %s: sweep took %0d cycles, %0d bypass requests completed meanwhile, slowest %0d cycles",
           label, span, reenc_bypass_done - done_before, reenc_bypass_slowest);

  // Sweep lines read and write under the re-encryption class and the
  // overflowing write under the data class. The other lines of the page
  // see no user traffic.
  if (reenc_page_tags[0][3] < 63 || reenc_page_tags[1][3] < 63) begin
    report.fail($sformatf("sweep share: %0d reads and %0d writes of the swept page under the re-encryption class, expected 63 each",
                          reenc_page_tags[0][3], reenc_page_tags[1][3]));
  end
  if (reenc_page_tags[0][1] != 0 || reenc_page_tags[1][1] != 1) begin
    report.fail($sformatf("sweep share: %0d reads and %0d writes of the swept page under the data class, expected 0 and 1",
                          reenc_page_tags[0][1], reenc_page_tags[1][1]));
  end
  if (reenc_met[0] + reenc_met[1] == 0) begin
    report.fail("sweep share: no re-encryption request met a waiting bypass request");
  end
  if (reenc_bypass_done == done_before) begin
    report.fail("sweep share: no bypass request completed while the page was under sweep");
  end
endtask

task test_sweep_share();
  addr_t pages[$];
  addr_t others[$];
  require_tree();
  bring_up();
  check_log("bring-up");
  ddr.set_ideal();
  port.set_ideal();
  pages = '{page_addr(PageCounter + 5), page_addr(PageCounter + 7), page_addr(PageCounter + 3)};
  others = '{page_addr(PageCounter + 1), page_addr(PageCounter + 2), page_addr(PageCounter + 4),
             page_addr(PageCounter + 6)};
  foreach (pages[p]) send(full_write(p, pages[p], 64));
  wait_idle();
  raise_minors('{pages[0] + 12'h140, pages[1] + 12'h140, pages[2] + 12'h140});

  // idle latency of the bypass path on each channel
  reenc_clear();
  reenc_limit = 16;
  reenc_latency = '{0, 0};
  reenc_fastest = '{1000, 1000};
  reenc_running = 1'b1;
  fork
    reenc_monitor();
  join_none
  for (int n = 0; n < 4; n++) begin
    send_and_wait(make_txn(0, 1'b0, BypassBase + addr_t'(n) * 64, 0, 6, BurstIncr));
    send_and_wait(full_write(4, BypassBase + 48'h4_0000 + addr_t'(n) * 64, 1));
  end
  wait_idle();
  reenc_running = 1'b0;
  reenc_latency = reenc_fastest;
  $display("sweep share: bypass path %0d cycles on AR and %0d on AW when idle", reenc_latency[0],
           reenc_latency[1]);

  sweep_share_phase(4, pages[0], pages[0] + 12'h140, others, 1'b0);
  sweep_share_phase(0, pages[1], pages[1] + 12'h140, others, 1'b0);
  sweep_share_phase(4, pages[2], pages[2] + 12'h140, others, 1'b1);
  check_log("sweep share");
  check_image("sweep share");
  monitor_summary("sweep share");
endtask

// overflows a page at its line 0 and returns the cycles from the
// overflowing write's B until every line is in memory under the new major
task time_sweep(addr_t page, bit traffic, output longint span);
  addr_t pages[$];
  ang_axi_txn overflow;
  pages = '{page};
  start_watch(pages);
  overflow = full_write(0, page, 1);
  port.push(overflow);
  if (traffic) begin
    for (int round = 0; round < 4; round++) begin
      send(make_txn(1, 1'b0, page, 63, 6, BurstIncr));
      send(full_write(2, page + addr_t'(round * 16 + 3) * 64, 1));
      send(full_write(3, page + addr_t'(round * 16 + 11) * 64, 1));
    end
  end
  while (overflow.done_time < 0) @(posedge ctl.clk);
  wait_moved(page, 64, traffic ? "sweep with traffic" : "quiet sweep");
  wait_idle();
  watching = 1'b0;
  span = last_moved(page) - overflow.done_time;
endtask

task test_sweep_time();
  addr_t quiet;
  addr_t busy;
  addr_t hots[$];
  longint quiet_span;
  longint busy_span;
  require_tree();
  bring_up();
  ddr.set_ideal();
  port.set_ideal();
  quiet = page_addr(PageCounter + 2);
  busy = page_addr(PageCounter + 4);
  send(full_write(0, quiet, 64));
  send(full_write(1, busy, 64));
  wait_idle();
  hots = '{quiet, busy};
  raise_minors(hots);
  time_sweep(quiet, 1'b0, quiet_span);
  time_sweep(busy, 1'b1, busy_span);
  $display("measure sweep: whole page without other traffic, %0d cycles from the overflowing write's B until memory holds all 64 lines under the new major",
           quiet_span);
  $display("measure sweep: whole page under four whole-page reads and eight line writes to it, %0d cycles on the same definition",
           busy_span);
  check_log("sweep time");
  check_image("sweep time");
  monitor_summary("sweep time");
endtask

task run_sweep_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "sweep_traffic": test_sweep_traffic();
    "sweep_two_pages": test_sweep_two_pages();
    "sweep_tamper": test_sweep_tamper();
    "sweep_retire": test_sweep_retire();
    "sweep_time": test_sweep_time();
    "sweep_overflow_again": test_sweep_overflow_again();
    "sweep_random": test_sweep_random();
    "sweep_tamper_contain": test_sweep_tamper_contain();
    "sweep_page_init": test_sweep_page_init();
    "sweep_read_error": test_sweep_read_error();
    "sweep_init_first": test_sweep_init_first();
    "sweep_table_write": test_sweep_table_write();
    "sweep_share": test_sweep_share();
    "sweep_write_error": test_sweep_write_error();
    "sweep_init_first_fail": test_sweep_init_first_fail();
    default: found = 1'b0;
  endcase
endtask
