// back-to-back read responses of mixed modes, keys and tags

localparam int ReadMixRounds = 4;
localparam int ReadMixInitiators = 4;
localparam int ReadMixBursts = 40;
localparam int ReadMixHeld = 16;
localparam int ReadMixOutstanding = 32;
localparam longint ReadMixWatchdog = 600000;

// The memory alternates runs of back-to-back R beats with gaps, and the
// initiators alternate runs of rready high with runs of it low. Both stop
// at the next run boundary once read_mix_pacing is cleared.
bit read_mix_pacing;
int read_mix_pacers;
bit read_mix_monitoring;
ang_axi_txn read_mix_txns[$];

// m_axi R beats in consecutive cycles, s_axi R beats held, and s_axi beats
// that came between two beats of another ID's burst
int read_mix_m_beats;
int read_mix_m_adjacent;
int read_mix_m_id_turns;
int read_mix_m_tag_turns[4][4];
int read_mix_m_held;
int read_mix_m_run;
int read_mix_m_longest;
int read_mix_s_held;
int read_mix_s_adjacent_turns;
int read_mix_s_interleaved;
int read_mix_released;

task read_mix_memory_pacing();
  while (read_mix_pacing) begin
    ddr.r_valid_percent = 100;
    cycles($urandom_range(24, 1));
    if (!read_mix_pacing) break;
    ddr.r_valid_percent = chance(50) ? 0 : 30;
    cycles($urandom_range(12, 1));
  end
  ddr.r_valid_percent = 100;
  read_mix_pacers--;
endtask

task read_mix_ready_pacing();
  while (read_mix_pacing) begin
    port.r_ready_percent = chance(70) ? 100 : 85;
    cycles($urandom_range(40, 1));
    if (!read_mix_pacing) break;
    port.r_ready_percent = 0;
    cycles($urandom_range(20, 1));
  end
  port.r_ready_percent = 100;
  read_mix_pacers--;
endtask

