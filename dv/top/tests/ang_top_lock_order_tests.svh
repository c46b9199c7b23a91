// order of requests that meet on one line while many line locks are held

// Traffic goes to a few line offsets of many pages, which a lock table
// indexed by line bits would put into two sets. It comes in clusters of two
// to six requests to one line, from one ID or from several, and in runs that
// step over the pages at a 2 KiB or 4 KiB stride. A few hot lines take a large share of the clusters.
localparam int OrderIds = 16;
localparam int OrderGenerators = 4;
localparam int OrderRequests = 300;
localparam int OrderPhases = 4;
localparam int OrderOutstanding = 96;
localparam int OrderClusterPercent = 60;
localparam int OrderHotPercent = 40;
localparam int OrderSameIdPercent = 40;
localparam int OrderWritePercent = 50;
localparam int OrderPartialPercent = 35;
localparam int OrderNarrowPercent = 15;
localparam int OrderPhaseLimit = 400000;
localparam int OrderXtsFirst = 256;
localparam int OrderXtsPages = 64;

// the fewest pairs with a write open together on one line that a phase
// must show, in all and from one ID
localparam int OrderMeetingsMin = 100;
localparam int OrderSameIdMin = 25;

typedef struct {
  int page;
  int line;
} order_line_t;

int order_offsets[$] = '{0, 32, 5, 37};
int order_pages[$];
order_line_t order_hot[$];
int order_most_open;

function addr_t order_addr(int page, int line);
  return page_addr(page) + addr_t'(line) * 64;
endfunction

