// plain completions beside a full-rate read stream

// No bound is stated for an operation whose result needs no data lane. The
// limits are far above what an idle engine takes (a walk and a check beside
// a 10-cycle memory for a read or a TABLE_READ, 64 line writes for a page
// initialization) and far below the length of the stream.
localparam longint StarveWaitLimit = 2000;
localparam longint StarveInitLimit = 4000;
localparam int StarveIds = 8;
localparam int StarveOffered = 3;
localparam int StarveWindow = 200;
localparam real StarveRate = 0.95;
localparam int StarvePage = 72;

bit starve_streaming;
bit starve_counting;
real starve_before;
real starve_waiting;
int starve_beats;
longint starve_since;
int starve_memory_beats;
int starve_wait_beats;
longint starve_wait_since;
ang_axi_txn starve_offered[$];
longint starve_table_reads[$];
addr_t starve_table_line;

// one-line reads from eight IDs, three ARs always offered on s_axi
task starve_stream(addr_t lines[$]);
  ang_axi_txn txn;
  int turn;
  turn = 0;
  while (starve_streaming) begin
    while (port.ar_queue.size() < StarveOffered) begin
      txn = make_txn(0, 1'b0, lines[turn % lines.size()], 0, 6, BurstIncr);
      txn.id = TbIdWidth'(turn % StarveIds);
      port.push(txn);
      starve_offered.push_back(txn);
      turn++;
    end
    while (starve_offered.size() > 0 && starve_offered[0].done_time >= 0) void'(starve_offered.pop_front());
    @(posedge ctl.clk);
  end
  active_generators--;
endtask

task starve_count_memory();
  forever begin
    @(posedge ctl.clk);
    if (m_vif.rvalid && m_vif.rready) starve_memory_beats++;
  end
endtask

task starve_start(addr_t lines[$]);
  starve_streaming = 1'b1;
  active_generators++;
  fork
    starve_stream(lines);
  join_none
  if (!starve_counting) begin
    starve_counting = 1'b1;
    fork
      starve_count_memory();
    join_none
  end
endtask

task starve_mark();
  starve_beats = port.r_beats;
  starve_since = ctl.cycle;
endtask

// The stream's R beats on s_axi are counted over a window before the
// operations start and over one after they are judged. While they wait,
// their own lane work and the lines it turns away, which are parked and
// delivered later, can slow s_axi R, so that span counts m_axi R instead. It
// is judged only where that work is a few lines, not a page's 64 line writes.
task starve_rate_before();
  cycles(50);
  starve_mark();
  cycles(StarveWindow);
  starve_before = starve_rate();
endtask

function real starve_rate();
  return real'(port.r_beats - starve_beats) / real'(ctl.cycle - starve_since);
endfunction

task starve_mark_wait();
  starve_wait_beats = starve_memory_beats;
  starve_wait_since = ctl.cycle;
endtask

// every stream read accepted by now has its R
task starve_drain(longint limit);
  ang_axi_txn queued[$];
  longint start;
  bit open;
  start = ctl.cycle;
  foreach (starve_offered[n]) if (starve_offered[n].accept_time >= 0) queued.push_back(starve_offered[n]);
  do begin
    open = 1'b0;
    foreach (queued[n]) if (queued[n].done_time < 0) open = 1'b1;
    if (open) @(posedge ctl.clk);
  end while (open && ctl.cycle - start < limit);
endtask

task starve_watch_table();
  forever begin
    @(posedge ctl.clk);
    if (m_vif.arvalid && m_vif.arready && m_vif.araddr == starve_table_line) begin
      starve_table_reads.push_back(ctl.cycle);
    end
  end
endtask

function bit starve_table_read_since(longint since);
  foreach (starve_table_reads[n]) if (starve_table_reads[n] >= since) return 1'b1;
  return 1'b0;
endfunction

// Waits beside the stream until the read (if any) and the command are done
// or past their limits. The stream keeps running until the reads accepted
// by then have answered, and then for a window, so that the waits are judged
// while it still runs at full rate.
task starve_wait(ang_axi_txn txn, longint pushed, longint limit, output longint done);
  bit [31:0] status;
  longint deadline;
  deadline = pushed + limit;
  if (txn != null && txn.accept_time + limit > deadline) deadline = txn.accept_time + limit;
  done = -1;
  while (ctl.cycle <= deadline && (done < 0 || (txn != null && txn.done_time < 0))) begin
    if (done < 0) begin
      apb.read(RegCmdStatus, status);
      if (status[9]) done = ctl.cycle;
    end else begin
      @(posedge ctl.clk);
    end
  end
  starve_waiting = real'(starve_memory_beats - starve_wait_beats) /
                   real'(ctl.cycle - starve_wait_since);
  starve_drain(limit);
  starve_mark();
  cycles(StarveWindow);
endtask

task starve_judge(ang_axi_txn txn, longint pushed, longint done, longint limit, string command,
                  bit judge_waiting, string what);
  real rate;
  bit slow;
  rate = starve_rate();
  slow = starve_before < StarveRate || rate < StarveRate;
  if (judge_waiting && starve_waiting < StarveRate) slow = 1'b1;
  $display("measure: %s, stream %0.3f R beats per cycle before, %0.3f m_axi R beats per cycle from cycle %0d while waiting and %0.3f from cycle %0d to %0d, %s done after %0d cycles (limit %0d)",
           what, starve_before, starve_waiting, starve_wait_since, rate, starve_since, ctl.cycle,
           command, done < 0 ? -1 : done - pushed, limit);
  if (txn != null) begin
    $display("measure: %s, read done after %0d cycles (limit %0d)", what,
             txn.done_time < 0 ? -1 : txn.done_time - txn.accept_time, limit);
  end
  if (slow) begin
    report.fail($sformatf("%s: the stream ran at %0.3f, %0.3f (m_axi) and %0.3f R beats per cycle, below %0.2f, so the lanes were not full",
                          what, starve_before, starve_waiting, rate, StarveRate));
  end
  if (txn != null && (txn.done_time < 0 || txn.done_time - txn.accept_time > limit)) begin
    report.fail($sformatf("%s: %s accepted at %0d not completed within %0d cycles beside the stream",
                          what, txn.describe(), txn.accept_time, limit));
  end
  if (done < 0 || done - pushed > limit) begin
    report.fail($sformatf("%s: %s pushed at %0d not completed within %0d cycles beside the stream",
                          what, command, pushed, limit));
  end
endtask

task starve_stop();
  starve_streaming = 1'b0;
  wait_idle();
endtask

// result of the oldest command once done, then popped
task starve_result(int opcode, bit [63:0] expected, string what);
  bit [31:0] value;
  bit [63:0] rdata;
  poll(RegCmdStatus, 32'h200, 32'h200, 2000, what);
  apb.read(RegCmdResult, value);
  if (value[3:0] != opcode || value[11:8] != CodeOk) begin
    report.fail($sformatf("%s: result opcode %0d code %0d, expected opcode %0d code 0", what,
                          value[3:0], value[11:8], opcode));
  end
  apb.read(RegCmdRdataLo, value);
  rdata[31:0] = value;
  apb.read(RegCmdRdataHi, value);
  rdata[63:32] = value;
  if (rdata != expected) begin
    report.fail($sformatf("%s: CMD_RDATA reads %016h, expected %016h", what, rdata, expected));
  end
  apb.write(RegCmdPop, 32'h1);
endtask

// A read of a page whose entry is not cached walks its table line, and a
// TABLE_READ of that entry follows, while one-line XTS reads of another page
// return one a cycle.
task test_plain_stream_walk();
  addr_t page_a;
  addr_t page_b;
  addr_t entry;
  addr_t stream_lines[$];
  ang_axi_txn waiting;
  longint pushed;
  longint done;
  bit [63:0] unused;
  bit slverr;
  string what;
  what = "plain completion beside a read stream, walk and TABLE_READ";
  bring_up();
  page_a = page_addr(PageXts128);
  page_b = page_addr(StarvePage);
  set_page_entry(StarvePage, 1, 2);
  entry = model.page_entry_addr(page_b);
  starve_table_line = entry & ~addr_t'(63);
  if (starve_table_line == (model.page_entry_addr(page_a) & ~addr_t'(63))) begin
    report.fail("plain stream: both pages have their entries in one table line");
  end

  // six lines of each page, then page B's entry dropped from the cache
  for (int k = 0; k < 6; k++) begin
    send(full_write(k % 4, page_a + addr_t'(k) * 64, 1));
    send(full_write(k % 4, page_b + addr_t'(k) * 64, 1));
  end
  wait_idle();
  command(CmdInvalidatePages, page_b, '0, '0, 0, 1'b0, CodeOk, unused);
  check_log("plain stream set-up");

  ddr.set_ideal();
  ddr.latency = 10;
  port.set_ideal();
  fork
    starve_watch_table();
  join_none
  for (int k = 0; k < 6; k++) stream_lines.push_back(page_a + addr_t'(k) * 64);
  starve_start(stream_lines);
  starve_rate_before();

  waiting = make_txn(3, 1'b0, page_b + 12'h080, 0, 6, BurstIncr);
  waiting.id = 8'h33;
  port.push(waiting);
  pushed = ctl.cycle;
  starve_mark_wait();
  while (waiting.accept_time < 0 && ctl.cycle - pushed < 100) @(posedge ctl.clk);
  if (waiting.accept_time < 0) begin
    report.fail($sformatf("%s: the read of page B was not accepted within 100 cycles", what));
  end
  cycles(250);
  if (!starve_table_read_since(waiting.accept_time)) begin
    report.fail($sformatf("%s: no read of the table line %0h at m_axi after the read was accepted",
                          what, starve_table_line));
  end

  push_raw(CmdTableRead, entry, '0, '0, 0, 1'b0, slverr);
  pushed = ctl.cycle;
  if (slverr) report.fail($sformatf("%s: TABLE_READ push got PSLVERR", what));
  starve_wait(waiting, pushed, StarveWaitLimit, done);
  starve_judge(waiting, pushed, done, StarveWaitLimit, "TABLE_READ", 1'b1, what);
  starve_stop();
  starve_result(CmdTableRead, model.table_read(entry), what);

  send_and_wait(make_txn(1, 1'b0, page_b, 5, 6, BurstIncr));
  check_log(what);
  check_image(what);
endtask

// PAGE_INIT_NEXT of an XTS page of another key, entry and policy cached,
// beside AES-128 XTS, AES-256 XTS and counter-mode read streams. The
// counter-mode stream reads every line of its page, because over six lines
// it stays below one line a cycle.
task starve_init_round(int stream_page, int lines, int init_page, string label);
  addr_t stream_lines[$];
  addr_t target;
  longint pushed;
  longint done;
  bit slverr;
  string what;
  what = $sformatf("plain completion beside a read stream, PAGE_INIT_NEXT beside %s", label);
  target = page_addr(init_page);
  ddr.set_ideal();
  port.set_ideal();
  for (int k = 0; k < lines; k++) begin
    send(full_write(k % 4, page_addr(stream_page) + addr_t'(k) * 64, 1));
  end
  send(full_write(1, target + 12'h100, 1));
  wait_idle();
  send_and_wait(make_txn(2, 1'b0, target + 12'h100, 0, 6, BurstIncr));
  wait_idle();

  ddr.latency = 10;
  for (int k = 0; k < lines; k++) stream_lines.push_back(page_addr(stream_page) + addr_t'(k) * 64);
  starve_start(stream_lines);
  starve_rate_before();
  push_raw(CmdPageInitNext, target, '0, '0, 0, 1'b0, slverr);
  pushed = ctl.cycle;
  starve_mark_wait();
  if (slverr) report.fail($sformatf("%s: PAGE_INIT_NEXT push got PSLVERR", what));
  starve_wait(null, pushed, StarveInitLimit, done);
  starve_judge(null, pushed, done, StarveInitLimit, "PAGE_INIT_NEXT", 1'b0, what);
  starve_stop();
  starve_result(CmdPageInitNext, '0, what);
  model.page_init(target, 1'b0);
  ddr.set_ideal();
  send_and_wait(make_txn(3, 1'b0, target, 63, 6, BurstIncr));
  check_log(what);
endtask

task test_plain_stream_init();
  require_tree();
  bring_up();
  starve_init_round(PageXts128, 6, PageXts256 + 3, "an AES-128 XTS stream");
  starve_init_round(PageXts256, 6, PageXts128 + 3, "an AES-256 XTS stream");
  starve_init_round(PageCounter + 2, 64, PageXts128 + 2, "a counter-mode stream");
  check_image("plain completion beside read streams");
  monitor_summary("plain completion beside read streams");
endtask

// B order per ID while a write waits

// No bound is stated for a write that meets neither a sweep of its own line
// nor a hazard. The limit is several times what such a write takes beside
// the 80-cycle memory, and far below a sweep's length.
localparam longint BorderWriteLimit = 1000;

function bit border_memory_b(ang_axi_txn txn);
  line_idx_t line;
  line = line_idx_t'(txn.addr >> 6);
  foreach (data_writes[n]) begin
    if (data_writes[n].line == line && data_writes[n].aw >= txn.accept_time &&
        data_writes[n].b != Never && data_writes[n].b < txn.done_time) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// each s_axi B only after m_axi B of its own line, so a B given to a later
// write of the same ID is caught on the earlier one
task border_check_b(ang_axi_txn txns[$], string what);
  foreach (txns[n]) begin
    if (txns[n].write && txns[n].done_time >= 0 && !border_memory_b(txns[n])) begin
      report.fail($sformatf("%s: B for %s at cycle %0d before m_axi answered the write of its line",
                            what, txns[n].describe(), txns[n].done_time));
    end
  end
endtask

task border_wait(ang_axi_txn txns[$], longint limit);
  longint deadline;
  bit open;
  deadline = 0;
  foreach (txns[n]) if (txns[n].accept_time + limit > deadline) deadline = txns[n].accept_time + limit;
  do begin
    open = 1'b0;
    foreach (txns[n]) if (txns[n].done_time < 0) open = 1'b1;
    if (open) @(posedge ctl.clk);
  end while (open && ctl.cycle <= deadline);
endtask

function void border_judge(ang_axi_txn txns[$], longint limit, string what);
  longint worst;
  int late;
  worst = 0;
  late = 0;
  foreach (txns[n]) begin
    if (txns[n].accept_time < 0) begin
      report.fail($sformatf("%s: %s was never accepted", what, txns[n].describe()));
      late++;
    end else if (txns[n].done_time < 0 || txns[n].done_time - txns[n].accept_time > limit) begin
      report.fail($sformatf("%s: %s accepted at %0d not completed within %0d cycles",
                            what, txns[n].describe(), txns[n].accept_time, limit));
      late++;
    end else if (txns[n].done_time - txns[n].accept_time > worst) begin
      worst = txns[n].done_time - txns[n].accept_time;
    end
  end
  $display("measure: %s, %0d of %0d requests of other IDs done within %0d cycles, the longest in %0d",
           what, txns.size() - late, txns.size(), limit, worst);
endfunction

function ang_axi_txn border_write(int id, addr_t line);
  ang_axi_txn txn;
  txn = full_write(0, line, 1);
  txn.id = TbIdWidth'(id);
  return txn;
endfunction

function ang_axi_txn border_read(int id, addr_t line);
  ang_axi_txn txn;
  txn = make_txn(0, 1'b0, line, 0, 6, BurstIncr);
  txn.id = TbIdWidth'(id);
  return txn;
endfunction

// Overflows of pages A and B take both sweep contexts, and the overflow of C
// waits for one. Writes and reads of page D and writes of page A from other
// IDs follow, and a write of D from C's ID waits behind C's.
task test_b_order_sweep();
  addr_t pages[$];
  addr_t hots[$];
  ang_axi_txn overflows[$];
  ang_axi_txn others[$];
  ang_axi_txn a_writes[$];
  ang_axi_txn behind;
  ang_axi_txn all[$];
  ang_axi_txn txn;
  longint start;
  longint judged;
  string what;
  what = "B order beside a write waiting for a sweep context";
  require_tree();
  bring_up();
  start_data_watch();
  for (int p = 0; p < 4; p++) pages.push_back(page_addr(PageCounter + 1 + p));
  hots = '{pages[0] + 12'h140, pages[1] + 12'h180, pages[2] + 12'h1c0};
  send(full_write(0, pages[3], 64));
  wait_idle();
  raise_minors(hots);
  send_and_wait(make_txn(1, 1'b0, pages[0], 63, 6, BurstIncr));
  send_and_wait(make_txn(1, 1'b0, pages[3], 63, 6, BurstIncr));
  wait_idle();
  check_log("B order set-up");
  start_watch(pages[0:2]);

  ddr.set_ideal();
  ddr.latency = 80;
  port.set_ideal();
  start = ctl.cycle;
  for (int p = 0; p < 2; p++) begin
    txn = border_write(8'h21 + p, hots[p]);
    port.push(txn);
    overflows.push_back(txn);
  end
  cycles(300);
  txn = border_write(8'h23, hots[2]);
  port.push(txn);
  overflows.push_back(txn);
  cycles(20);
  behind = border_write(8'h23, pages[3] + 12'h800);
  port.push(behind);

  cycles(30);
  for (int k = 0; k < 12; k++) begin
    if (k % 2 == 0) txn = border_write(8'h30 + k % 4, pages[3] + addr_t'(k / 2) * 64);
    else txn = border_read(8'h30 + k % 4, pages[3] + addr_t'(16 + k / 2) * 64);
    port.push(txn);
    others.push_back(txn);
    cycles(10);
  end
  for (int k = 0; k < 4; k++) begin
    txn = border_write(8'h38 + k, pages[0] + addr_t'(40 + k) * 64);
    port.push(txn);
    others.push_back(txn);
    a_writes.push_back(txn);
    cycles(10);
  end

  border_wait(others, BorderWriteLimit);
  judged = ctl.cycle;
  border_judge(others, BorderWriteLimit, what);
  $display("%s: C's write %s at cycle %0d", what,
           overflows[2].done_time < 0 ? "still waiting" : "done", judged);
  if (overflows[2].done_time >= 0 || behind.done_time >= 0) begin
    report.fail($sformatf("%s: the write of C or the write behind it on ID 23 completed by cycle %0d, so nothing waited",
                          what, judged));
  end

  wait_idle();
  poll(RegStatus, 32'h4, 32'h4, 2000, "STATUS.IDLE after the sweeps");
  foreach (pages[p]) if (p < 3) wait_moved(pages[p], 63, what);
  watching = 1'b0;
  foreach (a_writes[n]) begin
    if (last_moved(pages[0]) < a_writes[n].accept_time) begin
      report.fail($sformatf("%s: page A's sweep ended at cycle %0d, before the write of %0h was accepted",
                            what, last_moved(pages[0]), a_writes[n].addr));
    end
  end
  if (behind.done_time < overflows[2].done_time) begin
    report.fail($sformatf("%s: the two writes of ID 23 completed out of AW order", what));
  end
  all = {overflows, others};
  all.push_back(behind);
  border_check_b(all, what);
  $display("%s: C's write completed %0d cycles after its AW, page A swept from %0d to %0d, page C from %0d to %0d",
           what, overflows[2].done_time - overflows[2].accept_time, first_moved(pages[0]),
           last_moved(pages[0]), first_moved(pages[2]), last_moved(pages[2]));

  ddr.set_ideal();
  foreach (pages[p]) send_and_wait(make_txn(p, 1'b0, pages[p], 63, 6, BurstIncr));
  check_log(what);
  check_image(what);
  monitor_summary(what);
endtask

// Memory holds the B of one XTS line write. Writes and reads of other lines
// from other IDs complete meanwhile, and a later write of the held write's
// ID waits behind it.
task test_b_order_held();
  addr_t held;
  ang_axi_txn first;
  ang_axi_txn behind;
  ang_axi_txn others[$];
  ang_axi_txn all[$];
  ang_axi_txn txn;
  longint pushed;
  bit reached;
  string what;
  what = "B order beside a write held by memory";
  bring_up();
  start_data_watch();
  ddr.set_ideal();
  port.set_ideal();
  for (int page = 1; page < 4; page++) begin
    send_and_wait(make_txn(0, 1'b0, page_addr(PageXts128 + page), 0, 6, BurstIncr));
  end
  wait_idle();

  held = page_addr(PageXts128 + 1) + 12'h100;
  ddr.held_write_skip[line_idx_t'(held >> 6)] = 0;
  first = border_write(8'h21, held);
  port.push(first);
  pushed = ctl.cycle;
  reached = 1'b0;
  while (!reached && ctl.cycle - pushed < 500) begin
    @(posedge ctl.clk);
    foreach (data_writes[n]) if (data_writes[n].line == line_idx_t'(held >> 6)) reached = 1'b1;
  end
  if (!reached) report.fail($sformatf("%s: the held write never reached m_axi", what));
  behind = border_write(8'h21, page_addr(PageXts128 + 1) + 12'h400);
  port.push(behind);

  for (int k = 0; k < 12; k++) begin
    if (k % 3 == 2) txn = border_read(8'h30 + k % 8, page_addr(PageXts128 + 2) + addr_t'(k) * 64);
    else txn = border_write(8'h30 + k % 8, page_addr(PageXts128 + 2 + k % 2) + addr_t'(20 + k) * 64);
    port.push(txn);
    others.push_back(txn);
    cycles(10);
  end
  border_wait(others, BorderWriteLimit);
  border_judge(others, BorderWriteLimit, what);
  if (first.done_time >= 0 || behind.done_time >= 0) begin
    report.fail($sformatf("%s: a B for ID 21 came while memory held the B of its first write",
                          what));
  end

  ddr.release_at(ctl.cycle, ctl.cycle + 1);
  wait_idle();
  if (behind.done_time < first.done_time) begin
    report.fail($sformatf("%s: the two writes of ID 21 completed out of AW order", what));
  end
  all = others;
  all.push_back(first);
  all.push_back(behind);
  border_check_b(all, what);
  send_and_wait(make_txn(1, 1'b0, held, 0, 6, BurstIncr));
  send_and_wait(make_txn(1, 1'b0, behind.addr, 0, 6, BurstIncr));
  check_log(what);
  check_image(what);
endtask

// lines at a page stride

// 64 XTS pages under the AES-128 key 1, one table line of entries
localparam int LockFirstPage = 64;
localparam int LockPages = 64;
localparam real LockRate = 0.95;
localparam longint LockHoldLimit = 1000;

int lock_ar_seen;
int lock_aw_seen;
bit lock_watched[addr_t];

function addr_t lock_line(int page, int line);
  return page_addr(LockFirstPage + page) + addr_t'(line) * 64;
endfunction

task lock_watch();
  forever begin
    @(posedge ctl.clk);
    if (m_vif.arvalid && m_vif.arready && lock_watched.exists(m_vif.araddr)) lock_ar_seen++;
    if (m_vif.awvalid && m_vif.awready && lock_watched.exists(m_vif.awaddr)) lock_aw_seen++;
  end
endtask

task lock_setup();
  for (int dword = 0; dword < LockPages / 8; dword++) begin
    table_write(table_base + addr_t'(LockFirstPage + 8 * dword), {8{2'd1, 6'd1}}, 8'hff);
  end
  invalidate_pages();
  for (int page = 0; page < LockPages; page++) send(full_write(page % 4, lock_line(page, 63), 1));
  wait_idle();
  for (int page = 0; page < LockPages; page++) begin
    send(make_txn(page % 4, 1'b0, lock_line(page, 63), 0, 6, BurstIncr));
  end
  wait_idle();
  fork
    lock_watch();
  join_none
endtask

// bursts of the given length, line k of every page in turn and then k plus
// the length, or in address order, four IDs in turn
task lock_stream(string label, bit write, int lines, int rounds, bit strided);
  ang_axi_txn txn;
  addr_t addr;
  real rate;
  int turn;
  ddr.set_ideal();
  port.set_ideal();
  port.clear_measurements();
  max_outstanding = 128;
  turn = 0;
  for (int round = 0; round < rounds; round++) begin
    for (int page = 0; page < LockPages; page++) begin
      if (strided) addr = lock_line(page, round * lines);
      else addr = lock_line((turn * lines) / 64, (turn * lines) % 64);
      if (write) txn = full_write(0, addr, lines);
      else txn = make_txn(0, 1'b0, addr, lines - 1, 6, BurstIncr);
      txn.id = TbIdWidth'(turn % 4);
      send(txn);
      turn++;
    end
  end
  wait_idle();
  if (write) rate = real'(port.w_beats) / real'(port.last_w - port.first_w + 1);
  else rate = real'(port.r_beats) / real'(port.last_r - port.first_r + 1);
  $display("measure: lock stride, %s %0.3f beats per cycle over %0d beats (target at least %0.2f)",
           label, rate, write ? port.w_beats : port.r_beats, LockRate);
  if (rate < LockRate) begin
    report.fail($sformatf("lock stride, %s: %0.3f beats per cycle, target %0.2f", label, rate,
                          LockRate));
  end
endtask

// line 0 of every page, memory holding R, all 64 reads at m_axi
task lock_reads_in_flight();
  ang_axi_txn txn;
  longint start;
  string what;
  what = "lock stride, 64 reads of line 0 held by memory";
  lock_watched.delete();
  lock_ar_seen = 0;
  for (int page = 0; page < LockPages; page++) begin
    lock_watched[lock_line(page, 0)] = 1'b1;
    ddr.held_lines[line_idx_t'(lock_line(page, 0) >> 6)] = 1'b1;
  end
  start = ctl.cycle;
  for (int page = 0; page < LockPages; page++) begin
    txn = make_txn(0, 1'b0, lock_line(page, 0), 0, 6, BurstIncr);
    txn.id = TbIdWidth'(page % 4);
    port.push(txn);
  end
  while (lock_ar_seen < LockPages && ctl.cycle - start < LockHoldLimit) @(posedge ctl.clk);
  cycles(20);
  $display("measure: %s, %0d reads at m_axi and %0d accepted after %0d cycles", what, lock_ar_seen,
           port.reads_outstanding, ctl.cycle - start);
  if (lock_ar_seen != LockPages || port.reads_outstanding != LockPages) begin
    report.fail($sformatf("%s: %0d reads at m_axi and %0d accepted, expected %0d in flight", what,
                          lock_ar_seen, port.reads_outstanding, LockPages));
  end
  ddr.release_held(ctl.cycle);
  wait_idle();
endtask

// 32 writes of lines 0 to 7 of four pages held by memory's B, then reads of
// lines 0 to 15 of four other pages held by memory's R, so that 64 reads and
// 32 writes are in flight at once
task lock_writes_held();
  ang_axi_txn writes[$];
  ang_axi_txn reads[$];
  ang_axi_txn txn;
  longint start;
  int open;
  string what;
  what = "lock stride, reads beside 32 writes held by memory";
  lock_watched.delete();
  lock_aw_seen = 0;
  for (int page = 0; page < 4; page++) begin
    for (int line = 0; line < 8; line++) begin
      lock_watched[lock_line(page, line)] = 1'b1;
      ddr.held_write_skip[line_idx_t'(lock_line(page, line) >> 6)] = 0;
      txn = full_write(0, lock_line(page, line), 1);
      txn.id = TbIdWidth'(writes.size() % 4);
      port.push(txn);
      writes.push_back(txn);
    end
  end
  start = ctl.cycle;
  while (lock_aw_seen < 32 && ctl.cycle - start < LockHoldLimit) @(posedge ctl.clk);
  cycles(20);
  $display("measure: %s, %0d writes at m_axi after %0d cycles", what, lock_aw_seen,
           ctl.cycle - start);
  if (lock_aw_seen != 32) begin
    report.fail($sformatf("%s: %0d writes at m_axi, expected 32 in flight", what, lock_aw_seen));
  end

  lock_watched.delete();
  lock_ar_seen = 0;
  for (int page = 4; page < 8; page++) begin
    for (int line = 0; line < 16; line++) begin
      lock_watched[lock_line(page, line)] = 1'b1;
      ddr.held_lines[line_idx_t'(lock_line(page, line) >> 6)] = 1'b1;
      txn = make_txn(0, 1'b0, lock_line(page, line), 0, 6, BurstIncr);
      txn.id = TbIdWidth'(reads.size() % 4);
      port.push(txn);
      reads.push_back(txn);
    end
  end
  start = ctl.cycle;
  while (lock_ar_seen < reads.size() && ctl.cycle - start < LockHoldLimit) @(posedge ctl.clk);
  cycles(20);
  $display("measure: %s, %0d reads at m_axi and %0d accepted after %0d cycles", what,
           lock_ar_seen, port.reads_outstanding, ctl.cycle - start);
  if (lock_ar_seen != reads.size()) begin
    report.fail($sformatf("%s: %0d reads at m_axi beside the held writes, expected %0d in flight",
                          what, lock_ar_seen, reads.size()));
  end

  // reads answered, writes still held
  ddr.release_held(ctl.cycle);
  start = ctl.cycle;
  do begin
    open = 0;
    foreach (reads[n]) if (reads[n].done_time < 0) open++;
    if (open > 0) @(posedge ctl.clk);
  end while (open > 0 && ctl.cycle - start < LockHoldLimit);
  $display("measure: %s, %0d of %0d reads done %0d cycles after memory answered them", what,
           reads.size() - open, reads.size(), ctl.cycle - start);
  if (open > 0) begin
    report.fail($sformatf("%s: %0d of %0d reads still open %0d cycles after memory answered them",
                          what, open, reads.size(), LockHoldLimit));
  end
  foreach (writes[n]) begin
    if (writes[n].done_time >= 0) begin
      report.fail($sformatf("%s: %s completed while memory held its B", what,
                            writes[n].describe()));
      break;
    end
  end
  ddr.release_at(ctl.cycle, ctl.cycle + 1);
  wait_idle();
endtask

task test_lock_stride();
  bring_up();
  lock_setup();
  lock_stream("one-line writes at a 4 KiB stride", 1'b1, 1, 8, 1'b1);
  lock_stream("16-line writes at a 4 KiB stride", 1'b1, 16, 2, 1'b1);
  lock_stream("one-line reads at a 4 KiB stride", 1'b0, 1, 8, 1'b1);
  lock_stream("four-line reads at a 4 KiB stride", 1'b0, 4, 4, 1'b1);
  lock_stream("one-line reads in address order", 1'b0, 1, 8, 1'b0);
  lock_stream("one-line writes in address order", 1'b1, 1, 8, 1'b0);
  lock_reads_in_flight();
  lock_writes_held();
  check_log("lock stride");
  check_image("lock stride");
endtask

task run_progress3_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "plain_stream_walk": test_plain_stream_walk();
    "plain_stream_init": test_plain_stream_init();
    "b_order_sweep": test_b_order_sweep();
    "b_order_held": test_b_order_held();
    "lock_stride": test_lock_stride();
    default: found = 1'b0;
  endcase
endtask
