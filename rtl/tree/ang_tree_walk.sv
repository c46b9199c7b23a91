`include "ang_assert.svh"

module ang_tree_walk
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic         [LevelWidth-1:0]                       top_level_i,
  input level_bases_t                                        bases_i,
  input logic         [   NumRoot-1:0][NodeCounterWidth-1:0] root_i,

  // walks asked for by the pipeline
  input  logic                                            start_i,
  input  walk_kind_e                                      start_kind_i,
  input  logic       [PageRelWidth-1:0]                   start_page_i,
  input  logic                                            stale_i,
  input  logic       [WalkIdxWidth-1:0]                   stale_walk_i,
  output logic       [NumWalkSlots-1:0]                   active_o,
  output logic       [NumWalkSlots-1:0]                   init_first_o,
  output logic       [NumWalkSlots-1:0]                   init_drop_o,
  output logic       [NumWalkSlots-1:0][PageRelWidth-1:0] page_o,
  output logic                                            free_o,
  output logic       [WalkIdxWidth-1:0]                   free_idx_o,
  output logic       [NumWalkSlots-1:0]                   done_o,
  output err_type_e  [NumWalkSlots-1:0]                   fault_o,

  // pipeline operations and their results
  output logic         op_valid_o,
  input  logic         op_ready_i,
  output pipe_op_t     op_o,
  // results carry fields for the write-backs as well
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_result_t result_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // mshrs
  input  logic     [  MshrIdxWidth:0]                   mshr_free_count_i,
  output logic                                          mshr_alloc_o,
  output logic     [WalkIdxWidth-1:0]                   mshr_alloc_walk_o,
  output logic     [   WalkLines-1:0]                   mshr_alloc_need_o,
  output logic     [   WalkLines-1:0]                   mshr_alloc_zero_o,
  output meta_id_t [   WalkLines-1:0]                   mshr_alloc_line_o,
  input  logic                                          mshr_alloc_ready_i,
  input  logic     [   WalkLines-1:0][MshrIdxWidth-1:0] mshr_alloc_idx_i,
  input  logic     [    NumMshrs-1:0]                   mshr_valid_i,
  input  logic     [    NumMshrs-1:0]                   mshr_done_i,
  input  logic     [    NumMshrs-1:0]                   mshr_failed_i,
  input  logic     [    NumMshrs-1:0]                   mshr_walk_owned_i,
  input  meta_id_t [    NumMshrs-1:0]                   mshr_line_i,
  input  logic                                          fill_valid_i,
  input  logic     [MshrIdxWidth-1:0]                   fill_idx_i,
  input  logic     [   DataWidth-1:0]                   fill_data_i,
  input  logic                                          fill_err_i,
  output logic                                          mshr_refetch_o,
  output logic     [WalkIdxWidth-1:0]                   mshr_refetch_walk_o,
  output logic                                          mshr_free_walk_o,
  output logic     [WalkIdxWidth-1:0]                   mshr_free_walk_idx_o,
  output logic                                          mshr_free_one_o,
  output logic     [MshrIdxWidth-1:0]                   mshr_free_one_idx_o,
  input  logic                                          mshr_read_busy_i,
  output logic                                          mshr_read_o,
  output logic     [MshrIdxWidth-1:0]                   mshr_read_idx_o,
  input  logic     [   DataWidth-1:0]                   mshr_read_data_i,

  // single mac-line fills finished
  output logic                         fill_done_o,
  output logic      [MshrIdxWidth-1:0] fill_done_idx_o,
  output err_type_e                    fill_fault_o,

  // lines being written back
  input logic     [NumWb-1:0] wb_active_i,
  input meta_id_t [NumWb-1:0] wb_line_i,

  // verify tags
  output logic                  job_valid_o,
  input  logic                  job_ready_i,
  output logic [ DataWidth-1:0] job_data_o,
  output logic [BlockWidth-1:0] job_block_o,
  output logic [OwnerWidth-1:0] job_owner_o,
  output logic [LevelWidth-1:0] job_level_o,
  input  logic                  job_result_valid_i,
  input  logic [OwnerWidth-1:0] job_result_owner_i,
  input  logic [LevelWidth-1:0] job_result_level_i,
  input  logic [  MacWidth-1:0] job_result_tag_i,

  output logic retry_pass_o,

  output logic busy_o
);

  localparam int unsigned RetryDelay = 8;

  typedef enum logic [3:0] {
    PhaseIdle = 4'd0,
    PhaseDrop = 4'd1,
    PhaseProbe = 4'd2,
    PhaseAdmit = 4'd3,
    PhaseFetch = 4'd4,
    PhaseVerify = 4'd5,
    PhaseCheck = 4'd6,
    PhaseInstall = 4'd7,
    PhaseMacFill = 4'd8,
    PhasePin = 4'd9,
    PhaseDone = 4'd10,
    PhaseRestart = 4'd11,
    PhaseUnpin = 4'd12
  } phase_e;

  typedef struct packed {
    phase_e phase;
    walk_kind_e kind;
    logic [PageRelWidth-1:0] page;
    logic [LevelWidth:0] level;
    logic [LevelWidth-1:0] top;
    logic [LevelWidth-1:0] first;
    logic waiting;
    logic [3:0] delay;
    logic parent_root;
    logic [WayWidth-1:0] parent_way;
    logic [NodeCounterWidth-1:0] parent_counter;
    logic reserved;
    logic mac_need;
    logic [MacWidth-1:0] block_mac;
    logic refetched;
    logic stale;
    logic restarted;
    err_type_e fault;
    logic [NumLevels-1:0] issued;
    logic [NumLevels-1:0] checked;
    logic [NumLevels-1:0] passed;
    logic [WayWidth-1:0] child_way;
  } slot_t;

  slot_t [NumWalkSlots-1:0] slot_d, slot_q;
  logic token_valid_q;
  logic [WalkIdxWidth-1:0] token_slot_q;
  logic [NumWalkSlots-1:0][WalkLines-1:0][MshrIdxWidth-1:0] mshr_q;
  logic [NumWalkSlots-1:0][NumLevels-1:0][NodeCounterWidth-1:0] counter_q;
  logic [NumWalkSlots-1:0][NumLevels-1:0][MacWidth-1:0] stored_mac_q;

  // the extra level bit only counts the drops of an initialization
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tree_id_t path(input logic [PageRelWidth-1:0] page,
                                    input logic [LevelWidth:0] level);
    return path_id(page, LevelWidth'(level));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // slot bookkeeping seen by the pipeline
  always_comb begin
    free_o = 1'b0;
    free_idx_o = '0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      active_o[w] = (slot_q[w].phase != PhaseIdle);
      page_o[w]   = slot_q[w].page;
      if (slot_q[w].phase == PhaseIdle) begin
        free_o = 1'b1;
        free_idx_o = WalkIdxWidth'(w);
      end
    end
  end

  // per-level parent counters and the zero chain below a zero counter
  logic [NumWalkSlots-1:0][NumLevels-1:0][NodeCounterWidth-1:0] level_counter;
  logic [NumWalkSlots-1:0][NumLevels-1:0] level_live;
  always_comb begin
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      logic live;
      live = 1'b1;
      level_counter[w] = '0;
      level_live[w] = '0;
      for (int l = NumLevels - 1; l >= 0; l--) begin
        if (LevelWidth'(l) == slot_q[w].top) begin
          level_counter[w][l] = slot_q[w].parent_counter;
        end else if (LevelWidth'(l) < slot_q[w].top) begin
          level_counter[w][l] = counter_q[w][l+1];
        end
        if (LevelWidth'(l) <= slot_q[w].top) begin
          live = live && (level_counter[w][l] != '0);
          level_live[w][l] = live && (LevelWidth'(l) >= slot_q[w].first);
        end
      end
    end
  end

  // fetched lines, lines of the slot and their fetch state
  logic [NumWalkSlots-1:0] fetch_done, fetch_failed;
  always_comb begin
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      fetch_done[w]   = 1'b1;
      fetch_failed[w] = 1'b0;
      for (int unsigned l = 0; l < NumLevels; l++) begin
        if ((LevelWidth'(l) >= slot_q[w].first) && (LevelWidth'(l) <= slot_q[w].top)
            && (slot_q[w].top >= slot_q[w].first)) begin
          if (!mshr_done_i[mshr_q[w][l]] && !mshr_failed_i[mshr_q[w][l]]) fetch_done[w] = 1'b0;
          if (mshr_failed_i[mshr_q[w][l]] && level_live[w][l]) fetch_failed[w] = 1'b1;
        end
      end
      if (slot_q[w].mac_need) begin
        if (!mshr_done_i[mshr_q[w][NumLevels]] && !mshr_failed_i[mshr_q[w][NumLevels]]) begin
          fetch_done[w] = 1'b0;
        end
        if (mshr_failed_i[mshr_q[w][NumLevels]] && level_live[w][0]) fetch_failed[w] = 1'b1;
      end
    end
  end

  // admission, one walk a cycle, never over a line being written back
  logic [NumWalkSlots-1:0] admit_ok;
  logic admit;
  logic [WalkIdxWidth-1:0] admit_idx;
  logic [NumWalkSlots-1:0][WalkLines-1:0] want;
  logic [NumWalkSlots-1:0][WalkLines-1:0] want_zero;
  meta_id_t [NumWalkSlots-1:0][WalkLines-1:0] want_line;
  always_comb begin
    admit = 1'b0;
    admit_idx = '0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      logic [LevelWidth+1:0] need;
      logic conflict;
      need = '0;
      conflict = 1'b0;
      want[w] = '0;
      want_zero[w] = '0;
      for (int unsigned l = 0; l < WalkLines; l++) begin
        want_line[w][l] = '{is_mac: 1'b0, id: path(slot_q[w].page, (LevelWidth + 1)'(l))};
      end
      want_line[w][NumLevels] = '{is_mac: 1'b1, id: MetaIdWidth'({slot_q[w].page, 3'b000})};
      for (int unsigned l = 0; l < NumLevels; l++) begin
        if ((LevelWidth'(l) >= slot_q[w].first) && (LevelWidth'(l) <= slot_q[w].top)
            && (slot_q[w].top >= slot_q[w].first)) begin
          want[w][l] = 1'b1;
          want_zero[w][l] = (slot_q[w].parent_counter == '0);
        end
      end
      want[w][NumLevels] = slot_q[w].mac_need && (slot_q[w].parent_counter != '0);
      for (int unsigned l = 0; l < WalkLines; l++) begin
        need += (LevelWidth + 2)'(want[w][l]);
        for (int unsigned b = 0; b < NumWb; b++) begin
          if (want[w][l] && wb_active_i[b] && (wb_line_i[b] == want_line[w][l])) conflict = 1'b1;
        end
        for (int unsigned m = 0; m < NumMshrs; m++) begin
          if (want[w][l] && mshr_valid_i[m] && (mshr_line_i[m] == want_line[w][l])) begin
            conflict = 1'b1;
          end
        end
      end
      admit_ok[w] = (slot_q[w].phase == PhaseAdmit) && (slot_q[w].delay == '0) && !conflict
          && (!slot_q[w].restarted || !token_valid_q)
          && ((MshrIdxWidth + 1)'(need) <= mshr_free_count_i);
      if (admit_ok[w]) begin
        admit = 1'b1;
        admit_idx = WalkIdxWidth'(w);
      end
    end
  end

  assign mshr_alloc_o = admit && mshr_alloc_ready_i;
  assign mshr_alloc_walk_o = admit_idx;
  assign mshr_alloc_need_o = want[admit_idx];
  assign mshr_alloc_zero_o = want_zero[admit_idx];
  assign mshr_alloc_line_o = want_line[admit_idx];

  // one walk installs at a time, so that reservations never hold every way
  logic token_take;
  logic [WalkIdxWidth-1:0] token_take_slot;
  logic token_drop;
  always_comb begin
    token_take = 1'b0;
    token_take_slot = '0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      if (slot_q[w].phase == PhasePin) begin
        token_take = !token_valid_q;
        token_take_slot = WalkIdxWidth'(w);
      end
    end
    // a walk that had to start over takes the token when it is admitted and
    // keeps it to the end, so that no other install can push its lines out
    if (mshr_alloc_o && slot_q[admit_idx].restarted) begin
      token_take = 1'b1;
      token_take_slot = admit_idx;
    end
  end

  // a first initialization starts only when nothing else holds a line of its
  // level-1 node's group: no other walk of the group and no write-back of its
  // node or blocks
  logic [NumWalkSlots-1:0] group_clear;
  always_comb begin
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      logic [PageRelWidth-1:0] group;
      group = slot_q[w].page >> 3;
      init_first_o[w] = (slot_q[w].phase != PhaseIdle) && (slot_q[w].kind == WalkInitFirst);

      group_clear[w] = 1'b1;
      for (int unsigned v = 0; v < NumWalkSlots; v++) begin
        if ((v != w) && (slot_q[v].phase != PhaseIdle) && ((slot_q[v].page >> 3) == group)) begin
          group_clear[w] = 1'b0;
        end
      end
      for (int unsigned b = 0; b < NumWb; b++) begin
        tree_id_t line;
        line = wb_line_i[b].id;
        if (wb_active_i[b] && !wb_line_i[b].is_mac
            && (((line.level == 3'd0) && ((line.index >> 3) == group))
                || ((line.level == 3'd1) && (line.index == group)))) begin
          group_clear[w] = 1'b0;
        end
      end
    end
  end

  for (genvar w = 0; w < NumWalkSlots; w++) begin : gen_init_drop
    assign init_drop_o[w] = (slot_q[w].phase == PhaseDrop) && group_clear[w];
  end

  // one slot a cycle returns its mshrs
  logic free_port;
  logic [WalkIdxWidth-1:0] free_slot;
  always_comb begin
    free_port = 1'b0;
    free_slot = '0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      if ((slot_q[w].phase == PhaseDone) || (slot_q[w].phase == PhaseRestart)) begin
        free_port = 1'b1;
        free_slot = WalkIdxWidth'(w);
      end
    end
  end

  // pipeline operations, lowest slot first, then the single fills; a slot
  // with an operation in the output register or the pipeline waits for its result
  logic [NumWalkSlots-1:0] wants_op;
  logic [NumWalkSlots-1:0][$bits(pipe_op_t)-1:0] slot_op;
  logic fill_op_valid, fill_busy;
  pipe_op_t fill_op;
  logic [WalkIdxWidth-1:0] op_slot;
  logic op_from_slot;

  always_comb begin
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      pipe_op_t op;
      logic [LevelWidth-1:0] level;
      level = LevelWidth'(slot_q[w].level);
      op = '0;
      op.fault = ErrNone;
      op.owner = OwnerWidth'(w);
      op.level = level;
      op.page = slot_q[w].page;
      op.tree_id = path(slot_q[w].page, slot_q[w].level);
      op.mac_id = MacIdWidth'({slot_q[w].page, 3'b000});
      op.mshr = mshr_q[w][level];
      wants_op[w] = !slot_q[w].waiting && (slot_q[w].delay == '0);
      unique case (slot_q[w].phase)
        PhaseDrop: begin
          op.kind = PipeDrop;
          wants_op[w] = wants_op[w] && group_clear[w];
          if (slot_q[w].level < (LevelWidth + 1)'(NumLevels)) begin
            op.tree_id = '{level: '0, index: {slot_q[w].page[PageRelWidth-1:3], level}};
          end else begin
            op.tree_id = path(slot_q[w].page, 1);
          end
        end
        PhaseProbe: begin
          op.kind = PipeProbe;
          op.slot = (level == '0) ? '0 : child_slot(path(slot_q[w].page, slot_q[w].level - 1'b1));
        end
        PhasePin: begin
          op.kind = PipeProbe;
          op.reserve = 1'b1;
          op.tree_id = path(slot_q[w].page, slot_q[w].top + 1'b1);
          op.level = slot_q[w].top + 1'b1;
          op.slot = child_slot(path(slot_q[w].page, (LevelWidth + 1)'(slot_q[w].top)));
          wants_op[w] = wants_op[w] && token_valid_q && (token_slot_q == WalkIdxWidth'(w))
              && !slot_q[w].parent_root;
        end
        PhaseInstall: begin
          op.kind = PipeInstall;
          op.zero = !level_live[w][level];
          op.reserve = (level != '0);
          op.root = (level == slot_q[w].top) && slot_q[w].parent_root;
          op.way = (level == slot_q[w].top) ? slot_q[w].parent_way : slot_q[w].child_way;
        end
        PhaseMacFill: begin
          op.kind = PipeMacFill;
          op.mshr = mshr_q[w][NumLevels];
        end
        PhaseUnpin: begin
          op.kind = PipeUnpin;
          op.tree_id = path(slot_q[w].page, slot_q[w].top + 1'b1);
          op.way = slot_q[w].parent_way;
        end
        default: wants_op[w] = 1'b0;
      endcase
      slot_op[w] = op;
    end
  end

  always_comb begin
    op_slot = '0;
    op_from_slot = 1'b0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      if (wants_op[w]) begin
        op_slot = WalkIdxWidth'(w);
        op_from_slot = 1'b1;
      end
    end
  end

  // the chosen operation waits in a register until the pipeline takes it
  logic op_valid_q, load;
  pipe_op_t op_q, next_op;
  assign load = (!op_valid_q || op_ready_i) && (op_from_slot || fill_op_valid);

  always_comb begin
    if (op_from_slot) begin
      next_op = pipe_op_t'(slot_op[op_slot]);
    end else begin
      next_op = fill_op;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_q <= '0;
    end else if (!op_valid_q || op_ready_i) begin
      op_valid_q <= load;
      if (load) op_q <= next_op;
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o = op_q;

  // mac-line fills that no walk owns are installed one at a time
  ang_tree_walk_fill u_fill (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mshr_valid_i(mshr_valid_i),
    .mshr_done_i(mshr_done_i),
    .mshr_failed_i(mshr_failed_i),
    .mshr_walk_owned_i(mshr_walk_owned_i),
    .mshr_line_i(mshr_line_i),
    .op_valid_o(fill_op_valid),
    .op_o(fill_op),
    .op_taken_i(load && !op_from_slot),
    .result_i(result_i),
    .fill_done_o(fill_done_o),
    .fill_done_idx_o(fill_done_idx_o),
    .fill_fault_o(fill_fault_o),
    .free_o(mshr_free_one_o),
    .free_idx_o(mshr_free_one_idx_o),
    .busy_o(fill_busy)
  );

  // verify jobs: read the fetched line, then hand it to the tag unit
  logic job_valid_q;
  logic [OwnerWidth-1:0] job_owner_q;
  logic [LevelWidth-1:0] job_level_q;
  logic [BlockWidth-1:0] job_block_q;
  logic read_pending_q;
  logic [WalkIdxWidth-1:0] read_slot_q;
  logic [LevelWidth-1:0] read_level_q;
  logic read_pick;
  logic [WalkIdxWidth-1:0] read_slot;
  logic [LevelWidth-1:0] read_level;

  always_comb begin
    read_pick  = 1'b0;
    read_slot  = '0;
    read_level = '0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      for (int l = NumLevels - 1; l >= 0; l--) begin
        if ((slot_q[w].phase == PhaseVerify) && level_live[w][l] && !slot_q[w].issued[l]
            && !read_pick) begin
          read_pick  = 1'b1;
          read_slot  = WalkIdxWidth'(w);
          read_level = LevelWidth'(l);
        end
      end
    end
  end

  logic read_go;
  assign read_go = read_pick && !mshr_read_busy_i && !read_pending_q && !job_valid_q;
  assign mshr_read_o = read_go;
  assign mshr_read_idx_o = mshr_q[read_slot][read_level];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_slot_q <= '0;
      read_level_q <= '0;
      job_valid_q <= 1'b0;
      job_owner_q <= '0;
      job_level_q <= '0;
      job_block_q <= '0;
    end else begin
      read_pending_q <= read_go;
      if (read_go) begin
        read_slot_q  <= read_slot;
        read_level_q <= read_level;
      end
      if (read_pending_q) begin
        job_valid_q <= 1'b1;
        job_owner_q <= OwnerWidth'(read_slot_q);
        job_level_q <= read_level_q;
        job_block_q <= meta_pad_block(
            meta_line(
                '{
                    is_mac: 1'b0,
                    id: path(slot_q[read_slot_q].page, (LevelWidth + 1)'(read_level_q))
                },
                bases_i
            ),
            level_counter[read_slot_q][read_level_q]
        );
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  // the line waits in the mshr ram output until the tag unit takes it
  logic [DataWidth-1:0] job_data_q;
  always_ff @(posedge clk_i) begin
    if (read_pending_q) job_data_q <= mshr_read_data_i;
  end

  always_comb begin
    job_data_o = job_data_q;
    if (job_level_q != '0) job_data_o[MacWidth*BlockField+:MacWidth] = '0;
  end
  assign job_valid_o = job_valid_q;
  assign job_block_o = job_block_q;
  assign job_owner_o = job_owner_q;
  assign job_level_o = job_level_q;

  // root counter of the top-level node on each path
  logic [NumWalkSlots-1:0][SlotWidth-1:0] top_slot;
  always_comb begin
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      top_slot[w] = SlotWidth'(slot_q[w].page >> (3 * top_level_i));
    end
  end

  // slot sequencing
  always_comb begin
    mshr_refetch_o = 1'b0;
    retry_pass_o = 1'b0;
    mshr_refetch_walk_o = '0;
    mshr_free_walk_o = 1'b0;
    mshr_free_walk_idx_o = '0;
    done_o = '0;
    for (int unsigned w = 0; w < NumWalkSlots; w++) fault_o[w] = slot_q[w].fault;

    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      logic mine, issued_now;
      slot_d[w] = slot_q[w];
      mine = result_i.valid && (result_i.owner == OwnerWidth'(w)) && (result_i.kind != PipeMacWrite)
          && (result_i.kind != PipeParentRead);
      issued_now = load && op_from_slot && (op_slot == WalkIdxWidth'(w));
      if (slot_q[w].delay != '0) slot_d[w].delay = slot_q[w].delay - 1'b1;
      if (issued_now) slot_d[w].waiting = 1'b1;

      unique case (slot_q[w].phase)
        PhaseIdle: begin
          if (start_i && (free_idx_o == WalkIdxWidth'(w))) begin
            slot_d[w] = '0;
            slot_d[w].kind = start_kind_i;
            slot_d[w].page = start_page_i;
            slot_d[w].fault = ErrNone;
            unique case (start_kind_i)
              WalkInitFirst: begin
                slot_d[w].phase = PhaseDrop;
                slot_d[w].first = 3'd2;
              end
              WalkInitNext: begin
                slot_d[w].phase = PhaseProbe;
                slot_d[w].first = 3'd1;
                slot_d[w].level = 4'd1;
              end
              default: slot_d[w].phase = PhaseProbe;
            endcase
          end
        end

        PhaseDrop: begin
          if (mine) begin
            slot_d[w].waiting = 1'b0;
            if (!result_i.ok) begin
              slot_d[w].delay = 4'(RetryDelay);
            end else if (slot_q[w].level == (LevelWidth + 1)'(NumLevels)) begin
              slot_d[w].phase = PhaseProbe;
              slot_d[w].level = 4'd2;
            end else begin
              slot_d[w].level = slot_q[w].level + 1'b1;
            end
          end
        end

        PhaseProbe: begin
          if (mine) begin
            slot_d[w].waiting = 1'b0;
            if (result_i.conflict || ((slot_q[w].level == '0) && !result_i.hit
                                      && !result_i.mac_hit && result_i.mac_conflict)) begin
              slot_d[w].delay = 4'(RetryDelay);
              slot_d[w].level = (LevelWidth + 1)'(slot_q[w].first);
              slot_d[w].mac_need = 1'b0;
            end else if (result_i.hit && (slot_q[w].level == '0)) begin
              slot_d[w].phase = PhaseDone;
            end else if (result_i.hit) begin
              slot_d[w].parent_root = 1'b0;
              slot_d[w].parent_way = result_i.way;
              slot_d[w].parent_counter = result_i.counter;
              slot_d[w].top = LevelWidth'(slot_q[w].level - 1'b1);
              slot_d[w].phase = PhaseAdmit;
            end else begin
              if (slot_q[w].level == '0) begin
                slot_d[w].mac_need  = !result_i.mac_hit;
                slot_d[w].block_mac = result_i.mac;
              end
              if (LevelWidth'(slot_q[w].level) == top_level_i) begin
                slot_d[w].parent_root = 1'b1;
                slot_d[w].parent_counter = root_i[top_slot[w]];
                slot_d[w].top = top_level_i;
                slot_d[w].phase = PhaseAdmit;
              end else begin
                slot_d[w].level = slot_q[w].level + 1'b1;
              end
            end
          end
        end

        PhaseAdmit: begin
          // a block under a zero counter is all zero and needs no mac line
          if (slot_q[w].parent_counter == '0) slot_d[w].mac_need = 1'b0;
          if (mshr_alloc_o && (admit_idx == WalkIdxWidth'(w))) begin
            slot_d[w].phase = PhaseFetch;
          end
        end

        PhaseFetch: begin
          if (fetch_done[w]) begin
            slot_d[w].issued  = '0;
            slot_d[w].checked = '0;
            slot_d[w].passed  = '0;
            if (fetch_failed[w]) begin
              slot_d[w].fault = ErrMetaRead;
              slot_d[w].phase = PhaseDone;
            end else begin
              slot_d[w].phase = PhaseVerify;
            end
          end
        end

        PhaseVerify: begin
          if (read_go && (read_slot == WalkIdxWidth'(w))) slot_d[w].issued[read_level] = 1'b1;
          if ((slot_d[w].issued & level_live[w][NumLevels-1:0]) == level_live[w][NumLevels-1:0]) begin
            slot_d[w].phase = PhaseCheck;
          end
        end

        PhaseCheck: begin
          if ((slot_q[w].checked & level_live[w][NumLevels-1:0]) == level_live[w][NumLevels-1:0]) begin
            if ((slot_q[w].passed & level_live[w][NumLevels-1:0]) == level_live[w][NumLevels-1:0]) begin
              retry_pass_o = retry_pass_o || slot_q[w].refetched;
              slot_d[w].phase = PhasePin;
              slot_d[w].level = (LevelWidth + 1)'(slot_q[w].top);
            end else if (slot_q[w].stale) begin
              slot_d[w].phase = PhaseRestart;
            end else if (!slot_q[w].refetched) begin
              // the retry probes again as well, in case a parent counter moved on
              slot_d[w].refetched = 1'b1;
              slot_d[w].phase = PhaseRestart;
            end else begin
              slot_d[w].fault = ErrTree;
              slot_d[w].phase = PhaseDone;
            end
          end
        end

        PhaseInstall: begin
          if (slot_q[w].stale && !slot_q[w].waiting && !issued_now) begin
            slot_d[w].phase = ((LevelWidth'(slot_q[w].level) == slot_q[w].top) && slot_q[w].reserved)
                ? PhaseUnpin : PhaseRestart;
          end
          if (mine) begin
            slot_d[w].waiting = 1'b0;
            if (!result_i.ok) begin
              slot_d[w].delay = 4'(RetryDelay);
            end else if (slot_q[w].level == '0) begin
              slot_d[w].phase = slot_q[w].mac_need && level_live[w][0] ? PhaseMacFill : PhaseDone;
            end else begin
              slot_d[w].child_way = result_i.way;
              slot_d[w].level = slot_q[w].level - 1'b1;
            end
          end
        end

        PhaseMacFill: begin
          if (mine) begin
            slot_d[w].waiting = 1'b0;
            if (!result_i.ok) slot_d[w].delay = 4'(RetryDelay);
            else slot_d[w].phase = PhaseDone;
          end
        end

        // the parent is looked up again and reserved before the first install
        PhasePin: begin
          if (token_valid_q && (token_slot_q == WalkIdxWidth'(w)) && slot_q[w].parent_root) begin
            slot_d[w].phase = PhaseInstall;
          end
          if (slot_q[w].stale && !slot_q[w].waiting && !issued_now) slot_d[w].phase = PhaseRestart;
          if (mine) begin
            slot_d[w].waiting = 1'b0;
            slot_d[w].parent_way = result_i.way;
            if (result_i.hit && !result_i.conflict
                && (result_i.counter == slot_q[w].parent_counter)) begin
              slot_d[w].reserved = 1'b1;
              slot_d[w].parent_way = result_i.way;
              slot_d[w].phase = PhaseInstall;
            end else begin
              // a reservation taken on a parent whose counter moved on is given back
              slot_d[w].phase = (result_i.hit && !result_i.conflict) ? PhaseUnpin : PhaseRestart;
            end
          end
        end

        PhaseUnpin: begin
          if (mine) begin
            slot_d[w].waiting = 1'b0;
            slot_d[w].phase   = PhaseRestart;
          end
        end

        PhaseDone: begin
          if (free_port && (free_slot == WalkIdxWidth'(w))) begin
            done_o[w] = 1'b1;
            mshr_free_walk_o = 1'b1;
            mshr_free_walk_idx_o = WalkIdxWidth'(w);
            slot_d[w].phase = PhaseIdle;
          end
        end

        // the parent left the cache, so the walk starts over
        PhaseRestart: begin
          if (free_port && (free_slot == WalkIdxWidth'(w))) begin
            mshr_free_walk_o = 1'b1;
            mshr_free_walk_idx_o = WalkIdxWidth'(w);
            slot_d[w].phase = PhaseProbe;
            slot_d[w].level = (LevelWidth + 1)'(slot_q[w].first);
            slot_d[w].mac_need = 1'b0;
            slot_d[w].reserved = 1'b0;
            slot_d[w].stale = 1'b0;
            slot_d[w].restarted = 1'b1;
            slot_d[w].delay = 4'(RetryDelay);
          end
        end

        default: slot_d[w].phase = PhaseIdle;
      endcase

      if (stale_i && (stale_walk_i == WalkIdxWidth'(w)) && (slot_q[w].phase != PhaseIdle)) begin
        slot_d[w].stale = 1'b1;
      end

      // tag results of verify jobs
      if (job_result_valid_i && (job_result_owner_i == OwnerWidth'(w))) begin
        logic [MacWidth-1:0] expected;
        expected = (job_result_level_i == '0) ? slot_q[w].block_mac
            : stored_mac_q[w][job_result_level_i];
        slot_d[w].checked[job_result_level_i] = 1'b1;
        slot_d[w].passed[job_result_level_i] = (job_result_tag_i == expected);
      end
    end
  end

  assign token_drop = token_valid_q && ((slot_q[token_slot_q].phase == PhaseIdle)
      || (slot_q[token_slot_q].phase == PhaseRestart));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
      token_slot_q  <= '0;
    end else if (token_take) begin
      token_valid_q <= 1'b1;
      token_slot_q  <= token_take_slot;
    end else if (token_drop) begin
      token_valid_q <= 1'b0;
    end
  end

  // counters, stored macs and the block mac, captured as lines arrive
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      mshr_q <= '0;
    end else begin
      slot_q <= slot_d;
      for (int unsigned w = 0; w < NumWalkSlots; w++) begin
        if (mshr_alloc_o && (admit_idx == WalkIdxWidth'(w))) mshr_q[w] <= mshr_alloc_idx_i;
        if (fill_valid_i && !fill_err_i && (slot_q[w].phase == PhaseFetch)
            && (fill_idx_i == mshr_q[w][NumLevels]) && slot_q[w].mac_need) begin
          slot_q[w].block_mac <= mac_field(fill_data_i, FieldWidth'(BlockField));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      for (int unsigned l = 1; l < NumLevels; l++) begin
        if (fill_valid_i && !fill_err_i && (slot_q[w].phase == PhaseFetch)
            && (fill_idx_i == mshr_q[w][l])) begin
          counter_q[w][l] <= node_counter(
              fill_data_i, child_slot(path(slot_q[w].page, (LevelWidth + 1)'(l - 1)))
          );
          stored_mac_q[w][l] <= mac_field(fill_data_i, FieldWidth'(BlockField));
        end
      end
      counter_q[w][0] <= '0;
      stored_mac_q[w][0] <= '0;
    end
  end

  assign busy_o = (active_o != '0) || fill_busy;

  `ANG_ASSERT_HANDSHAKE(walk_op, op_valid_o, op_ready_i, op_o)
  `ANG_ASSERT_HANDSHAKE(walk_job, job_valid_o, job_ready_i, job_block_o)
  `ANG_ASSERT(walk_start_free, start_i |-> free_o)
  `ANG_ASSERT(walk_mshr_read_free, mshr_read_o |-> !mshr_read_busy_i)

endmodule
