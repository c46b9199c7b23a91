module ang_cover_points #(
  parameter bit EnableTree = 1'b1
);

  logic clk, rst_n;
  assign clk = tb_top.clk;
  assign rst_n = tb_top.dut.rst_ni;

  // error types as logged
  logic log_request;
  logic [3:0] log_type;
  assign log_request = tb_top.dut.u_err.log_request;
  assign log_type = tb_top.dut.u_err.event_q.err_type;

  logged_data_mac: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd1);
  logged_tree: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd2);
  logged_data_read: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd3);
  logged_meta_read: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd4);
  logged_data_write: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd5);
  logged_meta_write: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd6);
  logged_contained: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd7);
  logged_key_invalid: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd8);
  logged_write_once: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd9);
  logged_mode_denied: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd10);
  logged_policy_disabled: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd11);
  logged_uninitialized: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd12);
  logged_table_walk: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd13);
  logged_key_size: cover property (@(posedge clk) disable iff (!rst_n)
    log_request && log_type == 4'd14);
  log_full_drop: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.u_err.log_drop);

  // commands that completed with OK
  logic command_ok;
  logic [3:0] command_opcode;
  assign command_ok = tb_top.dut.u_regs.u_cmd.complete &&
      (tb_top.dut.u_regs.u_cmd.result_q == 4'd0);
  assign command_opcode = tb_top.dut.u_regs.u_cmd.cmd_q.opcode;

  command_page_init_first: cover property (@(posedge clk) disable iff (!rst_n)
    command_ok && command_opcode == 4'd1);
  command_page_init_next: cover property (@(posedge clk) disable iff (!rst_n)
    command_ok && command_opcode == 4'd2);
  command_table_read: cover property (@(posedge clk) disable iff (!rst_n)
    command_ok && command_opcode == 4'd3);
  command_table_write: cover property (@(posedge clk) disable iff (!rst_n)
    command_ok && command_opcode == 4'd4);
  command_invalidate_pages: cover property (@(posedge clk) disable iff (!rst_n)
    command_ok && command_opcode == 4'd5);
  command_invalidate_policies: cover property (@(posedge clk) disable iff (!rst_n)
    command_ok && command_opcode == 4'd6);
  command_key_retire: cover property (@(posedge clk) disable iff (!rst_n)
    command_ok && command_opcode == 4'd7);
  command_queue_full: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.u_regs.u_cmd.full_o);

  // ports and shared resources
  read_poisoned: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.s_axi_rvalid_o && tb_top.dut.s_axi_ruser_o);
  read_refused: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.s_axi_rvalid_o && tb_top.dut.s_axi_rresp_o == 2'b11);
  write_refused: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.s_axi_bvalid_o && tb_top.dut.s_axi_bresp_o == 2'b11);
  interrupt: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.irq_o);
  data_mac_retry_passed: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.trk_retry_pass);
  read_trackers_full: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.u_tracker.u_intake.u_user_reads.free_o == '0);
  write_trackers_full: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.u_tracker.u_intake.u_user_writes.free_o == '0);
  metadata_share_capped: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.u_mem.u_ar_arb.meta_capped && tb_top.dut.u_mem.u_ar_arb.others_waiting);

  // line locks: a read joins a shared entry, an operation waits behind a
  // holder or behind one that waits itself, user writes reach their cap, and
  // each pool gives out an entry
  logic lock_insert, lock_new;
  assign lock_insert = tb_top.dut.u_tracker.u_lock.insert_i;
  assign lock_new = tb_top.dut.u_tracker.u_lock.new_entry;

  lock_read_joins: cover property (@(posedge clk) disable iff (!rst_n)
    lock_insert && tb_top.dut.u_tracker.u_lock.joins);
  lock_chain_two: cover property (@(posedge clk) disable iff (!rst_n)
    lock_new && tb_top.dut.u_tracker.u_lock.match_any);
  lock_chain_three: cover property (@(posedge clk) disable iff (!rst_n)
    lock_new && (tb_top.dut.u_tracker.u_lock.match & tb_top.dut.u_tracker.u_lock.waiting_q) != '0);
  lock_write_cap: cover property (@(posedge clk) disable iff (!rst_n)
    !tb_top.dut.u_tracker.u_lock.write_room_o);
  lock_pick_user: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.u_tracker.u_lock.consumed[0]);
  lock_pick_walk: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.u_tracker.u_lock.consumed[1]);
  lock_pick_command: cover property (@(posedge clk) disable iff (!rst_n)
    tb_top.dut.u_tracker.u_lock.consumed[2]);

  // counter tree, metadata cache and sweeps
  if (EnableTree) begin : gen_tree
    minor_overflow: cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.dut.gen_tree.sweep_start_valid && tb_top.dut.gen_tree.sweep_start_ready);
    sweep_contexts_busy: cover property (@(posedge clk) disable iff (!rst_n)
      &tb_top.dut.gen_tree.u_reenc.busy_q);
    lock_pick_sweep: cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.dut.u_tracker.u_lock.consumed[3]);
    // a walk whose check failed starts again with a fresh fetch of its path
    logic [ang_tree_pkg::NumWalkSlots-1:0] walk_refetch;
    for (genvar w = 0; w < ang_tree_pkg::NumWalkSlots; w++) begin : gen_walk
      assign walk_refetch[w] = tb_top.dut.gen_tree.u_tree.u_walk.gen_slot[w].u_slot.slot_d.refetched
          && !tb_top.dut.gen_tree.u_tree.u_walk.gen_slot[w].u_slot.slot_q.refetched;
    end
    metadata_refetch: cover property (@(posedge clk) disable iff (!rst_n)
      walk_refetch != '0);
    metadata_read_error: cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.dut.gen_tree.u_tree.u_mcache.u_mshr.fill_valid_i &&
      tb_top.dut.gen_tree.u_tree.u_mcache.u_mshr.fill_err_i);
    metadata_retry_passed: cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.dut.gen_tree.u_tree.retry_pass_o);
    mshrs_full: cover property (@(posedge clk) disable iff (!rst_n)
      &tb_top.dut.gen_tree.u_tree.u_mcache.u_mshr.valid_o);
    write_back_failed_twice: cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.dut.gen_tree.u_tree.u_wb.fwb_push_o);
    failed_write_back_hit: cover property (@(posedge clk) disable iff (!rst_n)
      |tb_top.dut.gen_tree.u_tree.u_mcache.u_fwb.find_hit_o);
    failed_write_back_dropped: cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.dut.gen_tree.u_tree.u_mcache.u_fwb.dropped_o);
  end

endmodule

bind tb_top ang_cover_points #(.EnableTree(EnableTree)) u_cover_points ();
