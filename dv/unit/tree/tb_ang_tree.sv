module tb_ang_tree #(
  parameter int unsigned McacheKiB = 32,
  parameter int unsigned RangeLog2 = 24
);

  import ang_pkg::*;
  import ang_crypto_pkg::*;
  import ang_tree_tb_pkg::*;
  import ang_tree_tb_check_pkg::*;

  localparam addr_t RangeBase = 48'h0010_0000_0000;
  localparam addr_t MetaBase = 48'h0020_0000_0000;
  localparam int unsigned MaxErrors = 40;
  localparam int unsigned MaxReports = 25;
  localparam int unsigned NumTags = 1 << TrackerTagWidth;
  localparam int unsigned TreePadLatency = pad_latency(1'b0);
  localparam longint OpLimit = 40000;
  localparam longint QuietLimit = 200000;
  localparam int unsigned FailedWriteBackEntries = 4;
  localparam longint TamperWindow = 3000;

  // dut ports
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  cfg_t cfg;
  logic ctr_req_valid;
  logic ctr_req_ready;
  ctr_req_t ctr_req;
  logic ctr_rsp_valid;
  ctr_rsp_t ctr_rsp;
  logic mac_store_valid;
  logic mac_store_ready;
  mac_store_t mac_store;
  logic sweep_start_valid;
  logic sweep_start_ready;
  sweep_start_t sweep_start;
  logic sweep_done_valid;
  logic [SweepCtxWidth-1:0] sweep_done_ctx;
  logic pad_req_valid;
  logic pad_req_ready;
  pad_req_t pad_req;
  logic pad_rsp_valid;
  pad_rsp_t pad_rsp;
  logic mac_req_valid;
  logic mac_req_ready;
  mac_req_t mac_req;
  logic mac_rsp_valid;
  mac_rsp_t mac_rsp;
  logic meta_rd_req_valid;
  logic meta_rd_req_ready;
  mem_rd_req_t meta_rd_req;
  logic meta_rd_rsp_valid;
  logic meta_rd_rsp_ready;
  mem_rd_rsp_t meta_rd_rsp;
  logic meta_wr_req_valid;
  logic meta_wr_req_ready;
  mem_wr_req_t meta_wr_req;
  logic meta_wr_rsp_valid;
  logic meta_wr_rsp_ready;
  mem_wr_rsp_t meta_wr_rsp;
  logic err_event_valid;
  logic err_event_ready;
  err_event_t err_event;
  sweep_swept_t sweep_swept;
  logic [MajorWidth-1:0] ctr_source;
  logic retry_pass;
  logic idle;

  ang_tree #(
    .McacheKiB(McacheKiB)
  ) dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg),
    .ctr_req_valid_i(ctr_req_valid),
    .ctr_req_ready_o(ctr_req_ready),
    .ctr_req_i(ctr_req),
    .ctr_rsp_valid_o(ctr_rsp_valid),
    .ctr_rsp_o(ctr_rsp),
    .mac_store_valid_i(mac_store_valid),
    .mac_store_ready_o(mac_store_ready),
    .mac_store_i(mac_store),
    .sweep_start_valid_o(sweep_start_valid),
    .sweep_start_ready_i(sweep_start_ready),
    .sweep_start_o(sweep_start),
    .sweep_done_valid_i(sweep_done_valid),
    .sweep_done_ctx_i(sweep_done_ctx),
    .pad_req_valid_o(pad_req_valid),
    .pad_req_ready_i(pad_req_ready),
    .pad_req_o(pad_req),
    .pad_rsp_valid_i(pad_rsp_valid),
    .pad_rsp_i(pad_rsp),
    .mac_req_valid_o(mac_req_valid),
    .mac_req_ready_i(mac_req_ready),
    .mac_req_o(mac_req),
    .mac_rsp_valid_i(mac_rsp_valid),
    .mac_rsp_i(mac_rsp),
    .meta_rd_req_valid_o(meta_rd_req_valid),
    .meta_rd_req_ready_i(meta_rd_req_ready),
    .meta_rd_req_o(meta_rd_req),
    .meta_rd_rsp_valid_i(meta_rd_rsp_valid),
    .meta_rd_rsp_ready_o(meta_rd_rsp_ready),
    .meta_rd_rsp_i(meta_rd_rsp),
    .meta_wr_req_valid_o(meta_wr_req_valid),
    .meta_wr_req_ready_i(meta_wr_req_ready),
    .meta_wr_req_o(meta_wr_req),
    .meta_wr_rsp_valid_i(meta_wr_rsp_valid),
    .meta_wr_rsp_ready_o(meta_wr_rsp_ready),
    .meta_wr_rsp_i(meta_wr_rsp),
    .err_event_valid_o(err_event_valid),
    .err_event_ready_i(err_event_ready),
    .err_event_o(err_event),
    .sweep_swept_o(sweep_swept),
    .ctr_source_o(ctr_source),
    .retry_pass_o(retry_pass),
    .idle_o(idle)
  );

  always #5 clk_i = ~clk_i;

  longint cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;


  // configuration as the register block derives it
  tree_layout layout = new(RangeLog2, RangeBase, MetaBase);

  initial begin
    addr_t table_size;
    table_size = (layout.size() >> PageOffsetWidth) + (addr_t'(1) << PageOffsetWidth);
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.range_base = RangeBase;
    cfg.range_mask = layout.size() - 1'b1;
    cfg.range_log2 = 6'(RangeLog2);
    cfg.meta_base = MetaBase;
    cfg.meta_limit = MetaBase + layout.meta_size();
    cfg.table_base = RangeBase + layout.size() - table_size;
    cfg.table_limit = RangeBase + layout.size();
    cfg.meta_cap = 4'd8;
    cfg.epoch = 1'b0;
  end

  // model state
  mem_image memory = new(layout);
  mem_image honest = new(layout);
  tree_ref model = new(layout, honest);
  image_check image = new(layout, model);

  bit [BlockWidth-1:0] integrity_key;
  bit [BlockWidth-1:0] hash_key;

  string test_name;
  bit verbose;
  int unsigned errors;
  string first_error;
  longint watchdog_cycles = 3_000_000;
  int generation;

  function automatic void fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MaxReports) $display("ERROR %s", message);
    if ($test$plusargs("first_error")) begin
      $display("TEST FAILED at the first error");
      $fatal(1, "stopped at the first error");
    end
  endfunction

  // stimulus knobs, in percent or cycles
  int req_rate = 80;
  int store_rate = 80;
  int pad_ready_rate = 80;
  int mac_ready_rate = 80;
  int rd_ready_rate = 70;
  int wr_ready_rate = 70;
  int rd_rsp_rate = 70;
  int wr_rsp_rate = 70;
  int err_ready_rate = 50;
  int sweep_ready_rate = 60;
  int latency_min = 4;
  int latency_max = 80;
  int wr_latency_extra = 0;
  bit reorder = 1'b1;
  int sweep_hold;
  int sweep_fail_rate = 5;
  longint hold_end;

  // statistics and cover points
  longint ops_issued;
  longint ops_answered;
  longint op_latency_max;
  longint reads_issued;
  longint writes_issued;
  longint masked_writes;
  longint reads_outstanding_max;
  longint tampered_reads;
  longint block_mac_tampered_reads;
  longint dropped_reads;
  longint dropped_mac_reads;
  longint read_failures;
  longint read_errors_injected;
  longint write_errors_injected;
  longint write_double_failures;
  longint err_events_seen;
  longint fault_tree_seen;
  longint fault_meta_read_seen;
  longint fault_write_once_seen;
  longint fault_uninitialized_seen;
  longint probes_exercised;
  longint sweeps_started;
  longint sweeps_done;
  longint sweep_lines_failed;
  longint node_writes_under_update;
  longint increments_behind_miss;
  longint first_cycle_accepts;
  bit stale_block_mac_possible;

  // counter operations in flight
  pending_op outstanding[int];
  bit rsp_got[NumTags];
  ctr_rsp_t rsp_store[NumTags];
  int free_tags[$];
  ctr_req_t ctr_queue[$];
  mac_store_t store_queue[$];
  longint stores_pushed;
  longint stores_done;
  bit locked[line_idx_t];
  int readers[line_idx_t];
  int sweep_done_queue[$];

  // memory transactions in flight
  typedef struct {
    logic [EngineTagWidth-1:0] tag;
    line_idx_t line;
    line_t data;
    strb_t strb;
    longint due;
  } mem_txn_t;

  mem_txn_t rd_pending[$];
  mem_txn_t wr_pending[$];
  int rd_fail_plan[line_idx_t];
  int wr_fail_plan[line_idx_t];
  bit rd_failed_last[line_idx_t];
  bit wr_failed_last[line_idx_t];
  line_idx_t expected_events[$];
  bit optional_events[line_idx_t];
  longint events_of[line_idx_t];
  bit stale_lines[line_idx_t];
  bit written_lines[line_idx_t];
  line_t history[line_idx_t][$];
  longint reads_of_line[line_idx_t];
  longint writes_of_line[line_idx_t];
  longint double_failures_of[line_idx_t];

  // crypto results by cycle
  pad_rsp_t pad_due[longint];
  mac_rsp_t mac_due[longint];

  function automatic void drain_model_errors();
    while (model.errors.size() != 0) fail(model.errors.pop_front());
    while (image.errors.size() != 0) fail(image.errors.pop_front());
  endfunction

  // interface assertions
  bit checks_armed;

  assert_quiet_in_reset :
  assert property (@(posedge clk_i) disable iff (!checks_armed) !rst_ni |-> !(ctr_req_ready || ctr_rsp_valid || mac_store_ready ||
                   sweep_start_valid || pad_req_valid || mac_req_valid || meta_rd_req_valid ||
                   meta_wr_req_valid || err_event_valid))
  else fail($sformatf({"cycle %0d: output valid or ready while reset is asserted (ctr ready %b rsp %b, ",
                       "store ready %b, sweep %b, pad %b, mac %b, rd %b, wr %b, err %b)"},
                      cycle, $sampled(ctr_req_ready), $sampled(ctr_rsp_valid), $sampled(mac_store_ready),
                      $sampled(sweep_start_valid), $sampled(pad_req_valid), $sampled(mac_req_valid),
                      $sampled(meta_rd_req_valid), $sampled(meta_wr_req_valid), $sampled(err_event_valid)));

  assert_known_controls :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_armed)
                   !$isunknown({ctr_req_ready, ctr_rsp_valid, mac_store_ready, sweep_start_valid,
                                pad_req_valid, mac_req_valid, meta_rd_req_valid, meta_rd_rsp_ready,
                                meta_wr_req_valid, meta_wr_rsp_ready, err_event_valid, idle}))
  else fail($sformatf("cycle %0d: unknown control output", cycle));

  assert_rsp_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_armed) meta_rd_rsp_ready && meta_wr_rsp_ready)
  else fail($sformatf("cycle %0d: a metadata response ready is low", cycle));

  assert_ctr_rsp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_armed) ctr_rsp_valid |-> !$isunknown(ctr_rsp))
  else fail($sformatf("cycle %0d: unknown bits in a counter response", cycle));

  assert_pad_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_armed)
                   pad_req_valid && !pad_req_ready |=> pad_req_valid && $stable(pad_req))
  else fail($sformatf("cycle %0d: pad request dropped or changed before its handshake", cycle));

  assert_mac_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_armed)
                   mac_req_valid && !mac_req_ready |=> mac_req_valid && $stable(mac_req))
  else fail($sformatf("cycle %0d: MAC request dropped or changed before its handshake", cycle));

  assert_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_armed)
                   meta_rd_req_valid && !meta_rd_req_ready |=> meta_rd_req_valid && $stable(meta_rd_req))
  else fail($sformatf("cycle %0d: metadata read dropped or changed before its handshake", cycle));

  assert_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_armed)
                   meta_wr_req_valid && !meta_wr_req_ready |=> meta_wr_req_valid && $stable(meta_wr_req))
  else fail($sformatf("cycle %0d: metadata write dropped or changed before its handshake", cycle));

  assert_err_event_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_armed)
                   err_event_valid && !err_event_ready |=> err_event_valid && $stable(err_event))
  else fail($sformatf("cycle %0d: error event dropped or changed before its handshake", cycle));

  assert_sweep_start_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_armed)
                   sweep_start_valid && !sweep_start_ready |=> sweep_start_valid && $stable(sweep_start))
  else fail($sformatf("cycle %0d: sweep_start dropped or changed before its handshake", cycle));

  // idle means nothing of the unit is in flight; one cycle of slack covers
  // the response cycle
  bit idle_before;

  always @(posedge clk_i) begin
    if (rst_ni && checks_armed && idle === 1'b1 && idle_before &&
        (outstanding.num() != 0 || rd_pending.size() != 0 || wr_pending.size() != 0 ||
         model.ctx_busy[0] || model.ctx_busy[1])) begin
      fail($sformatf("cycle %0d: idle_o with %0d operations, %0d reads, %0d writes and sweep contexts %b%b in flight",
                     cycle, outstanding.num(), rd_pending.size(), wr_pending.size(), model.ctx_busy[1],
                     model.ctx_busy[0]));
    end
    idle_before = rst_ni && idle === 1'b1;
  end

  // corner cases reached
  cover_request_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctr_req_valid && !ctr_req_ready);

  cover_store_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mac_store_valid && !mac_store_ready);

  cover_read_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) meta_rd_req_valid && !meta_rd_req_ready);

  cover_write_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) meta_wr_req_valid && !meta_wr_req_ready);

  cover_masked_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  meta_wr_req_valid && meta_wr_req_ready && meta_wr_req.strb != '1);

  cover_sweep_start_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_start_valid && !sweep_start_ready);

  cover_old_counter_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctr_rsp_valid && ctr_rsp.unswept);

  cover_fault_tree :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctr_rsp_valid && ctr_rsp.fault == ErrTree);

  cover_fault_meta_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctr_rsp_valid && ctr_rsp.fault == ErrMetaRead);

  cover_fault_write_once :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctr_rsp_valid && ctr_rsp.fault == ErrWriteOnce);

  cover_write_back_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_event_valid && err_event_ready);

  cover_read_and_write_in_one_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  meta_rd_req_valid && meta_rd_req_ready && meta_wr_req_valid && meta_wr_req_ready);

  // counter requests
  function automatic void note_issue(ctr_req_t req);
    pending_op op;
    if (outstanding.exists(int'(req.tag))) fail($sformatf("testbench reused tag %0d", req.tag));
    op = new();
    op.req = req;
    op.issue_cycle = cycle;
    op.solo = outstanding.num() == 0;
    foreach (outstanding[tag]) outstanding[tag].solo = 1'b0;
    if (req.op == CtrIncrement) begin
      line_idx_t block;
      bit page_busy;
      block = layout.block_line(layout.page_of(req.line));
      page_busy = 1'b0;
      foreach (outstanding[tag]) begin
        if (outstanding[tag].req.op == CtrIncrement && layout.page_of(outstanding[tag].req.line) == layout.page_of(req.line)) begin
          page_busy = 1'b1;
        end
      end
      foreach (rd_pending[k]) if (rd_pending[k].line == block && page_busy) increments_behind_miss++;
    end
    op.tampered_reads_at_issue = tampered_reads;
    op.read_failures_at_issue = read_failures;
    model.snapshot(op);
    outstanding[int'(req.tag)] = op;
    ops_issued++;
  endfunction

  // a request leaves the queue when it is presented and stays on the port until taken
  bit ctr_presenting;
  bit ctr_first_cycle;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_first_cycle = 1'b1;
      if (!ctr_presenting) begin
        if (ctr_queue.size() != 0) begin
          ctr_req <= ctr_queue.pop_front();
          ctr_req_valid <= 1'b1;
          ctr_presenting = 1'b1;
        end else begin
          ctr_req_valid <= 1'b0;
        end
      end
    end else begin
      if (ctr_req_valid && ctr_req_ready) begin
        if (ctr_first_cycle) first_cycle_accepts++;
        note_issue(ctr_req);
        ctr_presenting = 1'b0;
      end
      ctr_first_cycle = 1'b0;
      if (!ctr_presenting) begin
        if (ctr_queue.size() != 0 && $urandom_range(99) < req_rate) begin
          ctr_req <= ctr_queue.pop_front();
          ctr_req_valid <= 1'b1;
          ctr_presenting = 1'b1;
        end else begin
          ctr_req_valid <= 1'b0;
        end
      end
    end
  end

  // An operation may join a walk that fetched a changed line before the
  // operation was issued, so a changed line on its path counts for a while
  // before the issue as well.
  longint tamper_seen_at[line_idx_t];

  function automatic bit path_tampered(pending_op op);
    longint page;
    line_idx_t path[$];
    page = layout.page_of(op.req.line);
    path.push_back(layout.block_line(page));
    path.push_back(layout.first_mac_line(page));
    for (int level = 1; level <= layout.node_levels; level++) path.push_back(layout.node_line(level, page >> (3 * level)));
    foreach (path[k]) begin
      if (tamper_seen_at.exists(path[k]) && tamper_seen_at[path[k]] + TamperWindow >= op.issue_cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit tamper_live(pending_op op);
    return path_tampered(op) || stale_block_mac_possible;
  endfunction

  function automatic void handle_response(ctr_rsp_t rsp);
    pending_op op;
    longint latency;
    if (!outstanding.exists(int'(rsp.tag))) begin
      fail($sformatf("cycle %0d: counter response with tag %0d, which is not outstanding", cycle, rsp.tag));
      return;
    end
    op = outstanding[int'(rsp.tag)];
    outstanding.delete(int'(rsp.tag));
    op.rsp = rsp;
    ops_answered++;
    if (verbose) begin
      $display("cycle %0d: %s -> major %0h minor %0d unswept %b fault %0d", cycle, op.describe(), rsp.major,
               rsp.minor, rsp.unswept, rsp.fault);
    end
    latency = cycle - op.issue_cycle;
    if (latency > op_latency_max) op_latency_max = latency;

    case (rsp.fault)
      ErrNone: begin
        if (op.solo && tampered_reads > op.tampered_reads_at_issue) begin
          fail($sformatf("cycle %0d: %s read tampered metadata and succeeded", cycle, op.describe()));
        end
        if (model.fault_twelve_expected(op)) begin
          fail($sformatf("cycle %0d: %s succeeded on a page with major 0", cycle, op.describe()));
        end else if (model.fault_nine_expected(op)) begin
          fail($sformatf("cycle %0d: %s succeeded on a line already written", cycle, op.describe()));
        end else if (model.check_success(op, rsp)) begin
          model.deferred.push_back(op);
        end else begin
          model.retry_deferred(layout.page_of(op.req.line));
        end
      end
      ErrTree: begin
        fault_tree_seen++;
        $display("cycle %0d: %s failed with fault 2", cycle, op.describe());
        if (!tamper_live(op)) begin
          fail($sformatf("cycle %0d: %s failed with fault 2 on honest memory", cycle, op.describe()));
        end
      end
      ErrMetaRead: begin
        fault_meta_read_seen++;
        if (read_failures == op.read_failures_at_issue) begin
          fail($sformatf("cycle %0d: %s failed with fault 4 without two read errors", cycle, op.describe()));
        end
      end
      ErrUninitialized: begin
        fault_uninitialized_seen++;
        if (!model.fault_twelve_expected(op)) begin
          fail($sformatf("cycle %0d: %s failed with fault 12 under major %0h", cycle, op.describe(),
                         model.page(layout.page_of(op.req.line)).major));
        end
      end
      ErrWriteOnce: begin
        fault_write_once_seen++;
        if (!model.fault_nine_expected(op)) begin
          fail($sformatf("cycle %0d: %s failed with fault 9 on a line with minor %0d", cycle, op.describe(),
                         model.page(layout.page_of(op.req.line)).minor[layout.slot_of(op.req.line)]));
        end
      end
      default: fail($sformatf("cycle %0d: %s returned fault %0d", cycle, op.describe(), rsp.fault));
    endcase
    rsp_store[rsp.tag] = rsp;
    rsp_got[rsp.tag] = 1'b1;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && ctr_rsp_valid === 1'b1) handle_response(ctr_rsp);
    drain_model_errors();
  end

  // stored MACs
  bit store_presenting;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_store_valid <= 1'b0;
      store_presenting = 1'b0;
    end else begin
      if (mac_store_valid && mac_store_ready) begin
        if (locked.exists(mac_store.line) == 0) begin
          fail($sformatf("testbench stored a MAC for line %0h without its lock", line_addr(mac_store.line)));
        end
        image.note_store(mac_store.line, model.expected_mac(mac_store.line));
        model.store_mac(mac_store.line, mac_store.mac);
        stores_done++;
        store_presenting = 1'b0;
      end
      if (!store_presenting) begin
        if (store_queue.size() != 0 && $urandom_range(99) < store_rate) begin
          mac_store <= store_queue.pop_front();
          mac_store_valid <= 1'b1;
          store_presenting = 1'b1;
        end else begin
          mac_store_valid <= 1'b0;
        end
      end
    end
  end

  // pad lane and hash unit
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_req_ready <= 1'b0;
      pad_rsp_valid <= 1'b0;
      mac_req_ready <= 1'b0;
      mac_rsp_valid <= 1'b0;
    end else begin
      if (pad_req_valid && pad_req_ready) begin
        pad_rsp_t result;
        result.block = aes_encrypt(1'b0, KeyWidth'(integrity_key), pad_req.block);
        result.tag = pad_req.tag;
        image.pad_request(pad_req, result.block, cycle);
        pad_due[cycle+TreePadLatency] = result;
      end
      if (mac_req_valid && mac_req_ready) begin
        mac_rsp_t result;
        result.value = ghash_line(hash_key, mac_req.line) ^ mac_req.mask;
        result.tag56 = trunc56(result.value);
        result.match = result.tag56 == mac_req.expected;
        result.tag = mac_req.tag;
        mac_due[cycle+MacLatency] = result;
      end
      pad_req_ready <= $urandom_range(99) < pad_ready_rate;
      mac_req_ready <= $urandom_range(99) < mac_ready_rate;
      if (pad_due.exists(cycle + 1)) begin
        pad_rsp_valid <= 1'b1;
        pad_rsp <= pad_due[cycle+1];
        pad_due.delete(cycle + 1);
      end else begin
        pad_rsp_valid <= 1'b0;
        pad_rsp <= {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      end
      if (mac_due.exists(cycle + 1)) begin
        mac_rsp_valid <= 1'b1;
        mac_rsp <= mac_due[cycle+1];
        mac_due.delete(cycle + 1);
      end else begin
        mac_rsp_valid <= 1'b0;
        mac_rsp <= {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      end
    end
  end

  // memory
  longint reads_at_level[MaxNodeLevels+1];
  longint writes_at_level[MaxNodeLevels+1];

  // level 0 counts counter blocks
  function automatic void count_level(ref longint counts[MaxNodeLevels+1], input line_idx_t line);
    meta_place_t where;
    where = layout.place(line);
    if (where.kind == KindBlock || where.kind == KindNode) counts[where.level]++;
  endfunction

  function automatic longint latency_pick();
    return longint'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic int pick_due(ref mem_txn_t queue[$]);
    int candidates[$];
    foreach (queue[k]) if (queue[k].due <= cycle + 1) candidates.push_back(k);
    if (candidates.size() == 0) return -1;
    if (!reorder) return candidates[0];
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // MAC lines take at most the upper two entries of the failed-write-back buffer
  function automatic int stale_macs();
    int count = 0;
    foreach (stale_lines[line]) if (layout.place(line).kind == KindMac) count++;
    return count;
  endfunction

  // a read of a line whose memory copy differs from the unit's last write
  // A counter block or node whose write-back failed twice stays on chip if
  // the four-entry buffer had room when it failed, so fetching its stale copy
  // is an error then. A line that failed with the buffer full may have been
  // dropped, and its fetch must fail.
  function automatic void classify_read(line_idx_t line, line_t served);
    meta_place_t where;
    line_t expected;
    where = layout.place(line);
    // A MAC line held in the buffer is still filled from memory, and the fill
    // takes the held fields. One that may have been dropped serves its stale
    // copy, which the tracker's check then fails.
    if (stale_lines.exists(line) && where.kind == KindMac) begin
      if (stale_lines[line]) begin
        for (int field = 0; field < 8; field++) begin
          model.note_tampered_mac(line_idx_t'((RangeBase + (addr_t'(where.index) << 9) + (addr_t'(field) << 6)) >> 6),
                                  mac_field(served, field));
        end
        dropped_mac_reads++;
      end
      return;
    end
    if (stale_lines.exists(line)) begin
      if (!stale_lines[line]) begin
        fail($sformatf("cycle %0d: %s fetched, but its failed write-back should be held on chip", cycle,
                       layout.describe(line)));
      end
      dropped_reads++;
      tampered_reads++;
      tamper_seen_at[line] = cycle;
      return;
    end
    expected = honest.peek(line);
    if (served == expected) return;
    // a line never written since reset sits below a zero counter, and its data is ignored
    if (where.kind != KindMac && !written_lines.exists(line)) return;
    if (where.kind == KindMac) begin
      for (int field = 0; field < 8; field++) begin
        if (mac_field(served, field) != mac_field(expected, field)) begin
          model.note_tampered_mac(line_idx_t'((RangeBase + (addr_t'(where.index) << 9) + (addr_t'(field) << 6)) >> 6),
                                  mac_field(served, field));
        end
      end
      // a changed block MAC only matters once its block is fetched, which may be much later
      if ((where.index & 7) == 0 && mac_field(served, 8) != mac_field(expected, 8)) begin
        block_mac_tampered_reads++;
        stale_block_mac_possible = 1'b1;
        tamper_seen_at[line] = cycle;
      end
    end else begin
      tampered_reads++;
      tamper_seen_at[line] = cycle;
    end
    if (verbose) $display("cycle %0d: %s served with a changed copy", cycle, layout.describe(line));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_rd_req_ready <= 1'b0;
      meta_rd_rsp_valid <= 1'b0;
    end else begin
      int pick;
      if (meta_rd_req_valid && meta_rd_req_ready) begin
        mem_txn_t txn;
        txn.tag = meta_rd_req.tag;
        txn.line = meta_rd_req.line;
        txn.due = cycle + latency_pick();
        foreach (rd_pending[k]) begin
          if (rd_pending[k].tag == txn.tag) begin
            fail($sformatf("cycle %0d: metadata read tag %0d reused while in flight", cycle, txn.tag));
          end
        end
        image.read_request(txn.line, cycle);
        count_level(reads_at_level, txn.line);
        if (verbose) $display("cycle %0d: read of %s, tag %0d", cycle, layout.describe(txn.line), txn.tag);
        rd_pending.push_back(txn);
        reads_issued++;
        reads_of_line[txn.line] = (reads_of_line.exists(txn.line) ? reads_of_line[txn.line] : 0) + 1;
        if (rd_pending.size() > reads_outstanding_max) reads_outstanding_max = rd_pending.size();
      end
      meta_rd_req_ready <= $urandom_range(99) < rd_ready_rate;

      pick = ($urandom_range(99) < rd_rsp_rate) ? pick_due(rd_pending) : -1;
      if (pick >= 0) begin
        mem_txn_t txn;
        mem_rd_rsp_t rsp;
        txn = rd_pending[pick];
        rd_pending.delete(pick);
        image.read_done(txn.line);
        rsp.tag = txn.tag;
        if (rd_fail_plan.exists(txn.line) && rd_fail_plan[txn.line] > 0) begin
          rd_fail_plan[txn.line]--;
          read_errors_injected++;
          rsp.err = 1'b1;
          rsp.data = random_line();
          $display("cycle %0d: error response to the read of %s", cycle, layout.describe(txn.line));
          if (rd_failed_last.exists(txn.line)) read_failures++;
          rd_failed_last[txn.line] = 1'b1;
        end else begin
          rsp.err = 1'b0;
          rsp.data = memory.peek(txn.line);
          classify_read(txn.line, rsp.data);
          if (rd_failed_last.exists(txn.line)) rd_failed_last.delete(txn.line);
        end
        meta_rd_rsp_valid <= 1'b1;
        meta_rd_rsp <= rsp;
      end else begin
        meta_rd_rsp_valid <= 1'b0;
        meta_rd_rsp <= {random_line(), $urandom()};
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_wr_req_ready <= 1'b0;
      meta_wr_rsp_valid <= 1'b0;
    end else begin
      int pick;
      if (meta_wr_req_valid && meta_wr_req_ready) begin
        mem_txn_t txn;
        txn.tag = meta_wr_req.tag;
        txn.line = meta_wr_req.line;
        txn.data = meta_wr_req.data;
        txn.strb = meta_wr_req.strb;
        txn.due = cycle + latency_pick() + wr_latency_extra;
        foreach (wr_pending[k]) begin
          if (wr_pending[k].tag == txn.tag) begin
            fail($sformatf("cycle %0d: metadata write tag %0d reused while in flight", cycle, txn.tag));
          end
        end
        if (txn.strb != '1) masked_writes++;
        note_write_under_update(txn.line);
        written_lines[txn.line] = 1'b1;
        if (verbose) $display("cycle %0d: write of %s, tag %0d, strobes %h", cycle, layout.describe(txn.line), txn.tag, txn.strb);
        image.write_request(txn.line, txn.data, txn.strb, cycle);
        count_level(writes_at_level, txn.line);
        wr_pending.push_back(txn);
        writes_issued++;
        writes_of_line[txn.line] = (writes_of_line.exists(txn.line) ? writes_of_line[txn.line] : 0) + 1;
      end
      meta_wr_req_ready <= $urandom_range(99) < wr_ready_rate;

      pick = ($urandom_range(99) < wr_rsp_rate) ? pick_due(wr_pending) : -1;
      if (pick >= 0) begin
        mem_txn_t txn;
        mem_wr_rsp_t rsp;
        bit second;
        txn = wr_pending[pick];
        wr_pending.delete(pick);
        rsp.tag = txn.tag;
        second = 1'b0;
        if (wr_fail_plan.exists(txn.line) && wr_fail_plan[txn.line] > 0) begin
          wr_fail_plan[txn.line]--;
          write_errors_injected++;
          rsp.err = 1'b1;
          $display("cycle %0d: error response to the write of %s", cycle, layout.describe(txn.line));
          if (wr_failed_last.exists(txn.line)) begin
            second = 1'b1;
            write_double_failures++;
            double_failures_of[txn.line] = (double_failures_of.exists(txn.line) ? double_failures_of[txn.line] : 0) + 1;
            wr_failed_last.delete(txn.line);
            // A MAC line held in the buffer is written again from there and is
            // not logged again. A store may have taken it back first, and then
            // its write-back is logged, so its event is allowed, not expected.
            if ((layout.place(txn.line).kind == KindMac) && stale_lines.exists(txn.line)
                && !stale_lines[txn.line]) begin
              optional_events[txn.line] = 1'b1;
            end else begin
              expected_events.push_back(txn.line);
              stale_lines[txn.line] = (stale_lines.num() >= FailedWriteBackEntries) ||
                  ((layout.place(txn.line).kind == KindMac) && (stale_macs() >= FailedWriteBackEntries - 2));
            end
          end else begin
            wr_failed_last[txn.line] = 1'b1;
          end
        end else begin
          rsp.err = 1'b0;
          if (wr_failed_last.exists(txn.line)) wr_failed_last.delete(txn.line);
          if (stale_lines.exists(txn.line)) stale_lines.delete(txn.line);
          history[txn.line].push_back(honest.peek(txn.line));
          if (history[txn.line].size() > 6) void'(history[txn.line].pop_front());
          honest.write(txn.line, txn.data, txn.strb);
          memory.write(txn.line, txn.data, txn.strb);
        end
        image.write_done(txn.line, !rsp.err, second);
        meta_wr_rsp_valid <= 1'b1;
        meta_wr_rsp <= rsp;
      end else begin
        meta_wr_rsp_valid <= 1'b0;
        meta_wr_rsp <= {$urandom(), $urandom()};
      end
    end
  end

  // a node written back while an increment below its parent is in flight
  function automatic void note_write_under_update(line_idx_t line);
    meta_place_t where;
    where = layout.place(line);
    if (where.kind != KindNode || where.level >= layout.node_levels) return;
    foreach (outstanding[tag]) begin
      longint page;
      page = layout.page_of(outstanding[tag].req.line);
      if (outstanding[tag].req.op != CtrRead &&
          (page >> (3 * (where.level + 1))) == (where.index >> 3)) begin
        node_writes_under_update++;
        return;
      end
    end
  endfunction

  // write-back failures
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_event_ready <= 1'b0;
    end else begin
      if (err_event_valid && err_event_ready) begin
        int found;
        err_events_seen++;
        found = -1;
        foreach (expected_events[k]) if (line_addr(expected_events[k]) == err_event.addr && found < 0) found = k;
        if (err_event.err_type != ErrMetaWrite || err_event.key_valid || !err_event.write) begin
          fail($sformatf("cycle %0d: error event of type %0d (write %b, key valid %b) at %0h, expected type 6, write, no key",
                         cycle, err_event.err_type, err_event.write, err_event.key_valid, err_event.addr));
        end
        begin
          line_idx_t logged;
          logged = line_idx_t'(err_event.addr >> 6);
          events_of[logged] = (events_of.exists(logged) ? events_of[logged] : 0) + 1;
        end
        if (found >= 0) begin
          expected_events.delete(found);
        end else if (optional_events.exists(line_idx_t'(err_event.addr >> 6))) begin
          optional_events.delete(line_idx_t'(err_event.addr >> 6));
        end else begin
          fail($sformatf("cycle %0d: error event for %s, which had no second write error", cycle,
                         layout.describe(line_idx_t'(err_event.addr >> 6))));
        end
      end
      err_event_ready <= $urandom_range(99) < err_ready_rate;
    end
  end

  // sweeps
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_start_ready <= 1'b0;
      sweep_done_valid <= 1'b0;
      sweep_done_ctx <= '0;
    end else begin
      if (sweep_start_valid && sweep_start_ready) begin
        sweeps_started++;
        model.sweep_started(sweep_start, cycle);
        fork
          automatic int ctx = int'(sweep_start.ctx);
          automatic longint page = longint'(sweep_start.page) - longint'(RangeBase >> PageOffsetWidth);
          automatic int my_generation = generation;
          sweeper(ctx, page, my_generation);
        join_none
      end
      sweep_start_ready <= $urandom_range(99) < sweep_ready_rate;
      if (sweep_done_valid) begin
        sweeps_done++;
        model.sweep_done(int'(sweep_done_ctx), cycle);
      end
      if (sweep_done_queue.size() != 0 && !sweep_done_valid) begin
        sweep_done_valid <= 1'b1;
        sweep_done_ctx <= SweepCtxWidth'(sweep_done_queue.pop_front());
      end else begin
        sweep_done_valid <= 1'b0;
        sweep_done_ctx <= SweepCtxWidth'($urandom_range(1));
      end
    end
  end

  // swept bits shown to the sweep unit, compared once the line is quiet
  int swept_mismatch[NumSweepCtx][LinesPerPage];

  always @(posedge clk_i) begin
    if (rst_ni && checks_armed) begin
      for (int ctx = 0; ctx < NumSweepCtx; ctx++) begin
        page_state state;
        bit busy_line[LinesPerPage];
        if (!model.ctx_busy[ctx] || !model.pages.exists(model.ctx_page[ctx])) continue;
        state = model.pages[model.ctx_page[ctx]];
        if (!state.sweeping) continue;
        foreach (outstanding[tag]) begin
          if (layout.page_of(outstanding[tag].req.line) == model.ctx_page[ctx]) begin
            busy_line[layout.slot_of(outstanding[tag].req.line)] = 1'b1;
          end
        end
        for (int slot = 0; slot < LinesPerPage; slot++) begin
          if (busy_line[slot] || sweep_swept[ctx][slot] === state.swept[slot]) begin
            swept_mismatch[ctx][slot] = 0;
          end else if (++swept_mismatch[ctx][slot] == 3) begin
            fail($sformatf("cycle %0d: sweep_swept_o context %0d line %0d is %b, page %0d has it %s", cycle, ctx,
                           slot, sweep_swept[ctx][slot], model.ctx_page[ctx],
                           state.swept[slot] ? "swept" : "unswept"));
          end
        end
      end
    end
  end

  longint retry_passes;

  always @(posedge clk_i) if (rst_ni && retry_pass === 1'b1) retry_passes++;

  // counter source: 1 after reset, never going back, ahead of every value seen
  major_t source_before;
  major_t claimed_before;
  bit source_fresh;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      source_fresh = 1'b1;
      claimed_before = '0;
    end else if (checks_armed) begin
      if (source_fresh && ctr_source !== 64'd1) begin
        fail($sformatf("cycle %0d: counter source %0h after reset, expected 1", cycle, ctr_source));
      end
      if (!source_fresh && ctr_source < source_before) begin
        fail($sformatf("cycle %0d: counter source went back from %0h to %0h", cycle, source_before, ctr_source));
      end
      if (claimed_before >= ctr_source) begin
        fail($sformatf("cycle %0d: value %0h was handed out, but the counter source is only at %0h", cycle,
                       claimed_before, ctr_source));
      end
      source_fresh = 1'b0;
      source_before = ctr_source;
      claimed_before = model.max_claimed;
    end
  end

  // clients
  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic lock_line(input line_idx_t line, input int my_generation);
    while ((locked.exists(line) || readers.exists(line)) && generation == my_generation) tick();
    if (generation == my_generation) locked[line] = 1'b1;
  endtask

  // reads share a line, as they share its lock in the tracker
  task automatic share_line(input line_idx_t line, input int my_generation);
    while (locked.exists(line) && generation == my_generation) tick();
    if (generation == my_generation) readers[line] = (readers.exists(line) ? readers[line] : 0) + 1;
  endtask

  function automatic void unshare_line(line_idx_t line, int my_generation);
    if (generation != my_generation || !readers.exists(line)) return;
    if (--readers[line] == 0) readers.delete(line);
  endfunction

  // a process from before a reset must not release a lock taken after it
  function automatic void unlock_line(line_idx_t line, int my_generation);
    if (generation == my_generation && locked.exists(line)) locked.delete(line);
  endfunction

  task automatic ctr_op(input ctr_op_e op, input line_idx_t line, input bit retry, output ctr_rsp_t rsp,
                        input int my_generation);
    int tag;
    ctr_req_t req;
    rsp = '0;
    rsp.fault = ErrTree;
    while (free_tags.size() == 0 && generation == my_generation) tick();
    if (generation != my_generation) return;
    tag = free_tags.pop_front();
    rsp_got[tag] = 1'b0;
    req.op = op;
    req.line = line;
    req.retry = retry;
    req.key = page_key(layout.page_of(line));
    req.tag = TrackerTagWidth'(tag);
    ctr_queue.push_back(req);
    while (!rsp_got[tag] && generation == my_generation) tick();
    if (generation != my_generation) return;
    rsp = rsp_store[tag];
    free_tags.push_back(tag);
  endtask

  task automatic store(input line_idx_t line, input mac_t mac, input int my_generation);
    longint ticket;
    mac_store_t item;
    item.line = line;
    item.mac = mac;
    ticket = stores_pushed++;
    store_queue.push_back(item);
    while (stores_done <= ticket && generation == my_generation) tick();
  endtask

  function automatic mac_t random_mac();
    return {$urandom(), $urandom()};
  endfunction

  task automatic user_write(input line_idx_t line, output ctr_rsp_t rsp);
    int my_generation = generation;
    lock_line(line, my_generation);
    ctr_op(CtrIncrement, line, 1'b0, rsp, my_generation);
    if (rsp.fault == ErrNone) store(line, random_mac(), my_generation);
    unlock_line(line, my_generation);
  endtask

  task automatic user_set_written(input line_idx_t line, output ctr_rsp_t rsp);
    int my_generation = generation;
    lock_line(line, my_generation);
    ctr_op(CtrSetWritten, line, 1'b0, rsp, my_generation);
    if (rsp.fault == ErrNone) store(line, random_mac(), my_generation);
    unlock_line(line, my_generation);
  endtask

  task automatic user_read(input line_idx_t line, input bit retry, output ctr_rsp_t rsp);
    int my_generation = generation;
    share_line(line, my_generation);
    ctr_op(CtrRead, line, retry, rsp, my_generation);
    unshare_line(line, my_generation);
  endtask

  task automatic write_line(input line_idx_t line);
    ctr_rsp_t rsp;
    user_write(line, rsp);
  endtask

  task automatic read_line(input line_idx_t line, input bit retry = 1'b0);
    ctr_rsp_t rsp;
    user_read(line, retry, rsp);
  endtask

  function automatic void forget_block(line_idx_t block);
    if (stale_lines.exists(block)) stale_lines.delete(block);
    if (written_lines.exists(block)) written_lines.delete(block);
  endfunction

  // page initialization holds every line of the page, and for the first
  // tree of a node every line of the sibling pages, as the command engine does
  task automatic init_page(input longint page, input bit first, output ctr_rsp_t rsp,
                           input bit lock_siblings = 1'b1);
    int my_generation = generation;
    longint low;
    longint high;
    low = (first && lock_siblings) ? (page & ~longint'(7)) : page;
    high = (first && lock_siblings) ? low + 7 : page;
    rsp = '0;
    forever begin
      bit busy;
      for (longint number = low; number <= high; number++) begin
        for (int slot = 0; slot < LinesPerPage; slot++) lock_line(layout.data_line(number, slot), my_generation);
      end
      busy = 1'b0;
      for (longint number = low; number <= high; number++) busy |= model.under_sweep(number);
      if (!busy || generation != my_generation) break;
      for (longint number = low; number <= high; number++) begin
        for (int slot = 0; slot < LinesPerPage; slot++) unlock_line(layout.data_line(number, slot), my_generation);
      end
      tick(20);
    end
    if (generation == my_generation) begin
      ctr_op(first ? CtrInitFirst : CtrInitNext, layout.data_line(page, $urandom_range(63)), 1'b0, rsp,
             my_generation);
      if (rsp.fault == ErrNone) begin
        if (first) begin
          for (longint sibling = page & ~longint'(7); sibling < (page & ~longint'(7)) + 8; sibling++) begin
            if (sibling != page) forget_block(layout.block_line(sibling));
          end
        end
        for (int slot = 0; slot < LinesPerPage; slot++) store(layout.data_line(page, slot), random_mac(), my_generation);
      end
    end
    for (longint number = low; number <= high; number++) begin
      for (int slot = 0; slot < LinesPerPage; slot++) unlock_line(layout.data_line(number, slot), my_generation);
    end
  endtask

  task automatic init(input longint page, input bit first = 1'b0);
    ctr_rsp_t rsp;
    init_page(page, first, rsp);
    if (rsp.fault != ErrNone) fail($sformatf("initialization of page %0d failed with fault %0d", page, rsp.fault));
  endtask

  // the sweep unit: every line is read first, and only unswept lines commit
  task automatic sweeper(input int ctx, input longint page, input int my_generation);
    ctr_rsp_t rsp;
    while (sweep_hold > 0 && generation == my_generation) tick();
    for (int slot = 0; slot < LinesPerPage && generation == my_generation; slot++) begin
      line_idx_t line;
      line = layout.data_line(page, slot);
      if (sweep_swept[ctx][slot]) continue;
      lock_line(line, my_generation);
      ctr_op(CtrRead, line, 1'b0, rsp, my_generation);
      // a line whose data fails its check is left unswept
      if (rsp.fault == ErrNone && rsp.unswept && $urandom_range(99) < sweep_fail_rate) begin
        sweep_lines_failed++;
      end else if (rsp.fault == ErrNone && rsp.unswept) begin
        ctr_op(CtrSweepCommit, line, 1'b0, rsp, my_generation);
        if (rsp.fault == ErrNone) store(line, random_mac(), my_generation);
      end
      unlock_line(line, my_generation);
    end
    tick($urandom_range(2, 30));
    if (generation == my_generation) sweep_done_queue.push_back(ctx);
  endtask

  // waits until nothing is in flight at the ports
  task automatic wait_quiet(input string where);
    longint waited = 0;
    int idle_run = 0;
    while (idle_run < 4) begin
      tick();
      if (outstanding.num() == 0 && ctr_queue.size() == 0 && store_queue.size() == 0 &&
          rd_pending.size() == 0 && wr_pending.size() == 0 && idle === 1'b1) begin
        idle_run++;
      end else begin
        idle_run = 0;
      end
      if (++waited > QuietLimit) begin
        fail($sformatf({"%s: the unit did not become idle within %0d cycles (%0d operations, %0d reads, ",
                        "%0d writes in flight, %0d requests and %0d stores queued, idle_o %b)"},
                       where, QuietLimit, outstanding.num(), rd_pending.size(), wr_pending.size(), ctr_queue.size(),
                       store_queue.size(), idle));
        finish_test("");
      end
    end
  endtask

  // random traffic
  longint counter_pages[$];
  longint write_once_pages[$];
  int hot_rate = 0;
  int first_tree_rate = 0;

  task automatic random_op(input bit reads_only = 1'b0);
    ctr_rsp_t rsp;
    longint page;
    int slot;
    int choice;
    bit write_once;
    write_once = write_once_pages.size() != 0 && $urandom_range(99) < 20;
    if (!write_once && counter_pages.size() == 0) return;
    page = write_once ? write_once_pages[$urandom_range(write_once_pages.size() - 1)]
                      : counter_pages[$urandom_range(counter_pages.size() - 1)];
    slot = ($urandom_range(99) < hot_rate) ? 0 : $urandom_range(63);
    choice = $urandom_range(99);
    if (reads_only || choice < 40) begin
      user_read(layout.data_line(page, slot), $urandom_range(99) < 10, rsp);
    end else if (write_once) begin
      user_set_written(layout.data_line(page, slot), rsp);
    end else if (choice < 98 - first_tree_rate) begin
      user_write(layout.data_line(page, slot), rsp);
    end else if (choice < 98) begin
      init_page(page, 1'b1, rsp);
    end else begin
      init_page(page, 1'b0, rsp);
    end
  endtask

  task automatic traffic(input int clients, input int ops_each, input bit reads_only = 1'b0);
    for (int client = 0; client < clients; client++) begin
      fork
        begin
          int my_generation = generation;
          for (int n = 0; n < ops_each && generation == my_generation; n++) begin
            random_op(reads_only);
            if ($urandom_range(3) == 0) tick($urandom_range(1, 6));
          end
        end
      join_none
    end
    wait fork;
  endtask

  // reads of pages outside the test's set, enough to evict every line of a small cache
  longint thrash_base;

  function automatic longint thrash_page(int n);
    return (thrash_base + longint'(n) * 9) % (layout.pages() - (layout.pages() >> 12) - 2);
  endfunction

  // A third of the eviction traffic writes, because the cache may keep dirty
  // lines while clean ones can be evicted. The written pages are set up once.
  longint thrash_pool[$];

  task automatic thrash(input int pages);
    if (thrash_pool.size() == 0) begin
      for (int k = 0; k < 16; k++) begin
        thrash_pool.push_back(thrash_page(k) + 4);
        init(thrash_page(k) + 4);
      end
    end
    for (int client = 0; client < 4; client++) begin
      fork
        automatic int first = client;
        begin
          for (int n = first; n < pages; n += 4) begin
            if (n % 3 == 2) write_line(layout.data_line(thrash_pool[$urandom_range(thrash_pool.size() - 1)], $urandom_range(63)));
            else read_line(layout.data_line(thrash_page(n), $urandom_range(63)));
          end
        end
      join_none
    end
    wait fork;
  endtask

  task automatic setup_pages(input longint pages[$], input int write_once_count = 0);
    counter_pages.delete();
    write_once_pages.delete();
    thrash_pool.delete();
    foreach (pages[k]) begin
      init(pages[k], 1'b0);
      if (k < write_once_count) write_once_pages.push_back(pages[k]);
      else counter_pages.push_back(pages[k]);
    end
  endtask

  // memory attacks
  function automatic void restore_honest(line_idx_t line);
    memory.poke(line, honest.peek(line));
  endfunction

  function automatic bit restore_old(line_idx_t line, int back = 1);
    if (!history.exists(line) || history[line].size() < back) return 1'b0;
    if (history[line][history[line].size()-back] == honest.peek(line)) return 1'b0;
    memory.poke(line, history[line][history[line].size()-back]);
    return 1'b1;
  endfunction

  function automatic void restore_all();
    memory.copy_from(honest);
  endfunction

  // one operation alone after an attack: the tampered line, when fetched, must fail it
  task automatic probe_attack(input string kind, input line_idx_t line, input bit write,
                              ref longint detected);
    ctr_rsp_t rsp;
    longint earlier;
    earlier = tampered_reads;
    wait_quiet({kind, " probe"});
    if (write) user_write(line, rsp);
    else user_read(line, 1'b0, rsp);
    if (tampered_reads > earlier) begin
      probes_exercised++;
      if (rsp.fault == ErrTree) detected++;
      else fail($sformatf("%s: tampered metadata was fetched for line %0h and the operation returned fault %0d",
                          kind, line_addr(line), rsp.fault));
    end
    wait_quiet({kind, " probe"});
    restore_all();
    stale_block_mac_possible = 1'b0;
    wait_quiet({kind, " restore"});
    if (write) user_write(line, rsp);
    else user_read(line, 1'b0, rsp);
    if (rsp.fault != ErrNone) begin
      fail($sformatf("%s: line %0h still fails with fault %0d after memory was restored", kind, line_addr(line),
                     rsp.fault));
    end
  endtask

  // reset
  task automatic apply_reset(input int cycles, input bit first_cycle_request);
    generation++;
    rst_ni <= 1'b0;
    tick(1);
    outstanding.delete();
    ctr_queue.delete();
    ctr_presenting = 1'b0;
    store_presenting = 1'b0;
    store_queue.delete();
    stores_pushed = 0;
    stores_done = 0;
    locked.delete();
    readers.delete();
    sweep_done_queue.delete();
    rd_pending.delete();
    wr_pending.delete();
    pad_due.delete();
    mac_due.delete();
    expected_events.delete();
    optional_events.delete();
    stale_lines.delete();
    written_lines.delete();
    rd_failed_last.delete();
    wr_failed_last.delete();
    stale_block_mac_possible = 1'b0;
    tamper_seen_at.delete();
    free_tags.delete();
    for (int tag = 0; tag < NumTags; tag++) free_tags.push_back(tag);
    restore_all();
    integrity_key = random_block();
    hash_key = aes_encrypt(1'b0, KeyWidth'(integrity_key), '0);
    model.reset();
    image.reset(hash_key);
    tick(cycles);
    if (first_cycle_request) begin
      ctr_req_t req;
      int tag;
      tag = free_tags.pop_front();
      rsp_got[tag] = 1'b0;
      req.op = CtrRead;
      req.line = layout.data_line(3, $urandom_range(63));
      req.retry = 1'b0;
      req.key = page_key(layout.page_of(req.line));
      req.tag = TrackerTagWidth'(tag);
      ctr_queue.push_back(req);
      fork
        automatic int my_tag = tag;
        automatic int my_generation = generation;
        begin
          while (!rsp_got[my_tag] && generation == my_generation) tick();
          if (generation == my_generation) free_tags.push_back(my_tag);
        end
      join_none
    end
    @(negedge clk_i);
    rst_ni <= 1'b1;
  endtask

  // end of test
  event finish_event;
  string finish_reason;

  task automatic finish_test(input string reason);
    finish_reason = reason;
    ->finish_event;
    wait (0);
  endtask

  task automatic final_checks();
    wait_quiet("end of test");
    tick(50);
    drain_model_errors();
    if (model.deferred.size() != 0) begin
      foreach (model.deferred[k]) begin
        fail($sformatf("%s: returned (major %0h, minor %0d), which no model state explains",
                       model.deferred[k].describe(), model.deferred[k].rsp.major, model.deferred[k].rsp.minor));
      end
    end
    if (image.open_block_macs() != 0) begin
      fail($sformatf("%0d counter-block MACs written to memory match no image of their block", image.open_block_macs()));
    end
    if (model.sweeps_expected.size() != 0) fail($sformatf("%0d overflows raised no sweep_start", model.sweeps_expected.size()));
    if (model.early_starts.size() != 0) fail($sformatf("%0d sweep_start without an overflow, first page %0d",
                                                       model.early_starts.size(), model.early_starts[0]));
    if (expected_events.size() != 0) begin
      fail($sformatf("%0d second write-back errors gave no error event, first %s", expected_events.size(),
                     layout.describe(expected_events[0])));
    end
  endtask

  initial begin
    @(finish_event);
    if (finish_reason != "") fail(finish_reason);
    drain_model_errors();
    $display("operations %0d issued, %0d answered, longest %0d cycles", ops_issued, ops_answered, op_latency_max);
    $display("model: %0d reads and %0d increments checked, %0d overflows, %0d sweep commits, %0d old-counter reads",
             model.reads_checked, model.increments_checked, model.overflows, model.sweep_commits,
             model.stale_old_counter_reads);
    $display("memory: %0d reads (at most %0d outstanding), %0d writes (%0d masked)", reads_issued,
             reads_outstanding_max, writes_issued, masked_writes);
    $display("%s", $sformatf({"image: %0d nodes and %0d of %0d block MACs matched (%0d of an older image), ",
              "%0d parent counters checked, %0d pads, %0d block MACs unmatched"},
             image.nodes_checked, image.blocks_checked, image.block_mac_writes, image.older_block_macs,
             image.parents_checked, image.pads_seen, image.open_block_macs()));
    for (int level = 0; level <= layout.node_levels; level++) begin
      $display("level %0d: %0d reads, %0d writes", level, reads_at_level[level], writes_at_level[level]);
    end
    $display("%s", $sformatf({"errors injected: %0d read (%0d double), %0d write (%0d double), %0d error events, ",
              "%0d fetches of dropped lines, %0d retry passes"},
             read_errors_injected, read_failures, write_errors_injected, write_double_failures, err_events_seen,
             dropped_reads, retry_passes));
    $display("attack probes that fetched a changed line or hit two read errors: %0d", probes_exercised);
    $display("faults: %0d tree, %0d metadata read, %0d write-once, %0d uninitialized; tampered reads %0d (%0d block MACs)",
             fault_tree_seen, fault_meta_read_seen, fault_write_once_seen, fault_uninitialized_seen, tampered_reads,
             block_mac_tampered_reads);
    $display("sweep lines left unswept after a failed check: %0d", sweep_lines_failed);
    $display("%s", $sformatf({"sweeps %0d started, %0d done; node write-backs under an update %0d; ",
              "sibling increments behind a block miss %0d; first-cycle accepts %0d"},
             sweeps_started, sweeps_done, node_writes_under_update, increments_behind_miss, first_cycle_accepts));
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1, "%s failed", test_name);
    end
  end

  always @(posedge clk_i) begin
    if (cycle > watchdog_cycles) begin
      finish_reason = $sformatf("watchdog: %0d cycles", watchdog_cycles);
      ->finish_event;
    end else if (errors >= MaxErrors) begin
      finish_reason = "too many errors";
      ->finish_event;
    end
    // an overflow parked behind a sweep that the test holds back is not late
    if (sweep_hold != 0) hold_end = cycle;
    foreach (outstanding[tag]) begin
      longint start;
      start = outstanding[tag].issue_cycle > hold_end ? outstanding[tag].issue_cycle : hold_end;
      if (cycle - start >= OpLimit && !outstanding[tag].overdue) begin
        outstanding[tag].overdue = 1'b1;
        fail($sformatf("watchdog: %s unanswered after %0d cycles", outstanding[tag].describe(),
                       cycle - outstanding[tag].issue_cycle));
        $display("%s", $sformatf({"state: %0d operations outstanding, %0d queued; %0d reads and %0d writes at memory; ",
                  "ready ctr %b store %b; valid rd %b wr %b pad %b mac %b sweep %b err %b; idle %b"},
                 outstanding.num(), ctr_queue.size(), rd_pending.size(), wr_pending.size(), ctr_req_ready,
                 mac_store_ready, meta_rd_req_valid, meta_wr_req_valid, pad_req_valid, mac_req_valid,
                 sweep_start_valid, err_event_valid, idle));
        foreach (outstanding[other]) $display("  outstanding: %s", outstanding[other].describe());
        finish_reason = "an operation was never answered";
        ->finish_event;
      end
    end
  end

  // tests
  longint pages_list[$];

  function automatic void spread_pages(int count, longint stride, longint first);
    pages_list.delete();
    for (int k = 0; k < count; k++) pages_list.push_back((first + longint'(k) * stride) % layout.pages());
  endfunction

  task automatic test_smoke();
    ctr_rsp_t rsp;
    line_idx_t line;
    mac_t mac;
    int my_generation = generation;

    // Operations are served while the engine is disabled, because page
    // initialization runs at bring-up before the enable is set.
    cfg.enable = 1'b0;
    user_read(layout.data_line(17, 5), 1'b0, rsp);
    init(16);
    write_line(layout.data_line(16, 2));
    cfg.enable = 1'b1;

    // uninitialized pages read as zero
    user_read(layout.data_line(17, 5), 1'b0, rsp);
    if (rsp.fault != ErrNone || rsp.major != '0 || rsp.minor != '0) fail("fresh page did not read as major 0");
    user_write(layout.data_line(17, 6), rsp);
    if (rsp.fault != ErrUninitialized) fail($sformatf("increment on a page with major 0 gave fault %0d", rsp.fault));

    init(17);
    line = layout.data_line(17, 5);
    user_read(line, 1'b0, rsp);
    if (rsp.major == '0 || rsp.minor != '0) fail("initialized page did not read as (new major, 0)");
    user_write(line, rsp);
    user_write(line, rsp);
    if (rsp.minor != 7'd2) fail($sformatf("two increments gave minor %0d", rsp.minor));

    // stored MAC comes back
    lock_line(line, my_generation);
    ctr_op(CtrIncrement, line, 1'b0, rsp, my_generation);
    mac = random_mac();
    store(line, mac, my_generation);
    unlock_line(line, my_generation);
    user_read(line, 1'b0, rsp);
    if (rsp.mac != mac) fail($sformatf("read back MAC %0h, stored %0h", rsp.mac, mac));
    user_read(line, 1'b1, rsp);
    if (rsp.mac != mac) fail($sformatf("retry read back MAC %0h, stored %0h", rsp.mac, mac));

    // reads of one line at once, a retry among them
    fork
      read_line(line);
      read_line(line, 1'b1);
      read_line(line);
      read_line(line, 1'b1);
    join

    // write-once lines
    init(18);
    user_set_written(layout.data_line(18, 9), rsp);
    user_set_written(layout.data_line(18, 9), rsp);
    if (rsp.fault != ErrWriteOnce) fail("second write-once write was not refused");

    // first tree of a node clears the siblings
    init(20);
    write_line(layout.data_line(20, 1));
    init(21, 1'b1);
    user_read(layout.data_line(20, 1), 1'b0, rsp);
    if (rsp.major != '0) fail($sformatf("sibling page kept major %0h after the first tree of its node", rsp.major));
    user_set_written(layout.data_line(20, 2), rsp);
    if (rsp.fault != ErrUninitialized) fail($sformatf("SetWritten on a cleared sibling page gave fault %0d", rsp.fault));
    user_read(layout.data_line(17, 5), 1'b0, rsp);

    wait_quiet("smoke");
    spread_pages(6, 1, 16);
    setup_pages(pages_list, 1);
    traffic(3, 100);
  endtask

  task automatic test_random(input int ops, input bit evict = 1'b0);
    spread_pages(12, 37, 40);
    pages_list.push_back(41);
    pages_list.push_back(42);
    pages_list.push_back(40 + 64);
    setup_pages(pages_list, 3);
    hot_rate = 5;
    fork
      traffic(6, ops);
      if (evict) thrash(ops);
    join
  endtask

  task automatic test_mshr_full();
    ctr_rsp_t rsp;
    spread_pages(160, 25, 3);
    setup_pages(pages_list);
    foreach (pages_list[k]) write_line(layout.data_line(pages_list[k], k % 64));
    thrash(400);
    wait_quiet("populate");
    latency_min = 300;
    latency_max = 400;
    rd_rsp_rate = 30;
    rd_ready_rate = 100;
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 48; k++) begin
        fork
          automatic int index = k;
          automatic int step = round;
          begin
            longint page;
            page = pages_list[(index * 3 + step * 17) % pages_list.size()];
            if (index % 2 == 0) read_line(layout.data_line(page, $urandom_range(63)));
            else write_line(layout.data_line(page, $urandom_range(63)));
          end
        join_none
      end
      wait fork;
      thrash(400);
    end
    if (reads_outstanding_max < 16) fail($sformatf("cover: at most %0d metadata reads were outstanding at once", reads_outstanding_max));
  endtask

  task automatic test_dirty_set();
    spread_pages(40, 73, 5);
    setup_pages(pages_list);
    rd_ready_rate = 50;
    wr_ready_rate = 30;
    for (int round = 0; round < 4; round++) begin
      for (int client = 0; client < 8; client++) begin
        fork
          automatic int first = client;
          begin
            for (int n = first; n < pages_list.size(); n += 8) write_line(layout.data_line(pages_list[n], $urandom_range(63)));
          end
        join_none
      end
      wait fork;
    end
    traffic(4, 100, 1'b1);
  endtask

  task automatic test_sibling_miss();
    spread_pages(24, 11, 2);
    setup_pages(pages_list);
    foreach (pages_list[k]) write_line(layout.data_line(pages_list[k], 0));
    for (int round = 0; round < 6; round++) begin
      thrash(200);
      wait_quiet("sibling eviction");
      foreach (pages_list[k]) begin
        fork
          automatic longint page = pages_list[k];
          automatic int count = (round % 2 == 0) ? 2 : 8;
          begin
            int first;
            first = $urandom_range(62);
            for (int j = 0; j < count; j++) begin
              fork
                automatic int slot = (first + j * 7) % 64;
                write_line(layout.data_line(page, slot));
              join_none
            end
            wait fork;
          end
        join_none
        if (k % 4 == 3) wait fork;
      end
      wait fork;
    end
    if (increments_behind_miss == 0) fail("cover: no increment was issued while a sibling's counter-block miss was outstanding");
  endtask

  task automatic test_evict_parent();
    // pages under one level-2 node but different level-1 nodes
    pages_list.delete();
    for (int group = 0; group < 8; group++) begin
      pages_list.push_back(64 * 3 + 8 * group + group % 8);
      pages_list.push_back(64 * 5 + 8 * group + (group + 3) % 8);
    end
    setup_pages(pages_list);
    for (int round = 0; round < 6; round++) begin
      fork
        traffic(4, 60);
        thrash(60);
      join
    end
    if (node_writes_under_update == 0) fail("cover: no node was written back while an update below its parent was in flight");
  endtask

  task automatic test_write_errors();
    spread_pages(24, 9, 7);
    setup_pages(pages_list);
    for (int round = 0; round < 4; round++) begin
      // arm errors on lines that will be written back
      foreach (pages_list[k]) begin
        line_idx_t block;
        block = layout.block_line(pages_list[k]);
        if (k % 6 == round) wr_fail_plan[block] = (k < 6 && round < 2) ? 2 : 1;
        if (k % 5 == round) wr_fail_plan[layout.node_line(1, pages_list[k] >> 3)] = 1;
        if (k % 8 == round) wr_fail_plan[layout.node_line(2, pages_list[k] >> 6)] = 1;
        if (k == 3 && round == 3) begin
          wr_fail_plan[layout.node_line(layout.node_levels, pages_list[k] >> (3 * layout.node_levels))] = 2;
        end
        if (k % 7 == round) wr_fail_plan[layout.first_mac_line(pages_list[k])] = 1;
      end
      fork
        traffic(4, 80);
        thrash(80);
      join
    end

    // a MAC line kept in the failed-write-back buffer is not replaced by a retry's refetch
    begin
      longint page;
      line_idx_t mac_line;
      page = pages_list[5];
      mac_line = layout.mac_line_of(layout.data_line(page, 16));
      wr_fail_plan[mac_line] = 2;
      for (int slot = 16; slot < 24; slot++) write_line(layout.data_line(page, slot));
      thrash(200);
      wait_quiet("MAC line write errors");
      for (int slot = 16; slot < 24; slot++) read_line(layout.data_line(page, slot), 1'b1);
      thrash(100);
      for (int slot = 16; slot < 24; slot++) read_line(layout.data_line(page, slot), 1'b1);
    end
    wait_quiet("write errors");
    traffic(4, 60, 1'b1);
    if (write_double_failures == 0) fail("cover: no write-back failed twice");
    if (write_errors_injected == write_double_failures * 2) fail("cover: no write-back failed once only");
  endtask

  // six counter blocks fail their write-backs twice, so at least two are dropped
  task automatic test_write_errors_full();
    ctr_rsp_t rsp;
    spread_pages(6, 8, 3);
    setup_pages(pages_list);
    foreach (pages_list[k]) write_line(layout.data_line(pages_list[k], 1));
    thrash(200);
    wait_quiet("populate");
    foreach (pages_list[k]) begin
      wr_fail_plan[layout.block_line(pages_list[k])] = 2;
      write_line(layout.data_line(pages_list[k], 2));
    end
    thrash(300);
    wait_quiet("failed write-backs");
    foreach (pages_list[k]) begin
      user_read(layout.data_line(pages_list[k], 2), 1'b0, rsp);
      $display("cycle %0d: page %0d read after its failed write-backs, fault %0d", cycle, pages_list[k], rsp.fault);
    end
    if (write_double_failures != 6) fail($sformatf("cover: %0d write-backs failed twice, expected 6", write_double_failures));
    if (dropped_reads == 0) fail("cover: no dropped counter block was fetched");

    // a dropped counter block is recovered by initializing its page again
    foreach (pages_list[k]) begin
      init(pages_list[k]);
      user_read(layout.data_line(pages_list[k], 2), 1'b0, rsp);
      if (rsp.fault != ErrNone) fail($sformatf("page %0d still fails with fault %0d after initialization", pages_list[k], rsp.fault));
    end
    thrash(300);
    foreach (pages_list[k]) read_line(layout.data_line(pages_list[k], 9));
  endtask

  task automatic test_read_errors();
    ctr_rsp_t rsp;
    spread_pages(16, 13, 9);
    setup_pages(pages_list);
    foreach (pages_list[k]) write_line(layout.data_line(pages_list[k], 3));
    for (int round = 0; round < 12; round++) begin
      longint page;
      line_idx_t target;
      longint earlier;
      longint passes;
      int failures;
      page = pages_list[round % pages_list.size()];
      case (round % 3)
        0: target = layout.block_line(page);
        1: target = layout.node_line(1, page >> 3);
        default: target = layout.first_mac_line(page);
      endcase
      failures = (round % 2) + 1;
      thrash(120);
      wait_quiet("read error setup");
      rd_fail_plan[target] = failures;
      earlier = reads_of_line.exists(target) ? reads_of_line[target] : 0;
      passes = retry_passes;
      user_read(layout.data_line(page, 3), 1'b0, rsp);
      tick(4);
      $display("cycle %0d: %0d read errors on %s, %0d reads of it, fault %0d", cycle, failures,
               layout.describe(target), (reads_of_line.exists(target) ? reads_of_line[target] : 0) - earlier,
               rsp.fault);
      if ((reads_of_line.exists(target) ? reads_of_line[target] : 0) > earlier) begin
        if (failures == 1 && rsp.fault != ErrNone) fail($sformatf("one read error on %s gave fault %0d", layout.describe(target), rsp.fault));
        if (failures == 2 && rsp.fault != ErrMetaRead) fail($sformatf("two read errors on %s gave fault %0d, expected 4", layout.describe(target), rsp.fault));
        if (failures == 2 && rsp.fault == ErrMetaRead) probes_exercised++;
        if (retry_passes - passes != 2 - failures) begin
          fail($sformatf("%0d read errors on %s gave %0d retry_pass_o pulses, expected %0d", failures,
                         layout.describe(target), retry_passes - passes, 2 - failures));
        end
      end
      rd_fail_plan.delete(target);
      wait_quiet("read error");
      user_read(layout.data_line(page, 3), 1'b0, rsp);
      if (rsp.fault != ErrNone) fail($sformatf("read after the read errors on %s failed with fault %0d", layout.describe(target), rsp.fault));
      write_line(layout.data_line(page, 3));
    end
    if (fault_meta_read_seen == 0) fail("cover: no operation failed with fault 4");
  endtask

  // a page group is written, evicted, written again and evicted, so every line has an older version
  task automatic two_versions(input longint page);
    for (int version = 0; version < 2; version++) begin
      for (int slot = 0; slot < 4; slot++) write_line(layout.data_line(page, slot * 9 + version));
      thrash(150);
      wait_quiet("versions");
    end
  endtask

  task automatic test_replay_block();
    longint detected = 0;
    spread_pages(6, 40, 12);
    setup_pages(pages_list);
    foreach (pages_list[k]) begin
      longint page;
      page = pages_list[k];
      two_versions(page);
      if (!restore_old(layout.block_line(page))) begin
        fail($sformatf("page %0d: no older counter block to replay", page));
        continue;
      end
      void'(restore_old(layout.first_mac_line(page)));
      probe_attack("block and MAC replay", layout.data_line(page, $urandom_range(63)), k % 2, detected);
    end
    if (detected == 0) fail("cover: no replayed counter block was fetched");
  endtask

  task automatic test_replay_node();
    longint detected = 0;
    spread_pages(6, 72, 30);
    setup_pages(pages_list);
    foreach (pages_list[k]) begin
      longint page;
      int level;
      page = pages_list[k];
      level = 1 + k % (layout.node_levels > 1 ? layout.node_levels - 1 : 1);
      two_versions(page);
      if (!restore_old(layout.node_line(level, page >> (3 * level)))) begin
        fail($sformatf("page %0d: no older level-%0d node to replay", page, level));
        continue;
      end
      probe_attack("node replay", layout.data_line(page, $urandom_range(63)), k % 2, detected);
    end
    if (detected == 0) fail("cover: no replayed node was fetched");
  endtask

  task automatic test_replay_subtree();
    longint detected = 0;
    spread_pages(4, 130, 64);
    setup_pages(pages_list);
    foreach (pages_list[k]) begin
      longint page;
      longint group;
      line_t saved[line_idx_t];
      page = pages_list[k];
      group = page & ~longint'(7);
      for (int member = 0; member < 8; member++) if (group + member != page) init(group + member);
      for (int version = 0; version < 2; version++) begin
        for (int member = 0; member < 8; member += 3) write_line(layout.data_line(group + member, version));
        write_line(layout.data_line(page, 5 + version));
        thrash(150);
        wait_quiet("subtree versions");
        if (version == 0) begin
          saved[layout.node_line(1, group >> 3)] = honest.peek(layout.node_line(1, group >> 3));
          for (int member = 0; member < 8; member++) begin
            saved[layout.block_line(group + member)] = honest.peek(layout.block_line(group + member));
            for (int mac_line = 0; mac_line < 8; mac_line++) begin
              line_idx_t line;
              line = layout.mac_line_of(layout.data_line(group + member, mac_line * 8));
              saved[line] = honest.peek(line);
            end
          end
        end
      end
      foreach (saved[line]) memory.poke(line, saved[line]);
      probe_attack("subtree replay", layout.data_line(page, $urandom_range(63)), k % 2, detected);
    end
    if (detected == 0) fail("cover: no replayed subtree was fetched");
  endtask

  task automatic test_tamper();
    longint detected = 0;
    spread_pages(8, 51, 20);
    setup_pages(pages_list);
    foreach (pages_list[k]) begin
      longint page;
      line_idx_t target;
      line_t value;
      page = pages_list[k];
      two_versions(page);
      target = (k % 2 == 0) ? layout.block_line(page) : layout.node_line(1 + (k / 2) % layout.node_levels,
                                                                         page >> (3 * (1 + (k / 2) % layout.node_levels)));
      case (k % 4)
        0, 1: begin
          value = memory.peek(target);
          value[$urandom_range(DataWidth - 1)] ^= 1'b1;
          memory.poke(target, value);
        end
        2: begin
          // a sibling's block or node at the same level
          line_idx_t other;
          meta_place_t where;
          where = layout.place(target);
          other = layout.tree_line(where.level, where.index ^ 1);
          memory.poke(target, honest.peek(other));
          memory.poke(other, honest.peek(target));
        end
        default: begin
          // block MAC field of the first MAC line
          value = memory.peek(layout.first_mac_line(page));
          value[8*56+$urandom_range(55)] ^= 1'b1;
          memory.poke(layout.first_mac_line(page), value);
        end
      endcase
      if (memory.peek(target) == honest.peek(target) && k % 4 != 3) continue;
      probe_attack("tamper", layout.data_line(page, $urandom_range(63)), k % 2, detected);
    end
    if (detected == 0) fail("cover: no tampered line was fetched");
  endtask

  task automatic test_mac_replay();
    ctr_rsp_t rsp;
    spread_pages(4, 33, 15);
    setup_pages(pages_list);
    foreach (pages_list[k]) begin
      longint page;
      line_idx_t mac_line;
      page = pages_list[k];
      for (int version = 0; version < 2; version++) begin
        for (int slot = 8; slot < 16; slot++) write_line(layout.data_line(page, slot));
        thrash(150);
        wait_quiet("mac versions");
      end
      mac_line = layout.mac_line_of(layout.data_line(page, 8));
      if (!restore_old(mac_line)) begin
        fail($sformatf("page %0d: no older MAC line to replay", page));
        continue;
      end
      for (int slot = 8; slot < 16; slot++) read_line(layout.data_line(page, slot));
      restore_all();
      for (int slot = 8; slot < 16; slot++) begin
        user_read(layout.data_line(page, slot), 1'b1, rsp);
        if (rsp.fault == ErrNone && rsp.mac != model.expected_mac(layout.data_line(page, slot))) begin
          fail($sformatf("retry of line %0h returned MAC %0h after memory was restored, stored %0h",
                         line_addr(layout.data_line(page, slot)), rsp.mac,
                         model.expected_mac(layout.data_line(page, slot))));
        end
      end
    end
  endtask

  task automatic test_overflow();
    ctr_rsp_t rsp;
    longint hot[$];
    hot = '{33, 34, 35};
    setup_pages(hot);

    // overflow with traffic on the page in flight
    for (int n = 0; n < 127; n++) write_line(layout.data_line(33, 0));
    fork
      write_line(layout.data_line(33, 0));
      for (int j = 1; j < 12; j++) begin
        fork
          automatic int slot = j;
          begin
            if (slot % 2 == 0) write_line(layout.data_line(33, slot));
            else read_line(layout.data_line(33, slot));
          end
        join_none
      end
    join
    wait fork;
    wait_quiet("first overflow");
    if (model.overflows != 1) fail($sformatf("cover: %0d overflows after 128 increments", model.overflows));

    // both contexts busy, then a third overflow and an overflow of a page
    // under sweep both wait while other operations go on
    sweep_hold = 1;
    for (int n = 0; n < 126; n++) write_line(layout.data_line(33, 0));
    for (int n = 0; n < 127; n++) write_line(layout.data_line(34, 5));
    for (int n = 0; n < 127; n++) write_line(layout.data_line(35, 7));
    write_line(layout.data_line(34, 5));
    write_line(layout.data_line(35, 7));
    for (int n = 0; n < 127; n++) write_line(layout.data_line(34, 6));
    if (sweeps_started != 3 || model.overflows != 3) begin
      fail($sformatf("cover: %0d sweeps started and %0d overflows with both contexts taken", sweeps_started,
                     model.overflows));
    end
    fork
      write_line(layout.data_line(33, 0));
      write_line(layout.data_line(34, 6));
      begin
        for (int n = 0; n < 40; n++) read_line(layout.data_line(35, n));
        for (int n = 0; n < 20; n++) write_line(layout.data_line(35, 40 + n));
        thrash(150);
        tick(300);
        if (model.overflows != 3) fail("an overflow went ahead while both sweep contexts were busy");
        sweep_hold = 0;
      end
    join
    wait_quiet("contexts");
    if (model.overflows != 5) fail($sformatf("cover: %0d overflows, expected 5", model.overflows));

    // two writes of one page parked for a context: the first overflow clears
    // the other line's minor, so that write goes ahead without a second overflow
    for (int n = 0; n < 127; n++) write_line(layout.data_line(34, 20));
    for (int n = 0; n < 127; n++) write_line(layout.data_line(34, 21));
    for (int n = 0; n < 126; n++) write_line(layout.data_line(35, 7));
    for (int n = 0; n < 127; n++) write_line(layout.data_line(33, 40));
    sweep_hold = 1;
    write_line(layout.data_line(35, 7));
    write_line(layout.data_line(33, 40));
    fork
      write_line(layout.data_line(34, 20));
      write_line(layout.data_line(34, 21));
      begin
        tick(300);
        if (model.overflows != 7) fail("an overflow went ahead while both sweep contexts were busy");
        sweep_hold = 0;
      end
    join
    wait_quiet("parked pair");
    if (model.overflows != 8) fail($sformatf("cover: %0d overflows after the parked pair, expected 8", model.overflows));

    // a second overflow of a page under sweep waits even with a context free
    for (int n = 0; n < 127; n++) write_line(layout.data_line(33, 50));
    sweep_hold = 1;
    write_line(layout.data_line(33, 50));
    for (int n = 0; n < 127; n++) write_line(layout.data_line(33, 51));
    fork
      write_line(layout.data_line(33, 51));
      begin
        tick(300);
        if (model.overflows != 9) fail("a page under sweep overflowed again before its sweep finished");
        sweep_hold = 0;
      end
    join
    wait_quiet("second overflow of one page");
    if (model.overflows != 10) fail($sformatf("cover: %0d overflows after the second one of a page, expected 10", model.overflows));
    counter_pages = hot;
    hot_rate = 30;
    fork
      traffic(3, 80);
      thrash(150);
    join
  endtask

  // first tree of a node while zero-counter walks of its sibling pages run
  task automatic test_init_first();
    ctr_rsp_t rsp;
    pages_list.delete();
    for (int group = 0; group < 12; group++) pages_list.push_back(longint'(group) * 40 + 8 + group % 8);
    for (int round = 0; round < 2; round++) begin
      thrash(200);
      wait_quiet("init first eviction");
      foreach (pages_list[k]) begin
        longint page;
        longint group;
        page = pages_list[k];
        group = page & ~longint'(7);
        fork
          begin
            ctr_rsp_t init_rsp;
            init_page(page, 1'b1, init_rsp, 1'b0);
            if (init_rsp.fault != ErrNone) fail($sformatf("first tree of page %0d failed with fault %0d", page, init_rsp.fault));
          end
          for (int member = 0; member < 8; member++) begin
            fork
              automatic longint sibling = group + member;
              if (sibling != page) begin
                read_line(layout.data_line(sibling, $urandom_range(63)));
                read_line(layout.data_line(sibling, $urandom_range(63)));
              end
            join_none
          end
        join
        wait fork;
        for (int slot = 0; slot < 4; slot++) write_line(layout.data_line(page, slot * 5));
        user_read(layout.data_line(page, 0), 1'b0, rsp);
        if (rsp.major == '0) fail($sformatf("page %0d reads major 0 after its first tree", page));
      end
    end
    // a sibling whose write-back failed twice is dropped by the first tree of its node
    begin
      longint page;
      longint sibling;
      page = 8 * 77 + 2;
      sibling = page + 3;
      init(page);
      init(sibling);
      write_line(layout.data_line(sibling, 4));
      wr_fail_plan[layout.block_line(sibling)] = 2;
      thrash(200);
      wait_quiet("sibling write-back failure");
      init(page, 1'b1);
      user_read(layout.data_line(sibling, 4), 1'b0, rsp);
      if (rsp.fault != ErrNone || rsp.major != '0) begin
        fail($sformatf("sibling page %0d reads (major %0h, fault %0d) after the first tree of page %0d", sibling,
                       rsp.major, rsp.fault, page));
      end
      thrash(200);
      user_read(layout.data_line(sibling, 4), 1'b0, rsp);
      if (rsp.fault != ErrNone || rsp.major != '0) begin
        fail($sformatf("sibling page %0d reads (major %0h, fault %0d) after eviction", sibling, rsp.major, rsp.fault));
      end
    end

    counter_pages = pages_list;
    fork
      traffic(4, 100);
      thrash(150);
    join
  endtask

  // everything at once on a small cache
  task automatic test_random_evict();
    spread_pages(20, 23, 50);
    setup_pages(pages_list, 4);
    hot_rate = 10;
    first_tree_rate = 1;
    fork
      traffic(6, 300);
      thrash(600);
    join
  endtask

  function automatic longint reads_of(line_idx_t line);
    return reads_of_line.exists(line) ? reads_of_line[line] : 0;
  endfunction

  // Four dirty counter blocks and the three nodes above them fill seven ways
  // of the one set, and three pages of the same level-1 node race for the
  // eighth. Each read must find the block that its walk installed.
  task automatic test_livelock();
    longint group;
    group = 8 * 40;
    pages_list.delete();
    for (int k = 0; k < 8; k++) pages_list.push_back(group + k);
    setup_pages(pages_list);
    latency_min = 2;
    latency_max = 6;
    rd_rsp_rate = 100;
    rd_ready_rate = 100;
    for (int round = 0; round < 16; round++) begin
      longint racers[3];
      longint earlier[3];
      for (int k = 0; k < 4; k++) write_line(layout.data_line(pages_list[k], round));
      foreach (racers[r]) racers[r] = pages_list[4 + (round + r) % 4];
      foreach (racers[r]) earlier[r] = reads_of(layout.block_line(racers[r]));
      foreach (racers[r]) begin
        for (int n = 0; n < 20; n++) begin
          fork
            automatic line_idx_t line = layout.data_line(racers[r], n % 8);
            read_line(line);
          join_none
        end
      end
      wait fork;
      foreach (racers[r]) begin
        longint fetched;
        fetched = reads_of(layout.block_line(racers[r])) - earlier[r];
        if (verbose) $display("round %0d: block of page %0d fetched %0d times", round, racers[r], fetched);
        if (fetched > 2) fail($sformatf("round %0d: counter block of page %0d fetched %0d times for one burst of reads",
                                        round, racers[r], fetched));
      end

      // every way dirty or pinned, and a walk waiting for one of them
      if (round % 4 == 3) begin
        foreach (racers[r]) write_line(layout.data_line(racers[r], 9));
        read_line(layout.data_line(pages_list[4 + (round + 3) % 4], 10));
      end
    end
  endtask

  // MAC lines of one set whose write-backs always fail: each is logged once,
  // and fills of the set go on
  task automatic test_mac_write_fail();
    line_idx_t failing[$];
    spread_pages(8, 37, 3);
    setup_pages(pages_list);
    foreach (pages_list[k]) begin
      if (k < 6) begin
        failing.push_back(layout.mac_line_of(layout.data_line(pages_list[k], 8)));
        wr_fail_plan[failing[k]] = 1000;
      end
    end
    for (int k = 0; k < 6; k++) begin
      for (int slot = 8; slot < 16; slot++) write_line(layout.data_line(pages_list[k], slot));
    end
    thrash(300);
    wait_quiet("failed MAC-line write-backs");
    foreach (failing[k]) begin
      if (!double_failures_of.exists(failing[k])) begin
        fail($sformatf("%s was never written back twice", layout.describe(failing[k])));
      end else if (!events_of.exists(failing[k]) || (events_of[failing[k]] != 1)) begin
        fail($sformatf("%s was logged %0d times, expected once", layout.describe(failing[k]),
                       events_of.exists(failing[k]) ? events_of[failing[k]] : 0));
      end
    end

    // two more lines fail while walks, fills and block write-backs of other
    // pages compete for the same set
    for (int k = 6; k < 8; k++) begin
      failing.push_back(layout.mac_line_of(layout.data_line(pages_list[k], 8)));
      wr_fail_plan[failing[k]] = 1000;
    end
    for (int k = 6; k < 8; k++) begin
      for (int slot = 8; slot < 16; slot++) write_line(layout.data_line(pages_list[k], slot));
    end
    fork
      thrash(300);
      for (int k = 0; k < 8; k++) begin
        for (int slot = 8; slot < 16; slot++) read_line(layout.data_line(pages_list[k], slot));
      end
    join
    wait_quiet("failed MAC-line write-backs beside other traffic");
    for (int k = 6; k < 8; k++) begin
      if (!events_of.exists(failing[k]) || (events_of[failing[k]] != 1)) begin
        fail($sformatf("%s was logged %0d times, expected once", layout.describe(failing[k]),
                       events_of.exists(failing[k]) ? events_of[failing[k]] : 0));
      end
    end

    // the held lines come back with their stores, and the dropped ones serve their stale copies
    wr_fail_plan.delete();
    for (int k = 0; k < 8; k++) begin
      for (int slot = 8; slot < 16; slot++) read_line(layout.data_line(pages_list[k], slot));
    end
    thrash(100);
    traffic(4, 100);
    if (dropped_mac_reads == 0) fail("cover: no dropped MAC line was fetched");
  endtask

  // attacks at random moments under traffic; memory is put right after each
  task automatic test_attack_random();
    bit running;
    spread_pages(10, 29, 6);
    setup_pages(pages_list);
    foreach (pages_list[k]) two_versions(pages_list[k]);
    running = 1'b1;
    fork
      begin
        fork
          traffic(4, 250);
          thrash(500);
        join
        running = 1'b0;
      end
      while (running) begin
        longint page;
        line_idx_t target;
        line_t value;
        tick($urandom_range(200, 800));
        page = pages_list[$urandom_range(pages_list.size() - 1)];
        case ($urandom_range(4))
          0: target = layout.block_line(page);
          1: target = layout.first_mac_line(page);
          default: begin
            int level;
            level = $urandom_range(1, layout.node_levels);
            target = layout.node_line(level, page >> (3 * level));
          end
        endcase
        if ($urandom_range(1) == 0 && restore_old(target)) begin
          if (layout.place(target).kind == KindBlock) void'(restore_old(layout.first_mac_line(page)));
          $display("cycle %0d: older copy of %s put back", cycle, layout.describe(target));
        end else begin
          value = memory.peek(target);
          value[$urandom_range(DataWidth - 1)] ^= 1'b1;
          memory.poke(target, value);
          $display("cycle %0d: bit flipped in %s", cycle, layout.describe(target));
        end
        tick($urandom_range(100, 600));
        restore_all();
        $display("cycle %0d: memory restored", cycle);
      end
    join
    if (fault_tree_seen == 0) fail("cover: no attack was caught under traffic");
  endtask

  task automatic test_range();
    pages_list.delete();
    for (int k = 0; k < 10; k++) pages_list.push_back(longint'($urandom()) % (layout.pages() / 2));
    pages_list.push_back(layout.pages() - (layout.pages() >> 12) - 3);
    pages_list.push_back(0);
    setup_pages(pages_list, 2);
    traffic(4, 120);
    thrash_base = layout.pages() / 2 + 5;
    thrash(200);
    traffic(4, 120);
    fork
      traffic(4, 100);
      thrash(300);
    join
    for (int level = 0; level <= layout.node_levels; level++) begin
      if (reads_at_level[level] == 0 || writes_at_level[level] == 0) begin
        fail($sformatf("cover: level %0d of %0d was read %0d and written %0d times", level, layout.node_levels,
                       reads_at_level[level], writes_at_level[level]));
      end
    end
  endtask

  task automatic test_reset();
    spread_pages(10, 19, 4);
    setup_pages(pages_list);
    for (int round = 0; round < 4; round++) begin
      // the last round resets while a sweep is held and write-backs fail
      if (round == 3) begin
        for (int n = 0; n < 127; n++) write_line(layout.data_line(pages_list[0], 0));
        sweep_hold = 1;
        write_line(layout.data_line(pages_list[0], 0));
        foreach (pages_list[k]) wr_fail_plan[layout.block_line(pages_list[k])] = 1;
      end
      fork
        traffic(5, 400);
        begin
          tick($urandom_range(300, 3000));
          apply_reset($urandom_range(1, 5), 1'b1);
        end
      join
      sweep_hold = 0;
      wr_fail_plan.delete();
      wait_quiet("after reset");
      setup_pages(pages_list);
      traffic(4, 150);
    end
    if (sweeps_started == 0) fail("cover: no sweep was running at the reset");
  endtask

  // reads of a sibling page keep taking MAC-line fills, each of which holds
  // the sibling's counter block, while a first tree of the group waits to drop it
  task automatic test_init_held();
    longint group;
    longint page;
    longint sibling;
    longint started;
    longint waited;
    bit done;
    group = 8 * 50;
    page = group + 2;
    sibling = group + 5;
    pages_list.delete();
    pages_list.push_back(page);
    pages_list.push_back(sibling);
    setup_pages(pages_list);
    for (int slot = 0; slot < LinesPerPage; slot += 8) write_line(layout.data_line(sibling, slot));
    wait_quiet("init held setup");

    done = 1'b0;
    started = cycle;
    fork
      for (int client = 0; client < 8; client++) begin
        fork
          automatic int first = client;
          begin
            for (int n = 0; !done && cycle < started + 6000; n++) begin
              // a read with retry fetches its MAC line again, so each one takes a fill
              read_line(layout.data_line(sibling, ((first + n) % 8) * 8 + n % 8), 1'b1);
            end
          end
        join_none
      end
      begin
        ctr_rsp_t rsp;
        tick(300);
        started = cycle;
        init_page(page, 1'b1, rsp, 1'b0);
        waited = cycle - started;
        done = 1'b1;
        if (rsp.fault != ErrNone) fail($sformatf("first tree of page %0d failed with fault %0d", page, rsp.fault));
      end
    join
    wait fork;
    $display("first tree of page %0d took %0d cycles beside reads of page %0d", page, waited, sibling);
    if (waited > 1000) begin
      fail($sformatf("first tree of page %0d took %0d cycles while reads of sibling page %0d went on", page, waited,
                     sibling));
    end
  endtask

  // a store to a MAC line that waits in the failed-write-back buffer, then a
  // fill of that line, must keep the stored field
  task automatic test_fwb_store();
    line_idx_t failing[$];
    spread_pages(4, 37, 3);
    setup_pages(pages_list);
    for (int k = 0; k < 2; k++) begin
      failing.push_back(layout.mac_line_of(layout.data_line(pages_list[k], 8)));
      wr_fail_plan[failing[k]] = 2;
      for (int slot = 8; slot < 16; slot++) write_line(layout.data_line(pages_list[k], slot));
    end
    thrash(300);
    wait_quiet("failed MAC-line write-backs");
    foreach (failing[k]) begin
      if (!double_failures_of.exists(failing[k])) fail($sformatf("%s was never written back twice", layout.describe(failing[k])));
    end

    // store first, then fill through another field, then read the stored one
    for (int k = 0; k < 2; k++) begin
      write_line(layout.data_line(pages_list[k], 11));
      read_line(layout.data_line(pages_list[k], 13));
      read_line(layout.data_line(pages_list[k], 11));
    end
    thrash(300);
    wait_quiet("buffered MAC lines stored");
    for (int k = 0; k < 2; k++) begin
      for (int slot = 8; slot < 16; slot++) read_line(layout.data_line(pages_list[k], slot));
    end
  endtask

  // MAC lines that fail their write-back twice and are never stored to again
  // are written back from the buffer once a MAC write-back slot pair is idle,
  // and leave it on OKAY. The second line fails again on its first retry.
  task automatic test_fwb_retry();
    line_idx_t failing[$];
    spread_pages(4, 37, 3);
    setup_pages(pages_list);
    for (int k = 0; k < 2; k++) begin
      failing.push_back(layout.mac_line_of(layout.data_line(pages_list[k], 8)));
      wr_fail_plan[failing[k]] = (k == 1) ? 4 : 2;
      for (int slot = 8; slot < 16; slot++) write_line(layout.data_line(pages_list[k], slot));
    end
    thrash(300);
    wait_quiet("failed MAC-line write-backs");
    tick(3000);
    wait_quiet("buffered MAC lines written again");
    foreach (failing[k]) begin
      longint expected;
      expected = (k == 1) ? 5 : 3;
      if (!double_failures_of.exists(failing[k])) begin
        fail($sformatf("%s was never written back twice", layout.describe(failing[k])));
      end
      if (!writes_of_line.exists(failing[k]) || (writes_of_line[failing[k]] < expected)) begin
        fail($sformatf("%s written %0d times, expected at least %0d", layout.describe(failing[k]),
                       writes_of_line.exists(failing[k]) ? writes_of_line[failing[k]] : 0, expected));
      end
      if (stale_lines.exists(failing[k])) begin
        fail($sformatf("%s still differs in memory after its retried write-back", layout.describe(failing[k])));
      end
      if (!events_of.exists(failing[k]) || (events_of[failing[k]] != 1)) begin
        fail($sformatf("%s was logged %0d times, expected once", layout.describe(failing[k]),
                       events_of.exists(failing[k]) ? events_of[failing[k]] : 0));
      end
    end

    // memory now serves the stored MACs
    thrash(300);
    for (int k = 0; k < 2; k++) begin
      for (int slot = 8; slot < 16; slot++) read_line(layout.data_line(pages_list[k], slot));
    end
  endtask

  // Two buffered MAC lines under steady MAC write-back traffic. Line A fails
  // every write, and line B every write until the traffic starts and then
  // one more retry. B must still be written back from the buffer and leave it
  // while the traffic runs.
  task automatic test_fwb_retry_busy();
    line_idx_t line_a, line_b;
    longint traffic_start, mac_writes, b_left;
    bit done;
    spread_pages(20, 37, 3);
    setup_pages(pages_list);
    line_b = layout.mac_line_of(layout.data_line(pages_list[0], 8));
    line_a = layout.mac_line_of(layout.data_line(pages_list[1], 8));
    wr_fail_plan[line_b] = 1000000;
    wr_fail_plan[line_a] = 1000000;
    for (int slot = 8; slot < 16; slot++) write_line(layout.data_line(pages_list[0], slot));
    for (int slot = 8; slot < 16; slot++) write_line(layout.data_line(pages_list[1], slot));
    thrash(300);
    wait_quiet("failed MAC lines");
    if (!stale_lines.exists(line_a) || stale_lines[line_a] || !stale_lines.exists(line_b) || stale_lines[line_b]) begin
      fail("the two failing MAC lines are not both in the failed-write-back buffer");
    end

    // counter-mode writes over 18 pages, so a dirty MAC line leaves the cache every few writes
    done = 1'b0;
    b_left = -1;
    mac_writes = 0;
    traffic_start = cycle;
    wr_fail_plan[line_b] = 2;
    fork
      begin
        for (int client = 0; client < 4; client++) begin
          fork
            automatic int first = client;
            for (int n = first; cycle < traffic_start + 20000; n += 4) begin
              write_line(layout.data_line(pages_list[2 + n % 18], (n / 18) % 64));
            end
          join_none
        end
        wait fork;
        done = 1'b1;
      end
      begin
        longint writes_before;
        writes_before = writes_issued;
        while (!done) begin
          tick();
          if ((b_left < 0) && !stale_lines.exists(line_b)) begin
            b_left = cycle - traffic_start;
          end
        end
        mac_writes = writes_issued - writes_before;
      end
    join
    $display("retry under traffic: %0d metadata writes in %0d cycles, line B left after %0d cycles, A written %0d times",
             mac_writes, cycle - traffic_start, b_left, writes_of_line[line_a]);
    if (b_left < 0) begin
      fail($sformatf("%s was never written back from the buffer while MAC lines kept leaving the cache",
                     layout.describe(line_b)));
    end
    if (writes_of_line[line_a] < 4) fail($sformatf("%s was written back from the buffer only %0d times",
                                                    layout.describe(line_a), writes_of_line[line_a]));
    wr_fail_plan[line_a] = 0;
  endtask

  // MAC lines that failed twice must not take the entries that tree lines need
  task automatic test_fwb_tree_room();
    line_idx_t failing[$];
    line_idx_t node;
    ctr_rsp_t rsp;
    spread_pages(6, 37, 3);
    setup_pages(pages_list);
    for (int k = 0; k < 4; k++) begin
      failing.push_back(layout.mac_line_of(layout.data_line(pages_list[k], 8)));
      wr_fail_plan[failing[k]] = 1000;
      write_line(layout.data_line(pages_list[k], 8));
    end
    thrash(300);
    wait_quiet("failed MAC-line write-backs");

    // a level-1 node whose write-back then fails twice
    node = layout.node_line(1, pages_list[5] >> 3);
    wr_fail_plan[node] = 2;
    write_line(layout.data_line(pages_list[5], 1));
    thrash(300);
    wait_quiet("failed node write-back");
    if (!double_failures_of.exists(node)) fail($sformatf("%s was never written back twice", layout.describe(node)));
    user_read(layout.data_line(pages_list[5], 1), 1'b0, rsp);
    if (rsp.fault != ErrNone) begin
      fail($sformatf("page %0d fails with fault %0d after its level-1 node failed its write-back twice",
                     pages_list[5], rsp.fault));
    end
  endtask

  // Counter blocks in set 0 of a 4 KiB cache: the top node and six dirty
  // blocks leave one clean way, for which three racing pages compete. Reads
  // with retry on other sets keep every MSHR busy, so a racer that its walk
  // woke finds no MSHR for its MAC-line fill at its replay.
  task automatic test_hold_mshr_wait();
    longint dirty_pages[$] = '{32, 64, 96, 192, 224, 256};
    longint racers[$] = '{288, 320, 352};
    longint fillers[$] = '{321, 337, 345, 353, 369, 377, 449, 465, 473, 481, 497, 505};
    longint worst;
    int finished;
    pages_list = dirty_pages;
    foreach (racers[k]) pages_list.push_back(racers[k]);
    foreach (fillers[k]) pages_list.push_back(fillers[k]);
    setup_pages(pages_list);
    wait_quiet("hold MSHR wait setup");

    worst = 0;
    for (int round = 0; round < 6; round++) begin
      foreach (dirty_pages[k]) write_line(layout.data_line(dirty_pages[k], round));
      finished = 0;
      fork
        for (int client = 0; client < 20; client++) begin
          fork
            automatic int first = client;
            for (int n = 0; finished < 3 * 8; n++) begin
              read_line(layout.data_line(fillers[(first + n) % 12], 8 + ((first + 3 * n) % 56)), 1'b1);
            end
          join_none
        end
        foreach (racers[r]) begin
          for (int n = 0; n < 8; n++) begin
            fork
              automatic line_idx_t line = layout.data_line(racers[r], 8 * (1 + n % 7) + round);
              begin
                longint earlier;
                longint fetched;
                earlier = reads_of(layout.block_line(layout.page_of(line)));
                read_line(line, 1'b1);
                fetched = reads_of(layout.block_line(layout.page_of(line))) - earlier;
                if (fetched > worst) worst = fetched;
                finished++;
              end
            join_none
          end
        end
      join
      wait fork;
    end
    $display("counter blocks of the racing pages fetched at most %0d times during one read", worst);
  endtask

  // Reads that their walks woke find every MSHR taken by the MAC-line fills
  // of 40 other readers. Each takes its turn at the MSHR reservation and gets
  // the next MSHR that frees, so its wait no longer depends on how the replays
  // of the other readers fall.
  task automatic test_mshr_turn();
    longint racers[$] = '{288, 320, 352, 384};
    longint fillers[$];
    longint worst, started;
    int finished;
    for (int k = 0; k < 24; k++) fillers.push_back(longint'(400 + 17 * k));
    pages_list = racers;
    foreach (fillers[k]) pages_list.push_back(fillers[k]);
    setup_pages(pages_list);
    wait_quiet("MSHR turn setup");

    worst = 0;
    for (int round = 0; round < 4; round++) begin
      thrash(96);
      finished = 0;
      fork
        for (int client = 0; client < 40; client++) begin
          fork
            automatic int first = client;
            for (int n = 0; finished < 4 * 8; n++) begin
              read_line(layout.data_line(fillers[(first + n) % 24], 8 + ((first + 5 * n) % 56)), 1'b1);
            end
          join_none
        end
        foreach (racers[r]) begin
          for (int n = 0; n < 8; n++) begin
            fork
              automatic line_idx_t line = layout.data_line(racers[r], 8 * (1 + n % 7) + round);
              begin
                longint begun;
                tick($urandom_range(200));
                begun = cycle;
                read_line(line, 1'b1);
                if (cycle - begun > worst) worst = cycle - begun;
                finished++;
              end
            join_none
          end
        end
      join
      wait fork;
    end
    $display("longest read of a racing page %0d cycles", worst);
  endtask

  // One set per bank. Reads of 16 pages keep every way held or pinned while
  // writes dirty the blocks, so walk installs and MAC-line fills retry into
  // full sets. The replays that end the holds must still issue.
  task automatic test_replay_turn();
    longint worst;
    pages_list.delete();
    for (int k = 0; k < 8; k++) pages_list.push_back(8 * 40 + k);
    for (int k = 0; k < 8; k++) pages_list.push_back(8 * 41 + k);
    setup_pages(pages_list);
    latency_min = 2;
    latency_max = 12;
    worst = 0;
    for (int round = 0; round < 8; round++) begin
      for (int client = 0; client < 24; client++) begin
        fork
          automatic int first = client;
          for (int n = 0; n < 12; n++) begin
            automatic longint page = pages_list[(first + 3 * n + round) % 16];
            longint begun;
            begun = cycle;
            if ((first + n) % 5 == 0) write_line(layout.data_line(page, (first + n) % 64));
            else read_line(layout.data_line(page, (first * 7 + n) % 64));
            if (cycle - begun > worst) worst = cycle - begun;
          end
        join_none
      end
      wait fork;
    end
    $display("longest operation under full sets %0d cycles", worst);
  endtask

  // Reads of 48 pages whose paths are not cached keep all four walk slots
  // busy, so most reads find no slot and take turns at the walk-slot turn.
  task automatic test_walk_turn();
    longint worst;
    spread_pages(48, 37, 3);
    setup_pages(pages_list);
    thrash(300);
    wait_quiet("walk turn setup");
    worst = 0;
    for (int round = 0; round < 3; round++) begin
      foreach (pages_list[k]) begin
        fork
          automatic longint page = pages_list[k];
          begin
            longint begun;
            begun = cycle;
            read_line(layout.data_line(page, (k + round) % 64));
            if (cycle - begun > worst) worst = cycle - begun;
          end
        join_none
      end
      wait fork;
      thrash(200);
    end
    $display("longest read while walk slots were all busy %0d cycles", worst);
  endtask

  // Two overflows take both sweep contexts while their sweeps are held, and
  // four more pages overflow behind them. Each waiting overflow takes its
  // turn at a context as the sweeps end.
  task automatic test_context_turn();
    longint hot[$];
    hot = '{41, 42, 43, 44, 45, 46};
    setup_pages(hot);
    foreach (hot[k]) for (int n = 0; n < 127; n++) write_line(layout.data_line(hot[k], 3));
    sweep_hold = 1;
    write_line(layout.data_line(hot[0], 3));
    write_line(layout.data_line(hot[1], 3));
    if (model.overflows != 2) fail($sformatf("cover: %0d overflows before the waiting ones", model.overflows));
    fork
      for (int k = 2; k < 6; k++) begin
        fork
          automatic longint page = hot[k];
          write_line(layout.data_line(page, 3));
        join_none
      end
      begin
        tick(400);
        if (model.overflows != 2) fail("an overflow went ahead while both sweep contexts were busy");
        sweep_hold = 0;
      end
    join
    wait fork;
    wait_quiet("context turns");
    if (model.overflows != 6) fail($sformatf("cover: %0d overflows, expected 6", model.overflows));
  endtask

  // Metadata reads and sweep starts seen at the ports, kept for the owner and
  // turn-order tests. Each read records how many reads were in flight before
  // it. Every metadata read belongs to one MSHR, so while the test holds the
  // responses back that count is a lower bound on the MSHRs in use.
  typedef struct {
    longint cycle;
    line_idx_t line;
    int in_flight;
  } port_read_t;

  port_read_t port_reads[$];
  longint port_sweeps[$];
  int port_reads_in_flight;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_reads_in_flight = 0;
    end else begin
      if (meta_rd_req_valid && meta_rd_req_ready) begin
        port_reads.push_back('{cycle, meta_rd_req.line, port_reads_in_flight});
        port_reads_in_flight++;
      end
      if (meta_rd_rsp_valid) port_reads_in_flight--;
      if (sweep_start_valid && sweep_start_ready) begin
        port_sweeps.push_back(longint'(sweep_start.page) - longint'(RangeBase >> PageOffsetWidth));
      end
    end
  end

  localparam int unsigned Mshrs = 16;
  localparam int unsigned ParkEntries = 64;

  function automatic bit line_in(line_idx_t line, line_idx_t lines[$]);
    foreach (lines[k]) if (lines[k] == line) return 1'b1;
    return 1'b0;
  endfunction

  // index of the first read of a line at or after a point in port_reads, or -1
  function automatic int port_read_of(line_idx_t line, int from = 0);
    for (int k = from; k < port_reads.size(); k++) if (port_reads[k].line == line) return k;
    return -1;
  endfunction

  // Reads issued from now on are answered only when the test releases them.
  // Writes share the latency knobs, so they are given a normal latency again.
  // Reads of the lines in unheld_lines keep a short latency.
  bit reads_held;
  bit unheld_lines[line_idx_t];

  always @(negedge clk_i) begin
    if (reads_held) begin
      foreach (wr_pending[k]) begin
        if (wr_pending[k].due > cycle + 100) wr_pending[k].due = cycle + longint'($urandom_range(80, 4));
      end
      foreach (rd_pending[k]) begin
        if (rd_pending[k].due > cycle + 100 && unheld_lines.exists(rd_pending[k].line)) begin
          rd_pending[k].due = cycle + longint'($urandom_range(12, 2));
        end
      end
    end
  end

  task automatic hold_reads();
    latency_min = 1_000_000;
    latency_max = 1_000_000;
    reads_held = 1'b1;
  endtask

  task automatic normal_reads();
    latency_min = 4;
    latency_max = 80;
    reads_held = 1'b0;
  endtask

  task automatic release_reads(input line_idx_t lines[$]);
    @(negedge clk_i);
    foreach (rd_pending[k]) begin
      foreach (lines[n]) if (rd_pending[k].line == lines[n]) rd_pending[k].due = cycle;
    end
  endtask

  task automatic release_all_reads();
    @(negedge clk_i);
    foreach (rd_pending[k]) begin
      if (rd_pending[k].due > cycle + 100) rd_pending[k].due = cycle + longint'($urandom_range(80, 4));
    end
  endtask

  // waits for a read of the line at or after a point in port_reads
  task automatic wait_port_read(input line_idx_t line, input int from, input longint limit, output int found);
    longint waited = 0;
    found = port_read_of(line, from);
    while (found < 0 && waited < limit) begin
      tick();
      waited++;
      found = port_read_of(line, from);
    end
  endtask

  // Pages 64 to 127 whose counter blocks share tree set 0 of a 4 KiB cache,
  // while their level-1 to level-3 nodes sit in the other sets.
  longint set0_pages[$] = '{64, 68, 80, 84, 88, 92, 96, 100, 112, 116, 120, 124};

  // Leaves tree set 0 holding the clean counter block of one page and the
  // dirty blocks of seven others, so that the next install into the set
  // evicts the clean block. Each round installs a clean block and evicts the
  // dirty way after the set's last install, and it ends once the dirty pages
  // all hit and the clean page was fetched again.
  task automatic compose_set0(input longint clean_page, input longint dirty_pages[$], input longint spare_page);
    for (int round = 0; round < 16; round++) begin
      int mark;
      bit dirty_fetched;
      read_line(layout.data_line(spare_page, 0));
      mark = port_reads.size();
      foreach (dirty_pages[k]) write_line(layout.data_line(dirty_pages[k], 1 + round % 7));
      dirty_fetched = 1'b0;
      foreach (dirty_pages[k]) if (port_read_of(layout.block_line(dirty_pages[k]), mark) >= 0) dirty_fetched = 1'b1;
      mark = port_reads.size();
      read_line(layout.data_line(clean_page, 0));
      if (!dirty_fetched && port_read_of(layout.block_line(clean_page), mark) >= 0) return;
    end
    fail($sformatf("setup: the counter block of page %0d was never fetched clean beside seven dirty blocks",
                   clean_page));
  endtask

  // A read takes the MSHR reservation while every MSHR is taken, and a walk
  // admitted before it evicts its counter block. The owner's next replay
  // misses the block and parks on its own walk. It must keep the
  // reservation, so while the test holds every metadata read back, no other
  // read may take the last available MSHR for its fill.
  task automatic test_owner_evict_mshr();
    longint owner_page, evict_page;
    longint dirty_pages[$];
    longint filler_pages[$] = '{65, 66, 67};
    int filler_macs[$] = '{1, 2, 3, 5, 6, 7};
    line_idx_t spare_lines[$];
    line_idx_t owner_line, owner_block, owner_mac;
    line_idx_t evict_lines[$];
    line_idx_t asker_macs[$];
    int mark, owner_issue, owner_fill, found, others_before, fills_in_window;
    bit owner_done;
    ctr_rsp_t owner_rsp;

    owner_page = set0_pages[0];
    evict_page = set0_pages[8];
    for (int k = 1; k <= 7; k++) dirty_pages.push_back(set0_pages[k]);
    pages_list = filler_pages;
    pages_list.push_back(evict_page);
    pages_list.push_back(owner_page);
    foreach (dirty_pages[k]) pages_list.push_back(dirty_pages[k]);
    setup_pages(pages_list);
    wait_quiet("owner evict setup");
    compose_set0(owner_page, dirty_pages, evict_page);
    wait_quiet("owner evict set 0");

    // every metadata read from here on waits for the test
    req_rate = 100;
    owner_line = layout.data_line(owner_page, 8);
    owner_block = layout.block_line(owner_page);
    owner_mac = layout.mac_line_of(owner_line);
    foreach (filler_pages[p]) begin
      foreach (filler_macs[m]) spare_lines.push_back(layout.data_line(filler_pages[p], 8 * filler_macs[m]));
    end
    hold_reads();

    // the walk that will evict the block, then fills of other reads until all 16 MSHRs are taken
    mark = port_reads.size();
    fork
      read_line(layout.data_line(evict_page, 0));
    join_none
    wait_port_read(layout.block_line(evict_page), mark, 500, found);
    if (found < 0) fail($sformatf("the counter block of page %0d was not fetched", evict_page));
    tick(20);
    for (int k = mark; k < port_reads.size(); k++) evict_lines.push_back(port_reads[k].line);
    while (port_reads_in_flight < Mshrs && spare_lines.size() > 3) begin
      automatic line_idx_t line = spare_lines.pop_front();
      mark = port_reads.size();
      fork
        read_line(line);
      join_none
      wait_port_read(layout.mac_line_of(line), mark, 200, found);
      if (found < 0) fail($sformatf("cycle %0d: no fill for line %0h", cycle, line_addr(line)));
      tick(4);
    end
    if (port_reads_in_flight != Mshrs) begin
      fail($sformatf("cover: %0d metadata reads in flight, expected every one of the %0d MSHRs", port_reads_in_flight,
                     Mshrs));
    end

    // the owner, which finds no MSHR, then the reads left over, which ask after it
    owner_issue = port_reads.size();
    owner_done = 1'b0;
    fork
      begin
        user_read(owner_line, 1'b0, owner_rsp);
        owner_done = 1'b1;
      end
    join_none
    tick(60);
    foreach (spare_lines[k]) begin
      automatic line_idx_t line = spare_lines[k];
      fork
        read_line(line);
      join_none
      tick(30);
    end
    tick(60);
    if (port_reads.size() != owner_issue) begin
      fail($sformatf("cycle %0d: %0d metadata reads went out while every MSHR was taken", cycle,
                     port_reads.size() - owner_issue));
    end

    // The eviction walk installs its block over the owner's and frees its
    // MSHRs. No read is answered for the next 1,500 cycles, so another read
    // fills only while two MSHRs are available, at most 14 reads in flight.
    release_reads(evict_lines);
    tick(1500);
    fills_in_window = 0;
    asker_macs.delete();
    foreach (spare_lines[n]) asker_macs.push_back(layout.mac_line_of(spare_lines[n]));
    owner_fill = port_read_of(owner_mac, owner_issue);
    for (int k = owner_issue; k < port_reads.size(); k++) begin
      if (!line_in(port_reads[k].line, asker_macs)) continue;
      fills_in_window++;
      if (owner_fill >= 0 && owner_fill < k) continue;
      if (port_reads[k].in_flight >= Mshrs - 1) begin
        fail($sformatf({"cycle %0d: the fill of %s took the last MSHR while the read of line %0h, which ",
                        "held the MSHR reservation, waited for its walk (%0d reads in flight)"},
                       port_reads[k].cycle, layout.describe(port_reads[k].line), line_addr(owner_line),
                       port_reads[k].in_flight));
      end
    end
    $display("fills of the asking reads while memory held every read: %0d", fills_in_window);

    // memory answers again, and the owner must finish
    normal_reads();
    release_all_reads();
    while (!owner_done && cycle < watchdog_cycles) tick();
    found = port_read_of(owner_block, owner_issue);
    owner_fill = port_read_of(owner_mac, owner_issue);
    if (found < 0) fail($sformatf("cover: the counter block of page %0d never left the cache", owner_page));
    if (owner_fill < 0) fail("the owner's MAC line was never filled");
    if (owner_fill >= 0 && owner_fill < found) fail("cover: the owner took its MSHR before its counter block left");
    others_before = 0;
    for (int k = owner_issue; k < port_reads.size(); k++) begin
      if (port_reads[k].line == owner_mac) break;
      if (line_in(port_reads[k].line, asker_macs)) others_before++;
    end
    if (verbose) begin
      for (int k = owner_issue; k < port_reads.size(); k++) begin
        $display("read %0d at cycle %0d: %s, %0d in flight", k - owner_issue, port_reads[k].cycle,
                 layout.describe(port_reads[k].line), port_reads[k].in_flight);
      end
    end
    if (others_before > ParkEntries - 1) begin
      fail($sformatf("%0d other asking reads took an MSHR before the reservation owner", others_before));
    end
    if (owner_rsp.fault != ErrNone) fail($sformatf("the owner read failed with fault %0d", owner_rsp.fault));
    $display("owner: block refetched at read %0d, %0d asking reads filled before it", found - owner_issue,
             others_before);
    req_rate = 80;
  endtask

  // Both sweep contexts are busy when an overflow takes the context turn.
  // Every counter write wakes a parked overflow, so its counter block is
  // evicted by a read, once both sweeps wait at their last line on a lock
  // that the test holds. The last line of one sweep then fails its check, so
  // that context frees without another counter write. The owner's replay
  // misses its block and parks on a walk. It must keep the turn and take that
  // context, ahead of the two overflows that asked after it.
  task automatic test_owner_evict_context();
    longint owner_page, free_page, held_page, spare_page;
    longint waiting[$];
    longint dirty_pages[$];
    line_idx_t free_line, held_line, owner_block;
    int mark, sweeps_before, found;
    bit owner_done;
    longint released;

    owner_page = set0_pages[0];
    spare_page = set0_pages[8];
    for (int k = 1; k <= 7; k++) dirty_pages.push_back(set0_pages[k]);
    free_page = 65;
    held_page = 66;
    waiting = '{67, 69};
    owner_block = layout.block_line(owner_page);
    pages_list = '{65, 66, 67, 69};
    pages_list.push_back(owner_page);
    pages_list.push_back(spare_page);
    foreach (dirty_pages[k]) pages_list.push_back(dirty_pages[k]);
    setup_pages(pages_list);
    for (int k = 0; k < 5; k++) begin
      fork
        automatic longint page = pages_list[k];
        for (int n = 0; n < 127; n++) write_line(layout.data_line(page, 3));
      join_none
    end
    wait fork;
    wait_quiet("context owner setup");
    compose_set0(owner_page, dirty_pages, spare_page);
    wait_quiet("context owner set 0");

    // both contexts taken, then the owner and two more overflows ask in that order
    free_line = layout.data_line(free_page, 63);
    held_line = layout.data_line(held_page, 63);
    lock_line(free_line, generation);
    lock_line(held_line, generation);
    sweep_hold = 1;
    sweeps_before = port_sweeps.size();
    write_line(layout.data_line(free_page, 3));
    write_line(layout.data_line(held_page, 3));
    if (model.overflows != 2) fail($sformatf("cover: %0d overflows took the two contexts", model.overflows));
    owner_done = 1'b0;
    fork
      begin
        write_line(layout.data_line(owner_page, 3));
        owner_done = 1'b1;
      end
    join_none
    tick(100);
    foreach (waiting[k]) begin
      fork
        automatic longint page = waiting[k];
        write_line(layout.data_line(page, 3));
      join_none
      tick(50);
    end

    // both sweeps run up to their last line
    sweep_hold = 0;
    tick(4000);
    if (outstanding.num() != 3) begin
      fail($sformatf("%0d operations in flight, expected the 3 waiting overflows", outstanding.num()));
    end

    // a read installs its block over the owner's, which is the only clean way of the set
    mark = port_reads.size();
    read_line(layout.data_line(spare_page, 0));
    tick(100);
    if (port_read_of(layout.block_line(spare_page), mark) < 0) fail("cover: the evicting read hit its counter block");
    if (port_read_of(owner_block, mark) >= 0) fail("the owner replayed before its context freed");
    if (model.overflows != 2) fail("an overflow went ahead while both sweep contexts were busy");

    // one context frees
    sweep_fail_rate = 100;
    unlock_line(free_line, generation);
    released = cycle;
    while (!owner_done && cycle < released + 20000) tick();
    sweep_fail_rate = 5;
    found = port_read_of(owner_block, mark);
    if (found < 0) fail($sformatf("cover: the counter block of page %0d never left the cache", owner_page));
    if (!owner_done) fail("the context turn owner did not take the context that freed");
    for (int k = sweeps_before; k < port_sweeps.size(); k++) begin
      if (port_sweeps[k] == owner_page) break;
      if (port_sweeps[k] == free_page || port_sweeps[k] == held_page) continue;
      fail($sformatf("page %0d took a sweep context ahead of page %0d, which held the context turn", port_sweeps[k],
                     owner_page));
    end
    $display("context owner: overflow served %0d cycles after the first context could free, block fetched at read %0d",
             cycle - released, found - mark);

    // the held sweep ends and the other two overflows follow
    unlock_line(held_line, generation);
    wait fork;
    wait_quiet("context owner");
    if (model.overflows != 5) fail($sformatf("cover: %0d overflows, expected 5", model.overflows));
  endtask

  // Four walks that the test holds take every walk slot, and six reads that
  // miss their counter blocks ask for the walk-slot turn. Reads that join the
  // first walk leave holes in the park, which the later askers fill, so the
  // round robin over park entries differs from the order of arrival. A new
  // operation takes the lowest free park entry (ang_tree_park), which gives
  // the entries below. The test frees one walk slot at a time and records
  // the order in which the askers start their walks.
  task automatic test_turn_order();
    longint walkers[$] = '{129, 130, 131, 132};
    longint askers[$] = '{137, 138, 139, 140, 141, 142};
    // askers a, b, c arrive with joiners between them, d, e, f later
    // entries 0-3 walkers, 4 a, 5 joiner, 6 b, 7 joiner, 8 c, then d 0, e 5, f 7
    int expected[$] = '{0, 1, 5, 2, 3, 4};
    int started[$];
    int mark, found;
    bit joiners_done[3];
    bit busy;

    spread_pages(16, 1, 128);
    setup_pages(pages_list);
    thrash(300);
    wait_quiet("turn order setup");
    // the block of page 128 is left dirty, so that the walks evict clean lines and never it
    write_line(layout.data_line(128, 0));
    read_line(layout.data_line(136, 0));
    wait_quiet("turn order nodes");

    req_rate = 100;
    hold_reads();
    mark = port_reads.size();
    foreach (walkers[k]) begin
      automatic line_idx_t line = layout.data_line(walkers[k], 0);
      fork
        read_line(line);
      join_none
      wait_port_read(layout.block_line(walkers[k]), mark, 500, found);
      if (found < 0) fail($sformatf("cover: page %0d started no walk", walkers[k]));
      tick(10);
    end
    for (int k = 0; k < 5; k++) begin
      automatic int slot = k;
      fork
        if (slot % 2 == 0) read_line(layout.data_line(askers[slot / 2], 0));
        else begin
          read_line(layout.data_line(walkers[0], slot));
          joiners_done[slot / 2] = 1'b1;
        end
      join_none
      tick(40);
    end
    foreach (askers[k]) begin
      if (port_read_of(layout.block_line(askers[k]), mark) >= 0) begin
        fail($sformatf("page %0d started a walk while every walk slot was taken", askers[k]));
      end
    end

    // the first slot frees, its walk's joiners leave the park, and d, e, f ask
    release_walk(walkers[0]);
    wait_next_walk(askers, started, mark);
    while (!(joiners_done[0] && joiners_done[1])) tick();
    tick(20);
    for (int k = 3; k < 6; k++) begin
      automatic longint page = askers[k];
      fork
        read_line(layout.data_line(page, 0));
      join_none
      tick(40);
    end

    // Reads with retry of page 128 take a fill each, and every fill that ends
    // wakes the askers, so they keep replaying while the turn passes.
    busy = 1'b1;
    for (int m = 1; m < 8; m++) unheld_lines[layout.mac_line_of(layout.data_line(128, 8 * m))] = 1'b1;
    for (int client = 0; client < 4; client++) begin
      fork
        automatic int first = client;
        for (int n = 0; busy; n++) read_line(layout.data_line(128, 8 + (first * 13 + n * 5) % 56), 1'b1);
      join_none
    end
    tick(100);

    // each slot that frees goes to the next asker in round robin
    for (int k = 1; k < 4; k++) begin
      release_walk(walkers[k]);
      wait_next_walk(askers, started, mark);
    end
    for (int k = 0; k < 2 && k < started.size(); k++) begin
      release_walk(askers[started[k]]);
      wait_next_walk(askers, started, mark);
    end
    busy = 1'b0;
    unheld_lines.delete();
    normal_reads();
    release_all_reads();
    wait fork;
    req_rate = 80;

    $display("walk-slot turn order %s, expected %s", asker_names(started), asker_names(expected));
    if (started != expected) begin
      fail($sformatf("askers started their walks in the order %s, expected %s", asker_names(started),
                     asker_names(expected)));
    end
  endtask

  function automatic string asker_names(int order[$]);
    string letters = "abcdef";
    string names = "";
    foreach (order[k]) names = {names, (k == 0) ? "" : " ", letters.substr(order[k], order[k])};
    return names;
  endfunction

  task automatic release_walk(input longint page);
    line_idx_t lines[$];
    lines.push_back(layout.block_line(page));
    lines.push_back(layout.first_mac_line(page));
    for (int level = 1; level <= layout.node_levels; level++) begin
      lines.push_back(layout.node_line(level, page >> (3 * level)));
    end
    release_reads(lines);
  endtask

  // waits for the next asker, by index, to fetch its counter block
  task automatic wait_next_walk(input longint askers[$], ref int started[$], input int from);
    longint waited = 0;
    forever begin
      foreach (askers[k]) begin
        bit seen = 1'b0;
        foreach (started[n]) if (started[n] == k) seen = 1'b1;
        if (!seen && port_read_of(layout.block_line(askers[k]), from) >= 0) begin
          started.push_back(k);
          return;
        end
      end
      if (++waited > 3000) begin
        fail($sformatf("cycle %0d: no asker started a walk within 3000 cycles of a slot freeing", cycle));
        return;
      end
      tick();
    end
  endtask

  // Pages A and W have every line of their paths in tree-bank set 0 at 1 and
  // 4 KiB and a 64 GiB range, eight lines in eight ways. W shares A's nodes
  // down to level 3, and page V has A's level-2 node as its own. The walk of W
  // evicts A's dirty lines while their write-backs are answered late, and a
  // first tree of V starts in the meantime. W must still find a way for its
  // counter block, and V must finish after it.
  task automatic test_deep_set();
    longint shared_page;
    longint walk_page;
    longint init_page_number;
    longint started;
    bit walk_done;
    bit init_done;
    shared_page = (longint'(3) << 21) | (longint'(2) << 18) | (longint'(1) << 15) | (longint'(3) << 9)
        | (longint'(2) << 6) | (longint'(1) << 3);
    walk_page = shared_page | 256;
    init_page_number = shared_page - 8;
    if (layout.node_levels != 7) fail($sformatf("deep set needs a 64 GiB range, got %0d node levels", layout.node_levels));
    pages_list.delete();
    pages_list.push_back(shared_page);
    pages_list.push_back(walk_page);
    setup_pages(pages_list);
    read_line(layout.data_line(shared_page, 0));
    write_line(layout.data_line(shared_page, 0));
    wait_quiet("deep set setup");

    walk_done = 1'b0;
    init_done = 1'b0;
    wr_rsp_rate = 0;
    started = cycle;
    fork
      begin
        read_line(layout.data_line(walk_page, 0));
        walk_done = 1'b1;
      end
      begin
        ctr_rsp_t rsp;
        while (wr_pending.size() == 0 && cycle < started + 5000) tick();
        if (wr_pending.size() == 0) fail("cover: the walk of the deep set evicted no dirty line");
        tick(20);
        init_page(init_page_number, 1'b1, rsp, 1'b0);
        if (rsp.fault != ErrNone) fail($sformatf("first tree of page %0d failed with fault %0d", init_page_number,
                                                 rsp.fault));
        init_done = 1'b1;
      end
      begin
        while (wr_pending.size() == 0 && cycle < started + 5000) tick();
        tick(300);
        wr_rsp_rate = 70;
      end
      begin
        while (!(walk_done && init_done) && cycle < started + 30000) tick();
        if (!(walk_done && init_done)) begin
          fail($sformatf("deep set: read of page %0d %s and first tree of page %0d %s after %0d cycles", walk_page,
                         walk_done ? "done" : "not done", init_page_number, init_done ? "done" : "not done",
                         cycle - started));
          finish_test("");
        end
      end
    join
    $display("deep set: read of page %0d and first tree of page %0d done in %0d cycles", walk_page, init_page_number,
             cycle - started);
  endtask

  // Waits of MAC-line allocations for a write-back slot, seen at the execute
  // stage inside the unit. An allocator asks for the slot claim after 256
  // cycles of need. From then on at most 11 claims end before it takes a slot
  // (one held when it asks, 9 granted before it and its own), and a claim
  // ends by the second MAC-line slot that frees, with no retries from the
  // failed-write-back buffer in the test. Frees are counted from a few cycles
  // after the ask.
  localparam longint MacSlotAsk = 260;
  localparam int MacSlotFrees = 22;
  localparam int NumMacAllocators = ang_tree_pkg::NumWalkSlots + ang_tree_pkg::NumTreeWb + 2;
  bit mac_wait_check;
  bit mac_waiting[NumMacAllocators];
  longint mac_wait_start[NumMacAllocators];
  int mac_frees_seen[NumMacAllocators];
  int mac_frees_worst;
  longint mac_wait_worst;
  longint mac_fetched_dirty, mac_fetched_refused;
  logic [ang_tree_pkg::NumWb-1:0] wb_active_before;

  function automatic void mac_wait_end(int allocator);
    if (!mac_waiting[allocator]) return;
    mac_waiting[allocator] = 1'b0;
    if (cycle - mac_wait_start[allocator] > mac_wait_worst) mac_wait_worst = cycle - mac_wait_start[allocator];
    if (mac_frees_seen[allocator] > mac_frees_worst) mac_frees_worst = mac_frees_seen[allocator];
    if (mac_frees_seen[allocator] > MacSlotFrees) begin
      fail($sformatf("cycle %0d: MAC-line allocator %0d waited %0d cycles for a write-back slot, and %0d slots freed after its first %0d",
                     cycle, allocator, cycle - mac_wait_start[allocator], mac_frees_seen[allocator], MacSlotAsk));
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni || !mac_wait_check) begin
      foreach (mac_waiting[c]) mac_waiting[c] = 1'b0;
    end else begin
      int frees;
      ang_tree_pkg::pipe_op_t op;
      ang_tree_pkg::mac_state_t victim;
      int allocator;
      frees = 0;
      for (int s = ang_tree_pkg::NumTreeWb; s < ang_tree_pkg::NumWb; s++) begin
        if (wb_active_before[s] && !dut.wb_active[s]) frees++;
      end
      foreach (mac_waiting[c]) begin
        if (mac_waiting[c] && cycle - mac_wait_start[c] >= MacSlotAsk) mac_frees_seen[c] += frees;
      end
      for (int w = 0; w < ang_tree_pkg::NumWalkSlots; w++) if (!dut.walk_active[w]) mac_wait_end(w);
      for (int s = 0; s < ang_tree_pkg::NumTreeWb; s++) begin
        if (!dut.wb_active[s]) mac_wait_end(ang_tree_pkg::NumWalkSlots + 1 + s);
      end

      op = dut.u_pipe.u_update.u_exec.op_i;
      victim = dut.u_pipe.u_update.u_exec.mac_victim_state;
      if (dut.u_pipe.u_update.u_exec.valid_i
          && (((op.kind == ang_tree_pkg::PipeMacFill) && !op.reserve) || (op.kind == ang_tree_pkg::PipeMacWrite))) begin
        if (op.kind == ang_tree_pkg::PipeMacFill) begin
          allocator = (op.owner < ang_tree_pkg::NumWalkSlots) ? int'(op.owner) : ang_tree_pkg::NumWalkSlots;
        end else if (op.reserve) begin
          allocator = ang_tree_pkg::NumWalkSlots + 1 + int'(op.owner);
        end else begin
          allocator = NumMacAllocators - 1;
        end
        // dirty lines of the set that a walk is fetching, which no allocation may evict
        for (int way = 0; way < ang_tree_pkg::Ways; way++) begin
          ang_tree_pkg::mac_state_t line_state;
          line_state = dut.u_pipe.u_update.u_exec.mac_state_i[dut.u_pipe.u_update.u_exec.mac_set][way];
          for (int w = 0; w < ang_tree_pkg::NumWalkSlots; w++) begin
            if (line_state.valid && (line_state.dirty != '0) && dut.walk_mac_fetch[w]
                && (dut.u_pipe.u_update.u_exec.mac_tags_i[way]
                    == ang_tree_pkg::MetaIdWidth'({dut.walk_pages[w], 3'b000}))) begin
              mac_fetched_dirty++;
            end
          end
        end
        if (dut.u_pipe.u_update.u_exec.mac_victim_fetch_i && victim.valid && (victim.dirty != '0)) begin
          mac_fetched_refused++;
        end
        if (!dut.u_pipe.u_update.u_exec.mac_ok && victim.valid && !victim.filling && (victim.dirty != '0)
            && !dut.u_pipe.u_update.u_exec.mac_held_i[dut.u_pipe.u_update.u_exec.mac_victim_i]
            && !dut.u_pipe.u_update.u_exec.mac_victim_fetch_i) begin
          if (!mac_waiting[allocator]) begin
            mac_waiting[allocator] = 1'b1;
            mac_wait_start[allocator] = cycle;
            mac_frees_seen[allocator] = 0;
          end
        end else begin
          mac_wait_end(allocator);
        end
      end
    end
    wb_active_before = dut.wb_active;
  end

  // A walk's fetch of a cached MAC line keeps that line from being a victim
  // only until memory answers the read. For every fetch beside which a
  // MAC-line allocation of its set failed, the cycles from the answer to the
  // end of the fetch's hold on the line are measured, and more than one fails.
  bit mac_pin_check;
  bit mac_pin_refused[ang_tree_pkg::NumWalkSlots];
  longint mac_pin_answered[ang_tree_pkg::NumWalkSlots];
  longint mac_pin_worst, mac_pin_beside, mac_pin_blocked, mac_stale_fills;

  always @(posedge clk_i) begin
    if (!rst_ni || !mac_pin_check) begin
      foreach (mac_pin_refused[w]) begin
        mac_pin_refused[w] = 1'b0;
        mac_pin_answered[w] = -1;
      end
    end else begin
      ang_tree_pkg::pipe_op_t op;
      op = dut.u_pipe.u_update.u_exec.op_i;
      if (dut.u_pipe.u_update.u_exec.valid_i && dut.u_pipe.u_update.u_exec.mac_fill_stale) begin
        mac_stale_fills++;
      end
      for (int w = 0; w < ang_tree_pkg::NumWalkSlots; w++) begin
        int unsigned mshr;
        mshr = dut.u_walk.slot_mshr[w][ang_tree_pkg::NumLevels];
        if (!dut.walk_mac_fetch[w]) begin
          if (mac_pin_refused[w]) begin
            longint after;
            after = (mac_pin_answered[w] >= 0) ? cycle - mac_pin_answered[w] : 0;
            mac_pin_blocked++;
            if (after > mac_pin_worst) mac_pin_worst = after;
            if (after > 1) begin
              fail($sformatf("cycle %0d: walk %0d kept its MAC line from being a victim %0d cycles after memory answered its read, beside a refused allocation",
                             cycle, w, after));
            end
          end
          mac_pin_refused[w] = 1'b0;
          mac_pin_answered[w] = -1;
        end else begin
          if ((mac_pin_answered[w] < 0) && (dut.mshr_done[mshr] || dut.mshr_failed[mshr])) begin
            mac_pin_answered[w] = cycle;
          end
          if (dut.u_pipe.u_update.u_exec.valid_i && !dut.u_pipe.u_update.u_exec.mac_ok
              && (((op.kind == ang_tree_pkg::PipeMacFill) && !op.reserve) || (op.kind == ang_tree_pkg::PipeMacWrite))) begin
            for (int way = 0; way < ang_tree_pkg::Ways; way++) begin
              if (dut.u_pipe.u_update.u_exec.mac_state_i[dut.u_pipe.u_update.u_exec.mac_set][way].valid
                  && (dut.u_pipe.u_update.u_exec.mac_tags_i[way]
                      == ang_tree_pkg::MetaIdWidth'({dut.walk_pages[w], 3'b000}))) begin
                if (!mac_pin_refused[w]) mac_pin_beside++;
                mac_pin_refused[w] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // An install of the token holder that finds no way waits for the holds on
  // ways of its set, and on blocks that keep its nodes pinned, to end. From
  // the cycle after its first refusal until it is taken, no hold may start,
  // except a walk's hold that a read keeps and hands to its fill, and each
  // new hold fails.
  bit install_check;
  bit install_waiting;
  int install_owner;
  int unsigned install_set;
  longint install_start, install_worst, install_waits, install_new_holds;
  logic [ang_tree_pkg::NumWalkSlots-1:0] walk_installing, walk_hold_before;

  for (genvar w = 0; w < ang_tree_pkg::NumWalkSlots; w++) begin : gen_installing
    assign walk_installing[w] = (dut.u_walk.gen_slot[w].u_slot.slot_q.phase == 4'd7);
  end

  always @(posedge clk_i) begin
    if (!rst_ni || !install_check) begin
      install_waiting = 1'b0;
    end else begin
      ang_tree_pkg::pipe_op_t op;
      op = dut.u_pipe.u_update.u_exec.op_i;
      if (install_waiting && (cycle > install_start + 1)) begin
        int starts;
        starts = 0;
        if (dut.fill_block && !(dut.u_pipe.u_update.u_exec.fill_alloc_o && op.hold_tree)) starts++;
        for (int w = 0; w < ang_tree_pkg::NumWalkSlots; w++) begin
          if (dut.walk_hold_active[w] && !walk_hold_before[w]) starts++;
        end
        if (starts != 0) begin
          install_new_holds += starts;
          fail($sformatf("cycle %0d: a hold started while walk %0d waited %0d cycles to install into set %0d",
                         cycle, install_owner, cycle - install_start, install_set));
        end
      end
      if (install_waiting && (!dut.walk_active[install_owner] || !walk_installing[install_owner])) begin
        install_waiting = 1'b0;
      end
      if (dut.u_pipe.u_update.u_exec.valid_i && (op.kind == ang_tree_pkg::PipeInstall)
          && (op.owner < ang_tree_pkg::NumWalkSlots)) begin
        if (dut.u_pipe.u_update.u_exec.result_o.ok) begin
          if (install_waiting && (cycle - install_start > install_worst)) install_worst = cycle - install_start;
          install_waiting = 1'b0;
        end else if (!install_waiting) begin
          install_waiting = 1'b1;
          install_waits++;
          install_owner = int'(op.owner);
          install_set = dut.u_pipe.u_update.u_exec.tree_set;
          install_start = cycle;
        end
      end
    end
    walk_hold_before = dut.walk_hold_active;
  end

  // Two first initializations of different groups, the second sent a few
  // cycles after the first. The first takes the install token before its
  // drops and is admitted after them, and the second starts its drops in
  // between, which must not keep the token holder from its admission.
  task automatic test_init_pair();
    longint waited_worst;
    waited_worst = 0;
    for (int round = 0; round < 12; round++) begin
      longint first_page, second_page, started;
      first_page = longint'(round) * 48 + 200 * 8;
      second_page = first_page + 17;
      started = cycle;
      fork
        begin
          ctr_rsp_t rsp;
          init_page(first_page, 1'b1, rsp, 1'b0);
          if (rsp.fault != ErrNone) fail($sformatf("first tree of page %0d failed with fault %0d", first_page, rsp.fault));
        end
        begin
          ctr_rsp_t rsp;
          tick(round * 3);
          init_page(second_page, 1'b1, rsp, 1'b0);
          if (rsp.fault != ErrNone) fail($sformatf("first tree of page %0d failed with fault %0d", second_page, rsp.fault));
        end
      join
      if (cycle - started > waited_worst) waited_worst = cycle - started;
    end
    $display("pairs of first initializations took at most %0d cycles", waited_worst);
  endtask

  // A walk that starts over after one of its installs gives back the count
  // that its last installed line holds for the next level.
  longint restarts_in_install, restarts_after_install;
  logic [ang_tree_pkg::NumWalkSlots-1:0] walk_install_restart, walk_install_giveback;

  for (genvar w = 0; w < ang_tree_pkg::NumWalkSlots; w++) begin : gen_install_restart
    assign walk_install_restart[w] = (dut.u_walk.gen_slot[w].u_slot.slot_q.phase == 4'd7)
        && (dut.u_walk.gen_slot[w].u_slot.slot_d.phase inside {4'd11, 4'd12});
    assign walk_install_giveback[w] = walk_install_restart[w]
        && (3'(dut.u_walk.gen_slot[w].u_slot.slot_q.level) != dut.u_walk.gen_slot[w].u_slot.slot_q.top);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int w = 0; w < ang_tree_pkg::NumWalkSlots; w++) begin
        if (walk_install_restart[w]) restarts_in_install++;
        if (walk_install_giveback[w]) restarts_after_install++;
      end
    end
  end

  // Sixteen pages in two neighbouring groups of a 64 GiB range, read and
  // written in a one-set cache, so that walks of sibling pages wait in
  // admission for each other's lines and are admitted over lines that the
  // other walk has just installed. Evictions of those lines while the later
  // walk installs make it start over.
  task automatic test_restart_install(input int rounds = 6);
    longint base;
    base = (longint'(3) << 21) | (longint'(2) << 18) | (longint'(1) << 15) | (longint'(3) << 9)
        | (longint'(2) << 6);
    pages_list.delete();
    for (int k = 0; k < 16; k++) pages_list.push_back(base + k);
    setup_pages(pages_list);
    wait_quiet("restart setup");
    restarts_in_install = 0;
    restarts_after_install = 0;
    for (int round = 0; round < rounds; round++) begin
      for (int client = 0; client < 24; client++) begin
        fork
          automatic int first = client;
          for (int n = 0; n < 12; n++) begin
            automatic longint page = pages_list[(first * 7 + n * 5 + round * 3) % 16];
            if ((first + n) % 3 == 0) write_line(layout.data_line(page, (first + n * 9) % 64));
            else read_line(layout.data_line(page, (first * 3 + n) % 64));
          end
        join_none
      end
      wait fork;
    end
    wait_quiet("restart traffic");
    $display("walks that started over during their installs %0d, after an install %0d",
             restarts_in_install, restarts_after_install);
    if (restarts_after_install == 0) fail("cover: no walk started over after one of its installs");
    // with nothing in flight, every node counts exactly its cached children
    begin
      logic [ang_tree_pkg::Ways-1:0][ang_tree_pkg::MetaIdWidth-1:0] tags;
      int cached[ang_tree_pkg::Ways];
      tags = dut.u_mcache.u_tree_bank.u_tags.gen_flops.storage_q[0];
      foreach (cached[way]) cached[way] = 0;
      for (int way = 0; way < ang_tree_pkg::Ways; way++) begin
        ang_tree_pkg::tree_id_t id;
        id = ang_tree_pkg::tree_id_t'(tags[way]);
        if (dut.tree_state[0][way].valid && (id.level != dut.top_level)) begin
          cached[dut.tree_state[0][way].parent_way]++;
        end
      end
      for (int way = 0; way < ang_tree_pkg::Ways; way++) begin
        if (dut.tree_state[0][way].valid && (int'(dut.tree_state[0][way].children) != cached[way])) begin
          fail($sformatf("way %0d counts %0d children with %0d cached", way, dut.tree_state[0][way].children,
                         cached[way]));
        end
      end
    end
  endtask

  // a read of page B's first line, 300 cycles into reads of page A's lines
  // with retry by the given number of clients, which stop once it returns
  task automatic read_beside_reads(input longint page_a, input longint page_b, input int clients,
                                   output longint waited);
    longint started, begun, took;
    bit done;
    done = 1'b0;
    started = cycle;
    took = 0;
    fork
      for (int client = 0; client < clients; client++) begin
        fork
          automatic int first = client;
          begin
            for (int n = 0; !done && cycle < started + 8000; n++) begin
              read_line(layout.data_line(page_a, ((first + n) % 8) * 8 + n % 8), 1'b1);
            end
          end
        join_none
      end
      begin
        tick(300);
        begun = cycle;
        read_line(layout.data_line(page_b, 0));
        took = cycle - begun;
        done = 1'b1;
      end
    join
    wait fork;
    waited = took;
  endtask

  // A one-set cache with a 64 GiB range, where the path of one page takes
  // every way. Eight clients read page A with retry, so each read starts a
  // fill that holds A's counter block, while a read of its sibling B walks
  // B's block into the set. The only way B can take is A's block.
  task automatic test_install_hold();
    longint page_a, page_b, waited;
    page_a = (longint'(3) << 21) | (longint'(2) << 18) | (longint'(1) << 15) | (longint'(3) << 9)
        | (longint'(2) << 6) | (longint'(1) << 3);
    page_b = page_a + 1;
    if (layout.node_levels != 7) fail($sformatf("install hold needs a 64 GiB range, got %0d node levels", layout.node_levels));
    pages_list.delete();
    pages_list.push_back(page_b);
    pages_list.push_back(page_a);
    setup_pages(pages_list);
    read_line(layout.data_line(page_a, 0));
    wait_quiet("install hold setup");

    install_check = 1'b1;
    install_worst = 0;
    install_waits = 0;
    install_new_holds = 0;
    read_beside_reads(page_a, page_b, 8, waited);
    install_check = 1'b0;
    $display("read of page %0d took %0d cycles beside reads of page %0d; installs that found no way %0d, longest wait %0d cycles, holds started meanwhile %0d",
             page_b, waited, page_a, install_waits, install_worst, install_new_holds);
    if (install_waits == 0) fail("cover: no install found its set without a way");
    if (waited > 2000) begin
      fail($sformatf("read of page %0d took %0d cycles while reads of page %0d went on", page_b, waited, page_a));
    end
  endtask

  // The traffic of the MAC-line claim test, with the fetch check on. Walks
  // that fetch a dirty MAC line of the one set wait for their installs while
  // fills and block MAC writes look for a victim in that set.
  task automatic test_mac_pin();
    mac_pin_check = 1'b1;
    mac_pin_worst = 0;
    mac_pin_beside = 0;
    mac_pin_blocked = 0;
    mac_stale_fills = 0;
    test_mac_claim(64, 6, 6, 100);
    mac_pin_check = 1'b0;
    $display("fetches with a refused allocation beside them %0d, ended %0d, longest %0d cycles after the answer; walk fills overtaken by a write %0d",
             mac_pin_beside, mac_pin_blocked, mac_pin_worst, mac_stale_fills);
    if (mac_pin_blocked == 0) fail("no walk's MAC-line fetch had a refused allocation beside it");
    if (mac_stale_fills == 0) fail("no walk's MAC-line fill was overtaken by a write of its line");
  endtask

  // A one-set cache, where writes to 48 pages keep most MAC lines dirty and
  // memory answers metadata writes late, so MAC-line write-back slots are
  // scarce. Readers of pages whose counter blocks are evicted
  // need walks, whose MAC-line fills retry 8 cycles after a failed try while
  // the fill unit and the block MAC writes retry at once, so the walks can
  // lose freed slots to them. One operation in write_share is a read.
  task automatic test_mac_claim(input int clients, input int rounds, input int write_share,
                                input int write_delay);
    longint read_sum, read_count, read_worst, write_sum, write_count, write_worst;
    spread_pages(48, 11, 2);
    setup_pages(pages_list);
    wait_quiet("MAC claim setup");
    wr_latency_extra = write_delay;
    wr_rsp_rate = 40;
    mac_wait_check = 1'b1;
    read_sum = 0;
    read_count = 0;
    read_worst = 0;
    write_sum = 0;
    write_count = 0;
    write_worst = 0;
    for (int round = 0; round < rounds; round++) begin
      for (int client = 0; client < clients; client++) begin
        fork
          automatic int first = client;
          for (int n = 0; n < 16; n++) begin
            automatic longint page = pages_list[(first * 5 + n * 7 + round) % 48];
            longint begun, took;
            begun = cycle;
            if ((first + n) % write_share != 0) begin
              write_line(layout.data_line(page, (first * 9 + n * 8) % 64));
              took = cycle - begun;
              write_sum += took;
              write_count++;
              if (took > write_worst) write_worst = took;
            end else begin
              read_line(layout.data_line(page, (first + n * 8) % 64));
              took = cycle - begun;
              read_sum += took;
              read_count++;
              if (took > read_worst) read_worst = took;
            end
          end
        join_none
      end
      wait fork;
    end
    foreach (mac_waiting[c]) mac_wait_end(c);
    mac_wait_check = 1'b0;
    $display("reads: mean %0d, longest %0d cycles; writes: mean %0d, longest %0d cycles",
             read_sum / read_count, read_worst, write_sum / write_count, write_worst);
    $display("longest wait of a MAC-line allocation for a write-back slot %0d cycles, with at most %0d slots freed after its first %0d",
             mac_wait_worst, mac_frees_worst, MacSlotAsk);
    $display("MAC-line allocations beside a dirty line that a walk fetches %0d, refused their fetched victim %0d",
             mac_fetched_dirty, mac_fetched_refused);
  endtask

  // Install token grants. A walk that waits for the token in its pin phase
  // sees at most NumWalkSlots - 1 other walks take it before it does.
  longint token_passed[ang_tree_pkg::NumWalkSlots];
  longint token_passed_worst, token_grants, token_pin_waits;
  logic [ang_tree_pkg::NumWalkSlots-1:0] walk_pinned;

  for (genvar w = 0; w < ang_tree_pkg::NumWalkSlots; w++) begin : gen_pinned
    assign walk_pinned[w] = (dut.u_walk.gen_slot[w].u_slot.slot_q.phase == 4'd9);
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (token_passed[w]) token_passed[w] = 0;
    end else begin
      for (int w = 0; w < ang_tree_pkg::NumWalkSlots; w++) begin
        logic pinned, holder;
        pinned = walk_pinned[w];
        holder = dut.u_walk.token_valid_q && (int'(dut.u_walk.token_slot_q) == w);
        if (!pinned || holder) begin
          token_passed[w] = 0;
        end else if (dut.u_walk.token_take && (int'(dut.u_walk.token_take_slot) != w)
                     && (!dut.u_walk.token_valid_q || (dut.u_walk.token_take_slot != dut.u_walk.token_slot_q))) begin
          token_passed[w]++;
          if (token_passed[w] == 1) token_pin_waits++;
          if (token_passed[w] > token_passed_worst) token_passed_worst = token_passed[w];
        end
      end
      if (dut.u_walk.token_take && (!dut.u_walk.token_valid_q
          || (dut.u_walk.token_take_slot != dut.u_walk.token_slot_q))) begin
        token_grants++;
      end
    end
  end

  // Twelve pages of one level-3 node in a one-set cache with a 64 GiB range,
  // read and written by many clients, so that every walk slot has a walk
  // waiting for the install token most of the time.
  task automatic test_token_turn();
    longint base;
    base = (longint'(3) << 21) | (longint'(2) << 18) | (longint'(1) << 15) | (longint'(3) << 9);
    pages_list.delete();
    for (int k = 0; k < 12; k++) pages_list.push_back(base + longint'(k) * 9);
    setup_pages(pages_list);
    wait_quiet("token turn setup");
    token_passed_worst = 0;
    token_grants = 0;
    token_pin_waits = 0;
    for (int round = 0; round < 6; round++) begin
      for (int client = 0; client < 32; client++) begin
        fork
          automatic int first = client;
          for (int n = 0; n < 10; n++) begin
            automatic longint page = pages_list[(first * 5 + n * 7 + round) % 12];
            if ((first + n) % 4 == 0) write_line(layout.data_line(page, (first + n * 9) % 64));
            else read_line(layout.data_line(page, (first * 3 + n) % 64));
          end
        join_none
      end
      wait fork;
    end
    wait_quiet("token turn traffic");
    $display("install token grants %0d, waits in the pin phase passed over %0d, most grants to others in one wait %0d",
             token_grants, token_pin_waits, token_passed_worst);
    if (token_pin_waits == 0) fail("cover: no walk saw the token go to another walk while it waited");
    if (token_passed_worst > ang_tree_pkg::NumWalkSlots - 1) begin
      fail($sformatf("a walk waiting for the install token saw %0d grants to others", token_passed_worst));
    end
  endtask

  // The token holder's MAC-line fill in a one-set cache. Eight clients read
  // the eight MAC lines of page A with retry, so each read refetches its MAC
  // line and holds it from the fill's install to its replay, while a read of
  // page B walks B's block and then fills B's first MAC line into the set.
  longint mac_fill_refused, mac_fill_worst, mac_fill_walks;
  bit mac_fill_check;
  bit mac_fill_waiting;
  longint mac_fill_start;

  always @(posedge clk_i) begin
    if (!rst_ni || !mac_fill_check) begin
      mac_fill_waiting = 1'b0;
    end else begin
      ang_tree_pkg::pipe_op_t op;
      op = dut.u_pipe.u_update.u_exec.op_i;
      if (dut.u_pipe.u_update.u_exec.valid_i && (op.kind == ang_tree_pkg::PipeMacFill)
          && (op.owner < ang_tree_pkg::NumWalkSlots)) begin
        if (dut.u_pipe.u_update.u_exec.result_o.ok) begin
          mac_fill_walks++;
          if (mac_fill_waiting && (cycle - mac_fill_start > mac_fill_worst)) begin
            mac_fill_worst = cycle - mac_fill_start;
          end
          mac_fill_waiting = 1'b0;
        end else if (!mac_fill_waiting) begin
          mac_fill_waiting = 1'b1;
          mac_fill_refused++;
          mac_fill_start = cycle;
        end
      end
    end
  end

  task automatic test_mac_fill_hold();
    longint page_a, page_b, waited;
    page_a = 40;
    page_b = 41;
    pages_list.delete();
    pages_list.push_back(page_b);
    for (int k = 0; k < 12; k++) pages_list.push_back(page_a + 64 + longint'(k) * 8);
    pages_list.push_back(page_a);
    setup_pages(pages_list);
    for (int m = 0; m < 8; m++) read_line(layout.data_line(page_a, m * 8));
    wait_quiet("MAC fill hold setup");

    rd_rsp_rate = 20;
    mac_fill_check = 1'b1;
    mac_fill_refused = 0;
    mac_fill_worst = 0;
    mac_fill_walks = 0;
    read_beside_reads(page_a, page_b, 48, waited);
    mac_fill_check = 1'b0;
    $display("read of page %0d took %0d cycles beside reads of page %0d; walk MAC-line fills %0d, refused %0d, longest wait %0d cycles",
             page_b, waited, page_a, mac_fill_walks, mac_fill_refused, mac_fill_worst);
    if (mac_fill_refused == 0) fail("cover: no walk's MAC-line fill found its set without a way");
    if (waited > 2000) begin
      fail($sformatf("read of page %0d took %0d cycles while reads of page %0d went on", page_b, waited, page_a));
    end
  endtask

  initial begin
    string scenario;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tree-smoke";
    verbose = $test$plusargs("verbose");
    scenario = test_name.substr(5, test_name.len() - 1);
    reference_check();
    thrash_base = layout.pages() / 2 + 1;
    ctr_req_valid = 1'b0;
    mac_store_valid = 1'b0;
    ctr_req = '0;
    mac_store = '0;
    fork
      begin
        tick(2);
        checks_armed = 1'b1;
      end
    join_none
    apply_reset(5, 1'b0);
    tick(3);

    case (scenario)
      "smoke": test_smoke();
      "random", "random-small": test_random(400);
      "random-verilator": test_random(400, 1'b1);
      "random-state": test_random(150);
      "mshr-full": test_mshr_full();
      "dirty-set": test_dirty_set();
      "sibling-miss": test_sibling_miss();
      "evict-parent", "evict-parent-seed6": test_evict_parent();
      "write-errors": test_write_errors();
      "read-errors": test_read_errors();
      "write-errors-full": test_write_errors_full();
      "replay-block": test_replay_block();
      "replay-node": test_replay_node();
      "replay-subtree": test_replay_subtree();
      "tamper": test_tamper();
      "mac-replay": test_mac_replay();
      "overflow": test_overflow();
      "range36", "range36-seed5", "range25": test_range();
      "attack-random": test_attack_random();
      "init-first": test_init_first();
      "random-evict": test_random_evict();
      "livelock": test_livelock();
      "mac-write-fail": test_mac_write_fail();
      "init-held": test_init_held();
      "fwb-store": test_fwb_store();
      "fwb-tree-room": test_fwb_tree_room();
      "hold-mshr-wait": test_hold_mshr_wait();
      "mshr-turn": test_mshr_turn();
      "replay-turn": test_replay_turn();
      "fwb-retry": test_fwb_retry();
      "fwb-retry-busy": test_fwb_retry_busy();
      "walk-turn": test_walk_turn();
      "context-turn": test_context_turn();
      "owner-evict-mshr": test_owner_evict_mshr();
      "owner-evict-context": test_owner_evict_context();
      "turn-order": test_turn_order();
      "deep-set", "deep-set-small": test_deep_set();
      "mac-claim": test_mac_claim(32, 3, 3, 200);
      "mac-claim-heavy", "mac-claim-heavy-seed7": test_mac_claim(64, 12, 6, 100);
      "mac-pin": test_mac_pin();
      "install-hold": test_install_hold();
      "restart-install": test_restart_install();
      "restart-install-long": test_restart_install(16);
      "init-pair": test_init_pair();
      "token-turn": test_token_turn();
      "mac-fill-hold": test_mac_fill_hold();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();
    finish_test("");
  end

endmodule
