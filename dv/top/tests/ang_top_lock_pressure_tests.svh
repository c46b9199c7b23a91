// line locks under page-strided traffic, metadata write-back pressure, two
// sweeps at once and full tracker pools

// Strided traffic runs over the 96 thrash pages. Each run of requests starts
// at one of a few line offsets and steps by 4 KiB or 2 KiB, so lines of many
// pages at the same offset (and, at 2 KiB, the offset 32 lines on) are in
// flight together, from eight IDs.
localparam int StrideIds = 8;
localparam int StrideGenerators = 4;
localparam int StrideRequests = 90;
localparam int StrideRunShortest = 8;
localparam int StrideRunLongest = 24;
localparam int StrideMostLines = 8;
localparam int StrideWritePercent = 40;
localparam int StridePartialPercent = 33;
localparam int StrideOutstanding = 48;
localparam int StrideHotLine = 62;

int stride_offsets[$] = '{0, 4, 8, 16};
int stride_pages[$];
ang_axi_txn stride_txns[$];

function bit is_counter_block(addr_t addr);
  addr_t first;
  first = meta_base + (addr_t'(1) << (prot_log2 - 3));
  return addr >= first && addr < first + (addr_t'(1) << (prot_log2 - 6));
endfunction

function int counter_block_writebacks();
  int total;
  total = 0;
  foreach (progress_meta_writes[addr]) begin
    if (is_counter_block(addr)) total += progress_meta_writes[addr];
  end
  return total;
endfunction

function int metadata_writes();
  int total;
  total = 0;
  foreach (progress_meta_writes[addr]) total += progress_meta_writes[addr];
  return total;
endfunction

// longest run of cycles in which an s_axi AR or AW was offered and not taken
longint stride_ar_stall;
longint stride_ar_stall_at;
longint stride_aw_stall;
longint stride_aw_stall_at;
bit stride_stall_running;

task stride_stall_watch();
  longint ar_run;
  longint aw_run;
  ar_run = 0;
  aw_run = 0;
  forever begin
    @(posedge ctl.clk);
    if (s_vif.arvalid && !s_vif.arready) ar_run++;
    else ar_run = 0;
    if (s_vif.awvalid && !s_vif.awready) aw_run++;
    else aw_run = 0;
    if (ar_run > stride_ar_stall) begin
      stride_ar_stall = ar_run;
      stride_ar_stall_at = ctl.cycle;
    end
    if (aw_run > stride_aw_stall) begin
      stride_aw_stall = aw_run;
      stride_aw_stall_at = ctl.cycle;
    end
  end
endtask

function void stride_stall_clear();
  stride_ar_stall = 0;
  stride_aw_stall = 0;
  stride_ar_stall_at = -1;
  stride_aw_stall_at = -1;
endfunction

function string stride_stall_text();
  return $sformatf("s_axi AR offered and not taken for up to %0d cycles (ending at %0d), AW for up to %0d (ending at %0d)",
                   stride_ar_stall, stride_ar_stall_at, stride_aw_stall, stride_aw_stall_at);
endfunction

// the line that lies position bytes past the run's first line, wrapping
// over the page list
function addr_t stride_addr(int first_page, int first_line, int position);
  int page;
  page = (first_page + position / 4096) % stride_pages.size();
  return page_addr(stride_pages[page]) + addr_t'(first_line) * 64 + addr_t'(position % 4096);
endfunction

function ang_axi_txn stride_burst(int initiator, addr_t addr, int lines, bit write);
  ang_axi_txn txn;
  if (write) begin
    txn = full_write(initiator, addr, lines);
    if (chance(StridePartialPercent)) begin
      txn.wstrb[$urandom_range(lines - 1, 0)] = {$urandom(), $urandom()};
    end
  end else begin
    txn = make_txn(initiator, 1'b0, addr, lines - 1, 6, BurstIncr);
  end
  txn.id = TbIdWidth'($urandom_range(StrideIds - 1, 0));
  return txn;
endfunction

task stride_stream(int initiator, int count);
  ang_axi_txn txn;
  int step;
  int lines;
  int first_line;
  int first_page;
  int run;
  int sent;
  sent = 0;
  while (sent < count) begin
    step = chance(50) ? 4096 : 2048;
    lines = $urandom_range(StrideMostLines, 1);
    first_line = stride_offsets[$urandom_range(stride_offsets.size() - 1, 0)];
    first_page = $urandom_range(stride_pages.size() - 1, 0);
    run = $urandom_range(StrideRunLongest, StrideRunShortest);
    for (int n = 0; n < run && sent < count; n++) begin
      txn = stride_burst(initiator, stride_addr(first_page, first_line, n * step), lines,
                         chance(StrideWritePercent));
      stride_txns.push_back(txn);
      send_tracked(txn);
      sent++;
    end
  end
  active_generators--;
endtask

// slow B in phase 0, a long and variable latency in phase 1, AW and W
// backpressure in both
task stride_memory(int phase);
  ddr.set_ideal();
  port.set_ideal();
  port.r_ready_percent = 90;
  ddr.ar_ready_percent = 70;
  ddr.aw_ready_percent = 40;
  ddr.w_ready_percent = 40;
  ddr.r_valid_percent = 80;
  if (phase % 2 == 0) begin
    ddr.jitter = 60;
    ddr.b_valid_percent = 8;
  end else begin
    ddr.latency = 300;
    ddr.jitter = 200;
    ddr.b_valid_percent = 25;
  end
endtask

// MAC lines that the write bursts store to, one for each burst and MAC line
function int mac_stores(ang_axi_txn txns[$]);
  bit seen[addr_t];
  int total;
  total = 0;
  foreach (txns[n]) begin
    if (!txns[n].write) continue;
    seen.delete();
    foreach (txns[n].ops[i]) seen[model.mac_line_addr(addr_t'(txns[n].ops[i].line) << 6)] = 1'b1;
    total += seen.size();
  end
  return total;
endfunction

function int write_bursts(ang_axi_txn txns[$]);
  int total;
  total = 0;
  foreach (txns[n]) total += txns[n].write;
  return total;
endfunction

function int line_ops(ang_axi_txn txns[$], bit write);
  int total;
  total = 0;
  foreach (txns[n]) if (txns[n].write == write) total += txns[n].ops.size();
  return total;
endfunction

function int user_beats(ang_axi_txn txns[$]);
  int total;
  total = 0;
  foreach (txns[n]) total += txns[n].beats();
  return total;
endfunction

// Nothing bounds a request here but the testbench's stall watchdog, so the
// phase waits for its last response and the latencies are only reported.
task stride_wait();
  while (active_generators > 0 || phase_open() > 0) cycles(16);
endtask

task stride_phase(int phase, string label);
  longint start;
  int meta_before;
  int mac_before;
  int block_before;
  int writes;
  int reads;
  stride_memory(phase);
  max_outstanding = StrideOutstanding;
  phase_txns.delete();
  stride_txns.delete();
  mac_before = mac_writebacks();
  block_before = counter_block_writebacks();
  meta_before = metadata_writes();
  stride_stall_clear();
  start = ctl.cycle;
  active_generators = StrideGenerators;
  for (int i = 0; i < StrideGenerators; i++) begin
    fork
      automatic int index = i;
      stride_stream(index, StrideRequests);
    join_none
  end
  stride_wait();
  writes = line_ops(stride_txns, 1'b1);
  reads = line_ops(stride_txns, 1'b0);
  $display("measure: %s, %0d requests with %0d read and %0d write line operations in %0d cycles, %0.3f user beats per cycle, longest %0d cycles from address handshake to last R or B, median %0d",
           label, stride_txns.size(), reads, writes, ctl.cycle - start,
           real'(user_beats(stride_txns)) / real'(ctl.cycle - start), worst_latency(stride_txns),
           median_latency(stride_txns));
  $display("measure: %s, %s", label, stride_stall_text());
  // Nearly every store should evict a dirty line of its kind from the 8 KiB
  // cache, so fewer write-backs than half the MAC-line stores, or than a
  // quarter of the write bursts for counter blocks, mean the case was missed.
  if (tree_build) begin
    $display("measure: %s, %0d MAC-line write-backs for %0d MAC-line stores, %0d counter-block write-backs for %0d write bursts",
             label, mac_writebacks() - mac_before, mac_stores(stride_txns),
             counter_block_writebacks() - block_before, write_bursts(stride_txns));
    if (mac_writebacks() - mac_before < mac_stores(stride_txns) / 2 ||
        counter_block_writebacks() - block_before < write_bursts(stride_txns) / 4) begin
      report.fail($sformatf("%s: %0d MAC-line and %0d counter-block write-backs, so the metadata cache was not under write-back pressure",
                            label, mac_writebacks() - mac_before,
                            counter_block_writebacks() - block_before));
    end
  end else begin
    $display("measure: %s, %0d MAC-line writes at m_axi for %0d line writes", label,
             metadata_writes() - meta_before, writes);
  end
  ddr.set_ideal();
  port.set_ideal();
  wait_idle();
endtask

// minimal build: three XTS pages to each write-once page, all initialized
task stride_minimal_pages();
  bit [7:0] entry;
  bit [63:0] data;
  for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) begin
    entry = page % 4 == 3 ? {2'd3, 6'd3} : {2'd1, 6'd1};
    data[8*(page%8)+:8] = entry;
    if (page % 8 == 7) table_write(table_base + addr_t'(page & ~7), data, 8'hff);
  end
  invalidate_pages();
  for (int page = ThrashFirst + 3; page < ThrashFirst + ThrashPages; page += 4) begin
    page_init(page_addr(page), 1'b0);
  end
endtask

task stride_start();
  if (tree_build && mcache_kib != 8) begin
    report.fail($sformatf("test %s needs the 8 KiB metadata cache", test_name));
    finish_test();
  end
  watchdog_cycles = LongWatchdog;
  bring_up();
  if (tree_build) prepare_thrash();
  else stride_minimal_pages();
  stride_pages.delete();
  for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) stride_pages.push_back(page);
  start_progress_watch();
  if (!stride_stall_running) begin
    stride_stall_running = 1'b1;
    fork
      stride_stall_watch();
    join_none
  end
  check_log("strided traffic set-up");
  apb.write(RegRetryCount, 32'h0);
  model.retry_count = 0;
endtask

// every line of the strided pages read back, then the log and memory
task stride_read_back(string what, bit any_order);
  ddr.set_ideal();
  port.set_ideal();
  foreach (stride_pages[p]) begin
    send(make_txn(p % 4, 1'b0, page_addr(stride_pages[p]), 63, 6, BurstIncr));
  end
  wait_idle();
  if (any_order) check_log_any(what);
  else check_log(what);
  expect_counters(what);
  check_image(what);
  if (tree_build) monitor_summary(what);
endtask

task test_stride_pressure();
  stride_start();
  stride_phase(0, "strided traffic, slow B");
  check_log_any("strided traffic, slow B");
  expect_counters("strided traffic, slow B");
  stride_phase(1, "strided traffic, long latency");
  stride_read_back("strided traffic", 1'b1);
endtask

// The same traffic while metadata write-backs fail. Sixteen MAC lines and
// eight counter blocks fail on their first write only, so the second issue
// passes and nothing is logged. Two MAC lines and two counter blocks fail on
// both issues and are logged as type 6. They fit the four-entry buffer
// together (two MAC lines at most), so none is dropped and the data under
// them stays readable.
localparam int StrideFailOnceMacs = 16;
localparam int StrideFailOnceBlocks = 8;
localparam int StrideFailTwice = 2;

addr_t stride_once[$];
addr_t stride_twice[$];
addr_t stride_stored[$];

task stride_fail_lines();
  addr_t line;
  for (int n = 0; n < StrideFailOnceMacs; n++) begin
    line = counter_line(ThrashFirst + 5 * n, n % 2 ? 32 + stride_offsets[n % 4] : stride_offsets[n % 4]);
    stride_stored.push_back(line);
    stride_once.push_back(model.mac_line_addr(line));
  end
  for (int n = 0; n < StrideFailOnceBlocks; n++) begin
    line = counter_line(ThrashFirst + 2 + 11 * n, stride_offsets[n % 4] + 1);
    stride_stored.push_back(line);
    stride_once.push_back(model.counter_block_addr(line));
  end
  for (int n = 0; n < StrideFailTwice; n++) begin
    line = counter_line(ThrashFirst + 7 + 41 * n, 32 * n);
    stride_stored.push_back(line);
    stride_twice.push_back(model.mac_line_addr(line));
    line = counter_line(ThrashFirst + 9 + 43 * n, 32 * n + 2);
    stride_stored.push_back(line);
    stride_twice.push_back(model.counter_block_addr(line));
  end
  foreach (stride_once[n]) begin
    failed_watch[stride_once[n]] = 1'b1;
    model.write_error_budget[line_idx_t'(stride_once[n] >> 6)] = 1;
  end
  foreach (stride_twice[n]) begin
    failed_watch[stride_twice[n]] = 1'b1;
    model.write_error_budget[line_idx_t'(stride_twice[n] >> 6)] = 2;
  end
endtask

function int stride_written(addr_t addr);
  meta_write_t list[$];
  writes_of_line(addr, list);
  return list.size();
endfunction

// A line that failed once has a passing second issue next, and a line that
// failed twice is logged once.
task stride_check_failed(string what);
  meta_write_t list[$];
  int once_seen;
  int twice_seen;
  once_seen = 0;
  twice_seen = 0;
  foreach (stride_once[n]) begin
    writes_of_line(stride_once[n], list);
    if (list.size() == 0) continue;
    once_seen++;
    if (!list[0].failed || list.size() < 2 || list[1].failed || list[1].b < 0) begin
      report.fail($sformatf("%s: metadata line %0h failing its first write-back has %0d writes at m_axi (first %s), expected a passing second issue",
                            what, stride_once[n], list.size(),
                            list[0].failed ? "failed" : "passed"));
    end
  end
  foreach (stride_twice[n]) begin
    writes_of_line(stride_twice[n], list);
    if (list.size() == 0) begin
      report.fail($sformatf("%s: metadata line %0h was never written back, so its failures were not reached",
                            what, stride_twice[n]));
      continue;
    end
    if (list.size() < 2 || !list[0].failed || !list[1].failed) begin
      report.fail($sformatf("%s: metadata line %0h has %0d writes at m_axi, expected two failed ones first",
                            what, stride_twice[n], list.size()));
      continue;
    end
    twice_seen++;
    model.expect_log(ErrMetaWrite, 1'b1, 1'b0, 0, stride_twice[n]);
    // no time is given for the write from the buffer, so it is only reported
    if (is_mac_line(stride_twice[n])) begin
      $display("measure: %s, buffered MAC line %0h written %0d times, the last %s", what,
               stride_twice[n], list.size(), list[$].failed ? "failed" : "with OKAY");
    end
  end
  $display("measure: %s, %0d of %0d lines failing once written back, %0d of %0d failing twice",
           what, once_seen, stride_once.size(), twice_seen, stride_twice.size());
  if (once_seen < stride_once.size() / 2) begin
    report.fail($sformatf("%s: only %0d of %0d lines that fail once were written back", what,
                          once_seen, stride_once.size()));
  end
endtask

task test_stride_fail_pressure();
  require_tree();
  stride_start();
  fork
    failed_write_monitor();
  join_none
  stride_fail_lines();

  // one store under each, then the strided traffic evicts them
  foreach (stride_stored[n]) send(full_write(n % 4, stride_stored[n], 1));
  wait_idle();
  stride_phase(0, "strided traffic with failing write-backs, slow B");
  stride_phase(1, "strided traffic with failing write-backs, long latency");
  foreach (stride_twice[n]) begin
    if (stride_written(stride_twice[n]) < 2) begin
      thrash(1);
      break;
    end
  end
  cycles(2000);
  stride_check_failed("strided traffic with failing write-backs");
  stride_read_back("strided traffic with failing write-backs", 1'b1);
endtask

// Two pages of the strided set overflow together, so both sweep contexts
// run at once, while the strided traffic goes on and directed one-line
// requests go to both pages and to other pages at the same line offsets.
// A directed request counts as swept when memory held its line under the
// new major at acceptance.
localparam int SweepDirectedGap = 12;

bit sweep_directing;
ang_axi_txn sweep_directed[$];

function addr_t stride_line_offset();
  int line;
  line = stride_offsets[$urandom_range(stride_offsets.size() - 1, 0)] +
         $urandom_range(StrideMostLines - 1, 0);
  if (chance(50)) line += 32;
  return addr_t'(line) * 64;
endfunction

// The directed requests skip the testbench's outstanding limit, which the
// strided generators keep full, and are paced by their own open count.
localparam int SweepDirectedOpen = 6;

function int sweep_directed_open();
  int open;
  open = 0;
  foreach (sweep_directed[n]) open += sweep_directed[n].done_time < 0;
  return open;
endfunction

task sweep_direct(addr_t pages[$]);
  ang_axi_txn txn;
  addr_t offset;
  addr_t other;
  int turn;
  turn = 0;
  while (sweep_directing) begin
    if (sweep_directed_open() < SweepDirectedOpen) begin
      offset = stride_line_offset();
      other = page_addr(stride_pages[$urandom_range(stride_pages.size() - 1, 0)]);
      foreach (pages[p]) begin
        txn = stride_burst(3, pages[p] + offset, 1, turn % 2);
        sweep_directed.push_back(txn);
        phase_txns.push_back(txn);
        port.push(txn);
      end
      txn = stride_burst(3, other + offset, 1, turn % 2 == 0);
      phase_txns.push_back(txn);
      port.push(txn);
      turn++;
    end
    cycles(SweepDirectedGap);
  end
  active_generators--;
endtask

task sweep_round(int round, int first, int second);
  addr_t pages[$];
  addr_t hots[$];
  ang_axi_txn overflows[$];
  ang_axi_txn txn;
  int counts[2][2][2];
  longint latest_start;
  longint earliest_end;
  line_idx_t line;
  int page;
  bit swept;
  string what;
  what = $sformatf("two sweeps under strided traffic, round %0d", round);
  pages = '{page_addr(first), page_addr(second)};
  foreach (pages[p]) hots.push_back(pages[p] + addr_t'(StrideHotLine) * 64);
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = StrideOutstanding;
  raise_minors(hots);
  start_watch(pages);

  stride_memory(round);
  phase_txns.delete();
  stride_txns.delete();
  sweep_directed.delete();
  stride_stall_clear();
  active_generators = StrideGenerators + 1;
  sweep_directing = 1'b1;
  for (int i = 0; i < StrideGenerators; i++) begin
    fork
      automatic int index = i;
      stride_stream(index, StrideRequests);
    join_none
  end
  fork
    sweep_direct(pages);
  join_none
  cycles(400);
  foreach (hots[p]) begin
    txn = full_write(p, hots[p], 1);
    txn.id = TbIdWidth'(p);
    overflows.push_back(txn);
    port.push(txn);
  end
  while (moved_lines(pages[0]) < 64 || moved_lines(pages[1]) < 64) cycles(16);
  sweep_directing = 1'b0;
  stride_wait();
  ddr.set_ideal();
  port.set_ideal();
  wait_idle();
  poll(RegStatus, 32'h4, 32'h4, 2000, {what, ": STATUS.IDLE after the sweeps"});
  watching = 1'b0;

  latest_start = 0;
  earliest_end = -1;
  foreach (pages[p]) begin
    $display("measure: %s, page %0h under the new major from cycle %0d to %0d (%0d cycles), overflowing write accepted at %0d",
             what, pages[p], first_moved(pages[p]), last_moved(pages[p]),
             last_moved(pages[p]) - first_moved(pages[p]), overflows[p].accept_time);
    if (first_moved(pages[p]) > latest_start) latest_start = first_moved(pages[p]);
    if (earliest_end < 0 || last_moved(pages[p]) < earliest_end) earliest_end = last_moved(pages[p]);
  end
  if (latest_start >= earliest_end) begin
    report.fail($sformatf("%s: the sweeps did not overlap (latest start %0d, earliest end %0d)",
                          what, latest_start, earliest_end));
  end

  foreach (sweep_directed[n]) begin
    line = sweep_directed[n].ops[0].line;
    page = (addr_t'(line) << 6) >= pages[1] && (addr_t'(line) << 6) < pages[1] + 4096;
    if (sweep_directed[n].accept_time < first_moved(pages[page]) ||
        sweep_directed[n].accept_time >= last_moved(pages[page])) continue;
    swept = moved_at.exists(line) && moved_at[line] <= sweep_directed[n].accept_time;
    counts[page][sweep_directed[n].write][swept]++;
  end
  foreach (pages[p]) begin
    $display("measure: %s, page %0h under sweep took reads of %0d unswept and %0d swept lines, writes of %0d unswept and %0d swept lines",
             what, pages[p], counts[p][0][0], counts[p][0][1], counts[p][1][0], counts[p][1][1]);
    if (counts[p][0][0] + counts[p][0][1] == 0 || counts[p][1][0] + counts[p][1][1] == 0) begin
      report.fail($sformatf("%s: page %0h took no directed read or no directed write while under sweep",
                            what, pages[p]));
    end
  end
  $display("measure: %s, %0d requests in all, longest %0d cycles from address handshake to last R or B, median %0d",
           what, phase_txns.size(), worst_latency(phase_txns), median_latency(phase_txns));
  $display("measure: %s, %s", what, stride_stall_text());
  check_log_any(what);
  expect_counters(what);
endtask

task test_stride_sweeps();
  require_tree();
  stride_start();
  start_data_watch();
  sweep_round(0, ThrashFirst + 10, ThrashFirst + 11);
  sweep_round(1, ThrashFirst + 40, ThrashFirst + 72);
  stride_read_back("two sweeps under strided traffic", 1'b0);
endtask

// 64 reads and 32 writes of random lines of warm XTS pages, with memory
// holding every R and B, are all at m_axi at once. The count settles when
// no watched AR or AW has passed for FullSettle cycles.
localparam int FullFirstPage = 192;
localparam int FullPages = 32;
localparam int FullReads = 64;
localparam int FullWrites = 32;
localparam int FullRounds = 4;
localparam int FullSettle = 500;

bit full_read_watch[addr_t];
bit full_write_watch[addr_t];
int full_ar_seen;
int full_aw_seen;
longint full_last_seen;
bit full_watch_running;

task full_watch();
  forever begin
    @(posedge ctl.clk);
    if (m_vif.arvalid && m_vif.arready && full_read_watch.exists(m_vif.araddr)) begin
      full_ar_seen++;
      full_last_seen = ctl.cycle;
    end
    if (m_vif.awvalid && m_vif.awready && full_write_watch.exists(m_vif.awaddr)) begin
      full_aw_seen++;
      full_last_seen = ctl.cycle;
    end
  end
endtask

task full_setup();
  for (int dword = 0; dword < FullPages / 8; dword++) begin
    table_write(table_base + addr_t'(FullFirstPage + 8 * dword), {8{2'd1, 6'd1}}, 8'hff);
  end
  invalidate_pages();
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = 128;
  for (int page = 0; page < FullPages; page++) begin
    send(full_write(page % 4, page_addr(FullFirstPage + page) + 12'hfc0, 1));
  end
  wait_idle();
  for (int page = 0; page < FullPages; page++) begin
    send(make_txn(page % 4, 1'b0, page_addr(FullFirstPage + page) + 12'hfc0, 0, 6, BurstIncr));
  end
  wait_idle();
  if (!full_watch_running) begin
    full_watch_running = 1'b1;
    fork
      full_watch();
    join_none
  end
endtask

// Bursts of up to the given length start at random lines, and no line is
// used twice in a round, so no operation meets another on its line.
function void full_bursts(int total, int longest, ref bit used[addr_t], ref addr_t starts[$],
                          ref int lengths[$]);
  addr_t line;
  int length;
  int page;
  int first;
  bit clash;
  int left;
  left = total;
  while (left > 0) begin
    length = $urandom_range(longest < left ? longest : left, 1);
    page = $urandom_range(FullPages - 1, 0);
    first = $urandom_range(64 - length, 0);
    clash = 1'b0;
    for (int k = 0; k < length; k++) begin
      if (used.exists(page_addr(FullFirstPage + page) + addr_t'(first + k) * 64)) clash = 1'b1;
    end
    if (clash) continue;
    for (int k = 0; k < length; k++) begin
      line = page_addr(FullFirstPage + page) + addr_t'(first + k) * 64;
      used[line] = 1'b1;
    end
    starts.push_back(page_addr(FullFirstPage + page) + addr_t'(first) * 64);
    lengths.push_back(length);
    left -= length;
  end
endfunction

task full_round(int round, int longest);
  bit used[addr_t];
  addr_t read_starts[$];
  int read_lengths[$];
  addr_t write_starts[$];
  int write_lengths[$];
  ang_axi_txn txns[$];
  ang_axi_txn txn;
  addr_t line;
  longint start;
  int reads_left;
  int writes_left;
  string what;
  what = $sformatf("full pools, round %0d, bursts of 1 to %0d lines", round, longest);
  full_bursts(FullWrites, longest, used, write_starts, write_lengths);
  full_bursts(FullReads, longest, used, read_starts, read_lengths);
  full_read_watch.delete();
  full_write_watch.delete();
  foreach (read_starts[n]) begin
    for (int k = 0; k < read_lengths[n]; k++) begin
      line = read_starts[n] + addr_t'(k) * 64;
      full_read_watch[line] = 1'b1;
      ddr.held_lines[line_idx_t'(line >> 6)] = 1'b1;
    end
  end
  foreach (write_starts[n]) begin
    for (int k = 0; k < write_lengths[n]; k++) begin
      line = write_starts[n] + addr_t'(k) * 64;
      full_write_watch[line] = 1'b1;
      ddr.held_write_skip[line_idx_t'(line >> 6)] = 0;
    end
  end

  // reads and writes interleaved at random
  reads_left = read_starts.size();
  writes_left = write_starts.size();
  while (reads_left + writes_left > 0) begin
    if (writes_left > 0 && (reads_left == 0 || $urandom_range(reads_left + writes_left - 1, 0) < writes_left)) begin
      txn = full_write(0, write_starts[write_starts.size() - writes_left], write_lengths[write_lengths.size() - writes_left]);
      writes_left--;
    end else begin
      txn = make_txn(0, 1'b0, read_starts[read_starts.size() - reads_left], read_lengths[read_lengths.size() - reads_left] - 1, 6, BurstIncr);
      reads_left--;
    end
    txn.id = TbIdWidth'($urandom_range(StrideIds - 1, 0));
    txns.push_back(txn);
  end
  full_ar_seen = 0;
  full_aw_seen = 0;
  start = ctl.cycle;
  full_last_seen = start;
  foreach (txns[n]) port.push(txns[n]);
  while (ctl.cycle - full_last_seen < FullSettle) @(posedge ctl.clk);

  $display("measure: %s, %0d of %0d read and %0d of %0d write line operations at m_axi, the last %0d cycles after the push, %0d read and %0d write bursts accepted on s_axi",
           what, full_ar_seen, FullReads, full_aw_seen, FullWrites, full_last_seen - start,
           port.reads_outstanding, port.writes_outstanding);
  if (full_ar_seen != FullReads || full_aw_seen != FullWrites) begin
    report.fail($sformatf("%s: %0d reads and %0d writes at m_axi while memory held them, expected %0d and %0d in flight",
                          what, full_ar_seen, full_aw_seen, FullReads, FullWrites));
  end

  ddr.release_held(ctl.cycle);
  ddr.release_at(ctl.cycle, ctl.cycle + 1);
  wait_idle();
  foreach (write_starts[n]) begin
    send(make_txn(1, 1'b0, write_starts[n], write_lengths[n] - 1, 6, BurstIncr));
  end
  wait_idle();
endtask

task test_full_in_flight();
  bring_up();
  full_setup();
  for (int round = 0; round < FullRounds; round++) full_round(round, round < 2 ? 1 : 4);
  check_log("full pools");
  check_image("full pools");
endtask

task run_lock_pressure_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "stride_pressure": test_stride_pressure();
    "stride_fail_pressure": test_stride_fail_pressure();
    "stride_sweeps": test_stride_sweeps();
    "full_in_flight": test_full_in_flight();
    default: found = 1'b0;
  endcase
endtask
