// re-encryption sweeps

// cycle at which each watched line was first seen in memory under a new major
longint moved_at[line_idx_t];
bit watching;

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
  bit [63:0] unused;
  line_t frozen[64];
  int moved_at_push;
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
  command(CmdKeyRetire, '0, '0, '0, KeyCounterRetire, 1'b0, CodeOk, unused);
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
  drain_log_type(ErrKeyInvalid, KeyCounterRetire);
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
    default: found = 1'b0;
  endcase
endtask
