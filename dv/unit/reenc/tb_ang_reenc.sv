module tb_ang_reenc;

  import ang_pkg::*;

  localparam longint WatchdogCycles = 400000;
  localparam longint StallLimit = 3000;
  localparam int unsigned MaxErrors = 200;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned LinesPerPage = 2 ** LinesPerPageWidth;
  localparam int unsigned NumTags = 2 ** IntTagWidth;
  localparam longint DoneLatencyMax = 4;
  localparam longint StartWaitMax = 4;
  localparam longint SweptSlack = 2;
  localparam longint FullRateLimit = longint'(LinesPerPage) + 16;

  typedef enum int {
    CtxFree,
    CtxActive
  } ctx_state_e;

  // swept bits a context starts with
  typedef enum int {
    StartSweptOne,
    StartSweptNone,
    StartSweptRandom,
    StartSweptTail,
    StartSweptAll
  } start_swept_e;

  typedef struct {
    logic [IntTagWidth-1:0] tag;
    int ctx;
    int line;
    longint due;
  } flight_t;

  // dut ports
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  cfg_t cfg;
  logic sweep_start_valid;
  logic sweep_start_ready;
  sweep_start_t sweep_start;
  sweep_swept_t swept;
  logic sweep_done_valid;
  logic [SweepCtxWidth-1:0] sweep_done_ctx;
  logic sweep_req_valid;
  logic sweep_req_ready;
  int_req_t sweep_req;
  logic sweep_rsp_valid;
  int_rsp_t sweep_rsp;
  logic idle;

  ang_reenc dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg),
    .sweep_start_valid_i(sweep_start_valid),
    .sweep_start_ready_o(sweep_start_ready),
    .sweep_start_i(sweep_start),
    .sweep_swept_i(swept),
    .sweep_done_valid_o(sweep_done_valid),
    .sweep_done_ctx_o(sweep_done_ctx),
    .sweep_req_valid_o(sweep_req_valid),
    .sweep_req_ready_i(sweep_req_ready),
    .sweep_req_o(sweep_req),
    .sweep_rsp_valid_i(sweep_rsp_valid),
    .sweep_rsp_i(sweep_rsp),
    .idle_o(idle)
  );

  always #5 clk_i = ~clk_i;

  longint cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // testbench state
  string test_name;
  int unsigned errors;
  string first_error;

  // protected range and table region, as the register block sets them
  logic [AddrWidth-1:0] range_base;
  int unsigned range_log2;
  logic [AddrWidth-1:0] table_base;

  // model of the contexts
  ctx_state_e ctx_state[NumSweepCtx];
  logic [PageIdxWidth-1:0] ctx_page[NumSweepCtx];
  int ctx_last_sent[NumSweepCtx];
  int unsigned ctx_sent[NumSweepCtx];
  longint ctx_start_cycle[NumSweepCtx];
  longint ctx_resolved[NumSweepCtx];
  longint ctx_progress[NumSweepCtx];

  // tree model: swept bits and the cycle each was set
  longint swept_cycle[NumSweepCtx][LinesPerPage];
  start_swept_e start_swept;
  bit start_swept_mix;
  int unsigned user_sweep_percent;

  // tracker model
  flight_t flight[$];
  bit tag_busy[NumTags];
  int unsigned ready_percent;
  int unsigned rsp_percent;
  int unsigned delay_min;
  int unsigned delay_max;

  // start channel
  bit start_pending;
  int start_ctx;
  logic [PageIdxWidth-1:0] start_page;
  longint start_offered;
  bit restart_on_done;
  int unsigned restarts_left;

  // handshake history
  bit req_waiting;
  int_req_t req_held;
  longint req_since;

  // reset control
  int reset_cycles_left;
  bit first_cycle_start;
  bit first_cycle_checked;

  // measurements
  int unsigned sweeps_done;
  int unsigned lines_answered;
  int unsigned lines_passed;
  int unsigned user_sweeps;
  int unsigned late_sweeps;
  int unsigned table_sweeps;
  int unsigned max_in_flight;
  int unsigned ctx_passed[NumSweepCtx];
  int unsigned max_passed;
  int unsigned overlap_sends;
  longint done_latency_max;
  longint full_rate_cycles;
  bit full_rate_watch;
  int unsigned resets_mid_sweep;
  int unsigned first_cycle_starts;
  string measurements[$];

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int word = 0; word < 32; word++) bits[word*32+:32] = $urandom();
    return bits;
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MaxReports) $display("ERROR cycle %0d: %s", cycle, message);
    if ($test$plusargs("first_error")) begin
      $display("TEST FAILED at the first error");
      $fatal(1, "stopped at the first error");
    end
  endfunction

  // table region, TBASE to TBASE + (P >> 12) + 4095
  function automatic bit in_table_region(input logic [PageIdxWidth-1:0] page);
    logic [AddrWidth:0] first_byte, last_byte, page_byte;
    first_byte = {1'b0, table_base};
    last_byte  = {1'b0, table_base} + ((AddrWidth + 1)'(1) << (range_log2 - 12)) + 4095;
    page_byte  = {1'b0, page, {PageOffsetWidth{1'b0}}};
    return page_byte >= first_byte && page_byte <= last_byte;
  endfunction

  function automatic void random_config();
    logic [AddrWidth-1:0] size;
    logic [AddrWidth-1:0] table_bytes;
    logic [AddrWidth-1:0] offset;
    logic [1023:0] junk;
    range_log2 = $urandom_range(24, 36);
    size = AddrWidth'(1) << range_log2;
    range_base = AddrWidth'({$urandom(), $urandom()});
    range_base = range_base & ~(size - 1);
    table_bytes = (size >> 12) + 4096;
    offset = AddrWidth'({$urandom(), $urandom()});
    offset = (offset % (size - table_bytes)) & ~AddrWidth'(4095);
    table_base = range_base + offset;
    junk = random_bits();
    cfg = junk[$bits(cfg_t)-1:0];
    cfg.enable = 1'b1;
    cfg.range_base = range_base;
    cfg.range_mask = size - 1;
    cfg.range_log2 = 6'(range_log2);
    cfg.table_base = table_base;
    cfg.table_limit = table_base + table_bytes;
  endfunction

  // pages in the range, a quarter of them in or next to the table region
  function automatic logic [PageIdxWidth-1:0] random_page();
    logic [PageIdxWidth-1:0] page, first, count;
    logic [AddrWidth-1:0] offset;
    int unsigned kind;
    first = table_base[AddrWidth-1:PageOffsetWidth];
    count = PageIdxWidth'((AddrWidth'(1) << (range_log2 - 12)) >> 12) + 1'b1;
    kind  = $urandom_range(7);
    case (kind)
      0: page = first + PageIdxWidth'($urandom_range(0, 3));
      1: page = first + count - PageIdxWidth'($urandom_range(1, 2));
      2: page = first + count + PageIdxWidth'($urandom_range(0, 1));
      3: page = first - 1'b1;
      default: begin
        offset = AddrWidth'({$urandom(), $urandom()});
        offset = offset & ((AddrWidth'(1) << range_log2) - 1);
        page   = PageIdxWidth'((range_base | offset) >> PageOffsetWidth);
      end
    endcase
    return page;
  endfunction

  // a page that no busy context is sweeping
  function automatic logic [PageIdxWidth-1:0] fresh_page();
    logic [PageIdxWidth-1:0] page;
    bit clash;
    do begin
      page  = random_page();
      clash = 1'b0;
      for (int c = 0; c < NumSweepCtx; c++) begin
        if (ctx_state[c] != CtxFree && ctx_page[c] == page) clash = 1'b1;
        if (start_pending && start_page == page) clash = 1'b1;
      end
    end while (clash);
    return page;
  endfunction

  function automatic void reset_model();
    for (int c = 0; c < NumSweepCtx; c++) begin
      ctx_state[c] = CtxFree;
      ctx_sent[c] = 0;
      ctx_last_sent[c] = -1;
      ctx_resolved[c] = -1;
    end
    flight.delete();
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    start_pending = 1'b0;
    req_waiting   = 1'b0;
    foreach (ctx_passed[c]) ctx_passed[c] = 0;
  endfunction

  // the tree installs a context's swept bits before it offers the start
  function automatic void offer_start(input int ctx, input logic [PageIdxWidth-1:0] page);
    int unsigned tail;
    start_pending = 1'b1;
    start_ctx = ctx;
    start_page = page;
    start_offered = cycle;
    swept[ctx] = '0;
    if (start_swept_mix) start_swept = start_swept_e'($urandom_range(StartSweptAll));
    case (start_swept)
      StartSweptOne: swept[ctx][$urandom_range(LinesPerPage - 1)] = 1'b1;
      StartSweptRandom: swept[ctx] = {$urandom(), $urandom()} & {$urandom(), $urandom()};
      StartSweptTail: begin
        tail = $urandom_range(LinesPerPage - 1);
        swept[ctx] = '1 << tail;
      end
      StartSweptAll: swept[ctx] = '1;
      default: ;
    endcase
    for (int line = 0; line < LinesPerPage; line++) begin
      swept_cycle[ctx][line] = swept[ctx][line] ? cycle : -1;
    end
  endfunction

  function automatic void mark_swept(input int ctx, input int line);
    if (!swept[ctx][line]) begin
      swept[ctx][line] = 1'b1;
      swept_cycle[ctx][line] = cycle;
    end
  endfunction

  function automatic bit in_flight(input int ctx, input int line);
    foreach (flight[index]) begin
      if (flight[index].ctx == ctx && flight[index].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // every line swept, by the sweep or otherwise, and none still out
  function automatic bit resolved(input int ctx);
    if (swept[ctx] != '1) return 1'b0;
    foreach (flight[index]) if (flight[index].ctx == ctx) return 1'b0;
    if (sweep_req_valid === 1'b1
        && sweep_req.line[LineIdxWidth-1:LinesPerPageWidth] == ctx_page[ctx]) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // lines of a context still to be sent: unswept and past its last sent line
  function automatic bit lines_left(input int ctx);
    for (int line = ctx_last_sent[ctx] + 1; line < LinesPerPage; line++) begin
      if (!swept[ctx][line]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // outputs as registered at the last rising edge
  function automatic void check_outputs();
    bit busy;
    if (!rst_ni) begin
      if (sweep_start_ready !== 1'b0 || sweep_req_valid !== 1'b0 || sweep_done_valid !== 1'b0) begin
        fail($sformatf(
             "output active or unknown in reset: start_ready=%b req_valid=%b done=%b",
             sweep_start_ready,
             sweep_req_valid,
             sweep_done_valid
             ));
      end
      return;
    end
    if ($isunknown({sweep_req_valid, sweep_done_valid, idle})) begin
      fail("unknown control output");
      return;
    end

    // a context is busy from its start until its done pulse has been seen
    busy = 1'b0;
    for (int c = 0; c < NumSweepCtx; c++) busy |= (ctx_state[c] != CtxFree);
    if (idle !== !busy) fail($sformatf("idle_o=%b with a context busy=%b", idle, busy));

    for (int c = 0; c < NumSweepCtx; c++) begin
      if (ctx_state[c] == CtxActive && ctx_resolved[c] < 0 && resolved(c)) ctx_resolved[c] = cycle;
    end

    if (sweep_done_valid) begin
      int ctx = int'(sweep_done_ctx);
      if ($isunknown(sweep_done_ctx)) begin
        fail("done with an unknown context");
      end else if (ctx_state[ctx] != CtxActive || ctx_resolved[ctx] < 0) begin
        fail($sformatf("done for context %0d in state %s, swept bits %h, %0d lines in flight", ctx,
                       ctx_state[ctx].name(), swept[ctx], flight.size()));
      end else begin
        if (cycle - ctx_resolved[ctx] > done_latency_max) begin
          done_latency_max = cycle - ctx_resolved[ctx];
        end
        lines_passed += LinesPerPage - 1 - ctx_last_sent[ctx];
        ctx_state[ctx] = CtxFree;
        sweeps_done++;
        if (restart_on_done && restarts_left > 0 && !start_pending) begin
          restarts_left--;
          offer_start(ctx, fresh_page());
        end
      end
    end
    for (int c = 0; c < NumSweepCtx; c++) begin
      if (ctx_state[c] == CtxActive && ctx_resolved[c] >= 0
          && cycle - ctx_resolved[c] > DoneLatencyMax) begin
        fail($sformatf("context %0d: no done %0d cycles after its last line", c, DoneLatencyMax));
        ctx_state[c] = CtxFree;
      end
      if (ctx_state[c] == CtxActive && cycle - ctx_progress[c] > StallLimit) begin
        fail($sformatf("context %0d: no progress for %0d cycles", c, StallLimit));
        ctx_progress[c] = cycle;
      end
    end
  endfunction

  // key of a page's sweep, which every request of the page must carry
  function automatic sweep_key_t page_key(logic [PageIdxWidth-1:0] page);
    return '{
      keyed: !page[4],
      key_id: KeyIdWidth'(page * 5 + 2),
      aes256: page[0],
      contain: page[3]
    };
  endfunction

  function automatic void drive_idle();
    logic [1023:0] junk;
    junk = random_bits();
    sweep_start_valid = 1'b0;
    sweep_start = junk[$bits(sweep_start_t)-1:0];
    sweep_req_ready = 1'b0;
    sweep_rsp_valid = 1'b0;
    junk = random_bits();
    sweep_rsp = junk[$bits(int_rsp_t)-1:0];
  endfunction

  function automatic void answer_line();
    int due[$];
    int pick;
    int unsigned fault_kind;
    flight_t line;
    foreach (flight[index]) if (flight[index].due <= cycle) due.push_back(index);
    if (due.size() == 0 || $urandom_range(99) >= rsp_percent) return;
    pick = due[$urandom_range(due.size()-1)];
    line = flight[pick];
    flight.delete(pick);
    tag_busy[line.tag] = 1'b0;
    sweep_rsp_valid = 1'b1;
    sweep_rsp.tag = line.tag;
    fault_kind = $urandom_range(7);
    case (fault_kind)
      0: sweep_rsp.fault = ErrDataMac;
      1: sweep_rsp.fault = ErrTree;
      default: sweep_rsp.fault = ErrNone;
    endcase
    lines_answered++;
    ctx_progress[line.ctx] = cycle;
    mark_swept(line.ctx, line.line);
  endfunction

  // user writes sweep lines that the sweep does not hold, the line waiting
  // in the request register included
  function automatic void user_sweep();
    int ctx;
    int line;
    if ($urandom_range(99) >= user_sweep_percent) return;
    ctx  = $urandom_range(NumSweepCtx - 1);
    line = $urandom_range(LinesPerPage - 1);
    if (ctx_state[ctx] != CtxActive || swept[ctx][line] || in_flight(ctx, line)) return;
    mark_swept(ctx, line);
    user_sweeps++;
    if (sweep_req_valid === 1'b1
        && sweep_req.line == {ctx_page[ctx], LinesPerPageWidth'(line)}) begin
      late_sweeps++;
    end
  endfunction

  function automatic void drive_inputs();
    drive_idle();

    if (reset_cycles_left > 0) begin
      if (rst_ni) begin
        bit busy = 1'b0;
        for (int c = 0; c < NumSweepCtx; c++) busy |= (ctx_state[c] != CtxFree);
        if (busy) resets_mid_sweep++;
        rst_ni = 1'b0;
      end
      reset_model();
      reset_cycles_left--;
      // inputs toggle in reset, and nothing may be taken
      sweep_start_valid = 1'($urandom_range(1));
      sweep_req_ready   = 1'($urandom_range(1));
      sweep_rsp_valid   = 1'($urandom_range(1));
      return;
    end
    if (!rst_ni) begin
      rst_ni = 1'b1;
      if (first_cycle_start) begin
        offer_start($urandom_range(NumSweepCtx - 1), fresh_page());
        first_cycle_checked = 1'b1;
      end
    end

    if (start_pending) begin
      sweep_start_valid = 1'b1;
      sweep_start.ctx   = SweepCtxWidth'(start_ctx);
      sweep_start.page  = start_page;
      sweep_start.key   = page_key(start_page);
    end
    sweep_req_ready = ($urandom_range(99) < ready_percent);
    answer_line();
    user_sweep();
  endfunction

  function automatic void accept_request();
    int ctx;
    int unsigned index;
    logic [PageIdxWidth-1:0] page;
    flight_t line;

    if (sweep_req.op != IntSweepLine) fail($sformatf("request op %s", sweep_req.op.name()));
    page  = sweep_req.line[LineIdxWidth-1:LinesPerPageWidth];
    index = 32'(sweep_req.line[LinesPerPageWidth-1:0]);
    ctx   = -1;
    for (int c = 0; c < NumSweepCtx; c++) begin
      if (ctx_state[c] == CtxActive && ctx_page[c] == page) ctx = c;
    end
    if (ctx < 0) begin
      fail($sformatf("request for line %h, which no busy context sweeps", sweep_req.line));
      return;
    end
    if (sweep_req.key !== page_key(page)) begin
      fail($sformatf("request for line %h carries key %p, not its context's %p", sweep_req.line,
                     sweep_req.key, page_key(page)));
    end

    // address order, passing over only swept lines, and no line that was
    // swept well before the request went out
    if (int'(index) <= ctx_last_sent[ctx]) begin
      fail($sformatf("context %0d: line %0d sent after line %0d", ctx, index,
                     ctx_last_sent[ctx]));
    end
    for (int line = ctx_last_sent[ctx] + 1; line < int'(index); line++) begin
      if (!swept[ctx][line]) begin
        fail($sformatf("context %0d: unswept line %0d passed over", ctx, line));
      end
      else lines_passed++;
    end
    if (swept_cycle[ctx][index] >= 0 && swept_cycle[ctx][index] + SweptSlack < req_since) begin
      fail($sformatf("context %0d: line %0d sent from cycle %0d, swept in cycle %0d", ctx, index,
                     req_since, swept_cycle[ctx][index]));
    end
    if (sweep_req.table_line !== in_table_region(page)) begin
      fail($sformatf(
           "page %h: table_line %b, table region %h to %h",
           page,
           sweep_req.table_line,
           table_base,
           cfg.table_limit - 1
           ));
    end
    if ($isunknown(sweep_req.tag) || tag_busy[sweep_req.tag]) begin
      fail($sformatf("tag %0h sent while still in flight", sweep_req.tag));
      return;
    end

    // side by side: a context with lines left never waits behind more than a
    // tag pool of lines of the other context
    for (int c = 0; c < NumSweepCtx; c++) begin
      if (c == ctx || ctx_state[c] != CtxActive || !lines_left(c)) begin
        ctx_passed[c] = 0;
      end else begin
        overlap_sends++;
        ctx_passed[c]++;
        if (ctx_passed[c] > max_passed) max_passed = ctx_passed[c];
        if (ctx_passed[c] > NumTags) begin
          fail($sformatf(
               "context %0d passed over for %0d lines of context %0d", c, ctx_passed[c], ctx));
        end
      end
    end

    ctx_sent[ctx]++;
    ctx_last_sent[ctx] = int'(index);
    ctx_progress[ctx] = cycle;
    if (full_rate_watch && ctx_sent[ctx] == LinesPerPage) begin
      full_rate_cycles = cycle - ctx_start_cycle[ctx];
      full_rate_watch  = 1'b0;
    end
    tag_busy[sweep_req.tag] = 1'b1;
    line.tag = sweep_req.tag;
    line.ctx = ctx;
    line.line = int'(index);
    line.due = cycle + longint'($urandom_range(delay_min, delay_max));
    flight.push_back(line);
    if (flight.size() > max_in_flight) max_in_flight = flight.size();
    if (flight.size() > NumTags) fail($sformatf("%0d lines in flight", flight.size()));
  endfunction

  // handshakes as the next rising edge samples them
  function automatic void sample_handshakes();
    if (!rst_ni) return;

    if (first_cycle_checked) begin
      first_cycle_checked = 1'b0;
      if (sweep_start_ready !== 1'b1) fail("start refused in the first cycle after reset");
      else first_cycle_starts++;
    end

    // the unit's outputs hold until taken
    if (req_waiting && (sweep_req_valid !== 1'b1 || sweep_req !== req_held)) begin
      fail("sweep request withdrawn or changed before it was taken");
    end
    if (sweep_req_valid === 1'b1 && !req_waiting) req_since = cycle;
    req_waiting = sweep_req_valid && !sweep_req_ready;
    req_held = sweep_req;

    if (sweep_start_valid) begin
      if (sweep_start_ready === 1'b1) begin
        int ctx = start_ctx;
        start_pending = 1'b0;
        ctx_state[ctx] = CtxActive;
        ctx_page[ctx] = start_page;
        ctx_sent[ctx] = 0;
        ctx_last_sent[ctx] = -1;
        ctx_resolved[ctx] = -1;
        ctx_start_cycle[ctx] = cycle;
        ctx_progress[ctx] = cycle;
        if (in_table_region(start_page)) table_sweeps++;
      end else if (sweep_start_ready !== 1'b0) begin
        fail("sweep_start_ready unknown");
      end else if (cycle - start_offered >= StartWaitMax) begin
        fail($sformatf("start of free context %0d refused for %0d cycles", start_ctx, StartWaitMax
             ));
        start_offered = cycle;
      end
    end

    if (sweep_req_valid === 1'b1 && sweep_req_ready) accept_request();
  endfunction

  // one process reports and ends the run
  event  finish_event;
  string finish_reason;

  task automatic finish_test(input string reason);
    finish_reason = reason;
    ->finish_event;
    wait (0);
  endtask

  initial begin
    @(finish_event);
    if (finish_reason != "") fail(finish_reason);
    foreach (measurements[index]) $display("measured: %s", measurements[index]);
    $display("sweeps %0d (%0d of table pages), lines answered %0d, passed over %0d",
             sweeps_done, table_sweeps, lines_answered, lines_passed);
    $display("lines swept by writes %0d (%0d while offered), resets mid-sweep %0d", user_sweeps,
             late_sweeps, resets_mid_sweep);
    $display("lines in flight at most %0d, done at most %0d cycles after the last line",
             max_in_flight, done_latency_max);
    $display("%0d lines sent while both contexts had lines left, longest wait %0d lines",
             overlap_sends, max_passed);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1, "%s failed", test_name);
    end
  end

  // the only caller of the per-cycle functions
  event cycle_done;

  initial begin
    forever begin
      @(negedge clk_i);
      check_outputs();
      drive_inputs();
      #1;
      sample_handshakes();
      if (cycle > WatchdogCycles) begin
        finish_reason = $sformatf("watchdog: %0d cycles", WatchdogCycles);
        ->finish_event;
      end else if (errors >= MaxErrors) begin
        finish_reason = "too many errors";
        ->finish_event;
      end
      ->cycle_done;
    end
  end

  task automatic run(input int cycles);
    repeat (cycles) @(cycle_done);
  endtask

  function automatic bit all_free();
    for (int c = 0; c < NumSweepCtx; c++) if (ctx_state[c] != CtxFree) return 1'b0;
    return !start_pending && flight.size() == 0;
  endfunction

  task automatic wait_all_done();
    longint waited = 0;
    while (!all_free() || (restart_on_done && restarts_left > 0)) begin
      @(cycle_done);
      if (++waited > 200000) finish_test("timed out waiting for the sweeps to finish");
    end
  endtask

  task automatic start_page_when_free(input int ctx, input logic [PageIdxWidth-1:0] page);
    while (ctx_state[ctx] != CtxFree || start_pending) @(cycle_done);
    offer_start(ctx, page);
    while (start_pending) @(cycle_done);
  endtask

  task automatic start_when_free(input int ctx);
    while (ctx_state[ctx] != CtxFree || start_pending) @(cycle_done);
    offer_start(ctx, fresh_page());
    while (start_pending) @(cycle_done);
  endtask

  task automatic reset_unit(input int cycles, input bit start_after);
    reset_cycles_left = cycles;
    first_cycle_start = start_after;
    @(cycle_done);
    while (!rst_ni) @(cycle_done);
    first_cycle_start = 1'b0;
  endtask

  task automatic tracker(input int unsigned ready, input int unsigned answer,
                         input int unsigned low, input int unsigned high);
    ready_percent = ready;
    rsp_percent = answer;
    delay_min = low;
    delay_max = high;
  endtask

  initial begin
    int random_sweeps;
    logic [1023:0] junk;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "ang_reenc";
    if (!$value$plusargs("random_sweeps=%d", random_sweeps)) random_sweeps = 24;
    random_config();
    reset_model();
    drive_idle();
    junk = random_bits();
    swept = junk[$bits(sweep_swept_t)-1:0];

    // power-up reset, with a start in the first cycle after it
    tracker(100, 100, 1, 4);
    reset_unit(5, 1'b1);
    wait_all_done();

    // one context at full rate, answers after a fixed delay
    tracker(100, 100, 6, 6);
    start_swept = StartSweptNone;
    full_rate_watch = 1'b1;
    start_when_free(0);
    wait_all_done();
    measurements.push_back($sformatf(
                           "64 lines sent in %0d cycles with a ready tracker", full_rate_cycles));
    if (full_rate_watch || full_rate_cycles > FullRateLimit) begin
      fail($sformatf(
           "64 lines took %0d cycles at full rate, limit %0d", full_rate_cycles, FullRateLimit));
    end

    // slow answers, so the tag pool runs dry
    tracker(100, 100, 40, 90);
    start_when_free(0);
    run($urandom_range(1, 6));
    start_when_free(1);
    wait_all_done();
    if (max_in_flight != NumTags) fail($sformatf("tag pool never filled (%0d)", max_in_flight));

    // two overlapping contexts under backpressure, answers in random order
    start_swept = StartSweptOne;
    for (int round = 0; round < 4; round++) begin
      tracker($urandom_range(20, 90), $urandom_range(30, 100), 1, $urandom_range(2, 60));
      user_sweep_percent = (round < 2) ? 0 : $urandom_range(2, 10);
      start_when_free(round % 2);
      run($urandom_range(0, 40));
      start_when_free(1 - round % 2);
      wait_all_done();
    end

    // pages already partly or wholly swept, and lines swept by writes while
    // the sweep runs
    start_swept_mix = 1'b1;
    for (int round = 0; round < 6; round++) begin
      tracker($urandom_range(30, 100), $urandom_range(30, 100), 1, $urandom_range(2, 40));
      user_sweep_percent = $urandom_range(0, 30);
      start_when_free(round % 2);
      run($urandom_range(0, 10));
      start_when_free(1 - round % 2);
      wait_all_done();
    end
    start_swept = StartSweptAll;
    start_swept_mix = 1'b0;
    start_when_free(0);
    start_when_free(1);
    wait_all_done();

    // every done restarts its context in the same cycle
    tracker(70, 80, 1, 30);
    start_swept_mix = 1'b1;
    user_sweep_percent = 5;
    restart_on_done = 1'b1;
    restarts_left   = random_sweeps;
    start_when_free(0);
    start_when_free(1);
    wait_all_done();
    restart_on_done = 1'b0;

    // reset in mid-sweep, then a start in the first cycle after reset
    start_swept_mix = 1'b0;
    start_swept = StartSweptOne;
    for (int round = 0; round < 4; round++) begin
      tracker($urandom_range(30, 100), $urandom_range(30, 100), 1, $urandom_range(2, 50));
      start_when_free(0);
      run($urandom_range(0, 20));
      start_when_free(1);
      run($urandom_range(1, 120));
      reset_unit($urandom_range(1, 4), 1'b1);
      wait_all_done();
    end

    // a new table region, its edge pages, then drain
    random_config();
    tracker(60, 60, 1, 20);
    begin
      logic [PageIdxWidth-1:0] first, last;
      first = table_base[AddrWidth-1:PageOffsetWidth];
      last  = first + PageIdxWidth'((AddrWidth'(1) << (range_log2 - 12)) >> 12);
      start_page_when_free(0, first - 1'b1);
      start_page_when_free(1, first);
      start_page_when_free(0, last);
      start_page_when_free(1, last + 1'b1);
    end
    for (int sweep = 0; sweep < 6; sweep++) start_when_free(sweep % 2);
    wait_all_done();
    run(10);
    if (idle !== 1'b1) fail("idle_o low with every sweep done");
    if (first_cycle_starts == 0 || resets_mid_sweep == 0) fail("reset cases not reached");

    finish_test("");
  end

endmodule
