// data-lane turns of the default build

// An AES-128 XTS read returns from memory while full-line AES-256 XTS writes
// commit on the data lanes in every cycle, between two counter-mode bursts
// whose lines have their metadata cached and finish one a cycle. The read's
// delivery takes the AES-128 turn while the finished counter-mode lines wait
// for completion places. Its first beat may wait ShortWaitMax cycles for its
// turn on top of the XTS first-beat figure. The wait is taken from the read's
// AR at m_axi, because the counter-mode lines ahead of it leave s_axi first,
// and page walks are kept out of it by the set-up.
localparam int TurnXtsFirstBeat = 14;
localparam int TurnShortWaitMax = 12;
localparam int TurnWriteLines = 16;
localparam int TurnWriteBursts = 5;
localparam longint TurnRoundLimit = 2000;

int turn_round;
longint turn_worst;
longint turn_line_ar;

task turn_watch_line(addr_t line);
  turn_line_ar = -1;
  while (turn_line_ar < 0) begin
    @(posedge ctl.clk);
    if (m_vif.arvalid && m_vif.arready && m_vif.araddr == line) turn_line_ar = ctl.cycle;
  end
endtask

task turn_wait(ang_axi_txn txns[$], string what);
  longint start;
  bit open;
  start = ctl.cycle;
  do begin
    open = 1'b0;
    foreach (txns[n]) if (txns[n].done_time < 0) open = 1'b1;
    if (open) @(posedge ctl.clk);
  end while (open && ctl.cycle - start <= TurnRoundLimit);
  if (open) begin
    foreach (txns[n]) begin
      if (txns[n].done_time < 0) begin
        $display("lane turn: open %s accepted at %0d", txns[n].describe(), txns[n].accept_time);
      end
    end
    dump_pending();
    finish_test($sformatf("%s: requests still open %0d cycles after the round began", what,
                          TurnRoundLimit));
  end
endtask

