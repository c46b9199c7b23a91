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
    splits = '{0, 4, 8, 12, 16, 24, 32, 40};
    foreach (splits[s]) begin
      for (int delay = 10; delay <= 60; delay += 10) begin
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

task run_lane_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "lane_turn": test_lane_turn();
    default: found = 1'b0;
  endcase
endtask
