// one-line writes held in memory past the write cap of the line locks

// The writes and reads use the 32 warm XTS pages of the full-pool test.
// Thirty write IDs with five writes each keep inside the 32 IDs that an
// address channel follows, and the reads take IDs of their own.
localparam int CapIds = 30;
localparam int CapPerId = 5;
localparam int CapWrites = CapIds * CapPerId;
localparam int CapWriteCap = 120;
localparam int CapReads = 64;
localparam int CapReadIds = 16;
localparam int CapReadId = 8'h40;
localparam int CapSettle = 500;
localparam int CapHold = 4000;
localparam longint CapWatchdog = 400000;

function int cap_first_b(line_idx_t line, int since);
  for (int n = since; n < data_writes.size(); n++) begin
    if (data_writes[n].line == line && data_writes[n].b != Never) return n;
  end
  return -1;
endfunction

// Memory holds the B of each write line from its first write on. The reads,
// if any, are sent once no write has reached m_axi for CapSettle cycles.
task cap_round(addr_t writes[$], addr_t reads[$], string what);
  ang_axi_txn write_txns[$];
  ang_axi_txn read_txns[$];
  ang_axi_txn txn;
  ang_axi_txn last_of_id[int];
  longint start;
  longint now;
  int order[$];
  int first_record;
  int record;
  int accepted;
  int read_accepted;
  int read_done;

  full_read_watch.delete();
  full_write_watch.delete();
  foreach (writes[n]) begin
    full_write_watch[writes[n]] = 1'b1;
    ddr.held_write_skip[line_idx_t'(writes[n] >> 6)] = 0;
  end
  foreach (reads[n]) full_read_watch[reads[n]] = 1'b1;
  full_ar_seen = 0;
  full_aw_seen = 0;
  first_record = data_writes.size();

  // writes, IDs in turn
  start = ctl.cycle;
  full_last_seen = start;
  foreach (writes[n]) begin
    txn = full_write(0, writes[n], 1);
    txn.id = TbIdWidth'(n % CapIds);
    write_txns.push_back(txn);
    port.push(txn);
  end
  while (ctl.cycle - full_last_seen < CapSettle) @(posedge ctl.clk);

  foreach (reads[n]) begin
    txn = make_txn(0, 1'b0, reads[n], 0, 6, BurstIncr);
    txn.id = TbIdWidth'(CapReadId + n % CapReadIds);
    read_txns.push_back(txn);
    port.push(txn);
  end
  while (ctl.cycle - start < CapHold) @(posedge ctl.clk);

  // counts while held
  accepted = 0;
  foreach (write_txns[n]) accepted += write_txns[n].accept_time >= 0;
  read_accepted = 0;
  read_done = 0;
  foreach (read_txns[n]) begin
    read_accepted += read_txns[n].accept_time >= 0;
    read_done += read_txns[n].done_time >= 0;
  end
  $display("measure: %s, %0d of %0d writes accepted on s_axi, %0d at m_axi AW while held, %0d of %0d reads accepted on s_axi, %0d at m_axi AR and %0d completed while held, at cycle %0d",
           what, accepted, writes.size(), full_aw_seen, read_accepted, reads.size(),
           full_ar_seen, read_done, CapHold);
  if (accepted <= CapWriteCap) begin
    report.fail($sformatf("%s: %0d writes accepted on s_axi while memory held their responses, so no more than %0d protected writes were outstanding",
                          what, accepted, CapWriteCap));
  end
  foreach (write_txns[n]) begin
    if (write_txns[n].done_time >= 0) begin
      report.fail($sformatf("%s: %s answered while memory held every write response", what,
                            write_txns[n].describe()));
    end
  end

  // release in random order, one B a cycle
  ddr.held_write_skip.delete();
  now = ctl.cycle;
  foreach (ddr.b_waiting[n]) if (ddr.b_waiting[n].ready == Never) order.push_back(n);
  order.shuffle();
  foreach (order[k]) ddr.b_waiting[order[k]].ready = now + 1 + k;
  wait_idle();

  // An s_axi B must follow the m_axi B of its line, and the Bs of one ID
  // come in AW order, so a B given to the wrong write of its ID shows here.
  foreach (write_txns[n]) begin
    txn = write_txns[n];
    record = cap_first_b(line_idx_t'(txn.addr >> 6), first_record);
    if (record < 0) begin
      report.fail($sformatf("%s: %s has no memory write with a B", what, txn.describe()));
    end else if (txn.done_time <= data_writes[record].b) begin
      report.fail($sformatf("%s: %s answered at cycle %0d, its memory B came at cycle %0d", what,
                            txn.describe(), txn.done_time, data_writes[record].b));
    end
    if (last_of_id.exists(int'(txn.id)) && txn.done_time <= last_of_id[int'(txn.id)].done_time) begin
      report.fail($sformatf("%s: %s answered at cycle %0d, not after the earlier write of its ID at cycle %0d",
                            what, txn.describe(), txn.done_time,
                            last_of_id[int'(txn.id)].done_time));
    end
    last_of_id[int'(txn.id)] = txn;
  end

  // read back under the model
  foreach (writes[n]) begin
    txn = make_txn(0, 1'b0, writes[n], 0, 6, BurstIncr);
    txn.id = TbIdWidth'(n % CapReadIds);
    send(txn);
  end
  wait_idle();
endtask

task test_write_cap();
  addr_t lines[$];
  addr_t first[$];
  addr_t second[$];
  addr_t reads[$];
  addr_t none[$];
  watchdog_cycles = CapWatchdog;
  bring_up();
  full_setup();
  start_data_watch();
  full_page_lines(lines);
  lines.shuffle();
  first = lines[0:CapWrites-1];
  second = lines[CapWrites:2*CapWrites-1];
  reads = first;
  reads.shuffle();
  reads = reads[0:CapReads-1];

  cap_round(first, none, "write cap, writes alone");
  cap_round(second, reads, "write cap, reads of other lines");
  check_log("write cap");
  check_image("write cap");
endtask

task run_write_cap_case(string name, output bit found);
  found = 1'b1;
  case (name)
    "write_cap": test_write_cap();
    default: found = 1'b0;
  endcase
endtask