task read_mix_monitor();
  longint last_m;
  longint last_s;
  int last_m_id;
  int last_m_tag;
  int last_s_id;
  bit last_s_open;
  int tag;
  last_m = -2;
  last_s = -2;
  last_s_open = 1'b0;
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n) continue;
    if (m_vif.rvalid && m_vif.rready) begin
      tag = int'((m_vif.rid >> sid_width) & 3);
      read_mix_m_beats++;
      if (last_m == ctl.cycle - 1) begin
        read_mix_m_run++;
        if (read_mix_m_run > read_mix_m_longest) read_mix_m_longest = read_mix_m_run;
        read_mix_m_adjacent++;
        if (int'(m_vif.rid) != last_m_id) read_mix_m_id_turns++;
        read_mix_m_tag_turns[last_m_tag][tag]++;
      end else begin
        read_mix_m_run = 1;
      end
      last_m = ctl.cycle;
      last_m_id = int'(m_vif.rid);
      last_m_tag = tag;
    end
    if (m_vif.rvalid && !m_vif.rready) read_mix_m_held++;
    if (s_vif.rvalid && !s_vif.rready) read_mix_s_held++;
    if (s_vif.rvalid && s_vif.rready) begin
      if (last_s == ctl.cycle - 1 && int'(s_vif.rid) != last_s_id) read_mix_s_adjacent_turns++;
      if (last_s_open && int'(s_vif.rid) != last_s_id) read_mix_s_interleaved++;
      last_s = ctl.cycle;
      last_s_id = int'(s_vif.rid);
      last_s_open = !s_vif.rlast;
    end
  end
endtask

// pages of every mode the build has, by label
task read_mix_pages(output addr_t pages[$], output string labels[$]);
  pages.delete();
  labels.delete();
  for (int page = 0; page < 3; page++) begin
    pages.push_back(page_addr(PageXts128 + page));
    labels.push_back("xts aes-128");
    pages.push_back(page_addr(PageXts256 + page));
    labels.push_back(aes256_build ? "xts aes-256" : "xts aes-128");
    pages.push_back(BypassBase + addr_t'(page) * 4096);
    labels.push_back("bypass");
  end
  pages.push_back(page_addr(PageWriteOnce));
  labels.push_back("write-once");
  pages.push_back(page_addr(PageWriteOnce + 1));
  labels.push_back("write-once");
  // the minimal build refuses bypass-mode pages in the protected range
  if (tree_build) begin
    pages.push_back(page_addr(PageBypassMode));
    labels.push_back("bypass-mode page");
    for (int page = 0; page < 3; page++) begin
      pages.push_back(page_addr(PageCounter + page));
      labels.push_back("counter aes-128");
      pages.push_back(page_addr(PageCounter256 + page));
      labels.push_back(aes256_build ? "counter aes-256" : "counter aes-128");
    end
  end
endtask

// new data in the first half of every rewritable page, so that each round
// reads lines it has not read before
task read_mix_rewrite(addr_t pages[$], string labels[$]);
  for (int n = 0; n < pages.size(); n++) begin
    if (labels[n] == "write-once") continue;
    send(full_write(n % ReadMixInitiators, pages[n] + addr_t'($urandom_range(7, 0)) * 64,
                    $urandom_range(24, 8)));
  end
  wait_idle();
endtask

// Half of the bursts are full-line INCR reads of up to eight lines, the rest
// any burst type and size.
function ang_axi_txn read_mix_burst(int initiator, addr_t page);
  ang_axi_txn txn;
  int lines;
  int first;
  if (chance(50)) begin
    lines = $urandom_range(8, 1);
    first = $urandom_range(64 - lines, 0);
    txn = make_txn(initiator, 1'b0, page + addr_t'(first) * 64, lines - 1, 6, BurstIncr);
  end else begin
    txn = random_txn(initiator, 1'b0, page, model.region_of(page) == RegionBypass);
  end
  return txn;
endfunction

// In the default build a quarter of the bursts go to the pages of the
// metadata thrash set, whose MAC lines and counter blocks do not all fit in
// the metadata cache, so that metadata R beats mix with data R beats.
function addr_t read_mix_page(addr_t pages[$]);
  if (tree_build && chance(25)) return page_addr(ThrashFirst + $urandom_range(ThrashPages - 1, 0));
  return pages[$urandom_range(pages.size() - 1, 0)];
endfunction

task read_mix_generate(int initiator, addr_t pages[$]);
  ang_axi_txn txn;
  for (int n = 0; n < ReadMixBursts; n++) begin
    txn = read_mix_burst(initiator, read_mix_page(pages));
    read_mix_txns.push_back(txn);
    send(txn);
    if (chance(10)) cycles($urandom_range(8, 1));
  end
  active_generators--;
endtask

// Memory holds the data lines of a batch of reads until every one of them
// has reached it, then answers them together, so that the R beats of many
// trackers follow each other without a gap. Bypass reads of the batch take
// an ID of their own, because a read whose ID has responses outstanding on
// the other path waits and stalls the AR channel behind it.
task read_mix_release_burst(addr_t pages[$]);
  ang_axi_txn batch[$];
  ang_axi_txn txn;
  int lines;
  int first;
  int held;
  int last_held;
  int stable;
  bit accepted;
  longint start;
  for (int n = 0; n < ReadMixHeld; n++) begin
    lines = $urandom_range(4, 1);
    first = $urandom_range(64 - lines, 0);
    txn = make_txn(n % ReadMixInitiators, 1'b0, read_mix_page(pages) + addr_t'(first) * 64,
                   lines - 1, 6, BurstIncr);
    txn.id[1:0] = model.region_of(txn.addr) == RegionBypass ? 2'd3 : 2'(n % 3);
    for (int k = 0; k < lines; k++) ddr.held_lines[line_idx_t'((txn.addr >> 6) + k)] = 1'b1;
    batch.push_back(txn);
    read_mix_txns.push_back(txn);
    send(txn);
  end

  // wait until the count of held reads stays still with every read accepted
  start = ctl.cycle;
  stable = 0;
  last_held = -1;
  while (stable < 300 && ctl.cycle - start < 4000) begin
    @(posedge ctl.clk);
    held = 0;
    foreach (ddr.reads[i]) if (ddr.reads[i].ready == Never) held++;
    accepted = 1'b1;
    foreach (batch[n]) if (batch[n].accept_time < 0) accepted = 1'b0;
    if (accepted && held == last_held) stable++;
    else stable = 0;
    last_held = held;
  end
  $display("read mix: %0d reads held in memory, %0s accepted, released at cycle %0d", held,
           accepted ? "all" : "not all", ctl.cycle);
  read_mix_released += held;
  ddr.release_held(ctl.cycle);
endtask

// latency, spread and address readiness of the memory for one round
function void read_mix_memory(int round);
  ddr.set_ideal();
  port.set_ideal();
  ddr.latency = $urandom_range(60, 12);
  ddr.jitter = $urandom_range(48, 8);
  ddr.ar_ready_percent = chance(50) ? 100 : 70;
  port.ar_gap_percent = round % 2 == 0 ? 0 : 20;
  $display("read mix: round %0d, memory latency %0d, jitter %0d, AR ready %0d%%", round,
           ddr.latency, ddr.jitter, ddr.ar_ready_percent);
endfunction

task read_mix_round(int round, addr_t pages[$]);
  read_mix_memory(round);
  read_mix_pacing = 1'b1;
  read_mix_pacers = 2;
  fork
    read_mix_memory_pacing();
    read_mix_ready_pacing();
  join_none
  active_generators = ReadMixInitiators;
  for (int i = 0; i < ReadMixInitiators; i++) begin
    fork
      automatic int index = i;
      read_mix_generate(index, pages);
    join_none
  end
  while (active_generators > 0) @(posedge ctl.clk);
  wait_idle();
  read_mix_release_burst(pages);
  wait_idle();
  read_mix_pacing = 1'b0;
  while (read_mix_pacers > 0) @(posedge ctl.clk);
endtask

// Bursts of one ID complete in AR order, and the next one starts after the
// last beat of the one before.
function void read_mix_check_order(string what);
  ang_axi_txn by_id[int][$];
  int checked;
  checked = 0;
  foreach (read_mix_txns[n]) begin
    if (read_mix_txns[n].done_time < 0) begin
      report.fail($sformatf("%s: %s never completed", what, read_mix_txns[n].describe()));
      continue;
    end
    by_id[read_mix_txns[n].id].push_back(read_mix_txns[n]);
  end
  foreach (by_id[id]) begin
    by_id[id].sort() with (item.accept_time);
    for (int n = 1; n < by_id[id].size(); n++) begin
      checked++;
      if (by_id[id][n].first_data_time <= by_id[id][n-1].done_time) begin
        report.fail($sformatf("%s: %s accepted at %0d gave its first beat at %0d, before the last beat of %s at %0d",
                              what, by_id[id][n].describe(), by_id[id][n].accept_time,
                              by_id[id][n].first_data_time, by_id[id][n-1].describe(),
                              by_id[id][n-1].done_time));
      end
    end
  end
  $display("read mix: %s, %0d bursts on %0d IDs, %0d same-ID pairs in order", what,
           read_mix_txns.size(), by_id.num(), checked);
endfunction

// An idle engine with warm caches and the memory of the performance
// targets, so the limits of the specification apply.
task read_mix_first_beats();
  ddr.set_ideal();
  port.set_ideal();
  access_line(1'b0, page_addr(PageXts128) + 12'h3c0);
  first_beat(PageXts128, "read mix, isolated xts read AES-128", 14);
  if (aes256_build) begin
    access_line(1'b0, page_addr(PageXts256) + 12'h3c0);
    first_beat(PageXts256, "read mix, isolated xts read AES-256", 18);
  end
endtask

task test_read_burst_mix();
  addr_t pages[$];
  string labels[$];
  int total_turns;
  watchdog_cycles = ReadMixWatchdog;
  bring_up();
  if (tree_build) prepare_thrash();
  read_mix_pages(pages, labels);
  ddr.set_ideal();
  port.set_ideal();
  max_outstanding = ReadMixOutstanding;
  if (!read_mix_monitoring) begin
    read_mix_monitoring = 1'b1;
    fork
      read_mix_monitor();
    join_none
  end

  // one write to each of the first 32 lines of the write-once pages
  for (int page = 0; page < 2; page++) begin
    send(full_write(page, page_addr(PageWriteOnce + page), 32));
  end
  wait_idle();

  for (int round = 0; round < ReadMixRounds; round++) begin
    read_mix_rewrite(pages, labels);
    read_mix_txns.delete();
    read_mix_round(round, pages);
    read_mix_check_order($sformatf("round %0d", round));
    if (round % 2 == 0) read_mix_first_beats();
    if (report.errors > 0) break;
  end

  total_turns = 0;
  foreach (read_mix_m_tag_turns[from, to]) begin
    if (from != to) total_turns += read_mix_m_tag_turns[from][to];
  end
  $display("measure: read mix, m_axi %0d R beats, %0d in the cycle after another, %0d of them on a new ID, %0d on a new tag, longest run %0d beats, R held %0d cycles",
           read_mix_m_beats, read_mix_m_adjacent, read_mix_m_id_turns, total_turns,
           read_mix_m_longest, read_mix_m_held);
  for (int from = 0; from < 3; from++) begin
    $display("read mix: m_axi adjacent R beats from tag %0d to tags 0/1/2: %0d/%0d/%0d", from,
             read_mix_m_tag_turns[from][0], read_mix_m_tag_turns[from][1],
             read_mix_m_tag_turns[from][2]);
  end
  $display("measure: read mix, s_axi R held %0d cycles, %0d adjacent beats on a new ID, %0d beats inside another ID's burst, traffic ended at cycle %0d",
           read_mix_s_held, read_mix_s_adjacent_turns, read_mix_s_interleaved, ctl.cycle);

  // the stimulus must have produced what this case is about
  if (read_mix_m_id_turns == 0 || read_mix_m_tag_turns[0][1] == 0 ||
      read_mix_m_tag_turns[1][0] == 0 || read_mix_m_tag_turns[1][2] == 0 ||
      read_mix_m_tag_turns[2][1] == 0 || read_mix_s_held == 0 || read_mix_released == 0 ||
      read_mix_s_adjacent_turns == 0) begin
    report.fail("read mix: the stimulus missed back-to-back m_axi R beats across IDs or tags, held s_axi R beats or a batch of held reads");
  end

  check_image("read burst mix");
  check_log("read burst mix");
  if (tree_build) monitor_summary("read burst mix");
endtask

task run_read_mix_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "read_burst_mix": test_read_burst_mix();
    default: found = 1'b0;
  endcase
endtask