task turn_round_run(int counter_page, int head_lines, int tail_lines, int write_delay);
  ang_axi_txn txns[$];
  ang_axi_txn short_read;
  ang_axi_txn txn;
  addr_t line;
  longint extra;
  longint bound;
  string what;
  what = $sformatf("lane turn, round %0d (page %0d, %0d and %0d counter lines, writes after %0d)",
                   turn_round, counter_page, head_lines, tail_lines, write_delay);

  // reads first, so that their keystreams are done before the writes start
  if (head_lines > 0) begin
    txn = make_txn(1, 1'b0, page_addr(counter_page), head_lines - 1, 6, BurstIncr);
    port.push(txn);
    txns.push_back(txn);
  end
  line = page_addr(PageXts128 + turn_round % 4) + addr_t'(turn_round % 64) * 64;
  short_read = make_txn(2, 1'b0, line, 0, 6, BurstIncr);
  fork
    turn_watch_line(line);
  join_none
  port.push(short_read);
  txns.push_back(short_read);
  if (tail_lines > 0) begin
    txn = make_txn(3, 1'b0, page_addr(counter_page) + addr_t'(head_lines) * 64, tail_lines - 1, 6,
                   BurstIncr);
    port.push(txn);
    txns.push_back(txn);
  end

  cycles(write_delay);
  for (int n = 0; n < TurnWriteBursts; n++) begin
    line = page_addr(PageXts256 + n % 4) + addr_t'((turn_round + n) % 4) * 64 * TurnWriteLines;
    txn = full_write(0, line, TurnWriteLines);
    port.push(txn);
    txns.push_back(txn);
  end

  turn_wait(txns, what);
  extra = short_read.first_data_time - turn_line_ar - ddr.latency;
  bound = TurnXtsFirstBeat + TurnShortWaitMax;
  if (extra > turn_worst) turn_worst = extra;
  if (extra > bound) begin
    report.fail($sformatf("%s: AES-128 read's first beat %0d cycles over memory latency, bound %0d",
                          what, extra, bound));
  end
  turn_round++;
endtask

task test_lane_turn();
  int counter_pages[2];
  int splits[$];
  require_tree();
  bring_up();
  counter_pages = '{PageCounter, PageCounter256};

  // page policies and counter metadata cached
  foreach (counter_pages[n]) begin
    send_and_wait(make_txn(1, 1'b0, page_addr(counter_pages[n]), 63, 6, BurstIncr));
  end
  for (int page = 0; page < 4; page++) begin
    send_and_wait(make_txn(2, 1'b0, page_addr(PageXts128 + page), 0, 6, BurstIncr));
    send_and_wait(make_txn(2, 1'b0, page_addr(PageXts256 + page), 0, 6, BurstIncr));
  end
  wait_idle();
  check_log("lane turn set-up");

  ddr.set_ideal();
  port.set_ideal();
  turn_round = 0;
  turn_worst = 0;
  foreach (counter_pages[p]) begin
    splits = '{0, 1, 2, 3, 5};
    foreach (splits[s]) begin
      turn_round_run(counter_pages[p], splits[s], 5 - splits[s], 12);
      turn_round_run(counter_pages[p], splits[s], 5 - splits[s], 30);
    end
    // the writes start every 5 cycles, because the worst alignment of the
    // turn against the counter-mode bursts moves with the counter pick's timing
    splits = '{0, 4, 8, 12, 16, 24, 32, 40};
    foreach (splits[s]) begin
      for (int delay = 10; delay <= 60; delay += 5) begin
        turn_round_run(counter_pages[p], splits[s], 40 - splits[s], delay);
      end
    end
  end
  wait_idle();
  $display("measure: lane turn, %0d rounds, AES-128 read's first beat at most %0d cycles over memory latency",
           turn_round, turn_worst);
  check_log("lane turn");
  check_image("lane turn");
  monitor_summary("lane turn");
endtask

// AES-128 and AES-256 XTS writes arrive at full rate while m_axi holds back
// its write addresses, write data and write responses, so the tracker's
// commit queue fills, and then drains a few lines at a time. Holding the
// responses alone does not fill it, because the memory port has more write
// IDs than the engine has writes in flight. AES-128 XTS reads of other lines
// run beside the writes, and their first beat must stay within the bound of
// the lane-turn case. Every write must finish once the port flows again.
localparam int CommitHoldCycles = 400;
localparam int CommitTrickleCycles = 600;
localparam int CommitTricklePercent = 10;
localparam int CommitWriteLines = 8;
localparam int CommitRounds = 6;

longint commit_read_ar[addr_t];

task commit_watch_reads();
  forever begin
    @(posedge ctl.clk);
    if (m_vif.arvalid && m_vif.arready && commit_read_ar.exists(m_vif.araddr)
        && commit_read_ar[m_vif.araddr] < 0) begin
      commit_read_ar[m_vif.araddr] = ctl.cycle;
    end
  end
endtask

task commit_round_run(int round, ref longint worst_read, ref int reads_seen);
  ang_axi_txn txns[$];
  ang_axi_txn reads[$];
  ang_axi_txn txn;
  addr_t line;
  longint extra;
  string what;
  what = $sformatf("commit turn, round %0d", round);

  ddr.aw_ready_percent = 0;
  ddr.w_ready_percent = 0;
  ddr.b_valid_percent = 0;
  for (int n = 0; n < 4; n++) begin
    line = page_addr(PageXts256 + (round + n) % 4) + addr_t'(n % 4) * 64 * CommitWriteLines;
    txn = full_write(n % 2, line, CommitWriteLines);
    port.push(txn);
    txns.push_back(txn);
    line = page_addr(PageXts128 + (round + n) % 4) + addr_t'(n % 4) * 64 * CommitWriteLines;
    txn = full_write(2, line, CommitWriteLines);
    port.push(txn);
    txns.push_back(txn);
  end

  // reads of lines the writes above leave alone
  for (int n = 0; n < 8; n++) begin
    cycles(CommitHoldCycles / 8);
    line = page_addr(PageXts128 + n % 4) + addr_t'(4 * CommitWriteLines + (round * 8 + n) % 32) * 64;
    commit_read_ar[line] = -1;
    txn = make_txn(3, 1'b0, line, 0, 6, BurstIncr);
    port.push(txn);
    txns.push_back(txn);
    reads.push_back(txn);
  end

  ddr.aw_ready_percent = CommitTricklePercent;
  ddr.w_ready_percent = CommitTricklePercent;
  ddr.b_valid_percent = CommitTricklePercent;
  cycles(CommitTrickleCycles);
  ddr.set_ideal();
  turn_wait(txns, what);

  foreach (reads[n]) begin
    if (reads[n].first_data_time < 0 || commit_read_ar[reads[n].addr] < 0) begin
      report.fail($sformatf("%s: read of %0h not seen on m_axi", what, reads[n].addr));
      continue;
    end
    extra = reads[n].first_data_time - commit_read_ar[reads[n].addr] - ddr.latency;
    reads_seen++;
    if (extra > worst_read) worst_read = extra;
    if (extra > TurnXtsFirstBeat + TurnShortWaitMax) begin
      report.fail($sformatf("%s: AES-128 read's first beat %0d cycles over memory latency, bound %0d",
                            what, extra, TurnXtsFirstBeat + TurnShortWaitMax));
    end
    commit_read_ar.delete(reads[n].addr);
  end
endtask

// An AES-256 XTS read stream returns about one beat a cycle while m_axi holds
// back its write addresses and data. AES-256 lines fill the commit queue and
// an AES-128 XTS commit waits behind them. AES-128 XTS reads sent among the
// stream must still take the AES-128 turn, so their first beat keeps the
// lane-turn bound although the writes do not move.
localparam int StreamBursts = 56;
localparam int StreamLines = 8;
localparam int StreamHoldCycles = 700;

task commit_stream_run(int round, ref longint worst_read, ref int reads_seen);
  ang_axi_txn txns[$];
  ang_axi_txn reads[$];
  ang_axi_txn txn;
  addr_t line;
  longint extra;
  string what;
  what = $sformatf("commit turn under an AES-256 read stream, round %0d", round);

  // writes held, AES-256 lines ahead of AES-128 ones
  ddr.aw_ready_percent = 0;
  ddr.w_ready_percent = 0;
  ddr.b_valid_percent = 0;
  for (int n = 0; n < 3; n++) begin
    txn = full_write(n % 2, page_addr(PageXts256 + (round + n) % 4), StreamLines);
    port.push(txn);
    txns.push_back(txn);
  end
  txn = full_write(2, page_addr(PageXts128 + round % 4), StreamLines);
  port.push(txn);
  txns.push_back(txn);
  cycles(100);

  // read stream over lines the writes leave alone
  for (int n = 0; n < StreamBursts; n++) begin
    line = page_addr(PageXts256 + n % 4) + addr_t'(StreamLines * (1 + (n / 4) % 7)) * 64;
    txn = make_txn(4 + n % 2, 1'b0, line, StreamLines - 1, 6, BurstIncr);
    port.push(txn);
    txns.push_back(txn);
    if (n % 8 == 5) begin
      line = page_addr(PageXts128 + n % 4) + addr_t'(StreamLines + (round * 8 + n / 8) % 56) * 64;
      commit_read_ar[line] = -1;
      txn = make_txn(3, 1'b0, line, 0, 6, BurstIncr);
      port.push(txn);
      txns.push_back(txn);
      reads.push_back(txn);
    end
  end
  cycles(StreamHoldCycles);
  ddr.set_ideal();
  turn_wait(txns, what);

  foreach (reads[n]) begin
    if (reads[n].first_data_time < 0 || commit_read_ar[reads[n].addr] < 0) begin
      report.fail($sformatf("%s: read of %0h not seen on m_axi", what, reads[n].addr));
      continue;
    end
    extra = reads[n].first_data_time - commit_read_ar[reads[n].addr] - ddr.latency;
    reads_seen++;
    if (extra > worst_read) worst_read = extra;
    if (extra > TurnXtsFirstBeat + TurnShortWaitMax) begin
      report.fail($sformatf("%s: AES-128 read's first beat %0d cycles over memory latency, bound %0d",
                            what, extra, TurnXtsFirstBeat + TurnShortWaitMax));
    end
    commit_read_ar.delete(reads[n].addr);
  end
endtask

task test_commit_turn_full();
  longint worst_read;
  int reads_seen;
  require_tree();
  bring_up();
  for (int page = 0; page < 4; page++) begin
    send_and_wait(make_txn(2, 1'b0, page_addr(PageXts128 + page), 0, 6, BurstIncr));
    send_and_wait(make_txn(2, 1'b0, page_addr(PageXts256 + page), 0, 6, BurstIncr));
  end
  wait_idle();
  check_log("commit turn set-up");

  ddr.set_ideal();
  port.set_ideal();
  fork
    commit_watch_reads();
  join_none
  worst_read = 0;
  reads_seen = 0;
  for (int round = 0; round < CommitRounds; round++) begin
    commit_round_run(round, worst_read, reads_seen);
  end
  ddr.set_ideal();
  wait_idle();
  $display("measure: commit turn, %0d rounds, %0d AES-128 reads, first beat at most %0d cycles over memory latency",
           CommitRounds, reads_seen, worst_read);

  worst_read = 0;
  reads_seen = 0;
  for (int round = 0; round < 2; round++) begin
    commit_stream_run(round, worst_read, reads_seen);
  end
  wait_idle();
  $display("measure: commit turn under an AES-256 read stream, %0d AES-128 reads, first beat at most %0d cycles over memory latency",
           reads_seen, worst_read);
  check_log("commit turn");
  check_image("commit turn");
  monitor_summary("commit turn");
endtask

task run_lane_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "lane_turn": test_lane_turn();
    "commit_turn_full": test_commit_turn_full();
    default: found = 1'b0;
  endcase
endtask
