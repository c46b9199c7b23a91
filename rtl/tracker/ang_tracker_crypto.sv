`include "ang_assert.svh"

module ang_tracker_crypto
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter bit EnableTree = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // completions of the timeline, of which only commits matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                 slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [DataWidth-1:0] slot_data_i,
    input  logic                  slot_internal_i,
    input  logic                  commit_launch_i,
    output logic                  commit_room_o,
    output logic                  commit_spare_o,

    // mac checks and tweaks of the trackers
    input  logic     check_valid_i,
    input  mac_req_t check_i,
    output logic     check_room_o,
    input  logic     tweak_valid_i,
    output logic     tweak_ready_o,
    input  pad_req_t tweak_i,

    // carter-wegman tags, which go to the mac ahead of the rest
    input  logic     ctr_mac_valid_i,
    output logic     ctr_mac_ready_o,
    input  mac_req_t ctr_mac_i,
    output logic     ctr_mac_rsp_valid_o,

    output logic     mac_req_valid_o,
    input  logic     mac_req_ready_i,
    output mac_req_t mac_req_o,
    input  logic     mac_rsp_valid_i,
    input  mac_rsp_t mac_rsp_i,

    output logic     pad_req_valid_o,
    input  logic     pad_req_ready_i,
    output pad_req_t pad_req_o,
    input  logic     pad_rsp_valid_i,
    input  pad_rsp_t pad_rsp_i,

    output logic        data_wr_req_valid_o,
    input  logic        data_wr_req_ready_i,
    output mem_wr_req_t data_wr_req_o,
    input  logic        data_wr_rsp_valid_i,
    output logic        data_wr_rsp_ready_o,
    input  mem_wr_rsp_t data_wr_rsp_i,
    output logic        reenc_wr_req_valid_o,
    input  logic        reenc_wr_req_ready_i,
    output mem_wr_req_t reenc_wr_req_o,
    input  logic        reenc_wr_rsp_valid_i,
    output logic        reenc_wr_rsp_ready_o,
    input  mem_wr_rsp_t reenc_wr_rsp_i,

    // tags for the tree: counter-mode commits and, with the tree, write-once lines
    input  logic                          ctr_store_valid_i,
    output logic                          ctr_store_ready_o,
    input  mac_store_t                    ctr_store_i,
    input  logic       [LockIdxWidth-1:0] ctr_store_lock_i,
    output logic                          mac_store_valid_o,
    input  logic                          mac_store_ready_i,
    output mac_store_t                    mac_store_o,

    output logic        meta_wr_req_valid_o,
    input  logic        meta_wr_req_ready_i,
    output mem_wr_req_t meta_wr_req_o,
    input  logic        meta_wr_rsp_valid_i,
    output logic        meta_wr_rsp_ready_o,
    input  mem_wr_rsp_t meta_wr_rsp_i,

    // lines held by the line locks
    output logic [1:0][LockIdxWidth-1:0] info_entry_o,
    input  logic [1:0][LineIdxWidth-1:0] info_line_i,

    // a committed line finished at memory
    output logic                          release_valid_o,
    output logic      [ LockIdxWidth-1:0] release_entry_o,
    output logic                          burst_done_valid_o,
    output logic      [BurstIdxWidth-1:0] burst_done_idx_o,
    output logic                          burst_done_err_o,
    output logic                          int_done_valid_o,
    output client_e                       int_done_client_o,
    output logic      [  IntTagWidth-1:0] int_done_tag_o,
    output err_type_e                     int_done_fault_o,

    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_event_t err_o,
    output logic       retry_pass_o,

    output logic [1:0] epoch_busy_o
);

  localparam int unsigned CommitCountWidth = $clog2(CommitFifoDepth + 1);

  typedef struct packed {
    logic [LockIdxWidth-1:0] lock;
    logic [LineIdxWidth-1:0] line;
    logic [StrbWidth-1:0] strb;
    logic mac;
    logic stored;
    logic table_line;
    logic [MajorWidth-1:0] major;
    logic [MinorWidth-1:0] minor;
  } commit_t;

  function automatic logic [DataWidth-1:0] byte_mask(input logic [StrbWidth-1:0] strb);
    logic [DataWidth-1:0] mask;
    for (int unsigned b = 0; b < StrbWidth; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // committed lines waiting for their data write

  logic commit_push, commit_valid, commit_pop, sweep_push, user_push;
  // with the tree the head's counter fields go unread, because its tag is
  // formed before it reaches the head
  /* verilator lint_off UNUSEDSIGNAL */
  commit_t commit_in, commit_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CommitCountWidth-1:0] commit_count;
  logic [CommitCountWidth-1:0] commit_flight_q;
  logic head_mac_done_q, commit_mac_push;

  assign commit_push = (slot_i.kind == EvCommit);
  // sweep lines queue their writes apart, for the re-encryption class
  assign sweep_push = EnableTree && commit_push && (slot_i.client == ClientSweep);
  assign user_push = commit_push && !sweep_push;
  assign commit_in = '{
          lock: slot_i.lock,
          line: slot_i.line,
          strb: slot_i.strb,
          mac: slot_i.mac,
          stored: slot_i.source == SrcCtr,
          table_line: slot_i.table_line,
          major: slot_i.major,
          minor: slot_i.minor
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(commit_t)),
      .Depth(CommitFifoDepth)
  ) u_commit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(user_push),
      .push_ready_o(),
      .push_data_i(commit_in),
      .pop_valid_o(commit_valid),
      .pop_ready_i(commit_pop),
      .pop_data_o(commit_head),
      .count_o(commit_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // launches still in the lanes hold a place in the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) commit_flight_q <= '0;
    else
      commit_flight_q <= commit_flight_q + CommitCountWidth'(commit_launch_i)
                            - CommitCountWidth'(commit_push);
  end

  assign commit_room_o = (32'(commit_count) + 32'(commit_flight_q) < CommitFifoDepth);
  assign commit_spare_o = (32'(commit_count) + 32'(commit_flight_q) + 1 < CommitFifoDepth);

  // line data waits in a register file beside the queue, and the head's line
  // sits on its read port while it is the head
  localparam int unsigned DataPtrWidth = $clog2(CommitFifoDepth);

  logic [DataPtrWidth-1:0] data_write_ptr_q, data_read_ptr_q, data_read_next;
  logic [DataWidth-1:0] commit_data;
  logic head_data_valid_q, data_read;

  function automatic logic [DataPtrWidth-1:0] next_ptr(input logic [DataPtrWidth-1:0] ptr);
    return (ptr == DataPtrWidth'(CommitFifoDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign data_read_next = next_ptr(data_read_ptr_q);
  assign data_read = (commit_pop && commit_count > CommitCountWidth'(1))
                     || (!commit_pop && commit_valid && !head_data_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_write_ptr_q  <= '0;
      data_read_ptr_q   <= '0;
      head_data_valid_q <= 1'b0;
    end else begin
      if (user_push) data_write_ptr_q <= next_ptr(data_write_ptr_q);
      if (commit_pop) data_read_ptr_q <= data_read_next;
      head_data_valid_q <= data_read || (head_data_valid_q && !commit_pop);
    end
  end

  ang_ram_1r1w #(
      .Depth(CommitFifoDepth),
      .Width(DataWidth)
  ) u_commit_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_en_i(data_read),
      .read_addr_i(commit_pop ? data_read_next : data_read_ptr_q),
      .read_data_o(commit_data),
      .write_en_i(user_push),
      .write_addr_i(data_write_ptr_q),
      .write_data_i(slot_data_i & byte_mask(slot_i.strb)),
      .write_mask_i('1)
  );

  // with the tree a line's tag reaches the tree before its data write, so
  // the line lock is never released ahead of its tag
  logic head_stored;
  logic [NumLocks-1:0] stored_q;

  // every queued line keeps its own copy of its lock's stored flag, so the
  // write valid reads a flag beside the queue pointer and not the lock table
  // through the head's lock
  logic [CommitFifoDepth-1:0] entry_tagged_q, entry_stored_q;
  logic [LockIdxWidth-1:0] entry_lock_q[CommitFifoDepth];
  logic push_tagged;

  assign push_tagged = commit_in.stored || (EnableTree && commit_in.mac);
  assign head_stored = entry_stored_q[data_read_ptr_q];

  // without the tree a head with a tag leaves in the cycle its tag is taken.
  // a cycle more would hold the queue to one line in two cycles, the rate at
  // which the data and mac-line writes share the write channel, so a write
  // slot lost to a mac-line write would never be made up
  assign data_wr_req_valid_o = commit_valid && head_data_valid_q
                               && (EnableTree || !commit_head.mac || head_mac_done_q || commit_mac_push)
                               && head_stored;
  assign data_wr_req_o = '{
          tag: EngineTagWidth'(commit_head.lock),
          line: commit_head.line,
          data: commit_data,
          strb: commit_head.strb
      };
  assign commit_pop = data_wr_req_valid_o && data_wr_req_ready_i;

  // sweep writes leave from a store of their own, see below
  logic rsp_retry, rsp_retry_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) head_mac_done_q <= 1'b0;
    else if (commit_pop) head_mac_done_q <= 1'b0;
    else if (commit_mac_push) head_mac_done_q <= 1'b1;
  end

  // write-once and table tags of committed lines

  logic commit_tag_valid, commit_tag_ready;
  mac_req_t commit_mac;

  if (EnableTree) begin : gen_tag_queue
    // with the tree the head's data write waits for its tag to reach the tree,
    // so tags are formed from a copy of the committed lines that runs ahead of
    // the head. a tag taken from the head alone would leave one line in the
    // mac and pad lanes at a time
    typedef struct packed {
      logic [LockIdxWidth-1:0] lock;
      logic [BlockWidth-1:0] mask;
      logic [DataWidth-1:0] data;
    } tag_line_t;

    logic tag_push, tag_read, tag_valid_q;
    logic [DataPtrWidth-1:0] tag_write_ptr_q, tag_read_ptr_q, tag_read_next;
    logic [CommitCountWidth-1:0] tag_count_q;
    tag_line_t tag_in, tag_head;

    assign tag_push = commit_push && slot_i.mac;
    assign tag_in = '{
            lock: slot_i.lock,
            mask: bound_block(slot_i.line, slot_i.table_line, slot_i.major, slot_i.minor),
            data: slot_data_i & byte_mask(slot_i.strb)
        };
    assign tag_read_next = next_ptr(tag_read_ptr_q);
    assign tag_read = (commit_mac_push && tag_count_q > CommitCountWidth'(1))
                      || (!commit_mac_push && tag_count_q != '0 && !tag_valid_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_write_ptr_q <= '0;
        tag_read_ptr_q <= '0;
        tag_count_q <= '0;
        tag_valid_q <= 1'b0;
      end else begin
        if (tag_push) tag_write_ptr_q <= next_ptr(tag_write_ptr_q);
        if (commit_mac_push) tag_read_ptr_q <= tag_read_next;
        tag_count_q <= tag_count_q + CommitCountWidth'(tag_push)
                       - CommitCountWidth'(commit_mac_push);
        tag_valid_q <= tag_read || (tag_valid_q && !commit_mac_push);
      end
    end

    ang_ram_1r1w #(
        .Depth(CommitFifoDepth),
        .Width($bits(tag_line_t))
    ) u_tag_data (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .read_en_i(tag_read),
        .read_addr_i(commit_mac_push ? tag_read_next : tag_read_ptr_q),
        .read_data_o(tag_head),
        .write_en_i(tag_push),
        .write_addr_i(tag_write_ptr_q),
        .write_data_i(tag_in),
        .write_mask_i('1)
    );

    assign commit_mac = '{
            line: tag_head.data,
            mask: tag_head.mask,
            expected: '0,
            tag: {MacKindCommit, (MacTagWidth - 2)'(tag_head.lock)}
        };
    assign commit_tag_valid = tag_valid_q;

    // every tag line is also in the commit queue, which has the same depth
    `ANG_ASSERT(crypto_tag_queue_room, tag_push |-> (32'(tag_count_q) < CommitFifoDepth))
  end else begin : gen_head_tag
    assign commit_mac = '{
            line: commit_data,
            mask: bound_block(commit_head.line, commit_head.table_line, commit_head.major,
                              commit_head.minor),
            expected: '0,
            tag: {MacKindCommit, (MacTagWidth - 2)'(commit_head.lock)}
        };
    assign commit_tag_valid = commit_valid && head_data_valid_q && commit_head.mac
                              && !head_mac_done_q;
  end
  assign commit_mac_push = commit_tag_valid && commit_tag_ready;

  // mac and pad lane requests and mac line writes

  logic [NumLocks-1:0] flags_valid_q, written_q;
  logic store_fire;
  logic [LockIdxWidth-1:0] store_lock;
  logic pick_go, pick_clear, pick_finish, clear_ready;
  logic [LockIdxWidth-1:0] pick_lock_q;

  ang_tracker_tag #(
      .EnableTree(EnableTree)
  ) u_tag (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .check_valid_i(check_valid_i),
      .check_i(check_i),
      .check_room_o(check_room_o),
      .tweak_valid_i(tweak_valid_i),
      .tweak_ready_o(tweak_ready_o),
      .tweak_i(tweak_i),
      .commit_tag_valid_i(commit_tag_valid),
      .commit_tag_ready_o(commit_tag_ready),
      .commit_tag_i(commit_mac),
      .ctr_mac_valid_i(ctr_mac_valid_i),
      .ctr_mac_ready_o(ctr_mac_ready_o),
      .ctr_mac_i(ctr_mac_i),
      .ctr_mac_rsp_valid_o(ctr_mac_rsp_valid_o),
      .mac_req_valid_o(mac_req_valid_o),
      .mac_req_ready_i(mac_req_ready_i),
      .mac_req_o(mac_req_o),
      .mac_rsp_valid_i(mac_rsp_valid_i),
      .mac_rsp_i(mac_rsp_i),
      .pad_req_valid_o(pad_req_valid_o),
      .pad_req_ready_i(pad_req_ready_i),
      .pad_req_o(pad_req_o),
      .pad_rsp_valid_i(pad_rsp_valid_i),
      .pad_rsp_i(pad_rsp_i),
      .info_entry_o(info_entry_o[0]),
      .info_line_i(info_line_i[0]),
      .flags_valid_i(flags_valid_q),
      .written_i(written_q),
      .ctr_store_valid_i(ctr_store_valid_i),
      .ctr_store_ready_o(ctr_store_ready_o),
      .ctr_store_i(ctr_store_i),
      .ctr_store_lock_i(ctr_store_lock_i),
      .mac_store_valid_o(mac_store_valid_o),
      .mac_store_ready_i(mac_store_ready_i),
      .mac_store_o(mac_store_o),
      .store_fire_o(store_fire),
      .store_lock_o(store_lock),
      .clear_valid_i(pick_clear),
      .clear_ready_o(clear_ready),
      .clear_lock_i(pick_lock_q),
      .clear_line_i(info_line_i[1]),
      .meta_wr_req_valid_o(meta_wr_req_valid_o),
      .meta_wr_req_ready_i(meta_wr_req_ready_i),
      .meta_wr_req_o(meta_wr_req_o)
  );

  // commit records, one per line lock
  logic [NumLocks-1:0] active_q;
  logic [1:0] pending_q[NumLocks];
  err_type_e fault_q[NumLocks];
  client_e client_q[NumLocks];
  logic [IntTagWidth-1:0] int_tag_q[NumLocks];
  logic [BurstIdxWidth-1:0] burst_q[NumLocks];
  logic [KeyIdWidth-1:0] key_q[NumLocks];
  logic [NumLocks-1:0] epoch_q, fenced_q, key_valid_q, store_due_q, cleared_q;

  // memory responses of committed lines

  logic rsp_take, rsp_meta, rsp_err, rsp_last;
  logic [LockIdxWidth-1:0] rsp_lock;
  err_type_e rsp_fault;
  logic err_push, err_room;
  err_event_t err_in;

  // every B is taken in the cycle it is offered, data first. the port hands
  // at most one B a cycle to the engine queues together, so a sweep or
  // mac-line B waits only behind a data B and no queue fills
  logic rsp_sweep;

  assign data_wr_rsp_ready_o = 1'b1;
  assign reenc_wr_rsp_ready_o = !data_wr_rsp_valid_i;
  assign meta_wr_rsp_ready_o = !data_wr_rsp_valid_i && !reenc_wr_rsp_valid_i;
  assign rsp_sweep = !data_wr_rsp_valid_i && reenc_wr_rsp_valid_i;
  assign rsp_meta = !data_wr_rsp_valid_i && !reenc_wr_rsp_valid_i;
  assign rsp_take = (data_wr_rsp_valid_i && data_wr_rsp_ready_o)
                    || (reenc_wr_rsp_valid_i && reenc_wr_rsp_ready_o)
                    || (meta_wr_rsp_valid_i && meta_wr_rsp_ready_o);
  assign rsp_lock = rsp_meta ? LockIdxWidth'(meta_wr_rsp_i.tag)
                  : rsp_sweep ? LockIdxWidth'(reenc_wr_rsp_i.tag)
                  : LockIdxWidth'(data_wr_rsp_i.tag);
  assign rsp_err = rsp_meta ? meta_wr_rsp_i.err
                 : rsp_sweep ? reenc_wr_rsp_i.err : data_wr_rsp_i.err;
  assign rsp_last = rsp_take && !rsp_retry && (pending_q[rsp_lock] == 2'd1);

  // a line's tag is in the tree until its last B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
    end else begin
      if (rsp_last) stored_q[rsp_lock] <= 1'b0;
      if (store_fire) stored_q[store_lock] <= 1'b1;
    end
  end

  // copies in the commit queue, set and cleared as the table
  logic push_stored;
  assign push_stored = (store_fire && store_lock == commit_in.lock)
                       || (stored_q[commit_in.lock] && !(rsp_last && rsp_lock == commit_in.lock));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_tagged_q <= '0;
      entry_stored_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < CommitFifoDepth; entry++) begin
        if (user_push && data_write_ptr_q == DataPtrWidth'(entry)) begin
          entry_tagged_q[entry] <= push_tagged;
          entry_stored_q[entry] <= !push_tagged || push_stored;
        end else begin
          entry_stored_q[entry] <= !entry_tagged_q[entry]
                                   || (store_fire && store_lock == entry_lock_q[entry])
                                   || (entry_stored_q[entry]
                                       && !(rsp_last && rsp_lock == entry_lock_q[entry]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (user_push) entry_lock_q[data_write_ptr_q] <= commit_in.lock;
  end

  // the mac-line write of a write-once or table line belongs to its line
  // write, so its error is a data write error too
  always_comb begin
    rsp_fault = fault_q[rsp_lock];
    if (rsp_fault == ErrNone && rsp_err) rsp_fault = ErrDataWrite;
  end

  // finishing a line

  // a line finishes with its last B unless the error queue is full, the
  // result slot holds an internal line this cycle, or a write-once line that
  // failed must have its written flag cleared first. such a line waits, with
  // its lock and record, among the waiting lines. a failed write-once line
  // sends one more mac-line write with its flag cleared, because either of
  // its two writes may have failed after the other carried the flag to memory
  logic [NumLocks-1:0] wait_q, wait_d, wait_clear_q, wait_internal_q, pick_grant;
  logic rsp_clear, rsp_internal, finish, finish_direct;
  logic [LockIdxWidth-1:0] finish_lock;
  err_type_e finish_fault;

  assign rsp_clear = !EnableTree && flags_valid_q[rsp_lock] && written_q[rsp_lock]
                     && !cleared_q[rsp_lock] && (rsp_fault != ErrNone);
  assign rsp_internal = (client_q[rsp_lock] != ClientUser);
  assign finish_direct = rsp_last && !rsp_clear && !pick_go
                         && (rsp_fault == ErrNone || err_room)
                         && (!rsp_internal || !slot_internal_i);

  // waiting lines are picked round robin a cycle ahead, which keeps the
  // 256-way pick off the lock table's lookup and the error queue. the pick is
  // checked again in its register and goes ahead of a new last B, or returns
  // to the waiting lines if it cannot finish or send its clear yet
  logic pick_next_valid, pick_q, pick_clear_q, pick_internal_q;
  logic [LockIdxWidth-1:0] pick_next_lock;
  logic [$bits(err_type_e)-1:0] pick_next_fault;
  err_type_e pick_fault_q;

  // the two-level pick, because the common arbiter's carry chain over 256
  // waiting lines took most of the cycle
  ang_tracker_arb #(
      .Num(NumLocks)
  ) u_finish_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(wait_q),
      .accept_i(1'b1),
      .grant_idx_o(pick_next_lock),
      .grant_valid_o(pick_next_valid)
  );

  assign pick_grant = pick_next_valid ? (NumLocks'(1) << pick_next_lock) : '0;

  always_comb begin
    pick_next_fault = '0;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (pick_grant[lock]) pick_next_fault |= fault_q[lock];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pick_q <= 1'b0;
    else pick_q <= pick_next_valid;
  end

  always_ff @(posedge clk_i) begin
    pick_lock_q <= pick_next_lock;
    pick_clear_q <= |(pick_grant & wait_clear_q);
    pick_internal_q <= |(pick_grant & wait_internal_q);
    pick_fault_q <= err_type_e'(pick_next_fault);
  end

  assign pick_go = pick_q && (pick_clear_q ? clear_ready
                              : ((pick_fault_q == ErrNone || err_room)
                                 && (!pick_internal_q || !slot_internal_i)));
  assign pick_clear = pick_go && pick_clear_q;
  assign pick_finish = pick_go && !pick_clear_q;

  always_comb begin
    wait_d = wait_q & ~pick_grant;
    if (pick_q && !pick_go) wait_d[pick_lock_q] = 1'b1;
    if (rsp_last && !finish_direct) wait_d[rsp_lock] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      wait_clear_q <= '0;
      wait_internal_q <= '0;
    end else begin
      wait_q <= wait_d;
      if (rsp_last && !finish_direct) begin
        wait_clear_q[rsp_lock] <= rsp_clear;
        wait_internal_q[rsp_lock] <= rsp_internal;
      end
    end
  end

  assign finish = finish_direct || pick_finish;
  assign finish_lock = pick_go ? pick_lock_q : rsp_lock;
  assign finish_fault = pick_go ? pick_fault_q : rsp_fault;

  assign info_entry_o[1] = finish_lock;

  // the lock is released a cycle after the line finishes, which keeps the
  // response select off the lock table's reader counts and grants
  logic release_q;
  logic [LockIdxWidth-1:0] release_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_q <= 1'b0;
    else release_q <= finish;
  end

  always_ff @(posedge clk_i) begin
    release_lock_q <= finish_lock;
  end

  assign release_valid_o = release_q;
  assign release_entry_o = release_lock_q;
  assign burst_done_valid_o = finish && (client_q[finish_lock] == ClientUser);
  assign burst_done_idx_o = burst_q[finish_lock];
  assign burst_done_err_o = (finish_fault != ErrNone);
  assign int_done_valid_o = finish && (client_q[finish_lock] != ClientUser);
  assign int_done_client_o = client_q[finish_lock];
  assign int_done_tag_o = int_tag_q[finish_lock];
  assign int_done_fault_o = finish_fault;

  assign err_push = finish && (finish_fault != ErrNone);
  assign err_in = '{
          err_type: finish_fault,
          write: 1'b1,
          addr: line_addr(info_line_i[1]),
          key_valid: key_valid_q[finish_lock],
          key_id: key_q[finish_lock],
          contain: 1'b0
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(err_event_t)),
      .Depth(ErrFifoDepth)
  ) u_err_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(err_push),
      .push_ready_o(err_room),
      .push_data_i(err_in),
      .pop_valid_o(err_valid_o),
      .pop_ready_i(err_ready_i),
      .pop_data_o(err_o),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar lock = 0; lock < NumLocks; lock++) begin : gen_record
    localparam logic [LockIdxWidth-1:0] Lock = LockIdxWidth'(lock);
    logic open, respond, clear_sent, finish_here;

    assign open = commit_push && slot_i.lock == Lock;
    assign respond = rsp_take && !rsp_retry && rsp_lock == Lock;
    assign clear_sent = pick_clear && pick_lock_q == Lock;
    assign finish_here = finish && finish_lock == Lock;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[lock] <= 1'b0;
        pending_q[lock] <= '0;
        fault_q[lock] <= ErrNone;
        client_q[lock] <= ClientUser;
        epoch_q[lock] <= 1'b0;
        fenced_q[lock] <= 1'b0;
        flags_valid_q[lock] <= 1'b0;
        store_due_q[lock] <= 1'b0;
        cleared_q[lock] <= 1'b0;
      end else begin
        if (open) begin
          active_q[lock] <= 1'b1;
          pending_q[lock] <= (slot_i.mac && !EnableTree) ? 2'd2 : 2'd1;
          fault_q[lock] <= ErrNone;
          client_q[lock] <= slot_i.client;
          epoch_q[lock] <= slot_i.epoch;
          fenced_q[lock] <= fenced(slot_i.client, slot_i.table_line);
          flags_valid_q[lock] <= slot_i.mac && slot_i.flags_valid;
          store_due_q[lock] <= commit_in.stored || (EnableTree && slot_i.mac);
          cleared_q[lock] <= 1'b0;
        end else if (respond) begin
          pending_q[lock] <= pending_q[lock] - 2'd1;
          fault_q[lock]   <= rsp_fault;
        end else if (clear_sent) begin
          pending_q[lock] <= 2'd1;
          cleared_q[lock] <= 1'b1;
        end
        if (finish_here) active_q[lock] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (open) begin
        int_tag_q[lock] <= slot_i.int_tag;
        burst_q[lock] <= slot_i.burst;
        key_q[lock] <= slot_i.key_id;
        key_valid_q[lock] <= slot_i.key_valid;
        written_q[lock] <= slot_i.written;
      end
    end

    `ANG_ASSERT(crypto_open_free, open |-> !active_q[lock])
    `ANG_ASSERT(crypto_respond_active, respond |-> active_q[lock] && pending_q[lock] != '0)
    `ANG_ASSERT(crypto_wait_idle, wait_q[lock] |-> active_q[lock] && pending_q[lock] == '0)
    `ANG_ASSERT(crypto_pick_idle, pick_q && pick_lock_q == Lock |-> !wait_q[lock]
                && active_q[lock] && pending_q[lock] == '0)
    `ANG_ASSERT(crypto_finish_idle, finish_here |-> active_q[lock] && (pending_q[lock] == '0
                || (respond && pending_q[lock] == 2'd1)))
  end

  // sweep writes. a line keeps its slot from its commit to its last B, so an
  // error B can be written once more with the same ciphertext while the line
  // lock is held. every sweep line in flight holds one of the sweep unit's
  // tags until its last B, so the slots never run out
  if (EnableTree) begin : gen_sweep_store
    ang_tracker_sweep_store u_sweep_store (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_i(sweep_push),
        .push_lock_i(commit_in.lock),
        .push_line_i(commit_in.line),
        .push_need_store_i(commit_in.stored || commit_in.mac),
        .push_data_i(slot_data_i),
        .stored_i(stored_q),
        .rsp_take_i(rsp_take),
        .rsp_sweep_i(rsp_sweep),
        .rsp_err_i(rsp_err),
        .rsp_last_i(rsp_last),
        .rsp_lock_i(rsp_lock),
        .rsp_retry_o(rsp_retry),
        .rsp_retry_pass_o(rsp_retry_pass),
        .reenc_wr_req_valid_o(reenc_wr_req_valid_o),
        .reenc_wr_req_ready_i(reenc_wr_req_ready_i),
        .reenc_wr_req_o(reenc_wr_req_o)
    );
  end else begin : gen_no_sweep_store
    assign reenc_wr_req_valid_o = 1'b0;
    assign reenc_wr_req_o = '0;
    assign rsp_retry = 1'b0;
    assign rsp_retry_pass = 1'b0;
  end

  assign retry_pass_o = rsp_retry_pass;

  always_comb begin
    epoch_busy_o = '0;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      if (active_q[lock] && fenced_q[lock]) epoch_busy_o[epoch_q[lock]] = 1'b1;
    end
  end

  `ANG_ASSERT(crypto_commit_no_overflow,
              user_push |-> commit_count < CommitCountWidth'(CommitFifoDepth))
  `ANG_ASSERT(crypto_err_has_room, err_push |-> err_room)
  `ANG_ASSERT(crypto_wr_rsp_taken,
              data_wr_rsp_valid_i || reenc_wr_rsp_valid_i || meta_wr_rsp_valid_i |-> rsp_take)
  `ANG_ASSERT(crypto_int_done_free, int_done_valid_o |-> !slot_internal_i)
  `ANG_ASSERT(crypto_clear_once, pick_clear |-> !cleared_q[pick_lock_q] && clear_ready)
  `ANG_ASSERT_HANDSHAKE(crypto_data_wr_req, data_wr_req_valid_o, data_wr_req_ready_i, data_wr_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_reenc_wr_req, reenc_wr_req_valid_o, reenc_wr_req_ready_i,
                        reenc_wr_req_o)
  `ANG_ASSERT(crypto_store_once, store_fire |-> !stored_q[store_lock])
  `ANG_ASSERT(
      crypto_head_stored,
      commit_valid |-> head_stored == (!(commit_head.stored || (EnableTree && commit_head.mac)) || stored_q[commit_head.lock]))
  `ANG_ASSERT(crypto_stored_before_release,
              rsp_last && store_due_q[rsp_lock] |-> stored_q[rsp_lock])

endmodule