function ang_axi_txn order_read(int initiator, addr_t addr, int lines);
  if (chance(OrderNarrowPercent)) return make_txn(initiator, 1'b0, addr, 1, 5, BurstIncr);
  return make_txn(initiator, 1'b0, addr, lines - 1, 6, BurstIncr);
endfunction

// partial strobes are never empty and never the whole line
function ang_axi_txn order_write(int initiator, addr_t addr, int lines);
  ang_axi_txn txn;
  int beat;
  if (chance(OrderNarrowPercent)) return make_txn(initiator, 1'b1, addr, 1, 5, BurstIncr);
  txn = full_write(initiator, addr, lines);
  if (chance(OrderPartialPercent)) begin
    beat = $urandom_range(lines - 1, 0);
    do txn.wstrb[beat] = {$urandom(), $urandom()};
    while (txn.wstrb[beat] == '0 || txn.wstrb[beat] == '1);
  end
  return txn;
endfunction

// one line mostly, up to four lines that stay inside the page
function ang_axi_txn order_burst(int initiator, int page, int line, bit write, int id);
  ang_axi_txn txn;
  int lines;
  lines = chance(80) ? 1 : $urandom_range(4, 2);
  if (line + lines > 64) lines = 64 - line;
  if (write) txn = order_write(initiator, order_addr(page, line), lines);
  else txn = order_read(initiator, order_addr(page, line), lines);
  txn.id = TbIdWidth'(id);
  return txn;
endfunction

task order_stream(int initiator, int count);
  ang_axi_txn txn;
  int page;
  int line;
  int size;
  int id;
  int step;
  int first;
  int sent;
  bit same_id;
  order_line_t hot;
  sent = 0;
  while (sent < count) begin
    if (chance(OrderClusterPercent)) begin
      if (chance(OrderHotPercent)) begin
        hot = order_hot[$urandom_range(order_hot.size() - 1, 0)];
        page = hot.page;
        line = hot.line;
      end else begin
        page = order_pages[$urandom_range(order_pages.size() - 1, 0)];
        line = order_offsets[$urandom_range(order_offsets.size() - 1, 0)];
      end
      size = $urandom_range(6, 2);
      same_id = chance(OrderSameIdPercent);
      id = $urandom_range(OrderIds - 1, 0);
      for (int n = 0; n < size && sent < count; n++) begin
        if (!same_id) id = $urandom_range(OrderIds - 1, 0);
        txn = order_burst(initiator, page, line, chance(OrderWritePercent), id);
        send_tracked(txn);
        sent++;
      end
    end else begin
      step = chance(50) ? 64 : 32;
      first = $urandom_range(order_pages.size() - 1, 0);
      line = order_offsets[$urandom_range(order_offsets.size() - 1, 0)] % 32;
      size = $urandom_range(16, 8);
      for (int n = 0; n < size && sent < count; n++) begin
        page = order_pages[(first + (line + n * step) / 64) % order_pages.size()];
        txn = order_burst(initiator, page, (line + n * step) % 64, chance(OrderWritePercent),
                          $urandom_range(OrderIds - 1, 0));
        send_tracked(txn);
        sent++;
      end
    end
    if (chance(30)) cycles($urandom_range(24, 1));
  end
  active_generators--;
endtask

// Phase 0 has the 60-cycle memory and no backpressure. Phase 1 reorders a
// short memory latency and holds R and B at s_axi, phase 2 has a long and
// variable latency with slow memory responses, and phase 3 holds every
// memory channel and R and B at s_axi most of the time.
task order_memory(int phase);
  ddr.set_ideal();
  port.set_ideal();
  case (phase % 4)
    1: begin
      ddr.latency = 20;
      ddr.jitter = 100;
      port.r_ready_percent = 50;
      port.b_ready_percent = 40;
    end
    2: begin
      ddr.latency = 250;
      ddr.jitter = 150;
      ddr.r_valid_percent = 70;
      ddr.b_valid_percent = 30;
    end
    3: begin
      ddr.latency = 40;
      ddr.jitter = 40;
      ddr.ar_ready_percent = 60;
      ddr.aw_ready_percent = 50;
      ddr.w_ready_percent = 50;
      port.ar_gap_percent = 20;
      port.aw_gap_percent = 20;
      port.r_ready_percent = 25;
      port.b_ready_percent = 25;
    end
    default: ;
  endcase
endtask

task order_open_watch();
  forever begin
    @(posedge ctl.clk);
    if (port.reads_outstanding + port.writes_outstanding > order_most_open) begin
      order_most_open = port.reads_outstanding + port.writes_outstanding;
    end
  end
endtask

// memory data writes of each line, as indices into data_writes
int order_line_writes[line_idx_t][$];

function void order_index_writes();
  order_line_writes.delete();
  foreach (data_writes[k]) order_line_writes[data_writes[k].line].push_back(k);
endfunction

// lowest and highest version of the line's history that a read's data
// matches, or -1 for both
function void order_versions(line_idx_t line, line_t data, output int lowest,
                             output int highest);
  ang_line_history lines;
  lowest = -1;
  highest = -1;
  if (!model.history.exists(line)) return;
  lines = model.history[line];
  foreach (lines.versions[v]) begin
    if (lines.versions[v].known == '1 && lines.versions[v].data == data) begin
      if (lowest < 0) lowest = v;
      highest = v;
    end
  end
endfunction

typedef struct {
  longint accept;
  int lowest;
  int highest;
  string text;
} order_read_t;

// The model checks each read beat against the versions that the line held
// while the read was open. On top of that, the beats of one line operation
// must carry the same line, and a read must never return an older version
// than a read of the line accepted before it. A write's B must follow a
// memory write of each of its lines that was answered after the write was
// accepted, which catches a B sent for another write of the same ID.
task order_check(string what);
  order_read_t reads[line_idx_t][$];
  order_read_t list[$];
  order_read_t entry;
  line_op_t op;
  ang_axi_txn txn;
  int indices[$];
  bit found;
  int lowest;
  int highest;
  int failures;
  int raced;
  int meet_write;
  int meet_same_id;
  int checked;
  failures = 0;
  raced = 0;
  checked = 0;
  order_index_writes();

  foreach (phase_txns[n]) begin
    txn = phase_txns[n];
    if (txn.done_time < 0 || (!txn.write && txn.beats_done != txn.beats())) begin
      report.fail($sformatf("%s: %s accepted at %0d never completed (%0d beats)", what,
                            txn.describe(), txn.accept_time, txn.beats_done));
      failures++;
      continue;
    end
    foreach (txn.ops[i]) begin
      op = txn.ops[i];
      if (txn.write) begin
        if (op.mask == '0) continue;
        found = 1'b0;
        indices.delete();
        if (order_line_writes.exists(op.line)) indices = order_line_writes[op.line];
        foreach (indices[k]) begin
          if (data_writes[indices[k]].b > txn.accept_time &&
              data_writes[indices[k]].b <= txn.done_time) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          report.fail($sformatf("%s: B of %s at %0d, and no memory write of line %0h was answered between its acceptance at %0d and then",
                                what, txn.describe(), txn.done_time, op.line, txn.accept_time));
          failures++;
        end
        continue;
      end
      if (op.resp != RespOkay || txn.rresp[op.first_beat] != RespOkay) continue;
      for (int beat = op.first_beat + 1; beat < op.first_beat + op.beats; beat++) begin
        if (txn.rdata[beat] != txn.rdata[op.first_beat]) begin
          report.fail($sformatf("%s: %s at %0d, beats %0d and %0d of line %0h carry different lines",
                                what, txn.describe(), txn.accept_time, op.first_beat, beat,
                                op.line));
          failures++;
        end
      end
      order_versions(op.line, txn.rdata[op.first_beat], lowest, highest);
      if (lowest < 0) continue;
      if (highest < model.history[op.line].versions.size() - 1) raced++;
      entry.accept = txn.accept_time;
      entry.lowest = lowest;
      entry.highest = highest;
      entry.text = $sformatf("%s accepted at %0d, done at %0d", txn.describe(),
                             txn.accept_time, txn.done_time);
      reads[op.line].push_back(entry);
      checked++;
    end
  end

  foreach (reads[index]) begin
    list = reads[index];
    foreach (list[later]) begin
      foreach (list[earlier]) begin
        if (list[earlier].accept < list[later].accept &&
            list[later].highest < list[earlier].lowest && failures < 10) begin
          report.fail($sformatf("%s: line %0h, %s returned version %0d, older than version %0d of %s",
                                what, index, list[later].text, list[later].highest,
                                list[earlier].lowest, list[earlier].text));
          failures++;
        end
      end
    end
  end

  // requests that met another on their line while both were open
  meet_write = 0;
  meet_same_id = 0;
  foreach (phase_txns[n]) begin
    foreach (phase_txns[m]) begin
      if (m <= n) continue;
      if (phase_txns[m].accept_time > phase_txns[n].done_time ||
          phase_txns[n].accept_time > phase_txns[m].done_time) continue;
      if (!(phase_txns[n].write || phase_txns[m].write)) continue;
      if (phase_txns[n].ops[0].line != phase_txns[m].ops[0].line) continue;
      meet_write++;
      if (phase_txns[n].id == phase_txns[m].id) meet_same_id++;
    end
  end
  $display("measure: %s, %0d requests, %0d read line operations checked, %0d of them returned a version that a later write replaced",
           what, phase_txns.size(), checked, raced);
  $display("measure: %s, %0d pairs with a write open together on one line, %0d of them from one ID, up to %0d requests open at s_axi",
           what, meet_write, meet_same_id, order_most_open);
  $display("measure: %s, longest %0d cycles from address handshake to last R or B, median %0d",
           what, worst_latency(phase_txns), median_latency(phase_txns));
  $display("measure: %s, %s", what, stride_stall_text());
  if (meet_write < OrderMeetingsMin || meet_same_id < OrderSameIdMin) begin
    report.fail($sformatf("%s: only %0d pairs with a write met on one line, %0d from one ID, so the case was missed",
                          what, meet_write, meet_same_id));
  end
endtask

task order_phase(int phase, string what);
  longint start;
  order_memory(phase);
  max_outstanding = OrderOutstanding;
  phase_txns.delete();
  order_most_open = 0;
  stride_stall_clear();
  start = ctl.cycle;
  active_generators = OrderGenerators;
  for (int i = 0; i < OrderGenerators; i++) begin
    fork
      automatic int index = i;
      order_stream(index, OrderRequests);
    join_none
  end
  await_phase(OrderPhaseLimit, what);
  ddr.set_ideal();
  port.set_ideal();
  wait_idle();
  $display("measure: %s, %0d cycles", what, ctl.cycle - start);
  order_check(what);
endtask

task order_start(int pages[$]);
  watchdog_cycles = LongWatchdog;
  order_pages = pages;
  order_hot.delete();
  order_hot.push_back('{page: pages[0], line: 0});
  order_hot.push_back('{page: pages[0], line: 32});
  order_hot.push_back('{page: pages[1], line: 0});
  order_hot.push_back('{page: pages[2], line: 5});
  order_hot.push_back('{page: pages[3], line: 37});
  start_data_watch();
  fork
    order_open_watch();
  join_none
  if (!stride_stall_running) begin
    stride_stall_running = 1'b1;
    fork
      stride_stall_watch();
    join_none
  end
endtask

// every line of the pages read back, then the log and memory
task order_read_back(string what);
  phase_txns.delete();
  foreach (order_pages[p]) begin
    send_tracked(make_txn(p % 4, 1'b0, page_addr(order_pages[p]), 63, 6, BurstIncr));
  end
  wait_idle();
  check_log(what);
  check_image(what);
endtask

// XTS pages under key 1, in either build
task test_lock_order();
  bit [63:0] data;
  int pages[$];
  bring_up();
  for (int page = OrderXtsFirst; page < OrderXtsFirst + OrderXtsPages; page++) begin
    data[8*(page%8)+:8] = {2'd1, 6'd1};
    if (page % 8 == 7) table_write(table_base + addr_t'(page & ~7), data, 8'hff);
    pages.push_back(page);
  end
  invalidate_pages();
  order_start(pages);
  for (int phase = 0; phase < OrderPhases; phase++) begin
    order_phase(phase, $sformatf("lock order on XTS pages, phase %0d", phase));
  end
  order_read_back("lock order on XTS pages");
endtask

// Counter pages under key 40. Before the phase of long memory latency, which
// stretches the sweep, one line of the first hot page has its minor raised
// to 127. No generator touches that line, so the
// page overflows when a write to it is pushed OrderSweepOffset cycles into
// the phase. From the start of the phase until the page is swept, clusters
// also go to random lines of that page that bursts of up to four lines
// cannot carry to that line. They are paced by their own open count because
// the other generators keep the testbench's limit full.
localparam int OrderSweepPhase = 2;
localparam int OrderSweepLine = 20;
localparam int OrderSweepOffset = 2000;
localparam int OrderSweepOpen = 12;
localparam int OrderSweepMeetMin = 2;
localparam longint OrderSweepLimit = 60000;

ang_axi_txn order_sweep_txns[$];

function int order_sweep_open();
  int open;
  open = 0;
  foreach (order_sweep_txns[n]) open += order_sweep_txns[n].done_time < 0;
  return open;
endfunction

task order_sweep_stream(int page);
  ang_axi_txn txn;
  longint start;
  int line;
  int size;
  int id;
  bit same_id;
  start = ctl.cycle;
  order_sweep_txns.delete();
  while (moved_lines(page_addr(page)) < 64 && ctl.cycle - start < OrderSweepLimit) begin
    if (order_sweep_open() < OrderSweepOpen) begin
      if (chance(50)) line = order_offsets[$urandom_range(order_offsets.size() - 1, 0)];
      else line = $urandom_range(63, 0);
      if (line > OrderSweepLine - 4 && line <= OrderSweepLine) line = OrderSweepLine + 1;
      size = $urandom_range(4, 2);
      same_id = chance(OrderSameIdPercent);
      id = $urandom_range(OrderIds - 1, 0);
      for (int n = 0; n < size; n++) begin
        if (!same_id) id = $urandom_range(OrderIds - 1, 0);
        txn = order_burst(OrderGenerators, page, line, chance(OrderWritePercent), id);
        phase_txns.push_back(txn);
        order_sweep_txns.push_back(txn);
        port.push(txn);
      end
    end
    cycles(8);
  end
  active_generators--;
endtask

task order_sweep_phase(int phase, int page, string what);
  addr_t pages[$];
  addr_t hot;
  ang_axi_txn overflow;
  ang_axi_txn txn;
  longint start;
  longint first;
  longint last;
  int open_count[2];
  hot = order_addr(page, OrderSweepLine);
  raise_minors('{hot});
  pages = '{page_addr(page)};
  start_watch(pages);

  order_memory(phase);
  max_outstanding = OrderOutstanding;
  phase_txns.delete();
  order_most_open = 0;
  stride_stall_clear();
  start = ctl.cycle;
  active_generators = OrderGenerators + 1;
  for (int i = 0; i < OrderGenerators; i++) begin
    fork
      automatic int index = i;
      order_stream(index, OrderRequests);
    join_none
  end
  fork
    order_sweep_stream(page);
  join_none
  cycles(OrderSweepOffset);
  overflow = full_write(0, hot, 1);
  overflow.id = TbIdWidth'($urandom_range(OrderIds - 1, 0));
  phase_txns.push_back(overflow);
  port.push(overflow);
  await_phase(OrderPhaseLimit, what);
  ddr.set_ideal();
  port.set_ideal();
  wait_idle();
  wait_moved(pages[0], 64, what);
  watching = 1'b0;
  poll(RegStatus, 32'h4, 32'h4, 2000, {what, ": STATUS.IDLE after the sweep"});
  $display("measure: %s, %0d cycles from %0d", what, ctl.cycle - start, start);

  first = first_moved(pages[0]);
  last = last_moved(pages[0]);
  open_count = '{0, 0};
  foreach (phase_txns[n]) begin
    txn = phase_txns[n];
    if ((addr_t'(txn.ops[0].line) << 6) < pages[0] ||
        (addr_t'(txn.ops[0].line) << 6) >= pages[0] + 4096) continue;
    if (txn.accept_time <= last && txn.done_time >= first) open_count[txn.write]++;
  end
  $display("measure: %s, page %0h under the new major from cycle %0d to %0d, %0d reads and %0d writes of the page open meanwhile",
           what, pages[0], first, last, open_count[0], open_count[1]);
  if (first < start || open_count[0] < OrderSweepMeetMin || open_count[1] < OrderSweepMeetMin) begin
    report.fail($sformatf("%s: the sweep of page %0h (cycles %0d to %0d) began before the traffic at %0d or met only %0d reads and %0d writes of the page, expected %0d of each",
                          what, pages[0], first, last, start, open_count[0], open_count[1],
                          OrderSweepMeetMin));
  end
  order_check(what);
endtask

task test_lock_order_counter();
  int pages[$];
  string what;
  require_tree();
  bring_up();
  prepare_thrash();
  for (int page = ThrashFirst; page < ThrashFirst + ThrashPages; page++) pages.push_back(page);
  order_start(pages);
  for (int phase = 0; phase < OrderPhases; phase++) begin
    what = $sformatf("lock order on counter pages, phase %0d", phase);
    if (phase == OrderSweepPhase) order_sweep_phase(phase, pages[0], {what, " with a sweep"});
    else order_phase(phase, what);
  end
  order_read_back("lock order on counter pages");
  monitor_summary("lock order on counter pages");
endtask

task run_lock_order_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "lock_order": test_lock_order();
    "lock_order_counter": test_lock_order_counter();
    default: found = 1'b0;
  endcase
endtask
