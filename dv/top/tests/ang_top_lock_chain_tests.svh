// failing line operations in the order of their line, behind a held write

// Line L lies in an XTS page of its own under key 10, whose page-table line
// holds no other page in use, so its policy and page entry can change and
// its walks can be held in memory without touching other traffic. Line M,
// the filler lines and the turnover lines lie in XTS pages under key 1.
localparam int ChainPage = 64;
localparam int ChainKey = 10;
localparam int ChainNoKey = 6;
localparam int ChainOtherPage = 130;
localparam int ChainFillPage = 132;
localparam int ChainTurnPage = 136;
localparam int ChainTurnPages = 4;
localparam int ChainFillWrites = 28;
localparam int ChainFillReads = 62;
localparam int ChainGap = 40;
localparam int ChainShortGap = 16;
localparam int ChainSettle = 400;
localparam int ChainFillStep = 16;
localparam int ChainTurnCycles = 4000;
localparam int ChainTurnOpen = 96;
localparam int ChainInFlight = 60;
localparam int ChainTurnDoneMin = 200;
localparam int ChainStepLimit = 20000;
localparam longint ChainWatchdog = 300000;

// The first memory write of each line in chain_hold gets no B until the
// test releases it. Memory takes write data only as it sends the B, so a
// read of a held line returns what the line held before.
bit chain_hold[line_idx_t];
ang_ddr_req chain_held[line_idx_t];
longint chain_reads[line_idx_t][$];
bit chain_running;
int chain_next_id;

addr_t chain_fills[$];
bit chain_fill_writes;
ang_axi_txn chain_other_writes[$];
ang_axi_txn chain_other_reads[$];

