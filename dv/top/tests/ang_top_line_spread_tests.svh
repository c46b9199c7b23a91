// XTS line streams at random lines and at lines that share one set index

// The random streams use the 32 warm pages of the full-pool test. The
// one-set tests use 256 further XTS pages under key 1, because the set index
// puts exactly two lines of a page into each set.
localparam int SpreadLines = 512;
localparam int SpreadDraws = 4;
localparam int SpreadIds = 4;
localparam real SpreadRate = 0.95;
localparam int SpreadSample = 32;
localparam int SpreadWindow = 64;
localparam int SetFirstPage = 256;
localparam int SetPages = 256;
localparam int SetWrites = 32;
localparam int SetReads = 64;
localparam int SetReadStart = 400;
localparam int SetJudge = 1000;
localparam longint SpreadWatchdog = 300000;

// set index of a line as a lock table of 32 sets would take it: line bits
// 4:0 with bit 5 and the page number folded onto them. Any addresses must
// flow, so lines crafted to share one index must too. The fold is an
// exclusive or, so the constant page bits of the range base move every line
// by the same amount.
function int line_set_index(addr_t addr);
  line_idx_t line;
  bit [4:0] set;
  line = line_idx_t'(addr >> 6);
  set = line[4:0];
  set[0] ^= line[5];
  for (int i = 0; i < $bits(line_idx_t) - 6; i++) set[4 - i % 5] ^= line[6 + i];
  return int'(set);
endfunction

// most lines of one set among any SpreadWindow lines in a row
function int spread_crowding(addr_t lines[$]);
  int count[32];
  int most;
  most = 0;
  foreach (lines[n]) begin
    count[line_set_index(lines[n])]++;
    if (n >= SpreadWindow) count[line_set_index(lines[n - SpreadWindow])]--;
    foreach (count[s]) if (count[s] > most) most = count[s];
  end
  return most;
endfunction

