`timescale 1ns / 1ps

module tb_tree_smoke;
  import ang_pkg::*;

`ifndef SMOKE_KIB
  localparam int unsigned Kib = 1;
`else
  localparam int unsigned Kib = `SMOKE_KIB;
`endif
  localparam int unsigned NumPages = 48;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  cfg_t cfg;
  logic ctr_req_valid, ctr_req_ready, ctr_rsp_valid;
  ctr_req_t ctr_req;
  ctr_rsp_t ctr_rsp;
  logic mac_store_valid, mac_store_ready;
  mac_store_t mac_store;
  logic sweep_start_valid, sweep_start_ready, sweep_done_valid;
  sweep_start_t sweep_start;
  logic [SweepCtxWidth-1:0] sweep_done_ctx;
  logic pad_req_valid, pad_req_ready, pad_rsp_valid;
  pad_req_t pad_req;
  pad_rsp_t pad_rsp;
  logic mac_req_valid, mac_req_ready, mac_rsp_valid;
  mac_req_t mac_req;
  mac_rsp_t mac_rsp;
  logic rd_req_valid, rd_req_ready, rd_rsp_valid, rd_rsp_ready;
  mem_rd_req_t rd_req;
  mem_rd_rsp_t rd_rsp;
  logic wr_req_valid, wr_req_ready, wr_rsp_valid, wr_rsp_ready;
  mem_wr_req_t wr_req;
  mem_wr_rsp_t wr_rsp;
  logic err_valid, err_ready, idle;
  err_event_t err_event;

  ang_tree #(
    .McacheKiB(Kib)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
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
    .meta_rd_req_valid_o(rd_req_valid),
    .meta_rd_req_ready_i(rd_req_ready),
    .meta_rd_req_o(rd_req),
    .meta_rd_rsp_valid_i(rd_rsp_valid),
    .meta_rd_rsp_ready_o(rd_rsp_ready),
    .meta_rd_rsp_i(rd_rsp),
    .meta_wr_req_valid_o(wr_req_valid),
    .meta_wr_req_ready_i(wr_req_ready),
    .meta_wr_req_o(wr_req),
    .meta_wr_rsp_valid_i(wr_rsp_valid),
    .meta_wr_rsp_ready_o(wr_rsp_ready),
    .meta_wr_rsp_i(wr_rsp),
    .err_event_valid_o(err_valid),
    .err_event_ready_i(err_ready),
    .err_event_o(err_event),
    .idle_o(idle)
  );

  // stand-in crypto with the fixed latencies: pad = block rotated and inverted,
  // hash = xor of the four blocks with a rotation each
  logic [BlockWidth-1:0] pad_pipe[12];
  logic [PadTagWidth-1:0] pad_tag_pipe[12];
  logic [11:0] pad_valid_pipe;
  logic [BlockWidth-1:0] mac_pipe[2];
  logic [MacTagWidth-1:0] mac_tag_pipe[2];
  logic [1:0] mac_valid_pipe;

  function automatic logic [BlockWidth-1:0] fake_pad(input logic [BlockWidth-1:0] block);
    return ~{block[BlockWidth-8:0], block[BlockWidth-1-:7]};
  endfunction

  function automatic logic [BlockWidth-1:0] fake_hash(input logic [DataWidth-1:0] line);
    logic [BlockWidth-1:0] value;
    value = '0;
    for (int j = 0; j < 4; j++)
    value = {value[BlockWidth-2:0], value[BlockWidth-1]} ^ line[128*j+:128];
    return value;
  endfunction

  always_ff @(posedge clk) begin
    pad_valid_pipe <= {pad_valid_pipe[10:0], pad_req_valid && pad_req_ready};
    pad_pipe[0] <= fake_pad(pad_req.block);
    pad_tag_pipe[0] <= pad_req.tag;
    for (int i = 1; i < 12; i++) begin
      pad_pipe[i] <= pad_pipe[i-1];
      pad_tag_pipe[i] <= pad_tag_pipe[i-1];
    end
    mac_valid_pipe <= {mac_valid_pipe[0], mac_req_valid && mac_req_ready};
    mac_pipe[0] <= fake_hash(mac_req.line) ^ mac_req.mask;
    mac_tag_pipe[0] <= mac_req.tag;
    mac_pipe[1] <= mac_pipe[0];
    mac_tag_pipe[1] <= mac_tag_pipe[0];
  end
  assign pad_rsp_valid = pad_valid_pipe[11];
  assign pad_rsp.block = pad_pipe[11];
  assign pad_rsp.tag   = pad_tag_pipe[11];
  assign mac_rsp_valid = mac_valid_pipe[1];
  assign mac_rsp.value = mac_pipe[1];
  assign mac_rsp.tag56 = mac_pipe[1][MacWidth-1:0];
  assign mac_rsp.match = 1'b0;
  assign mac_rsp.tag   = mac_tag_pipe[1];
  always_ff @(posedge clk) begin
    pad_req_ready <= ($urandom_range(0, 3) != 0);
    mac_req_ready <= ($urandom_range(0, 3) != 0);
    rd_req_ready  <= ($urandom_range(0, 4) != 0);
    wr_req_ready  <= ($urandom_range(0, 4) != 0);
  end

  // memory: reads and writes complete after a random delay, in any order
  logic [DataWidth-1:0] memory[logic [LineIdxWidth-1:0]];
  typedef struct {
    int due;
    logic write;
    logic [EngineTagWidth-1:0] tag;
    logic [LineIdxWidth-1:0] line;
  } pending_t;
  pending_t pending[$];
  int cycle = 0;
  int reads = 0;
  int writes = 0;


  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    rd_rsp_valid <= 1'b0;
    wr_rsp_valid <= 1'b0;
    if (rst_n && rd_req_valid && rd_req_ready) begin
      pending.push_back('{cycle + $urandom_range(8, 60), 1'b0, rd_req.tag, rd_req.line});
      reads <= reads + 1;
    end
    if (rst_n && wr_req_valid && wr_req_ready) begin
      logic [DataWidth-1:0] old;
      old = memory.exists(wr_req.line) ? memory[wr_req.line] : '0;
      for (int b = 0; b < StrbWidth; b++) begin
        if (wr_req.strb[b]) old[8*b+:8] = wr_req.data[8*b+:8];
      end
      memory[wr_req.line] = old;
      pending.push_back('{cycle + $urandom_range(8, 60), 1'b1, wr_req.tag, wr_req.line});
      writes <= writes + 1;
    end
    begin
      logic sent_read, sent_write;
      sent_read  = 1'b0;
      sent_write = 1'b0;
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].due <= cycle) begin
          if (!pending[i].write && !sent_read) begin
            sent_read = 1'b1;
            rd_rsp_valid <= 1'b1;
            rd_rsp.tag   <= pending[i].tag;
            rd_rsp.data  <= memory.exists(pending[i].line) ? memory[pending[i].line] : '0;
            rd_rsp.err   <= 1'b0;
            pending.delete(i);
            i--;
          end else if (pending[i].write && !sent_write) begin
            sent_write = 1'b1;
            wr_rsp_valid <= 1'b1;
            wr_rsp.tag   <= pending[i].tag;
            wr_rsp.err   <= 1'b0;
            pending.delete(i);
            i--;
          end
        end
      end
    end
  end

  // model of majors and minors
  logic [MajorWidth-1:0] model_major[NumPages];
  logic [MinorWidth-1:0] model_minor[NumPages][64];
  logic [MacWidth-1:0] model_mac[NumPages][64];
  logic [MajorWidth-1:0] seen_majors[$];
  int errors = 0;
  int answered = 0;
  int stores_due = 0;
  int stores_done = 0;
  always @(posedge clk) if (ctr_rsp_valid) answered++;
  int checked = 0;

  function automatic logic [LineIdxWidth-1:0] line_of(input int page, input int line);
    return LineIdxWidth'((64'h1_0000_0000 >> 6) + page * 64 + line);
  endfunction

  task automatic send(input ctr_op_e op, input int page, input int line, input logic retry,
                      output ctr_rsp_t rsp);
    ctr_req_valid <= 1'b1;
    ctr_req.op <= op;
    ctr_req.line <= line_of(page, line);
    ctr_req.retry <= retry;
    ctr_req.tag <= 8'(line);
    do @(posedge clk); while (!ctr_req_ready);
    ctr_req_valid <= 1'b0;
    do @(posedge clk); while (!ctr_rsp_valid);
    rsp = ctr_rsp;
  endtask

  task automatic store(input int page, input int line, input logic [MacWidth-1:0] mac);
    mac_store_valid <= 1'b1;
    mac_store.line  <= line_of(page, line);
    mac_store.mac   <= mac;
    do @(posedge clk); while (!mac_store_ready);
    mac_store_valid <= 1'b0;
    model_mac[page][line] = mac;
    stores_done++;
  endtask

  task automatic expect_counter(input ctr_rsp_t rsp, input int page, input int line,
                                input string what);
    checked++;
    if (rsp.fault != ErrNone || rsp.major != model_major[page] || rsp.minor != model_minor[page][line]) begin
      $error(
          "%s page %0d line %0d: got fault %0d major %0d minor %0d, expected major %0d minor %0d",
          what, page, line, rsp.fault, rsp.major, rsp.minor, model_major[page],
          model_minor[page][line]);
      errors++;
    end
  endtask

  task automatic read_check(input int page, input int line);
    ctr_rsp_t rsp;
    send(CtrRead, page, line, 1'b0, rsp);
    expect_counter(rsp, page, line, "read");
    if (rsp.mac != model_mac[page][line]) begin
      $error("read page %0d line %0d: mac %h, expected %h", page, line, rsp.mac,
             model_mac[page][line]);
      errors++;
    end
  endtask

  task automatic increment(input int page, input int line);
    ctr_rsp_t rsp;
    send(CtrIncrement, page, line, 1'b0, rsp);
    model_minor[page][line] = model_minor[page][line] + 1'b1;
    expect_counter(rsp, page, line, "increment");
  endtask

  task automatic init_first(input int page);
    ctr_rsp_t rsp;
    send(CtrInitFirst, page, 0, 1'b0, rsp);
    if (rsp.fault != ErrNone || rsp.major == '0 || rsp.minor != '0) begin
      $error("init page %0d: fault %0d major %0d minor %0d", page, rsp.fault, rsp.major, rsp.minor);
      errors++;
    end
    foreach (seen_majors[i]) begin
      if (seen_majors[i] == rsp.major) begin
        $error("init page %0d: major %0d repeated", page, rsp.major);
        errors++;
      end
    end
    seen_majors.push_back(rsp.major);
    // the siblings under the same level-1 node lose their counters
    for (int p = (page & ~7); p < (page & ~7) + 8; p++) begin
      if (p < NumPages) begin
        model_major[p] = '0;
        for (int l = 0; l < 64; l++) model_minor[p][l] = '0;
      end
    end
    model_major[page] = rsp.major;
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.range_base = 48'h0;
    cfg.range_log2 = 6'd24;
    cfg.range_mask = 48'hff_ffff;
    cfg.meta_base = 48'h1_0000_0000;
    cfg.meta_limit = 48'h1_0400_0000;
    ctr_req_valid = 1'b0;
    ctr_req = '0;
    mac_store_valid = 1'b0;
    mac_store = '0;
    sweep_start_ready = 1'b1;
    sweep_done_valid = 1'b0;
    sweep_done_ctx = '0;
    err_ready = 1'b1;
    for (int p = 0; p < NumPages; p++) begin
      model_major[p] = '0;
      for (int l = 0; l < 64; l++) begin
        model_minor[p][l] = '0;
        model_mac[p][l]   = '0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // cold reads of an empty tree
    read_check(0, 0);
    read_check(9, 5);

    // initialize pages in different level-1 nodes, then write and read
    for (int p = 0; p < NumPages; p += 8) init_first(p);
    for (int p = 0; p < NumPages; p += 8) begin
      increment(p, 1);
      increment(p, 1);
      store(p, 1, MacWidth'(56'h1234_5600 + p));
      read_check(p, 1);
      read_check(p, 2);
    end

    // thrash: revisit every page so that blocks and nodes are written back
    // and fetched again through verify walks
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NumPages; p += 8) begin
        increment(p, round + 3);
        store(p, round + 3, MacWidth'({round[7:0], p[15:0]}));
        read_check(p, round + 3);
        read_check(p, 1);
      end
    end

    // warm a page, then stream two reads per increment on its lines and count
    // the operations taken per cycle
    for (int l = 0; l < 64; l++) read_check(8, l);
    begin
      int taken, first, last, answered_before, stores_before;
      taken = 0;
      answered_before = answered;
      stores_before = stores_done;
      // each increment is followed by its line's mac_store, as the tracker sends it
      fork
        begin
          for (int k = 0; k < 96; k++) begin
            wait (stores_due > k);
            store(8, 32 + (k % 32), MacWidth'(k));
          end
        end
      join_none
      ctr_req_valid <= 1'b1;
      for (int k = 0; k < 96; k++) begin
        for (int slot = 0; slot < 3; slot++) begin
          ctr_req.op <= (slot == 2) ? CtrIncrement : CtrRead;
          ctr_req.line <= line_of(8, (slot == 2) ? 32 + (k % 32) : (2 * k + slot) % 32);
          ctr_req.retry <= 1'b0;
          ctr_req.tag <= 8'(slot);
          do @(posedge clk); while (!ctr_req_ready);
          if (taken == 0) first = cycle;
          last = cycle;
          taken++;
          if (slot == 2) stores_due++;
        end
      end
      ctr_req_valid <= 1'b0;
      wait (answered == answered_before + taken);
      wait (stores_done == stores_before + 96);
      last = cycle;
      $display("smoke: %0d operations and 96 stores (%0d lines) in %0d cycles, %0.2f lines a cycle",
               taken, taken, last - first + 1, real'(taken) / real'(last - first + 1));
      // a 1 or 2 KiB cache cannot keep the page's path, blocks and mac lines warm
      if ((Kib >= 4) && (real'(taken) / real'(last - first + 1) < 0.6)) begin
        $error("stream rate below 0.6 lines a cycle");
        errors++;
      end
    end

    repeat (200) @(posedge clk);
    $display("smoke: %0d checks, %0d errors, %0d metadata reads, %0d writes", checked, errors,
             reads, writes);
    if (errors == 0) $display("TEST PASSED tree-smoke");
    else $error("TEST FAILED tree-smoke");
    $finish;
  end

`ifdef SMOKE_TRACE
  always @(posedge clk) begin
    if (dut.u_pipe.valid_q[3]) begin
      $display("%0d s3 %s op %0d page %0d lvl %0d thit %0d mhit %0d park %0d", cycle,
               dut.u_pipe.op_q[3].kind.name(), dut.u_pipe.op_q[3].ctr_op, dut.u_pipe.op_q[3].page,
               dut.u_pipe.op_q[3].tree_id.level, dut.u_pipe.tree_hit_q[3], dut.u_pipe.mac_hit_q[3],
               dut.u_pipe.park_o.wait_kind);
    end
    for (int w = 0; w < 4; w++) begin
      if (dut.u_walk.slot_q[w].phase != dut.u_walk.slot_d[w].phase) begin
        $display("%0d walk %0d %s -> %s level %0d top %0d", cycle, w,
                 dut.u_walk.slot_q[w].phase.name(), dut.u_walk.slot_d[w].phase.name(),
                 dut.u_walk.slot_q[w].level, dut.u_walk.slot_q[w].top);
      end
    end
    if (dut.u_pipe.valid_q[3] && dut.u_pipe.op_q[3].kind == ang_tree_pkg::PipeEvict)
      $display(
          "   evict way %0d state %b wbfree %0d adv %0d wb %0d %0d %0d %0d",
          dut.u_pipe.u_exec.tree_victim_i,
          dut.u_pipe.u_exec.victim_state,
          dut.u_pipe.u_exec.tree_wb_free_i,
          dut.u_pipe.u_exec.advance_pending_i,
          dut.u_wb.slot_q[0].state,
          dut.u_wb.slot_q[1].state,
          dut.u_wb.slot_q[2].state,
          dut.u_wb.slot_q[3].state
      );
    if (mac_req_valid && mac_req_ready)
      $display("%0d macreq tag %0d src %0d", cycle, mac_req.tag, dut.u_crypto.src);
    if (pad_req_valid && pad_req_ready) $display("%0d padreq tag %0d", cycle, pad_req.tag);
    if (dut.u_crypto.result_valid_o != 0)
      $display(
          "%0d job result %b owner %0d",
          cycle,
          dut.u_crypto.result_valid_o,
          dut.u_crypto.result_owner_o
      );
    if (dut.u_wb.job_valid_o)
      $display(
          "%0d wb job valid slot %0d ready %0d", cycle, dut.u_wb.job_slot_q, dut.u_wb.job_ready_i
      );
    if (dut.u_wb.alloc_i.valid)
      $display("%0d wb alloc mac %0d id %h", cycle, dut.u_wb.alloc_i.is_mac, dut.u_wb.alloc_i.id);
    if (ctr_rsp_valid)
      $display(
          "%0d rsp major %0d minor %0d fault %0d",
          cycle,
          ctr_rsp.major,
          ctr_rsp.minor,
          ctr_rsp.fault
      );
    if (rd_req_valid && rd_req_ready) $display("%0d rd %h tag %0d", cycle, rd_req.line, rd_req.tag);
    if (wr_req_valid && wr_req_ready) $display("%0d wr %h tag %0d", cycle, wr_req.line, wr_req.tag);
  end
`endif

  initial begin
    #400000;
    $error("watchdog: smoke run did not finish");
    $finish;
  end

endmodule