task chain_watch();
  line_idx_t line;
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.arvalid && m_vif.arready) begin
      chain_reads[line_idx_t'(m_vif.araddr >> 6)].push_back(ctl.cycle);
    end
    foreach (ddr.b_waiting[n]) begin
      line = line_idx_t'(ddr.b_waiting[n].addr >> 6);
      if (chain_hold.exists(line) && ddr.b_waiting[n].ready != Never) begin
        ddr.b_waiting[n].ready = Never;
        chain_held[line] = ddr.b_waiting[n];
        chain_hold.delete(line);
      end
    end
  end
endtask

function line_idx_t chain_index(addr_t addr);
  return line_idx_t'(addr >> 6);
endfunction

function void chain_release(addr_t addr);
  line_idx_t line;
  line = chain_index(addr);
  chain_hold.delete(line);
  if (!chain_held.exists(line)) return;
  chain_held[line].ready = ctl.cycle + 1;
  chain_held.delete(line);
endfunction

// m_axi reads of a line after one cycle and before another
function int chain_reads_between(addr_t addr, longint first, longint last);
  longint seen[$];
  int count;
  count = 0;
  if (chain_reads.exists(chain_index(addr))) seen = chain_reads[chain_index(addr)];
  foreach (seen[n]) count += seen[n] > first && seen[n] < last;
  return count;
endfunction

function int chain_reads_since(addr_t addr, longint since);
  return chain_reads_between(addr, since, Never);
endfunction

// first m_axi read of a line after a cycle, or -1
function longint chain_first_read(addr_t addr, longint since);
  longint seen[$];
  if (chain_reads.exists(chain_index(addr))) seen = chain_reads[chain_index(addr)];
  foreach (seen[n]) if (seen[n] > since) return seen[n];
  return -1;
endfunction

function void chain_writes_of(addr_t addr, ref int found[$]);
  found.delete();
  foreach (data_writes[n]) if (data_writes[n].line == chain_index(addr)) found.push_back(n);
endfunction

function ang_axi_txn chain_op(bit write, addr_t addr);
  ang_axi_txn txn;
  if (write) txn = full_write(0, addr, 1);
  else txn = make_txn(0, 1'b0, addr, 0, 6, BurstIncr);
  txn.id = TbIdWidth'(8'h40 + chain_next_id);
  chain_next_id = (chain_next_id + 1) % 48;
  return txn;
endfunction

// A step that does not come within its own limit ends the test, because
// every later step waits on it.
task chain_stuck(string reason);
  dump_pending();
  finish_test(reason);
endtask

task chain_wait_writes(addr_t addr, int count, string what);
  longint start;
  int found[$];
  start = ctl.cycle;
  chain_writes_of(addr, found);
  while (found.size() < count) begin
    if (ctl.cycle - start > ChainStepLimit) begin
      chain_stuck($sformatf("%s: %0d memory writes of line %0h after %0d cycles, expected %0d",
                            what, found.size(), addr, ChainStepLimit, count));
    end
    @(posedge ctl.clk);
    chain_writes_of(addr, found);
  end
endtask

task chain_wait_reads(addr_t lines[$], longint since, string what);
  longint start;
  int missing;
  start = ctl.cycle;
  do begin
    @(posedge ctl.clk);
    missing = 0;
    foreach (lines[n]) missing += chain_reads_since(lines[n], since) == 0;
    if (missing > 0 && ctl.cycle - start > ChainStepLimit) begin
      chain_stuck($sformatf("%s: %0d of %0d lines not read at m_axi %0d cycles after cycle %0d",
                            what, missing, lines.size(), ChainStepLimit, since));
    end
  end while (missing > 0);
endtask

task chain_wait_done(ang_axi_txn txns[$], string what);
  longint start;
  int open;
  start = ctl.cycle;
  do begin
    @(posedge ctl.clk);
    open = 0;
    foreach (txns[n]) open += txns[n].done_time < 0;
    if (open > 0 && ctl.cycle - start > ChainStepLimit) begin
      chain_stuck($sformatf("%s: %0d of %0d requests still open %0d cycles after their release",
                            what, open, txns.size(), ChainStepLimit));
    end
  end while (open > 0);
endtask

task chain_start();
  watchdog_cycles = ChainWatchdog;
  bring_up();
  ddr.set_ideal();
  port.set_ideal();
  set_page_entry(ChainPage, 1, ChainKey);
  for (int first = ChainOtherPage & ~7; first < ChainTurnPage + ChainTurnPages; first += 8) begin
    table_write(table_base + addr_t'(first), {8{2'd1, 6'd1}}, 8'hff);
  end
  invalidate_pages();
  start_data_watch();
  chain_hold.delete();
  chain_held.delete();
  chain_fills.delete();
  chain_other_writes.delete();
  chain_other_reads.delete();
  if (!chain_running) begin
    chain_running = 1'b1;
    fork
      chain_watch();
    join_none
  end
endtask

function addr_t chain_line();
  return page_addr(ChainPage) + 12'h280;
endfunction

function addr_t chain_other_line();
  return page_addr(ChainOtherPage) + 12'h1c0;
endfunction

// W1 of the line, with its B held in memory, and its memory write seen
task chain_first_write(addr_t addr, output ang_axi_txn first, input string what);
  first = chain_op(1'b1, addr);
  chain_hold[chain_index(addr)] = 1'b1;
  port.push(first);
  chain_wait_writes(addr, 1, {what, ": first write"});
endtask

// line M: a writer waits behind a write whose B memory holds
task chain_other_start(string what);
  ang_axi_txn first;
  chain_first_write(chain_other_line(), first, {what, ", line M"});
  chain_other_writes.push_back(first);
  chain_other_writes.push_back(chain_op(1'b1, chain_other_line()));
  port.push(chain_other_writes[1]);
  cycles(ChainSettle);
endtask

task chain_other_push(bit write);
  ang_axi_txn txn;
  txn = chain_op(write, chain_other_line());
  if (write) chain_other_writes.push_back(txn);
  else chain_other_reads.push_back(txn);
  port.push(txn);
endtask

// Every read of M reached the line after W1 of M was at m_axi and W2 of M
// had been accepted long before, so it returns the data of W2 or of a later
// write of M.
task chain_other_finish(string what);
  ang_axi_txn txns[$];
  bit matched;
  chain_release(chain_other_line());
  txns = chain_other_writes;
  foreach (chain_other_reads[n]) txns.push_back(chain_other_reads[n]);
  chain_wait_done(txns, {what, ", line M"});
  foreach (chain_other_reads[n]) begin
    matched = 1'b0;
    for (int k = 1; k < chain_other_writes.size(); k++) begin
      matched |= chain_other_reads[n].rdata[0] == chain_other_writes[k].wdata[0];
    end
    if (chain_other_reads[n].rresp[0] != RespOkay || !matched) begin
      report.fail($sformatf("%s: read of line M accepted at %0d returned resp %0d and data of no write after the held one",
                            what, chain_other_reads[n].accept_time, chain_other_reads[n].rresp[0]));
    end
  end
  chain_check_writes(chain_other_line(), {what, ", line M"});
  chain_read_back(chain_other_line(), chain_other_writes[$].wdata[0], {what, ", line M"});
endtask

// Memory holds the line's data write, and the engine its line lock, until
// the B, so no second write of the line reaches m_axi before that B.
function void chain_check_writes(addr_t addr, string what);
  int found[$];
  chain_writes_of(addr, found);
  for (int k = 1; k < found.size(); k++) begin
    if (data_writes[found[k]].aw <= data_writes[found[k-1]].b) begin
      report.fail($sformatf("%s: memory write of line %0h issued at cycle %0d while the one issued at %0d was unanswered until %0d",
                            what, addr, data_writes[found[k]].aw, data_writes[found[k-1]].aw,
                            data_writes[found[k-1]].b));
    end
  end
endfunction

function longint chain_first_b(addr_t addr);
  int found[$];
  chain_writes_of(addr, found);
  return found.size() > 0 ? data_writes[found[0]].b : Never;
endfunction

task chain_read_back(addr_t addr, line_t expected, string what);
  ang_axi_txn txn;
  txn = chain_op(1'b0, addr);
  send_and_wait(txn);
  expect_line(txn, expected, {what, ", read back"});
endtask

// filler lines of their own pages, each held in memory, fill the write or
// the read pool
task chain_fill(bit write, int count, string what);
  addr_t addr;
  ang_axi_txn txn;
  longint since;
  since = ctl.cycle;
  chain_fill_writes = write;
  for (int n = 0; n < count; n++) begin
    addr = page_addr(ChainFillPage + n / 64) + addr_t'(n % 64) * 64;
    if (write) chain_hold[chain_index(addr)] = 1'b1;
    else ddr.held_lines[chain_index(addr)] = 1'b1;
    txn = chain_op(write, addr);
    txn.id = TbIdWidth'(8'h30 + n % 4);
    chain_fills.push_back(addr);
    port.push(txn);
  end
  if (write) foreach (chain_fills[n]) chain_wait_writes(chain_fills[n], 1, {what, ", filler"});
  else chain_wait_reads(chain_fills, since, {what, ", fillers"});
endtask

function void chain_release_fill();
  addr_t addr;
  if (chain_fills.size() == 0) return;
  addr = chain_fills.pop_front();
  if (chain_fill_writes) chain_release(addr);
  else release_line(chain_index(addr));
endfunction

// One-line reads and writes of random lines of their own pages keep the
// s_axi port full, while the fillers are released one by one, so tracker
// entries are freed and taken again many times over.
task chain_turnover(string what);
  ang_axi_txn turn[$];
  ang_axi_txn txn;
  addr_t addr;
  longint start;
  int open;
  int most;
  int full_cycles;
  start = ctl.cycle;
  most = 0;
  full_cycles = 0;
  while (ctl.cycle - start < ChainTurnCycles) begin
    if ((ctl.cycle - start) % ChainFillStep == 0) chain_release_fill();
    if (port.pending() < ChainTurnOpen) begin
      addr = page_addr(ChainTurnPage + $urandom_range(ChainTurnPages - 1, 0)) +
             addr_t'($urandom_range(63, 0)) * 64;
      txn = make_txn(1, chance(50), addr, 0, 6, BurstIncr);
      txn.id = TbIdWidth'($urandom_range(7, 0));
      turn.push_back(txn);
      port.push(txn);
    end
    open = port.reads_outstanding + port.writes_outstanding;
    if (open > most) most = open;
    if (open >= ChainInFlight) full_cycles++;
    @(posedge ctl.clk);
  end
  while (chain_fills.size() > 0) chain_release_fill();
  chain_wait_done(turn, {what, ", turnover"});
  $display("measure: %s, %0d turnover requests in %0d cycles, up to %0d requests open at s_axi, %0d or more in %0d cycles",
           what, turn.size(), ChainTurnCycles, most, ChainInFlight, full_cycles);
  if (turn.size() < ChainTurnDoneMin || most < ChainInFlight || full_cycles < ChainTurnCycles / 2)
  begin
    report.fail($sformatf("%s: %0d turnover requests, up to %0d open, %0d cycles with %0d or more, so the entries did not turn over as intended",
                          what, turn.size(), most, full_cycles, ChainInFlight));
  end
endtask

// W1 is a full-line write of L whose B memory holds. The page-table line of
// L is written again, which drops its cached copy, and the walk that the
// next operations of L need is held in memory, so that they enter the line's
// order before their policy is known: W2 with no strobe set, R1, and W3, a
// partial write. With the walk released, W2 fails while W1 still holds the
// line. The reuse variant fills the write pool first, so that the next
// write, to line M, takes a write tracker as soon as one is freed.
task chain_failed_write(bit reuse);
  ang_axi_txn first;
  ang_axi_txn empty;
  ang_axi_txn reader;
  ang_axi_txn partial;
  addr_t line;
  addr_t entry;
  longint since;
  longint first_b;
  line_t merged;
  string what;
  what = reuse ? "failed write, entries reused" : "failed write";
  chain_start();
  line = chain_line();
  entry = model.page_entry_addr(line) & ~addr_t'(63);
  if (reuse) begin
    chain_other_start(what);
    chain_other_push(1'b0);
  end
  chain_first_write(line, first, what);
  if (reuse) chain_fill(1'b1, ChainFillWrites, what);

  set_page_entry(ChainPage, 1, ChainKey);
  ddr.held_lines[chain_index(entry)] = 1'b1;
  since = ctl.cycle;
  empty = chain_op(1'b1, line);
  empty.wstrb[0] = '0;
  reader = chain_op(1'b0, line);
  partial = chain_op(1'b1, line);
  do partial.wstrb[0] = {$urandom(), $urandom()};
  while (partial.wstrb[0] == '0 || partial.wstrb[0] == '1);
  port.push(empty);
  cycles(ChainGap);
  port.push(reader);
  cycles(ChainGap);
  if (reuse) chain_other_push(1'b1);
  port.push(partial);
  cycles(ChainSettle);
  if (chain_reads_since(entry, since) == 0) begin
    report.fail($sformatf("%s: no walk of the page-table line %0h reached memory after it was written, so the operations did not wait for their policy",
                          what, entry));
  end
  release_line(chain_index(entry));
  cycles(ChainSettle);

  if (reuse) begin
    chain_turnover(what);
    chain_other_finish(what);
  end
  chain_release(line);
  chain_wait_done('{first, empty, reader, partial}, what);

  // R1 reached the line after W1, so it waits for W1's B and reads the
  // line again after it
  first_b = chain_first_b(line);
  expect_line(reader, first.wdata[0], {what, ": R1"});
  if (chain_reads_between(line, first_b, reader.first_data_time) == 0) begin
    report.fail($sformatf("%s: R1 answered at %0d with no read of the line at m_axi between W1's memory B at %0d and then",
                          what, reader.first_data_time, first_b));
  end
  chain_check_writes(line, what);
  merged = merge_bytes(first.wdata[0], partial.wdata[0], partial.wstrb[0]);
  chain_read_back(line, merged, what);
  $display("measure: %s, W1's memory B at %0d, W2 answered %0d, R1's first beat %0d and W3 answered %0d cycles after it",
           what, first_b, empty.done_time - first_b, reader.first_data_time - first_b,
           partial.done_time - first_b);
  check_log_any(what);
  check_image(what);
endtask

// W1 is a full-line write of L whose B memory holds, and memory also holds
// the reads of L. W0 and R0 are a write and a read of L refused by a
// disabled policy (type 11), and R0' a read refused by a page entry naming
// a key ID that was never loaded (type 8). Each is accepted after the table
// write that refuses it has completed, and they are left a long time for
// their policy checks before the entries are set back. R0 follows W0 by a
// few cycles, so it joins the line's order before W0's policy walk returns.
// Then W2, a full-line write of L, and R2. While their reads are held, R0
// and R0' cannot finish, so W2 and R2 join the line's order behind them.
// The reads of L are then released, and R0 and R0' fail while W1 still
// holds the line. The reuse variant fills the read pool first, so that
// reads of line M take the trackers that R0 and R0' free.
task chain_refused_read(bit reuse);
  ang_axi_txn first;
  ang_axi_txn refused;
  ang_axi_txn disabled;
  ang_axi_txn unloaded;
  ang_axi_txn second;
  ang_axi_txn reader;
  addr_t line;
  longint since;
  longint first_b;
  longint released;
  string what;
  what = reuse ? "refused read, entries reused" : "refused read";
  chain_start();
  line = chain_line();
  if (reuse) chain_other_start(what);
  chain_first_write(line, first, what);
  ddr.held_lines[chain_index(line)] = 1'b1;
  if (reuse) chain_fill(1'b0, ChainFillReads, what);
  apb.write(RegFailfastCount, 32'h0);
  model.failfast_count = 0;

  set_policy(ChainKey, 1'b0, 1'b0, 1'b0, 4'b0010);
  refused = chain_op(1'b1, line);
  port.push(refused);
  while (refused.accept_time < 0) @(posedge ctl.clk);
  cycles(ChainShortGap);
  since = ctl.cycle;
  disabled = chain_op(1'b0, line);
  port.push(disabled);
  chain_wait_reads('{line}, since, {what, ": R0"});
  cycles(ChainSettle);
  set_page_entry(ChainPage, 1, ChainNoKey);
  since = ctl.cycle;
  unloaded = chain_op(1'b0, line);
  port.push(unloaded);
  chain_wait_reads('{line}, since, {what, ": R0'"});
  cycles(ChainSettle);
  if (reuse) begin
    chain_other_push(1'b0);
    chain_other_push(1'b0);
  end
  set_page_entry(ChainPage, 1, ChainKey);
  set_policy(ChainKey, 1'b1, 1'b0, 1'b0, 4'b0010);
  second = chain_op(1'b1, line);
  port.push(second);
  cycles(ChainGap);
  reader = chain_op(1'b0, line);
  port.push(reader);
  cycles(ChainSettle);

  released = ctl.cycle;
  release_line(chain_index(line));
  cycles(ChainSettle);
  if (reuse) begin
    chain_turnover(what);
    chain_other_finish(what);
    $display("measure: %s, reads of L released at %0d, first read of line M at m_axi after it at %0d",
             what, released, chain_first_read(chain_other_line(), released));
  end
  chain_release(line);
  chain_wait_done('{first, refused, disabled, unloaded, second, reader}, what);

  // R2 reached the line after W2, which follows W1 in AW order
  first_b = chain_first_b(line);
  expect_line(reader, second.wdata[0], {what, ": R2"});
  chain_check_writes(line, what);
  chain_read_back(line, second.wdata[0], what);
  $display("measure: %s, W1's memory B at %0d, W0 answered %0d, R0 %0d, R0' %0d, W2 %0d and R2 %0d cycles after it",
           what, first_b, refused.done_time - first_b, disabled.done_time - first_b,
           unloaded.done_time - first_b, second.done_time - first_b, reader.done_time - first_b);
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff,
                  {what, ": FAILFAST_COUNT"});
  check_log_any(what);
  check_image(what);
endtask

task run_lock_chain_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "failed_write_in_order": chain_failed_write(1'b0);
    "failed_write_reuse": chain_failed_write(1'b1);
    "refused_read_in_order": chain_refused_read(1'b0);
    "refused_read_reuse": chain_refused_read(1'b1);
    default: found = 1'b0;
  endcase
endtask
