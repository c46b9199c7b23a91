`include "ang_assert.svh"

module ang_tree_wb
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic         [LevelWidth-1:0] top_level_i,
  input level_bases_t                  bases_i,

  // lines leaving the cache
  input  wb_alloc_t                 alloc_i,
  input  logic      [DataWidth-1:0] alloc_data_i,
  output logic                      tree_free_o,
  output logic                      mac_free_o,
  output logic                      mac_free_two_o,
  output logic                      tree_free_two_o,
  output logic      [    NumWb-1:0] active_o,
  output meta_id_t  [    NumWb-1:0] line_o,

  // parent counters and block macs through the pipeline
  output logic         op_valid_o,
  input  logic         op_ready_i,
  output pipe_op_t     op_o,
  // results carry fields for the walks as well
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_result_t result_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         parent_result_i,

  // tags
  output logic                  job_valid_o,
  input  logic                  job_ready_i,
  output logic [ DataWidth-1:0] job_data_o,
  output logic [BlockWidth-1:0] job_block_o,
  output logic [OwnerWidth-1:0] job_owner_o,
  input  logic                  job_result_valid_i,
  input  logic [OwnerWidth-1:0] job_result_owner_i,
  input  logic [  MacWidth-1:0] job_result_tag_i,

  // memory
  output logic        meta_wr_req_valid_o,
  input  logic        meta_wr_req_ready_i,
  output mem_wr_req_t meta_wr_req_o,
  input  logic        meta_wr_rsp_valid_i,
  input  mem_wr_rsp_t meta_wr_rsp_i,

  // parent release and failures
  output logic                        release_o,
  output logic       [  SetWidth-1:0] release_set_o,
  output logic       [  WayWidth-1:0] release_way_o,
  input  logic       [OwnerWidth-1:0] restore_owner_i,
  output logic       [ DataWidth-1:0] restore_data_o,
  output logic                        fwb_push_o,
  output meta_id_t                    fwb_line_o,
  output logic       [ DataWidth-1:0] fwb_data_o,

  // mac lines written again from the failed-write-back buffer
  input  fwb_retry_t                      fwb_retry_i,
  input  logic            [DataWidth-1:0] fwb_retry_data_i,
  input  logic            [   NumFwb-1:0] fwb_retry_live_i,
  output logic                            fwb_retry_take_o,
  output fwb_retry_done_t                 fwb_retry_done_o,
  input  logic            [ NumMshrs-1:0] mshr_valid_i,
  input  meta_id_t        [ NumMshrs-1:0] mshr_line_i,
  // mshrs whose memory read is not yet answered, for the checks
  input  logic            [ NumMshrs-1:0] mshr_reading_i,
  output logic                        err_event_valid_o,
  input  logic                        err_event_ready_i,
  output err_event_t                  err_event_o,

  output logic busy_o
);

  typedef enum logic [2:0] {
    SlotFree = 3'd0,
    SlotParent = 3'd1,
    SlotHash = 3'd2,
    SlotWrite = 3'd3,
    SlotSent = 3'd4,
    SlotReport = 3'd5,
    SlotRelease = 3'd6,
    SlotRestore = 3'd7
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    meta_id_t line;
    logic [NumFields-1:0] fields;
    logic [WayWidth-1:0] parent_way;
    logic parent_root;
    logic waiting;
    logic written;
    logic [NodeCounterWidth-1:0] counter;
    logic [MacWidth-1:0] mac;
    logic block_mac_done;
    logic retried;
    logic from_fwb;
    logic [FwbIdxWidth-1:0] fwb_idx;
    logic [2:0] settle;
  } slot_t;

  // storage is padded to a power of two so that every slot index reads a slot
  localparam int unsigned WbSlots = 1 << WbIdxWidth;
  slot_t [WbSlots-1:0] slot_d, slot_q;
  logic [WbSlots-1:0][DataWidth-1:0] data_q;

  // helpers read a few fields of a slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetWidth-1:0] tree_set(input tree_id_t id);
    return (Sets > 1) ? SetWidth'(tree_set_hash(id)) : '0;
  endfunction

  function automatic logic is_block(input slot_t slot);
    tree_id_t id;
    id = slot.line.id;
    return !slot.line.is_mac && (id.level == '0);
  endfunction

  // free slots, tree lines in the low slots. a retry from the buffer takes
  // the highest free mac slot and an eviction the lowest
  logic [WbIdxWidth-1:0] tree_idx, mac_idx, retry_idx;
  logic [WbIdxWidth-1:0] mac_free_count, tree_free_count;
  logic any_mac_free;
  always_comb begin
    tree_free_o = 1'b0;
    any_mac_free = 1'b0;
    mac_free_count = '0;
    tree_free_count = '0;
    tree_idx = '0;
    mac_idx = WbIdxWidth'(NumTreeWb);
    retry_idx = WbIdxWidth'(NumTreeWb);
    for (int s = NumWb - 1; s >= 0; s--) begin
      active_o[s] = (slot_q[s].state != SlotFree);
      line_o[s]   = slot_q[s].line;
      if (slot_q[s].state == SlotFree) begin
        if (s < NumTreeWb) begin
          tree_free_o = 1'b1;
          tree_free_count = tree_free_count + 1'b1;
          tree_idx = WbIdxWidth'(s);
        end else begin
          any_mac_free = 1'b1;
          mac_free_count = mac_free_count + 1'b1;
          mac_idx = WbIdxWidth'(s);
        end
      end
    end
    for (int s = NumTreeWb; s < NumWb; s++) begin
      if (slot_q[s].state == SlotFree) retry_idx = WbIdxWidth'(s);
    end
  end

  // written image of a slot: the tag in the node, or the dirty fields of a mac line
  function automatic logic [DataWidth-1:0] image(input slot_t slot,
                                                 input logic [DataWidth-1:0] data);
    logic [DataWidth-1:0] line;
    tree_id_t id;
    id   = slot.line.id;
    line = data;
    if (!slot.line.is_mac && (id.level != '0)) begin
      line[MacWidth*BlockField+:MacWidth] = slot.mac;
      line[DataWidth-1-:8] = '0;
    end
    return line;
  endfunction

  function automatic logic [StrbWidth-1:0] strobes(input slot_t slot);
    logic [StrbWidth-1:0] strb;
    strb = '1;
    if (slot.line.is_mac) begin
      strb = '0;
      for (int unsigned f = 0; f < NumFields; f++) begin
        if (slot.fields[f]) strb[7*f+:7] = '1;
      end
    end
    return strb;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A mac line from the buffer is written only once the pipeline has seen its
  // slot for a few cycles and no fill of the line is in flight, because a
  // fill that read memory before this write would install the older fields
  // after the entry is freed.
  logic [NumWb-1:0] retry_clear;
  always_comb begin
    for (int unsigned s = 0; s < NumWb; s++) begin
      retry_clear[s] = (slot_q[s].settle == '0) && fwb_retry_live_i[slot_q[s].fwb_idx];
      for (int unsigned m = 0; m < NumMshrs; m++) begin
        if (mshr_valid_i[m] && (mshr_line_i[m] == slot_q[s].line)) retry_clear[s] = 1'b0;
      end
    end
  end

  // A retry takes any free mac slot ahead of evictions, but only while no
  // other retry holds one. The other slot then always ends at a memory
  // answer, so evictions still get a slot. A retry that fails twice waits
  // RetryPause cycles before the next.
  localparam int unsigned RetryPause = 1023;
  logic [9:0] pause_q;
  logic retry_held;
  always_comb begin
    retry_held = 1'b0;
    for (int unsigned s = NumTreeWb; s < NumWb; s++) begin
      if ((slot_q[s].state != SlotFree) && slot_q[s].from_fwb) retry_held = 1'b1;
    end
  end
  assign fwb_retry_take_o = fwb_retry_i.valid && any_mac_free && !retry_held && (pause_q == '0);
  assign mac_free_o = (mac_free_count > WbIdxWidth'(fwb_retry_take_o));
  assign mac_free_two_o = (mac_free_count > WbIdxWidth'(fwb_retry_take_o) + WbIdxWidth'(1));
  assign tree_free_two_o = (tree_free_count > WbIdxWidth'(1));

  // one operation, one hash and one write at a time, each held until taken
  logic op_valid_q, job_valid_q, write_valid_q;
  pipe_op_t op_q;
  logic [WbIdxWidth-1:0] job_slot_q, write_slot_q;
  logic [NumWb-1:0] want_op, want_hash, want_write;
  logic op_load, job_load, write_load;
  logic [WbIdxWidth-1:0] op_slot, job_slot, write_slot;

  always_comb begin
    for (int unsigned s = 0; s < NumWb; s++) begin
      logic other_write;
      other_write = 1'b0;
      for (int unsigned t = 0; t < NumWb; t++) begin
        if ((t != s) && (slot_q[t].state == SlotSent) && (slot_q[t].line == slot_q[s].line)) begin
          other_write = 1'b1;
        end
      end
      want_op[s] = !slot_q[s].waiting && ((slot_q[s].state == SlotParent)
          || (slot_q[s].state == SlotRestore)
          || ((slot_q[s].state == SlotSent) && is_block(slot_q[s]) && !slot_q[s].block_mac_done));
      want_hash[s] = (slot_q[s].state == SlotHash) && !slot_q[s].waiting;
      want_write[s] = (slot_q[s].state == SlotWrite) && !slot_q[s].waiting && !other_write
          && !(slot_q[s].from_fwb && !retry_clear[s]);
    end
    op_slot = '0;
    job_slot = '0;
    write_slot = '0;
    for (int s = NumWb - 1; s >= 0; s--) begin
      if (want_op[s]) op_slot = WbIdxWidth'(s);
      if (want_hash[s]) job_slot = WbIdxWidth'(s);
      if (want_write[s]) write_slot = WbIdxWidth'(s);
    end
    // a restore goes first because it never fails and frees a MAC slot, which
    // a block MAC write of a lower slot may be retrying for
    for (int s = NumWb - 1; s >= 0; s--) begin
      if (want_op[s] && (slot_q[s].state == SlotRestore)) op_slot = WbIdxWidth'(s);
    end
  end

  assign op_load = (!op_valid_q || op_ready_i) && (want_op != '0);
  assign job_load = (!job_valid_q || job_ready_i) && (want_hash != '0);
  assign write_load = (!write_valid_q || meta_wr_req_ready_i) && (want_write != '0);

  pipe_op_t next_op;
  always_comb begin
    tree_id_t id, parent;
    id = slot_q[op_slot].line.id;
    parent = parent_id(id);
    next_op = '0;
    next_op.fault = ErrNone;
    next_op.owner = OwnerWidth'(op_slot);
    if (slot_q[op_slot].state == SlotParent) begin
      next_op.kind = PipeParentRead;
      next_op.tree_id = parent;
      next_op.way = slot_q[op_slot].parent_way;
      next_op.root = slot_q[op_slot].parent_root;
      next_op.slot = child_slot(id);
    end else if (slot_q[op_slot].state == SlotRestore) begin
      next_op.kind = PipeMacFill;
      next_op.reserve = 1'b1;
      next_op.owner = OwnerWidth'(RestoreOwner) + OwnerWidth'(op_slot);
      next_op.mac_id = MacIdWidth'(slot_q[op_slot].line.id);
      next_op.mac = MacWidth'(slot_q[op_slot].fields);
    end else begin
      next_op.kind = PipeMacWrite;
      next_op.reserve = 1'b1;
      next_op.mac_id = MacIdWidth'({id.index, 3'b000});
      next_op.field = FieldWidth'(BlockField);
      next_op.mac = slot_q[op_slot].mac;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_q <= '0;
      job_valid_q <= 1'b0;
      job_slot_q <= '0;
      write_valid_q <= 1'b0;
      write_slot_q <= '0;
    end else begin
      if (!op_valid_q || op_ready_i) begin
        op_valid_q <= op_load;
        if (op_load) op_q <= next_op;
      end
      if (!job_valid_q || job_ready_i) begin
        job_valid_q <= job_load;
        if (job_load) job_slot_q <= job_slot;
      end
      if (!write_valid_q || meta_wr_req_ready_i) begin
        write_valid_q <= write_load;
        if (write_load) write_slot_q <= write_slot;
      end
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o = op_q;

  always_comb begin
    job_data_o = data_q[job_slot_q];
    if (slot_q[job_slot_q].line.id[TreeIdWidth-1-:LevelWidth] != '0)
      job_data_o[MacWidth*BlockField+:MacWidth] = '0;
    job_block_o =
        meta_pad_block(meta_line(slot_q[job_slot_q].line, bases_i), slot_q[job_slot_q].counter);
  end
  assign job_valid_o = job_valid_q;
  assign job_owner_o = OwnerWidth'(job_slot_q);

  assign meta_wr_req_valid_o = write_valid_q;
  always_comb begin
    meta_wr_req_o.tag  = EngineTagWidth'(write_slot_q);
    meta_wr_req_o.line = meta_line(slot_q[write_slot_q].line, bases_i);
    meta_wr_req_o.data = image(slot_q[write_slot_q], data_q[write_slot_q]);
    meta_wr_req_o.strb = strobes(slot_q[write_slot_q]);
  end

  // failure reports, one at a time and held until taken
  logic [NumWb-1:0] want_report;
  logic [WbIdxWidth-1:0] report_slot, report_first;
  logic report_lock_q;
  logic [WbIdxWidth-1:0] report_slot_q;
  always_comb begin
    report_first = '0;
    for (int s = NumWb - 1; s >= 0; s--) begin
      want_report[s] = (slot_q[s].state == SlotReport);
      if (want_report[s]) report_first = WbIdxWidth'(s);
    end
    report_slot = report_lock_q ? report_slot_q : report_first;
  end
  assign err_event_valid_o = (want_report != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_lock_q <= 1'b0;
      report_slot_q <= '0;
    end else begin
      report_lock_q <= err_event_valid_o && !err_event_ready_i;
      report_slot_q <= report_slot;
    end
  end
  always_comb begin
    err_event_o = '0;
    err_event_o.err_type = ErrMetaWrite;
    err_event_o.write = 1'b1;
    err_event_o.addr = line_addr(meta_line(slot_q[report_slot].line, bases_i));
  end

  // parent releases, one at a time
  logic [NumWb-1:0] want_release;
  logic [WbIdxWidth-1:0] release_slot;
  always_comb begin
    tree_id_t parent;
    release_slot = '0;
    for (int s = NumWb - 1; s >= 0; s--) begin
      want_release[s] = (slot_q[s].state == SlotRelease);
      if (want_release[s]) release_slot = WbIdxWidth'(s);
    end
    parent = parent_id(slot_q[release_slot].line.id);
    release_o = (want_release != '0) && !slot_q[release_slot].line.is_mac
        && !slot_q[release_slot].parent_root;
    release_set_o = tree_set(parent);
    release_way_o = slot_q[release_slot].parent_way;
  end

  // slot sequencing
  logic [WbIdxWidth-1:0] rsp_slot;
  assign rsp_slot = WbIdxWidth'(meta_wr_rsp_i.tag);

  assign restore_data_o = data_q[WbIdxWidth'(restore_owner_i-OwnerWidth'(RestoreOwner))];

  // a retried mac line frees its buffer entry on OKAY and stays there after two failures
  always_comb begin
    fwb_retry_done_o = '0;
    fwb_retry_done_o.idx = slot_q[rsp_slot].fwb_idx;
    fwb_retry_done_o.ok = !meta_wr_rsp_i.err;
    fwb_retry_done_o.valid = meta_wr_rsp_valid_i && slot_q[rsp_slot].from_fwb
        && (!meta_wr_rsp_i.err || slot_q[rsp_slot].retried);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q <= '0;
    end else if (fwb_retry_done_o.valid && !fwb_retry_done_o.ok) begin
      pause_q <= 10'(RetryPause);
    end else if (pause_q != '0) begin
      pause_q <= pause_q - 1'b1;
    end
  end

  // a node or block whose write failed twice keeps serving from the buffer
  assign fwb_push_o = meta_wr_rsp_valid_i && meta_wr_rsp_i.err && slot_q[rsp_slot].retried
      && !slot_q[rsp_slot].line.is_mac;
  assign fwb_line_o = slot_q[rsp_slot].line;
  assign fwb_data_o = image(slot_q[rsp_slot], data_q[rsp_slot]);

  logic [LevelWidth-1:0] alloc_level;
  assign alloc_level = alloc_i.id[TreeIdWidth-1-:LevelWidth];

  always_comb begin
    slot_d = slot_q;
    for (int unsigned s = 0; s < NumWb; s++) begin
      if (op_load && (op_slot == WbIdxWidth'(s))) slot_d[s].waiting = 1'b1;
      if (job_load && (job_slot == WbIdxWidth'(s))) slot_d[s].waiting = 1'b1;
      if (write_load && (write_slot == WbIdxWidth'(s))) begin
        slot_d[s].state   = SlotSent;
        slot_d[s].waiting = 1'b0;
      end

      if (parent_result_i && (result_i.owner == OwnerWidth'(s))) begin
        slot_d[s].counter = result_i.counter;
        slot_d[s].state   = SlotHash;
        slot_d[s].waiting = 1'b0;
      end
      if (job_result_valid_i && (job_result_owner_i == OwnerWidth'(s))) begin
        slot_d[s].mac = job_result_tag_i;
        slot_d[s].state = SlotWrite;
        slot_d[s].waiting = 1'b0;
      end
      if (result_i.valid && (result_i.kind == PipeMacWrite) && (result_i.owner == OwnerWidth'(s))) begin
        slot_d[s].waiting = 1'b0;
        if (result_i.ok) slot_d[s].block_mac_done = 1'b1;
      end

      if (slot_q[s].settle != '0) slot_d[s].settle = slot_q[s].settle - 1'b1;
      // a buffered line that a store has taken back is not written again
      if (slot_q[s].from_fwb && (slot_q[s].state == SlotWrite) && !slot_q[s].waiting
          && !fwb_retry_live_i[slot_q[s].fwb_idx]) begin
        slot_d[s].state = SlotFree;
      end
      if (meta_wr_rsp_valid_i && (rsp_slot == WbIdxWidth'(s))) begin
        if (!meta_wr_rsp_i.err) begin
          slot_d[s].written = 1'b1;
        end else if (!slot_q[s].retried) begin
          slot_d[s].retried = 1'b1;
          slot_d[s].state   = SlotWrite;
        end else begin
          // a line from the buffer was logged when it entered it
          slot_d[s].state = slot_q[s].from_fwb ? SlotFree : SlotReport;
        end
      end
      // the line write and, for a block, its mac both done
      if ((slot_q[s].state == SlotSent) && slot_q[s].written && (!is_block(
              slot_q[s]
          ) || slot_q[s].block_mac_done)) begin
        slot_d[s].state = SlotRelease;
      end
      // a mac line is merged back into the cache or kept in the buffer
      if ((slot_q[s].state == SlotReport) && err_event_ready_i && (report_slot == WbIdxWidth'(s))) begin
        slot_d[s].state = slot_q[s].line.is_mac ? SlotRestore : SlotRelease;
      end
      if (result_i.valid && (result_i.kind == PipeMacFill)
          && (result_i.owner == OwnerWidth'(RestoreOwner) + OwnerWidth'(s))) begin
        slot_d[s].waiting = 1'b0;
        if (result_i.ok) slot_d[s].state = SlotRelease;
      end
      if ((slot_q[s].state == SlotRelease) && (release_slot == WbIdxWidth'(s))) begin
        slot_d[s].state = SlotFree;
      end

      if (alloc_i.valid && ((alloc_i.is_mac ? mac_idx : tree_idx) == WbIdxWidth'(s))) begin
        slot_d[s] = '0;
        slot_d[s].line = '{is_mac: alloc_i.is_mac, id: alloc_i.id};
        slot_d[s].fields = alloc_i.fields;
        slot_d[s].parent_way = alloc_i.parent_way;
        slot_d[s].parent_root = !alloc_i.is_mac && (alloc_level == top_level_i);
        slot_d[s].state = alloc_i.is_mac ? SlotWrite : SlotParent;
      end
      if (fwb_retry_take_o && (retry_idx == WbIdxWidth'(s))) begin
        slot_d[s] = '0;
        slot_d[s].line = fwb_retry_i.line;
        slot_d[s].fields = fwb_retry_i.fields;
        slot_d[s].from_fwb = 1'b1;
        slot_d[s].fwb_idx = fwb_retry_i.idx;
        slot_d[s].settle = 3'd4;
        slot_d[s].state = SlotWrite;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < WbSlots; s++) begin
      if (alloc_i.valid && ((alloc_i.is_mac ? mac_idx : tree_idx) == WbIdxWidth'(s))) begin
        data_q[s] <= alloc_data_i;
      end
      if (fwb_retry_take_o && (retry_idx == WbIdxWidth'(s))) data_q[s] <= fwb_retry_data_i;
    end
  end

  assign busy_o = (active_o != '0);

  `ANG_ASSERT_HANDSHAKE(wb_op, op_valid_o, op_ready_i, op_o)
  `ANG_ASSERT_HANDSHAKE(wb_job, job_valid_o, job_ready_i, job_block_o)
  `ANG_ASSERT_HANDSHAKE(wb_meta_wr, meta_wr_req_valid_o, meta_wr_req_ready_i, meta_wr_req_o)
  `ANG_ASSERT_HANDSHAKE(wb_err_event, err_event_valid_o, err_event_ready_i, err_event_o)
  `ANG_ASSERT(wb_alloc_free, alloc_i.valid |-> (alloc_i.is_mac ? mac_free_o : tree_free_o))
  `ANG_ASSERT(wb_rsp_expected, meta_wr_rsp_valid_i |-> slot_q[rsp_slot].state == SlotSent)
  `ANG_ASSERT(wb_retry_mac_line, fwb_retry_take_o |-> fwb_retry_i.line.is_mac)
  `ANG_ASSERT(wb_retry_alloc_apart,
              fwb_retry_take_o && alloc_i.valid && alloc_i.is_mac |-> (mac_idx != retry_idx))
  for (genvar s = NumTreeWb; s < NumWb; s++) begin : gen_check_retry_one
    `ANG_ASSERT(wb_retry_one_slot,
                fwb_retry_take_o |-> !((slot_q[s].state != SlotFree) && slot_q[s].from_fwb))
  end
  // a retried line is never written while a fill of it is in flight
  for (genvar s = NumTreeWb; s < NumWb; s++) begin : gen_check_retry
    `ANG_ASSERT(wb_retry_write_clear,
                write_load && (write_slot == WbIdxWidth'(s)) && slot_q[s].from_fwb
                |-> retry_clear[s])
  end

`ifndef ANG_SYNTHESIS
  // no mac line is written while a read of it is in flight
  logic [NumWb-1:NumTreeWb] line_fetched;
  always_comb begin
    line_fetched = '0;
    for (int unsigned s = NumTreeWb; s < NumWb; s++) begin
      for (int unsigned m = 0; m < NumMshrs; m++) begin
        if (mshr_reading_i[m] && (mshr_line_i[m] == slot_q[s].line)) line_fetched[s] = 1'b1;
      end
    end
  end
  for (genvar s = NumTreeWb; s < NumWb; s++) begin : gen_check_unfetched
    `ANG_ASSERT(wb_mac_write_unfetched,
                write_load && (write_slot == WbIdxWidth'(s)) |-> !line_fetched[s])
  end
`endif

endmodule
