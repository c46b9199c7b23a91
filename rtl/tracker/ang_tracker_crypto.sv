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
    // the value goes on to the pad lane, so the truncated tag is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mac_rsp_t mac_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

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
    output logic      [ LockSetWidth-1:0] release_set_o,
    output logic      [ LockWayWidth-1:0] release_way_o,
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

  localparam int unsigned NumLocks = LockSets * LockWays;
  localparam int unsigned CommitCountWidth = $clog2(CommitFifoDepth + 1);
  localparam int unsigned PadCountWidth = $clog2(PadFifoDepth + 1);
  localparam int unsigned MetaCountWidth = $clog2(MetaFifoDepth + 1);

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

  typedef struct packed {
    logic [PadTagWidth-1:0] tag;
    logic [BlockWidth-1:0]  value;
  } pad_entry_t;

  typedef struct packed {
    logic [LockIdxWidth-1:0] lock;
    logic [LineIdxWidth-1:0] line;
    logic [LineIdxWidth-1:0] mac_line;
    logic [2:0] slot;
    logic [MacWidth-1:0] tag56;
  } meta_entry_t;

  typedef struct packed {
    logic [LockIdxWidth-1:0] lock;
    logic [LineIdxWidth-1:0] line;
    logic [LineIdxWidth-1:0] mac_line;
  } commit_line_t;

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

  assign head_stored = !(commit_head.stored || (EnableTree && commit_head.mac))
                       || stored_q[commit_head.lock];
  assign data_wr_req_valid_o = commit_valid && head_data_valid_q
                               && (EnableTree || !commit_head.mac || head_mac_done_q) && head_stored;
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

  // mac requests, checks first

  localparam int unsigned MacQueueDepth = 3;
  localparam int unsigned MacCountWidth = $clog2(MacQueueDepth + 1);

  logic mac_in_valid, mac_in_ready;
  logic queue_out_valid, queue_out_ready, queue_held_q, ctr_pick;
  mac_req_t queue_out;
  mac_req_t mac_in, commit_mac;
  logic [MacCountWidth-1:0] mac_count;
  logic [  PadCountWidth:0] pad_used_q;
  logic [ MetaCountWidth:0] meta_used_q;
  logic pad_fifo_push, pad_fifo_valid, pad_fifo_pop;
  pad_entry_t pad_fifo_in, pad_fifo_head;
  logic meta_fifo_push, meta_fifo_valid, meta_fifo_pop;
  meta_entry_t meta_fifo_in, meta_fifo_head;

  logic mac_issue_room;

  assign mac_issue_room = !check_valid_i && mac_in_ready
                          && (32'(pad_used_q) + 1 <= PadFifoDepth)
                          && (32'(meta_used_q) < MetaFifoDepth);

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
    assign commit_mac_push = tag_valid_q && mac_issue_room;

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
    assign commit_mac_push = commit_valid && head_data_valid_q && commit_head.mac
                             && !head_mac_done_q && mac_issue_room;
  end
  assign mac_in_valid = check_valid_i || commit_mac_push;
  assign mac_in = check_valid_i ? check_i : commit_mac;

  ang_fifo #(
      .Width($bits(mac_req_t)),
      .Depth(MacQueueDepth)
  ) u_mac_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(mac_in_valid),
      .push_ready_o(mac_in_ready),
      .push_data_i(mac_in),
      .pop_valid_o(queue_out_valid),
      .pop_ready_i(queue_out_ready),
      .pop_data_o(queue_out),
      .count_o(mac_count)
  );

  // a request shown and not taken is shown again, so the counter path waits
  // behind a held one
  assign ctr_pick = ctr_mac_valid_i && !queue_held_q;
  assign mac_req_valid_o = ctr_pick || queue_out_valid;
  assign mac_req_o = ctr_pick ? ctr_mac_i : queue_out;
  assign ctr_mac_ready_o = mac_req_ready_i && !queue_held_q;
  assign queue_out_ready = mac_req_ready_i && !ctr_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) queue_held_q <= 1'b0;
    else queue_held_q <= queue_out_valid && !ctr_pick && !mac_req_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_used_q  <= '0;
      meta_used_q <= '0;
    end else begin
      pad_used_q <= pad_used_q + (PadCountWidth + 1)'(mac_in_valid)
                    - (PadCountWidth + 1)'(pad_fifo_pop);
      meta_used_q <= meta_used_q + (MetaCountWidth + 1)'(commit_mac_push)
                     - (MetaCountWidth + 1)'(meta_fifo_pop);
    end
  end

  // a check launched now reaches the queue next cycle and must find room there,
  // after at most one other push. the room is judged from registers alone to
  // keep the launch choice short
  assign check_room_o = (mac_count <= MacCountWidth'(MacQueueDepth - 2))
                        && (32'(pad_used_q) + 2 <= PadFifoDepth);

  // pad lane, mac values before tweaks

  assign ctr_mac_rsp_valid_o = mac_rsp_valid_i
                               && (mac_rsp_i.tag[MacTagWidth-1-:2] == MacKindCounter);
  assign pad_fifo_push = mac_rsp_valid_i && !ctr_mac_rsp_valid_o;
  assign pad_fifo_in = '{
          tag: {
            (mac_rsp_i.tag[MacTagWidth-1-:2] == MacKindCommit) ? PadKindCommit : PadKindCheck,
            (PadTagWidth - 2)'(mac_rsp_i.tag[MacTagWidth-3:0])
          },
          value: mac_rsp_i.value
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(pad_entry_t)),
      .Depth(PadFifoDepth)
  ) u_pad_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(pad_fifo_push),
      .push_ready_o(),
      .push_data_i(pad_fifo_in),
      .pop_valid_o(pad_fifo_valid),
      .pop_ready_i(pad_fifo_pop),
      .pop_data_o(pad_fifo_head),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic pad_valid_q, pad_load;
  pad_req_t pad_q;

  assign pad_load = !pad_valid_q || pad_req_ready_i;
  assign pad_fifo_pop = pad_load && pad_fifo_valid;
  assign tweak_ready_o = pad_load && !pad_fifo_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_valid_q <= 1'b0;
    end else if (pad_load) begin
      pad_valid_q <= pad_fifo_valid || tweak_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pad_load) begin
      if (pad_fifo_valid) begin
        pad_q <= '{
            key_sel: PadKeyIntegrity,
            key_id: '0,
            block: pad_fifo_head.value,
            tag: pad_fifo_head.tag
        };
      end else begin
        pad_q <= tweak_i;
      end
    end
  end

  assign pad_req_valid_o = pad_valid_q;
  assign pad_req_o = pad_q;

  // mac line writes

  // a commit tag's line and mac line are looked up when its pad request
  // leaves, so the pad lane's response reaches neither the lock table nor the
  // address adder. the pad lane returns blocks under Ki in the order they were
  // issued, so the response takes the oldest entry
  localparam int unsigned CommitLineDepth = 16;
  localparam int unsigned CommitLineCountWidth = $clog2(CommitLineDepth + 1);

  logic commit_line_push, commit_line_valid;
  logic [CommitLineCountWidth-1:0] commit_line_count;
  commit_line_t commit_line_in, commit_line_head;

  assign commit_line_push = pad_req_valid_o && pad_req_ready_i
                            && (pad_q.tag[PadTagWidth-1-:2] == PadKindCommit);
  assign info_entry_o[0] = LockIdxWidth'(pad_q.tag);
  assign commit_line_in = '{
          lock: LockIdxWidth'(pad_q.tag),
          line: info_line_i[0],
          mac_line: mac_line(cfg_i, info_line_i[0])
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(commit_line_t)),
      .Depth(CommitLineDepth)
  ) u_commit_line (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(commit_line_push),
      .push_ready_o(),
      .push_data_i(commit_line_in),
      .pop_valid_o(commit_line_valid),
      .pop_ready_i(meta_fifo_push),
      .pop_data_o(commit_line_head),
      .count_o(commit_line_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign meta_fifo_push = pad_rsp_valid_i && (pad_rsp_i.tag[PadTagWidth-1-:2] == PadKindCommit);
  assign meta_fifo_in = '{
          lock: commit_line_head.lock,
          line: commit_line_head.line,
          mac_line: commit_line_head.mac_line,
          slot: commit_line_head.line[2:0],
          tag56: trunc56(pad_rsp_i.block)
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(meta_entry_t)),
      .Depth(MetaFifoDepth)
  ) u_meta_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(meta_fifo_push),
      .push_ready_o(),
      .push_data_i(meta_fifo_in),
      .pop_valid_o(meta_fifo_valid),
      .pop_ready_i(meta_fifo_pop),
      .pop_data_o(meta_fifo_head),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // commit records, one per line lock
  logic [NumLocks-1:0] active_q;
  logic [1:0] pending_q[NumLocks];
  err_type_e fault_q[NumLocks];
  client_e client_q[NumLocks];
  logic [IntTagWidth-1:0] int_tag_q[NumLocks];
  logic [BurstIdxWidth-1:0] burst_q[NumLocks];
  logic [KeyIdWidth-1:0] key_q[NumLocks];
  logic [NumLocks-1:0] epoch_q, fenced_q, flags_valid_q, key_valid_q, store_due_q, written_q;

  logic [2:0] meta_k;

  assign meta_k = meta_fifo_head.slot;

  always_comb begin
    meta_wr_req_o.tag = EngineTagWidth'(meta_fifo_head.lock);
    meta_wr_req_o.line = meta_fifo_head.mac_line;
    meta_wr_req_o.data = '0;
    meta_wr_req_o.strb = '0;
    meta_wr_req_o.data[MacWidth*meta_k+:MacWidth] = meta_fifo_head.tag56;
    meta_wr_req_o.strb[7*meta_k+:7] = '1;
    if (flags_valid_q[meta_fifo_head.lock]) begin
      meta_wr_req_o.data[8*(FlagByte+32'(meta_k))] = written_q[meta_fifo_head.lock];
      meta_wr_req_o.strb[FlagByte+32'(meta_k)] = 1'b1;
    end
  end

  // with the tree the tags of write-once lines go to the tree, so the mac
  // lines are never written here
  logic store_held_q, store_pick_ctr, store_fire;
  logic [LockIdxWidth-1:0] store_lock;

  assign meta_wr_req_valid_o = !EnableTree && meta_fifo_valid;
  assign store_pick_ctr = ctr_store_valid_i && !store_held_q;
  assign mac_store_valid_o = store_pick_ctr || (EnableTree && meta_fifo_valid);
  assign mac_store_o = store_pick_ctr ? ctr_store_i : '{
          line: meta_fifo_head.line,
          mac: meta_fifo_head.tag56
      };
  assign ctr_store_ready_o = mac_store_ready_i && !store_held_q;
  assign store_fire = mac_store_valid_o && mac_store_ready_i;
  assign store_lock = store_pick_ctr ? ctr_store_lock_i : meta_fifo_head.lock;
  assign meta_fifo_pop = meta_fifo_valid
                         && (EnableTree ? (mac_store_ready_i && !store_pick_ctr)
                                        : meta_wr_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) store_held_q <= 1'b0;
    else store_held_q <= EnableTree && meta_fifo_valid && !store_pick_ctr && !mac_store_ready_i;
  end

  // memory responses of committed lines

  logic rsp_take, rsp_meta, rsp_err, rsp_last;
  logic [LockIdxWidth-1:0] rsp_lock;
  err_type_e rsp_fault;
  logic err_push, err_room;
  err_event_t err_in;

  // one B a cycle, data first. the data and sweep queues of the memory port
  // take at most one B a cycle between them, so neither fills while this
  // drains one a cycle
  logic rsp_sweep;

  assign data_wr_rsp_ready_o = err_room && !slot_internal_i;
  assign reenc_wr_rsp_ready_o = err_room && !slot_internal_i && !data_wr_rsp_valid_i;
  assign meta_wr_rsp_ready_o = err_room && !slot_internal_i && !data_wr_rsp_valid_i
                               && !reenc_wr_rsp_valid_i;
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

  // a line's tag is in the tree until its lock is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
    end else begin
      if (rsp_last) stored_q[rsp_lock] <= 1'b0;
      if (store_fire) stored_q[store_lock] <= 1'b1;
    end
  end

  // the mac-line write of a write-once or table line belongs to its line
  // write, so its error is a data write error too
  always_comb begin
    rsp_fault = fault_q[rsp_lock];
    if (rsp_fault == ErrNone && rsp_err) rsp_fault = ErrDataWrite;
  end

  assign info_entry_o[1] = rsp_lock;

  // the lock is released a cycle after the last write response, which keeps
  // the response select off the lock table's reader counts and wait masks
  logic release_q;
  logic [LockIdxWidth-1:0] release_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_q <= 1'b0;
    else release_q <= rsp_last;
  end

  always_ff @(posedge clk_i) begin
    release_lock_q <= rsp_lock;
  end

  assign release_valid_o = release_q;
  assign release_set_o = release_lock_q[LockIdxWidth-1:LockWayWidth];
  assign release_way_o = release_lock_q[LockWayWidth-1:0];
  assign burst_done_valid_o = rsp_last && (client_q[rsp_lock] == ClientUser);
  assign burst_done_idx_o = burst_q[rsp_lock];
  assign burst_done_err_o = (rsp_fault != ErrNone);
  assign int_done_valid_o = rsp_last && (client_q[rsp_lock] != ClientUser);
  assign int_done_client_o = client_q[rsp_lock];
  assign int_done_tag_o = int_tag_q[rsp_lock];
  assign int_done_fault_o = rsp_fault;

  assign err_push = rsp_last && (rsp_fault != ErrNone);
  assign err_in = '{
          err_type: rsp_fault,
          write: 1'b1,
          addr: line_addr(info_line_i[1]),
          key_valid: key_valid_q[rsp_lock],
          key_id: key_q[rsp_lock],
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
    logic open, respond;

    assign open = commit_push && slot_i.lock == Lock;
    assign respond = rsp_take && !rsp_retry && rsp_lock == Lock;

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
      end else if (open) begin
        active_q[lock] <= 1'b1;
        pending_q[lock] <= (slot_i.mac && !EnableTree) ? 2'd2 : 2'd1;
        fault_q[lock] <= ErrNone;
        client_q[lock] <= slot_i.client;
        epoch_q[lock] <= slot_i.epoch;
        fenced_q[lock] <= fenced(slot_i.client, slot_i.table_line);
        flags_valid_q[lock] <= slot_i.mac && slot_i.flags_valid;
        store_due_q[lock] <= commit_in.stored || (EnableTree && slot_i.mac);
      end else if (respond) begin
        pending_q[lock] <= pending_q[lock] - 2'd1;
        fault_q[lock]   <= rsp_fault;
        if (pending_q[lock] == 2'd1) active_q[lock] <= 1'b0;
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
  end

  // sweep writes. a line keeps its slot from its commit to its last B, so an
  // error B can be written once more with the same ciphertext while the line
  // lock is held. every sweep line in flight holds one of the sweep unit's
  // tags until its last B, so the slots never run out
  if (EnableTree) begin : gen_sweep_store
    localparam int unsigned SlotIdxWidth = $clog2(SweepQueueDepth);

    logic [SweepQueueDepth-1:0] busy_q, due_q, retried_q, need_store_q, ready, rsp_match;
    logic [LockIdxWidth-1:0] lock_q[SweepQueueDepth];
    logic [LineIdxWidth-1:0] line_q[SweepQueueDepth];
    logic [SlotIdxWidth-1:0] free_slot, pick_slot, rsp_slot, out_slot_q;
    logic free_any, pick_valid, pick, out_valid_q;
    logic [DataWidth-1:0] out_data;

    always_comb begin
      free_slot = '0;
      free_any  = 1'b0;
      rsp_slot  = '0;
      for (int slot = SweepQueueDepth - 1; slot >= 0; slot--) begin
        if (!busy_q[slot]) begin
          free_slot = SlotIdxWidth'(slot);
          free_any  = 1'b1;
        end
        if (rsp_match[slot]) rsp_slot = SlotIdxWidth'(slot);
      end
    end

    // a line goes out once its tag is in the tree
    for (genvar slot = 0; slot < SweepQueueDepth; slot++) begin : gen_slot_state
      assign ready[slot] = due_q[slot] && (!need_store_q[slot] || stored_q[lock_q[slot]]);
      assign rsp_match[slot] = busy_q[slot] && (lock_q[slot] == rsp_lock);
    end

    /* verilator lint_off PINCONNECTEMPTY */
    ang_rr_arb #(
        .Num(SweepQueueDepth)
    ) u_sweep_pick (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(ready),
        .accept_i(pick),
        .grant_o(),
        .grant_idx_o(pick_slot),
        .grant_valid_o(pick_valid)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign pick = pick_valid && (!out_valid_q || reenc_wr_req_ready_i);

    // the first error b of a sweep line sends it again instead of ending it
    assign rsp_retry = rsp_take && rsp_sweep && rsp_err && !retried_q[rsp_slot];
    assign rsp_retry_pass = rsp_last && rsp_sweep && !rsp_err && retried_q[rsp_slot];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q <= '0;
        due_q <= '0;
        retried_q <= '0;
        need_store_q <= '0;
        out_valid_q <= 1'b0;
        out_slot_q <= '0;
      end else begin
        if (pick) begin
          due_q[pick_slot] <= 1'b0;
          out_slot_q <= pick_slot;
        end
        if (!out_valid_q || reenc_wr_req_ready_i) out_valid_q <= pick;
        if (rsp_retry) begin
          due_q[rsp_slot] <= 1'b1;
          retried_q[rsp_slot] <= 1'b1;
        end
        if (rsp_last && rsp_sweep) busy_q[rsp_slot] <= 1'b0;
        if (sweep_push) begin
          busy_q[free_slot] <= 1'b1;
          due_q[free_slot] <= 1'b1;
          retried_q[free_slot] <= 1'b0;
          need_store_q[free_slot] <= commit_in.stored || commit_in.mac;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (sweep_push) begin
        lock_q[free_slot] <= commit_in.lock;
        line_q[free_slot] <= commit_in.line;
      end
    end

    ang_ram_1r1w #(
        .Depth(SweepQueueDepth),
        .Width(DataWidth)
    ) u_sweep_data (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .read_en_i(pick),
        .read_addr_i(pick_slot),
        .read_data_o(out_data),
        .write_en_i(sweep_push),
        .write_addr_i(free_slot),
        .write_data_i(slot_data_i),
        .write_mask_i('1)
    );

    assign reenc_wr_req_valid_o = out_valid_q;
    assign reenc_wr_req_o = '{
            tag: EngineTagWidth'(lock_q[out_slot_q]),
            line: line_q[out_slot_q],
            data: out_data,
            strb: '1
        };

    `ANG_ASSERT(crypto_sweep_slot_free, sweep_push |-> free_any)
    `ANG_ASSERT(crypto_sweep_b_known, rsp_take && rsp_sweep |-> rsp_match != '0)
    `ANG_ASSERT(crypto_sweep_one_slot, $onehot0(rsp_match))
    `ANG_ASSERT(crypto_sweep_not_twice, pick |-> busy_q[pick_slot])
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
  `ANG_ASSERT(crypto_pad_no_overflow,
              pad_fifo_push |-> pad_used_q <= (PadCountWidth + 1)'(PadFifoDepth))
  `ANG_ASSERT(crypto_meta_no_overflow,
              meta_fifo_push |-> meta_used_q <= (MetaCountWidth + 1)'(MetaFifoDepth))
  `ANG_ASSERT(crypto_commit_line_room,
              commit_line_push |-> commit_line_count < CommitLineCountWidth'(CommitLineDepth))
  `ANG_ASSERT(
      crypto_commit_line_order,
      meta_fifo_push |-> commit_line_valid && commit_line_head.lock == LockIdxWidth'(pad_rsp_i.tag))
  `ANG_ASSERT(crypto_check_has_room, check_valid_i |-> mac_in_ready)
  `ANG_ASSERT(crypto_err_has_room, err_push |-> err_room)
  `ANG_ASSERT_HANDSHAKE(crypto_data_wr_req, data_wr_req_valid_o, data_wr_req_ready_i, data_wr_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_reenc_wr_req, reenc_wr_req_valid_o, reenc_wr_req_ready_i,
                        reenc_wr_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_meta_wr_req, meta_wr_req_valid_o, meta_wr_req_ready_i, meta_wr_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_pad_req, pad_req_valid_o, pad_req_ready_i, pad_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_mac_req, mac_req_valid_o, mac_req_ready_i, mac_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_mac_store, mac_store_valid_o, mac_store_ready_i, mac_store_o)
  `ANG_ASSERT(crypto_store_once, store_fire |-> !stored_q[store_lock])
  `ANG_ASSERT(crypto_stored_before_release,
              rsp_last && store_due_q[rsp_lock] |-> stored_q[rsp_lock])
  `ANG_ASSERT(crypto_no_meta_write_with_tree, !EnableTree || !meta_wr_req_valid_o)

endmodule