function void full_page_lines(ref addr_t lines[$]);
  lines.delete();
  for (int page = 0; page < FullPages; page++) begin
    for (int line = 0; line < 64; line++) begin
      lines.push_back(page_addr(FullFirstPage + page) + addr_t'(line) * 64);
    end
  end
endfunction

// one-line full-line operations, IDs in turn, every request queued at once
// so that each AW or AR is offered in the cycle after the one before was taken
task spread_stream(addr_t lines[$], bit write, string label);
  ang_axi_txn txn;
  real rate;
  int beats;
  ddr.set_ideal();
  port.set_ideal();
  port.clear_measurements();
  stride_stall_clear();
  foreach (lines[n]) begin
    if (write) txn = full_write(0, lines[n], 1);
    else txn = make_txn(0, 1'b0, lines[n], 0, 6, BurstIncr);
    txn.id = TbIdWidth'(n % SpreadIds);
    port.push(txn);
  end
  wait_idle();
  beats = write ? port.w_beats : port.r_beats;
  if (write) rate = real'(beats) / real'(port.last_w - port.first_w + 1);
  else rate = real'(beats) / real'(port.last_r - port.first_r + 1);
  $display("measure: %s, %0.3f %s beats per cycle over %0d beats (target at least %0.2f), up to %0d of any %0d lines in a row of one set index",
           label, rate, write ? "W" : "R", beats, SpreadRate, spread_crowding(lines),
           SpreadWindow);
  $display("measure: %s, %s", label, stride_stall_text());
  if (beats != lines.size() || rate < SpreadRate) begin
    report.fail($sformatf("%s: %0.3f beats per cycle over %0d beats, target %0.2f over %0d",
                          label, rate, beats, SpreadRate, lines.size()));
  end
endtask

// R data is checked against the model as it arrives
task spread_read_back(addr_t lines[$]);
  addr_t sample[$];
  sample = lines;
  sample.shuffle();
  for (int n = 0; n < SpreadSample && n < sample.size(); n++) begin
    send(make_txn(n % 4, 1'b0, sample[n], 0, 6, BurstIncr));
  end
  wait_idle();
endtask

task spread_start();
  watchdog_cycles = SpreadWatchdog;
  bring_up();
  if (!stride_stall_running) begin
    stride_stall_running = 1'b1;
    fork
      stride_stall_watch();
    join_none
  end
endtask

task random_line_draws(bit write);
  addr_t lines[$];
  addr_t draw[$];
  string label;
  spread_start();
  full_setup();
  full_page_lines(lines);
  if (!write) begin
    for (int page = 0; page < FullPages; page++) begin
      send(full_write(page % 4, page_addr(FullFirstPage + page), 64));
    end
    wait_idle();
  end
  for (int round = 0; round < SpreadDraws; round++) begin
    lines.shuffle();
    draw = lines[0:SpreadLines-1];
    label = $sformatf("random lines of %0d pages, draw %0d, %0d one-line %s", FullPages, round,
                      SpreadLines, write ? "writes" : "reads");
    spread_stream(draw, write, label);
    if (write) spread_read_back(draw);
  end
  check_log("random lines");
  check_image("random lines");
endtask

task test_random_line_writes();
  random_line_draws(1'b1);
endtask

task test_random_line_reads();
  random_line_draws(1'b0);
endtask

// pages under key 1, each read once so that the page and policy caches are warm
task set_pages_setup();
  for (int dword = 0; dword < SetPages / 8; dword++) begin
    table_write(table_base + addr_t'(SetFirstPage + 8 * dword), {8{2'd1, 6'd1}}, 8'hff);
  end
  invalidate_pages();
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = 128;
  for (int page = 0; page < SetPages; page++) begin
    send(make_txn(page % 4, 1'b0, page_addr(SetFirstPage + page) + 12'h7c0, 0, 6, BurstIncr));
  end
  wait_idle();
endtask

// every line of the pages in the given set, two a page, in random order
function void set_lines(int set, ref addr_t lines[$]);
  addr_t line;
  lines.delete();
  for (int page = 0; page < SetPages; page++) begin
    for (int k = 0; k < 64; k++) begin
      line = page_addr(SetFirstPage + page) + addr_t'(k) * 64;
      if (line_set_index(line) == set) lines.push_back(line);
    end
  end
  if (lines.size() != 2 * SetPages) begin
    report.fail($sformatf("one set index: %0d lines of %0d pages in set %0d, the index gives two a page",
                          lines.size(), SetPages, set));
  end
  lines.shuffle();
endfunction

task set_start(output addr_t lines[$]);
  int set;
  spread_start();
  set_pages_setup();
  set = $urandom_range(31, 0);
  set_lines(set, lines);
  $display("one set index: set %0d, %0d lines of pages %0d to %0d", set, lines.size(),
           SetFirstPage, SetFirstPage + SetPages - 1);
endtask

// Memory holds every B and R. The writes go at cycle 0 and the reads at
// SetReadStart, and the count at m_axi is judged at SetJudge.
task set_in_flight(addr_t writes[$], addr_t reads[$], string what);
  ang_axi_txn txn;
  longint start;
  bit pages[int];
  if (!full_watch_running) begin
    full_watch_running = 1'b1;
    fork
      full_watch();
    join_none
  end
  ddr.set_ideal();
  port.set_ideal();
  full_read_watch.delete();
  full_write_watch.delete();
  foreach (writes[n]) begin
    full_write_watch[writes[n]] = 1'b1;
    ddr.held_write_skip[line_idx_t'(writes[n] >> 6)] = 0;
    pages[int'(writes[n] >> 12)] = 1'b1;
  end
  foreach (reads[n]) begin
    full_read_watch[reads[n]] = 1'b1;
    ddr.held_lines[line_idx_t'(reads[n] >> 6)] = 1'b1;
    pages[int'(reads[n] >> 12)] = 1'b1;
  end
  full_ar_seen = 0;
  full_aw_seen = 0;

  start = ctl.cycle;
  foreach (writes[n]) begin
    txn = full_write(0, writes[n], 1);
    txn.id = TbIdWidth'(16 + n % 16);
    port.push(txn);
  end
  while (ctl.cycle - start < SetReadStart) @(posedge ctl.clk);
  foreach (reads[n]) begin
    txn = make_txn(0, 1'b0, reads[n], 0, 6, BurstIncr);
    txn.id = TbIdWidth'(n % 16);
    port.push(txn);
  end
  while (ctl.cycle - start < SetJudge) @(posedge ctl.clk);

  $display("measure: %s, %0d lines of %0d pages, %0d of %0d read and %0d of %0d write line operations at m_axi at cycle %0d, %0d reads and %0d writes accepted on s_axi",
           what, writes.size() + reads.size(), pages.size(), full_ar_seen, reads.size(),
           full_aw_seen, writes.size(), SetJudge, port.reads_outstanding,
           port.writes_outstanding);
  if (full_ar_seen != reads.size() || full_aw_seen != writes.size()) begin
    report.fail($sformatf("%s: %0d reads and %0d writes at m_axi while memory held them, expected %0d and %0d in flight",
                          what, full_ar_seen, full_aw_seen, reads.size(), writes.size()));
  end

  ddr.release_held(ctl.cycle);
  ddr.release_at(ctl.cycle, ctl.cycle + 1);
  wait_idle();
  foreach (writes[n]) send(make_txn(n % 4, 1'b0, writes[n], 0, 6, BurstIncr));
  wait_idle();
endtask

task test_one_set_in_flight();
  addr_t lines[$];
  set_start(lines);
  set_in_flight(lines[0:SetWrites-1], lines[SetWrites:SetWrites+SetReads-1],
                "one set index, pools full");
  check_log("one set index, pools full");
  check_image("one set index, pools full");
endtask

task test_one_set_stream();
  addr_t lines[$];
  set_start(lines);
  spread_stream(lines, 1'b1, $sformatf("one set index, %0d one-line writes", lines.size()));
  spread_read_back(lines);
  lines.shuffle();
  spread_stream(lines, 1'b0, $sformatf("one set index, %0d one-line reads", lines.size()));
  check_log("one set index, streams");
  check_image("one set index, streams");
endtask

task run_line_spread_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "random_line_writes": test_random_line_writes();
    "random_line_reads": test_random_line_reads();
    "one_set_in_flight": test_one_set_in_flight();
    "one_set_stream": test_one_set_stream();
    default: found = 1'b0;
  endcase
endtask
