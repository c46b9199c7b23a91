// every register back at its reset value after a warm reset

// Slot 11 is loaded after a reset from staging words 0 to 2 alone, so its
// words 3 must be the zeros of the reset and not the pattern written before
// it. Its XTS page then shows the key in memory.
localparam int WarmStagedKey = 11;
localparam int WarmStagedPage = 23;
localparam int WarmStagedWords = 3;
localparam int WarmContainKey = 33;
localparam int WarmContainPage = 22;
localparam int WarmRetireKey = 34;
localparam int WarmRounds = 2;
localparam int WarmLogEvents = 18;
localparam int WarmResetCycles = 4;
localparam int WarmSweepCycles = 64;

// Ki is loaded after the last reset from staging words 0 and 1 alone, so its
// words 2 and 3 must be the zeros of the reset.
localparam int WarmIkeyWords = 2;
localparam int WarmIkeyKey = 3;
localparam int WarmIkeyFirstPage = 64;

// All ones of the fields first, then a pattern and its complement, so that
// every writable bit stands opposite its reset value before one of the resets
function void warm_patterns(int round, ref bit [31:0] patterns[$]);
  patterns.delete();
  if (round == 0) begin
    patterns.push_back(32'hFFFF_FFFF);
  end else begin
    patterns.push_back(32'hA5A5_5A5A);
    patterns.push_back(32'h5A5A_A5A5);
  end
endfunction

function bit warm_lockable(string name);
  case (name)
    "PBASE_LO", "PBASE_HI", "RANGE", "MBASE_LO", "MBASE_HI", "TBASE_LO", "TBASE_HI": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function void warm_writable_names(bit with_lockable, ref string names[$]);
  reg_spec_t specs[$];
  reg_map(specs);
  foreach (specs[n]) begin
    if (specs[n].writable == '0) continue;
    if (!with_lockable && warm_lockable(specs[n].name)) continue;
    names.push_back(specs[n].name);
  end
endfunction

// each pattern in every writable field, read back before the next
task warm_write_fields(bit [31:0] patterns[$], bit with_lockable, string what);
  reg_spec_t specs[$];
  bit [31:0] value;
  bit slverr;
  reg_map(specs);
  foreach (patterns[p]) begin
    foreach (specs[n]) begin
      if (specs[n].writable == '0) continue;
      if (!with_lockable && warm_lockable(specs[n].name)) continue;
      apb.write(specs[n].offset, patterns[p]);
      apb.access(1'b0, specs[n].offset, 32'h0, 4'h0, value, slverr);
      if (slverr !== 1'b0 || value !== (patterns[p] & specs[n].writable)) begin
        report.fail($sformatf("%s: %s reads %08h with PSLVERR %b after a write of %08h, expected %08h",
                              what, specs[n].name, value, slverr, patterns[p],
                              patterns[p] & specs[n].writable));
      end
    end
  end
endtask

// staged K1, K2 and Ki words, without a load
task warm_stage_words(bit [31:0] pattern);
  for (int w = 0; w < 8; w++) begin
    apb.write(RegKeyK1 + 12'(4 * w), pattern);
    apb.write(RegKeyK2 + 12'(4 * w), pattern);
  end
  for (int w = 0; w < 4; w++) apb.write(RegIkey + 12'(4 * w), pattern);
endtask

task warm_expect_irq(string what);
  bit [31:0] status;
  bit [31:0] enable;
  apb.read(RegIrqStatus, status);
  apb.read(RegIrqEnable, enable);
  cycles(2);
  if (apb_vif.irq !== |(status & enable)) begin
    report.fail($sformatf("%s: irq_o is %b with IRQ_STATUS %08h and IRQ_ENABLE %08h", what,
                          apb_vif.irq, status, enable));
  end
endtask

// Every register of the map is read before the reset, and each one named
// must have left its reset value.
task warm_expect_changed(string names[$], string what);
  reg_spec_t specs[$];
  bit named[string];
  bit [31:0] value;
  bit slverr;
  int moved;
  reg_map(specs);
  foreach (names[n]) named[names[n]] = 1'b1;
  moved = 0;
  foreach (specs[n]) begin
    apb.access(1'b0, specs[n].offset, 32'h0, 4'h0, value, slverr);
    if (slverr) begin
      report.fail($sformatf("%s: %s reads %08h with PSLVERR %b before the reset", what,
                            specs[n].name, value, slverr));
    end else if (value !== specs[n].reset) begin
      moved++;
    end else if (named.exists(specs[n].name)) begin
      report.fail($sformatf("%s: %s still reads its reset value %08h before the reset", what,
                            specs[n].name, value));
    end
    named.delete(specs[n].name);
  end
  foreach (named[name]) report.fail($sformatf("%s: no register %s in the map", what, name));
  $display("%s: %0d of %0d registers away from their reset values before the reset", what,
           moved, specs.size());
endtask

// A reset alone, with the block idle. With lock_write set, the setup phase
// of a CTRL write of LOCK alone is driven in the last reset cycle, so that
// its access phase is the first cycle after the release.
task warm_reset(string what, output longint released, input bit lock_write = 1'b0);
  wait_idle();
  $display("%s: reset asserted at cycle %0d", what, ctl.cycle);
  ctl.rst_n <= 1'b0;
  apb_vif.psel <= 1'b0;
  apb_vif.penable <= 1'b0;
  cycles(1);
  for (int n = 0; n < WarmResetCycles; n++) begin
    @(posedge ctl.clk);
    check_quiet_in_reset();
  end
  model.reset();
  bypass_writes.delete();
  if (lock_write) begin
    apb_vif.psel <= 1'b1;
    apb_vif.penable <= 1'b0;
    apb_vif.pwrite <= 1'b1;
    apb_vif.paddr <= RegCtrl;
    apb_vif.pwdata <= 32'h2;
    apb_vif.pstrb <= 4'hF;
    apb_vif.pprot <= 3'b000;
    @(posedge ctl.clk);
    check_quiet_in_reset();
  end
  ctl.rst_n <= 1'b1;
  released = ctl.cycle;
  if (!lock_write) return;

  apb_vif.penable <= 1'b1;
  @(posedge ctl.clk);
  if (apb_vif.pready !== 1'b1 || apb_vif.pslverr !== 1'b0) begin
    report.fail($sformatf("%s: CTRL write in the first cycle after the reset gave pready %b pslverr %b",
                          what, apb_vif.pready, apb_vif.pslverr));
  end
  apb_vif.psel <= 1'b0;
  apb_vif.penable <= 1'b0;
endtask

// STATUS comes first in the map, because KEY_SWEEP reads 1 only in the
// first 64 cycles
task warm_expect_reset(longint released, string what);
  reg_spec_t specs[$];
  bit [31:0] value;
  bit slverr;
  int differ;
  reg_map(specs);
  differ = 0;
  foreach (specs[n]) begin
    apb.access(1'b0, specs[n].offset, 32'h0, 4'h0, value, slverr);
    if (specs[n].name == "STATUS" && ctl.cycle - released > WarmSweepCycles) begin
      report.fail($sformatf("%s: STATUS was read %0d cycles after the reset, too late to see KEY_SWEEP",
                            what, ctl.cycle - released));
    end
    if (slverr !== 1'b0 || value !== specs[n].reset) begin
      differ++;
      report.fail($sformatf("%s: %s reads %08h with PSLVERR %b after the reset, expected %08h",
                            what, specs[n].name, value, slverr, specs[n].reset));
    end
  end
  if (apb_vif.irq !== 1'b0) report.fail($sformatf("%s: irq_o is %b after the reset", what, apb_vif.irq));
  poll(RegStatus, 32'h1, 32'h0, 100, {what, ": STATUS.KEY_SWEEP"});
  apb.expect_read(RegStatus, 32'h4, 32'hFFFF_FFFF, {what, ": STATUS once the key sweep has ended"});
  $display("%s: %0d registers read after the reset, %0d differ from their reset values", what,
           specs.size(), differ);
endtask

// slot 11 from staging words 0 to 2, the rest left at reset
task warm_staged_load(string what);
  bit [KeyWidth-1:0] k1;
  bit [KeyWidth-1:0] k2;
  k1 = random_key(1'b0);
  k1[127:32*WarmStagedWords] = '0;
  do begin
    k2 = random_key(1'b0);
    k2[127:32*WarmStagedWords] = '0;
  end while (k2 == k1);
  poll(RegStatus, 32'h1, 32'h0, 100, {what, ": STATUS.KEY_SWEEP"});
  for (int w = 0; w < WarmStagedWords; w++) begin
    apb.write(RegKeyK1 + 12'(4 * w), k1[32*w+:32]);
    apb.write(RegKeyK2 + 12'(4 * w), k2[32*w+:32]);
  end
  apb.write(RegKeyCtrl, {1'b1, 23'h0, 2'b00, 6'(WarmStagedKey)});
  poll(RegKeyStatus, 32'h1, 32'h0, 200, {what, ": KEY_STATUS.BUSY of the staged load"});
  apb.expect_read(RegKeyStatus, 32'h0, 32'h2, {what, ": KEY_STATUS.ERROR of the staged load"});
  model.load_key(WarmStagedKey, 1'b0, k1, k2);
endtask

task warm_staged_page();
  set_policy(WarmStagedKey, 1'b1, 1'b0, 1'b0, 4'b0010);
  set_page_entry(WarmStagedPage, 1, WarmStagedKey);
  invalidate_pages();
  for (int k = 0; k < 4; k++) access_line(1'b1, page_addr(WarmStagedPage) + addr_t'(k) * 64);
  for (int k = 0; k < 4; k++) access_line(1'b0, page_addr(WarmStagedPage) + addr_t'(k) * 64);
endtask

// reset of an unlocked block holding the patterns in every RW and RWL field
task warm_unlocked(int round);
  bit [31:0] patterns[$];
  string names[$];
  string what;
  longint released;
  what = $sformatf("warm reset %0d, unlocked", round);
  warm_patterns(round, patterns);
  poll(RegStatus, 32'h1, 32'h0, 100, {what, ": STATUS.KEY_SWEEP"});

  // an unknown opcode, its result left unpopped
  apb.write(RegCmdPush, 32'hF);
  poll(RegCmdStatus, 32'h200, 32'h200, 2000, {what, ": CMD_STATUS.DONE"});
  apb.expect_read(RegCmdResult, 32'((CodeBadArg << 8) | 'hF), 32'hffff_ffff,
                  {what, ": CMD_RESULT"});

  // a refused enable
  apb.write(RegCtrl, 32'h1);
  apb.expect_read(RegStatus, 32'h2, 32'h2, {what, ": STATUS.CFG_ERROR"});

  warm_write_fields(patterns, 1'b1, what);
  warm_stage_words(patterns[$]);
  warm_writable_names(1'b1, names);
  names.push_back("CMD_STATUS");
  names.push_back("CMD_RESULT");
  names.push_back("IRQ_STATUS");
  warm_expect_irq(what);
  warm_expect_changed(names, what);
  apb.expect_read(RegStatus, 32'h2, 32'h2, {what, ": STATUS.CFG_ERROR before the reset"});

  warm_reset(what, released);
  warm_expect_reset(released, what);
endtask

// reset of a running block with keys, containment, retirement, counters, a
// full error log and a completed command in its registers
task warm_running(int round);
  bit [31:0] patterns[$];
  string names[$];
  string what;
  longint released;
  addr_t line;
  bit [63:0] rdata;
  what = $sformatf("warm reset %0d, running", round);
  warm_patterns(round, patterns);
  warm_staged_load(what);
  bring_up();

  // keys in the upper half of the slots, and the pages of two more keys
  load_key(WarmContainKey, aes256_build);
  load_key(WarmRetireKey, 1'b0);
  set_policy(WarmContainKey, 1'b1, 1'b1, aes256_build, 4'b1000);
  set_page_entry(WarmContainPage, 3, WarmContainKey);
  warm_staged_page();
  page_init(page_addr(WarmContainPage), 1'b0);

  // containment of a key ID in each half, then fail fast
  attacker.flip_bit(page_addr(PageContain) + 12'h100, 3);
  access_line(1'b0, page_addr(PageContain) + 12'h100);
  attacker.flip_bit(page_addr(WarmContainPage) + 12'h040, 5);
  access_line(1'b0, page_addr(WarmContainPage) + 12'h040);
  expect_contained((64'h1 << WarmContainKey) | (64'h1 << 9), what);
  access_line(1'b0, page_addr(PageContain) + 12'h140);
  access_line(1'b0, page_addr(PageNoKey));
  apb.expect_read(RegFailfastCount, 32'(model.failfast_count), 32'hffff,
                  {what, ": FAILFAST_COUNT"});

  // a check passed on its retry
  line = page_addr(PageWriteOnce) + 12'h400;
  access_line(1'b1, line);
  model.read_corrupt_budget[line_idx_t'(line >> 6)] = 1;
  access_line(1'b0, line);
  expect_retry_count(what);

  // retirement in each half
  command(CmdKeyRetire, '0, '0, '0, 10, 1'b0, CodeOk, rdata);
  model.retire_key(10);
  command(CmdKeyRetire, '0, '0, '0, WarmRetireKey, 1'b0, CodeOk, rdata);
  model.retire_key(WarmRetireKey);
  apb.expect_read(RegRetiredLo, 32'h1 << 10, 32'hffff_ffff, {what, ": RETIRED_LO"});
  apb.expect_read(RegRetiredLo + 4, 32'h1 << (WarmRetireKey - 32), 32'hffff_ffff,
                  {what, ": RETIRED_HI"});
  check_log(what);
  check_image(what);

  // a refused key load and a refused Ki load, then staged words left behind
  apb.write(RegKeyCtrl, {1'b1, 23'h0, 2'b00, 6'd1});
  poll(RegKeyStatus, 32'h3, 32'h2, 200, {what, ": KEY_STATUS.ERROR"});
  apb.write(RegIkeyCtrl, 32'h8000_0000);
  ikey_refused = 1'b1;
  apb.expect_read(RegKeyStatus, 32'h502, 32'hffff_ffff, {what, ": KEY_STATUS after refused loads"});
  warm_stage_words(patterns[$]);

  // more events than the log holds
  for (int n = 0; n < WarmLogEvents; n++) begin
    access_line(n % 3 == 0, page_addr(PagePolicyOff) + addr_t'(n) * 64);
  end
  apb.expect_read(RegErrStatus, 32'd16, 32'hffff_ffff, {what, ": ERR_STATUS with a full log"});
  apb.expect_read(RegErrOverflow, 32'(model.overflow_count), 32'hffff_ffff,
                  {what, ": ERR_OVERFLOW"});

  // a TABLE_READ left unpopped
  rdata = model.table_read(table_base);
  apb.write(RegCmdAddrLo, table_base[31:0]);
  apb.write(RegCmdAddrHi, 32'(table_base[47:32]));
  apb.write(RegCmdPush, 32'(CmdTableRead));
  poll(RegCmdStatus, 32'h200, 32'h200, 2000, {what, ": CMD_STATUS.DONE"});
  apb.expect_read(RegCmdStatus, 32'h201, 32'hffff_ffff, {what, ": CMD_STATUS"});
  apb.expect_read(RegCmdResult, 32'((CodeOk << 8) | CmdTableRead), 32'hffff_ffff,
                  {what, ": CMD_RESULT"});
  apb.expect_read(RegCmdRdataLo, rdata[31:0], 32'hffff_ffff, {what, ": CMD_RDATA_LO"});
  apb.expect_read(RegCmdRdataHi, rdata[63:32], 32'hffff_ffff, {what, ": CMD_RDATA_HI"});

  warm_write_fields(patterns, 1'b0, what);
  warm_writable_names(1'b0, names);
  names = {names, "CTRL", "PBASE_HI", "RANGE", "MBASE_LO", "MBASE_HI", "TBASE_LO", "TBASE_HI",
           "KEY_STATUS", "KEY_VALID_LO", "KEY_VALID_HI", "CONTAINED_LO", "CONTAINED_HI",
           "RETIRED_LO", "RETIRED_HI", "FAILFAST_COUNT", "RETRY_COUNT", "CMD_STATUS",
           "CMD_RESULT", "CMD_RDATA_LO", "CMD_RDATA_HI", "ERR_STATUS", "ERR_OVERFLOW", "ERR_INFO",
           "ERR_ADDR_LO", "ERR_ADDR_HI", "IRQ_STATUS"};
  if (aes256_build) names = {names, "KEY_SIZE_LO", "KEY_SIZE_HI"};
  if (tree_build) names.push_back("CTRSRC_LO");
  warm_expect_irq(what);
  if (apb_vif.irq !== 1'b1) report.fail($sformatf("%s: irq_o is %b before the reset", what, apb_vif.irq));
  warm_expect_changed(names, what);

  warm_reset(what, released);
  warm_expect_reset(released, what);
endtask

// Ki from its first staging words, then write-once pages. The default build
// keeps MAC lines in its metadata cache, so it gets enough pages that their
// MAC lines overflow the cache and are written back to memory.
task warm_ikey_pages(string what);
  bit [BlockWidth-1:0] ki;
  int pages;
  int found;
  pages = tree_build ? 2 * mcache_kib + 16 : 8;
  found = model.write_once_macs_checked;
  configure_range(1'b1);

  ki = random_block();
  ki[BlockWidth-1:32*WarmIkeyWords] = '0;
  ikey_refused = 1'b0;
  apb.expect_read(RegKeyStatus, 32'h0, 32'h700, {what, ": KEY_STATUS before the Ki load"});
  for (int w = 0; w < WarmIkeyWords; w++) apb.write(RegIkey + 12'(4 * w), ki[32*w+:32]);
  apb.write(RegIkeyCtrl, 32'h8000_0000);
  poll(RegKeyStatus, 32'h100, 32'h100, 200, {what, ": KEY_STATUS.IKEY_VALID"});
  apb.expect_read(RegKeyStatus, 32'h100, 32'h700, {what, ": KEY_STATUS after the Ki load"});
  model.load_integrity_key(ki);
  load_key(WarmIkeyKey, 1'b0);

  // table pages, policy and entries
  for (int page = 0; page <= (1 << (prot_log2 - 24)); page++) begin
    page_init(table_base + addr_t'(page) * 4096, page == 0);
  end
  set_policy(WarmIkeyKey, 1'b1, 1'b0, 1'b0, 4'b1000);
  for (int page = WarmIkeyFirstPage; page < WarmIkeyFirstPage + pages; page++) begin
    set_page_entry(page, 3, WarmIkeyKey);
  end

  for (int page = WarmIkeyFirstPage; page < WarmIkeyFirstPage + pages; page++) begin
    page_init(page_addr(page), page % 8 == 0);
  end
  apb.write(RegCtrl, 32'h3);
  apb.expect_read(RegCtrl, 32'h3, 32'h3, {what, ": CTRL after enable"});
  model.enable = 1'b1;
  for (int k = 0; k < 4; k++) access_line(1'b1, page_addr(WarmIkeyFirstPage) + addr_t'(k) * 64);
  for (int k = 0; k < 4; k++) access_line(1'b0, page_addr(WarmIkeyFirstPage) + addr_t'(k) * 64);
  wait_idle();
  check_log(what);
  check_image(what);
  if (!tree_build) return;
  if (model.write_once_macs_checked == found) begin
    report.fail($sformatf("%s: no write-once MAC of %0d pages reached memory, so Ki was not seen",
                          what, pages));
  end
  $display("%s: %0d write-once pages initialized, %0d of their MACs found in memory", what, pages,
           model.write_once_macs_checked - found);
endtask

// Reset of a block with a consistent, locked configuration and staged key
// words. The lock written in the first cycle after it must be refused,
// because the range and bases read zero again.
task warm_consistent();
  bit [31:0] patterns[$];
  string what;
  longint released;
  what = "warm reset, consistent configuration";
  warm_patterns(WarmRounds - 1, patterns);
  apb.expect_read(RegCtrl, 32'h3, 32'h3, {what, ": CTRL before the reset"});
  apb.expect_read(RegStatus, 32'h0, 32'h2, {what, ": STATUS.CFG_ERROR before the reset"});
  warm_stage_words(patterns[$]);

  warm_reset(what, released, 1'b1);
  apb.expect_read(RegCtrl, 32'h0, 32'hFFFF_FFFF,
                  {what, ": CTRL after a lock in the first cycle after the reset"});
  apb.expect_read(RegStatus, 32'h7, 32'hFFFF_FFFF, {what, ": STATUS after the refused lock"});

  // a write that is not refused clears CFG_ERROR before the map is read
  apb.write(RegCtrl, 32'h0);
  warm_expect_reset(released, what);
  warm_ikey_pages(what);
endtask

task test_reg_warm_reset();
  addr_t pages[$];
  watchdog_cycles = LongWatchdog;
  for (int round = 0; round < WarmRounds; round++) begin
    warm_unlocked(round);
    warm_running(round);
  end

  // full service after the last reset
  warm_staged_load("after the warm resets");
  bring_up();
  warm_staged_page();
  pages.push_back(page_addr(PageXts128));
  pages.push_back(page_addr(PageXts128 + 1));
  pages.push_back(page_addr(PageXts256));
  pages.push_back(page_addr(WarmStagedPage));
  run_traffic(2, 40, pages, 50, 0);
  check_log("after the warm resets");
  check_image("after the warm resets");
  warm_consistent();
endtask

task run_reg_reset_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "reg_warm_reset": test_reg_warm_reset();
    default: found = 1'b0;
  endcase
endtask
