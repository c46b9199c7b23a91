// failures on a table page under sweep, and the metadata share on AW

// sweep reads of table-page lines at m_axi, by line
longint table_sweep_reads[line_idx_t];
bit table_read_watch_running;

task watch_table_sweep_reads();
  line_idx_t line;
  forever begin
    @(posedge ctl.clk);
    if (!ctl.rst_n || !m_vif.arvalid || !m_vif.arready) continue;
    line = line_idx_t'(m_vif.araddr >> 6);
    if (((m_vif.arid >> sid_width) & 3) == 3 &&
        ((addr_t'(line) << 6) & ~addr_t'(4095)) == table_base) begin
      table_sweep_reads[line] = ctl.cycle;
    end
  end
endtask

// reads of one line held in memory are answered after the usual latency
function void release_line(line_idx_t line);
  ddr.held_lines.delete(line);
  foreach (ddr.arrived_ar[n]) begin
    if (line_idx_t'(ddr.arrived_ar[n].addr >> 6) == line && ddr.arrived_ar[n].ready == Never) begin
      ddr.arrived_ar[n].ready = ctl.cycle + ddr.latency;
    end
  end
  foreach (ddr.reads[n]) begin
    if (line_idx_t'(ddr.reads[n].addr >> 6) == line && ddr.reads[n].ready == Never) begin
      ddr.reads[n].ready = ctl.cycle + ddr.latency;
    end
  end
endfunction

function bit line_rewritten(line_idx_t line, longint since);
  foreach (data_writes[n]) begin
    if (data_writes[n].aw >= since && data_writes[n].line == line) return 1'b1;
  end
  return 1'b0;
endfunction

// random traffic of several initiators, finished without waiting for memory
// to go idle, because the sweep's reads are still held there
task traffic_beside_sweep(addr_t pages[$], int count);
  active_generators = 3;
  fork
    generate_traffic(0, count, pages, 0, 0);
    generate_traffic(1, count, pages, 100, 0);
    generate_traffic(2, count, pages, 50, 0);
  join_none
  while (active_generators > 0 || port.pending() > 0) @(posedge ctl.clk);
endtask

// KEY_RETIRE pushed while the table page's sweep is held in memory
task retire_beside_sweep(int key_id, string what);
  bit [31:0] status;
  int tries;
  bit done;
  apb.write(RegCmdArg, {18'h0, 6'(key_id), 8'h0});
  apb.write(RegCmdPush, 32'(CmdKeyRetire));
  tries = 0;
  do begin
    apb.read(RegCmdStatus, status);
    tries++;
  end while (!status[9] && tries < 1000);
  done = status[9];
  if (!done) begin
    report.fail($sformatf("%s: KEY_RETIRE of key %0d still open after %0d polls while the table page was under sweep",
                          what, key_id, tries));
    ddr.release_held(ctl.cycle);
  end
  collect_result(CmdKeyRetire, $sformatf("%s: KEY_RETIRE of key %0d", what, key_id));
  model.retire_key(key_id_t'(key_id));
endtask

// A table write overflows the page-table page. While its sweep is held in
// memory, the attacker corrupts one line of the page, which the sweep and
// table walks then meet. Table lines hold no key ID, so the failures are
// type 13 without one, nothing is contained, and KEY_RETIRE does not wait
// for the sweep. The overflowing write and the table page's own entry name
// key 42, whose policy contains, so a copied key ID would show.
task test_sweep_table_fail();
  localparam int BadLine = 9;
  addr_t bad_addr;
  line_idx_t bad_line;
  addr_t held[$];
  addr_t pages[$];
  line_t corrupted;
  longint since;
  longint released;
  bit [63:0] rdata;
  bit [31:0] value;
  require_tree();
  bring_up();
  check_log("bring-up");
  start_data_watch();
  fork
    watch_table_sweep_reads();
  join_none
  ddr.set_ideal();
  port.set_ideal();
  apb.write(RegRetryCount, 32'h0);
  apb.write(RegFailfastCount, 32'h0);
  model.retry_count = 0;
  model.failfast_count = 0;
  bad_addr = table_base + addr_t'(BadLine) * 64;
  bad_line = line_idx_t'(bad_addr >> 6);

  // entries of the two table pages name key 42 in counter mode
  table_write(table_base + ((table_base - prot_base) >> 12),
              {48'h0, {2'd2, 6'(KeyCounterContain)}, {2'd2, 6'(KeyCounterContain)}}, 8'h03);

  // bring-up wrote the page-table line five times, and 122 more take it to
  // minor 127 without an overflow
  since = ctl.cycle;
  for (int n = 0; n < 122; n++) table_write(table_entry_63(), 64'h0, 8'h80);
  wait_idle();
  if (table_page_writes(since) != 0) begin
    report.fail($sformatf("table fail: %0d lines of the table page rewritten before its line reached minor 127",
                          table_page_writes(since)));
  end

  // the overflowing write, with key 42 in CMD_ARG
  held.push_back(table_base);
  hold_sweep_reads(held);
  since = ctl.cycle;
  command(CmdTableWrite, table_entry_63(), 64'h0, 8'h80, KeyCounterContain, 1'b0, CodeOk, rdata);
  model.table_write(table_entry_63(), 64'h0, 8'h80);
  while (table_page_writes(since) < 7 && ctl.cycle - since < 20000) @(posedge ctl.clk);
  if (table_page_writes(since) < 7) begin
    report.fail($sformatf("table fail: %0d lines of the table page rewritten after the overflowing write, expected lines 1 to 7",
                          table_page_writes(since)));
  end

  // The attacker corrupts a held line, and memory then answers its reads.
  // The sweep meets the corruption whenever it reads the line.
  attacker.flip_bit(bad_addr, 131);
  corrupted = attacker.snapshot(bad_addr);
  released = ctl.cycle;
  release_line(bad_line);
  model.expect_log(ErrTableWalk, 1'b1, 1'b0, 0, bad_addr);
  if (table_sweep_reads.exists(bad_line)) begin
    while (ctl.cycle < released + ddr.latency + 200) @(posedge ctl.clk);
    $display("table fail: line %0d released at cycle %0d and read by the sweep at %0d", BadLine,
             released, table_sweep_reads[bad_line]);
  end else begin
    $display("table fail: the sweep had not read line %0d when it was released", BadLine);
  end

  // table walks of the corrupted line fail, a read and a write
  access_line(1'b0, prot_base + addr_t'(BadLine * 64) * 4096 + 12'h0c0, 3);
  access_line(1'b1, prot_base + addr_t'(BadLine * 64 + 1) * 4096, 3);

  // traffic of every key ID keeps running while the sweep is held
  pages = '{page_addr(PageXts128), page_addr(PageXts256 + 1), page_addr(PageRetire),
            page_addr(PageCounter + 1), page_addr(PageCounter256), page_addr(PageCounterContain),
            page_addr(PageCounterRetire), BypassBase};
  traffic_beside_sweep(pages, 40);
  expect_contained(64'h0, "table fail: traffic beside the sweep");
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff,
                  "table fail: FAILFAST_COUNT beside the sweep");

  // No key ID waits for the table page's sweep: key 10, which the table
  // write never named, key 0 and key 42. Memory answers the sweep once one
  // of them waits.
  retire_beside_sweep(10, "table fail");
  retire_beside_sweep(0, "table fail");
  retire_beside_sweep(KeyCounterContain, "table fail");
  $display("table fail: %0d sweep reads held and %0d lines of the table page rewritten after the KEY_RETIRE commands",
           held_reads(), table_page_writes(since));
  if (ddr.held_lines.size() > 0) begin
    if (held_reads() == 0 || table_page_writes(since) >= 62) begin
      report.fail("table fail: the sweep ended while its reads were held");
    end
    apb.expect_read(RegStatus, 32'h0, 32'h4, "table fail: STATUS.IDLE while the sweep is held");
  end
  apb.expect_read(RegRetiredLo, 32'h401, 32'h401, "table fail: RETIRED bits 0 and 10");
  apb.expect_read(RegRetiredLo + 4, 32'h1 << (KeyCounterContain - 32),
                  32'h1 << (KeyCounterContain - 32), "table fail: RETIRED bit 42");

  // the sweep ends, with the corrupted line left as it was
  ddr.release_held(ctl.cycle);
  while (table_page_writes(since) < 62 && ctl.cycle - since < 100000) @(posedge ctl.clk);
  poll(RegStatus, 32'h4, 32'h4, 2000, "table fail: STATUS.IDLE after the sweep");
  wait_idle();
  $display("table fail: %0d lines of the table page rewritten by the sweep", table_page_writes(since));
  if (table_page_writes(since) != 62 || line_rewritten(bad_line, since)) begin
    report.fail($sformatf("table fail: %0d lines of the table page rewritten and the corrupted line %s, expected 62 and not",
                          table_page_writes(since), line_rewritten(bad_line, since) ? "was" : "was not"));
  end
  if (attacker.snapshot(bad_addr) != corrupted) begin
    report.fail("table fail: the corrupted table line changed in memory");
  end
  if (!table_sweep_reads.exists(bad_line)) begin
    report.fail("table fail: the sweep never read the corrupted line");
  end

  // the line fails its next walk and TABLE_READ
  access_line(1'b0, prot_base + addr_t'(BadLine * 64 + 2) * 4096 + 12'h040, 1);
  command(CmdTableRead, bad_addr + 8, '0, '0, 0, 1'b0, CodeIntegrity, rdata);
  model.expect_log(ErrTableWalk, 1'b0, 1'b0, 0, bad_addr);

  // other keys run on, key 42 fails fast until its slot is loaded again
  pages = '{page_addr(PageXts128 + 1), page_addr(PageXts256), page_addr(PageCounter + 2), page_addr(PageCounter256 + 1),
            page_addr(PageCounterRetire + 1), BypassBase + 48'h1000};
  run_traffic(3, 30, pages, 50, 0);
  access_line(1'b0, page_addr(PageCounterContain) + 12'h100);
  load_key(KeyCounterContain, 1'b0);
  page_init(page_addr(PageCounterContain), 1'b0);
  access_line(1'b1, page_addr(PageCounterContain) + 12'h100, 2);
  access_line(1'b0, page_addr(PageCounterContain) + 12'h100);

  check_log_any("table fail");
  apb.read(RegErrStatus, value);
  if (value[4:0] != 0) report.fail("table fail: log not empty after the check");
  expect_contained(64'h0, "table fail: end");
  expect_retry_count("table fail");
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff,
                  "table fail: FAILFAST_COUNT");
  check_image("table fail");
  monitor_summary("table fail");
endtask

task run_extra_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "sweep_table_fail": test_sweep_table_fail();
    default: found = 1'b0;
  endcase
endtask
