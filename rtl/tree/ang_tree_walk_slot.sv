`include "ang_assert.svh"

module ang_tree_walk_slot
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Index = 0
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [LevelWidth-1:0]                       top_level_i,
  input logic [   NumRoot-1:0][NodeCounterWidth-1:0] root_i,

  // start and stale marks for this slot
  input logic                          start_i,
  input walk_kind_e                    start_kind_i,
  input logic       [PageRelWidth-1:0] start_page_i,
  input logic                          stale_i,
  input logic                          overtaken_i,
  input logic                          mac_written_i,

  // state seen by the walk's arbiters
  output logic                                              idle_o,
  output logic                                              drop_o,
  output logic                                              admit_o,
  output logic                                              pin_o,
  output logic                                              verify_o,
  output logic                                              finish_o,
  output logic                                              restart_o,
  output logic                                              init_first_o,
  output logic                                              restarted_o,
  output logic                                              owns_o,
  output logic [    PageRelWidth-1:0]                       page_o,
  output logic [      LevelWidth-1:0]                       first_o,
  output logic [      LevelWidth-1:0]                       top_o,
  output logic [NodeCounterWidth-1:0]                       parent_counter_o,
  output logic                                              mac_need_o,
  output logic                                              mac_fetch_o,
  output logic                                              mac_stale_o,
  output logic                                              install_wait_o,
  output logic [       NumLevels-1:0]                       live_o,
  output logic [       NumLevels-1:0]                       issued_o,
  output logic [       NumLevels-1:0][NodeCounterWidth-1:0] level_counter_o,
  output logic [       WalkLines-1:0][    MshrIdxWidth-1:0] mshr_o,
  output logic                                              hold_o,
  output logic [        WayWidth-1:0]                       hold_way_o,

  // grants of the walk's arbiters
  input logic                                    alloc_i,
  input logic [ WalkLines-1:0][MshrIdxWidth-1:0] alloc_idx_i,
  input logic                                    token_i,
  input logic                                    group_clear_i,
  input logic                                    read_i,
  input logic [LevelWidth-1:0]                   read_level_i,
  input logic                                    release_i,

  // pipeline operation and its result
  output logic         op_valid_o,
  output pipe_op_t     op_o,
  input  logic         op_taken_i,
  // results carry fields for the write-backs as well
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_result_t result_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // fetched lines
  input logic [    NumMshrs-1:0] mshr_done_i,
  input logic [    NumMshrs-1:0] mshr_failed_i,
  input logic                    fill_valid_i,
  input logic [MshrIdxWidth-1:0] fill_idx_i,
  input logic [   DataWidth-1:0] fill_data_i,
  input logic                    fill_err_i,

  // verify tags
  input logic                  job_result_valid_i,
  input logic [OwnerWidth-1:0] job_result_owner_i,
  input logic [LevelWidth-1:0] job_result_level_i,
  input logic [  MacWidth-1:0] job_result_tag_i,

  output logic      done_o,
  output err_type_e fault_o,
  output logic      retry_pass_o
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
    logic overtaken;
    logic mac_stale;
    logic refused;
    logic restarted;
    err_type_e fault;
    logic [NumLevels-1:0] issued;
    logic [NumLevels-1:0] checked;
    logic [NumLevels-1:0] passed;
    logic [WayWidth-1:0] child_way;
    logic hold;
    logic [WayWidth-1:0] hold_way;
  } slot_t;

  slot_t slot_d, slot_q;
  logic [WalkLines-1:0][MshrIdxWidth-1:0] mshr_q;
  logic [NumLevels-1:0][NodeCounterWidth-1:0] counter_q;
  logic [NumLevels-1:0][MacWidth-1:0] stored_mac_q;

  // the extra level bit only counts the drops of an initialization
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tree_id_t path(input logic [PageRelWidth-1:0] page,
                                    input logic [LevelWidth:0] level);
    return path_id(page, LevelWidth'(level));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // state for the arbiters
  assign idle_o = (slot_q.phase == PhaseIdle);
  assign drop_o = (slot_q.phase == PhaseDrop);
  assign admit_o = (slot_q.phase == PhaseAdmit) && (slot_q.delay == '0);
  assign pin_o = (slot_q.phase == PhasePin);
  assign verify_o = (slot_q.phase == PhaseVerify);
  assign finish_o = (slot_q.phase == PhaseDone) || (slot_q.phase == PhaseRestart);
  assign restart_o = (slot_q.phase == PhaseRestart);
  assign init_first_o = (slot_q.phase != PhaseIdle) && (slot_q.kind == WalkInitFirst);
  assign restarted_o = slot_q.restarted;
  assign owns_o = !(slot_q.phase inside {PhaseIdle, PhaseDrop, PhaseProbe, PhaseAdmit});
  assign page_o = slot_q.page;
  assign first_o = slot_q.first;
  assign top_o = slot_q.top;
  assign parent_counter_o = slot_q.parent_counter;
  assign mac_need_o = slot_q.mac_need;
  // the mac-line fetch, from admission until memory has answered the read
  assign mac_fetch_o = slot_q.mac_need && (slot_q.phase == PhaseFetch)
      && !mshr_done_i[mshr_q[NumLevels]] && !mshr_failed_i[mshr_q[NumLevels]];
  assign mac_stale_o = slot_q.mac_stale;
  // an install that found no way, until the next one is taken
  assign install_wait_o = (slot_q.phase == PhaseInstall) && slot_q.refused;
  assign issued_o = slot_q.issued;
  assign mshr_o = mshr_q;
  assign fault_o = slot_q.fault;
  assign hold_o = slot_q.hold;
  assign hold_way_o = slot_q.hold_way;

  // per-level parent counters and the zero chain below a zero counter
  logic [NumLevels-1:0][NodeCounterWidth-1:0] level_counter;
  logic [NumLevels-1:0] level_live;
  always_comb begin
    logic live;
    live = 1'b1;
    level_counter = '0;
    level_live = '0;
    for (int l = NumLevels - 1; l >= 0; l--) begin
      if (LevelWidth'(l) == slot_q.top) begin
        level_counter[l] = slot_q.parent_counter;
      end else if (LevelWidth'(l) < slot_q.top) begin
        level_counter[l] = counter_q[l+1];
      end
      if (LevelWidth'(l) <= slot_q.top) begin
        live = live && (level_counter[l] != '0);
        level_live[l] = live && (LevelWidth'(l) >= slot_q.first);
      end
    end
  end

  assign live_o = level_live;
  assign level_counter_o = level_counter;

  // fetch state of the slot's lines
  logic fetch_done, fetch_failed;
  always_comb begin
    fetch_done   = 1'b1;
    fetch_failed = 1'b0;
    for (int unsigned l = 0; l < NumLevels; l++) begin
      if ((LevelWidth'(l) >= slot_q.first) && (LevelWidth'(l) <= slot_q.top)
          && (slot_q.top >= slot_q.first)) begin
        if (!mshr_done_i[mshr_q[l]] && !mshr_failed_i[mshr_q[l]]) fetch_done = 1'b0;
        if (mshr_failed_i[mshr_q[l]] && level_live[l]) fetch_failed = 1'b1;
      end
    end
    if (slot_q.mac_need) begin
      if (!mshr_done_i[mshr_q[NumLevels]] && !mshr_failed_i[mshr_q[NumLevels]]) begin
        fetch_done = 1'b0;
      end
      if (mshr_failed_i[mshr_q[NumLevels]] && level_live[0]) fetch_failed = 1'b1;
    end
  end

  // root counter of the top-level node on the path
  logic [SlotWidth-1:0] top_slot;
  assign top_slot = SlotWidth'(slot_q.page >> (3 * top_level_i));

  // next pipeline operation; the slot waits for the result of the last one
  always_comb begin
    logic [LevelWidth-1:0] level;
    level = LevelWidth'(slot_q.level);
    op_o = '0;
    op_o.fault = ErrNone;
    op_o.owner = OwnerWidth'(Index);
    op_o.level = level;
    op_o.page = slot_q.page;
    op_o.tree_id = path(slot_q.page, slot_q.level);
    op_o.mac_id = MacIdWidth'(page_mac_id(slot_q.page));
    op_o.mshr = mshr_q[level];
    op_valid_o = !slot_q.waiting && (slot_q.delay == '0);
    unique case (slot_q.phase)
      PhaseDrop: begin
        op_o.kind  = PipeDrop;
        op_valid_o = op_valid_o && group_clear_i && token_i;
        if (slot_q.level < (LevelWidth + 1)'(NumLevels)) begin
          op_o.tree_id = '{level: '0, index: {slot_q.page[PageRelWidth-1:3], level}};
        end else begin
          op_o.tree_id = path(slot_q.page, 1);
        end
      end
      PhaseProbe: begin
        op_o.kind = PipeProbe;
        op_o.slot = (level == '0) ? '0 : child_slot(path(slot_q.page, slot_q.level - 1'b1));
      end
      PhasePin: begin
        op_o.kind = PipeProbe;
        op_o.reserve = 1'b1;
        op_o.tree_id = path(slot_q.page, slot_q.top + 1'b1);
        op_o.level = slot_q.top + 1'b1;
        op_o.slot = child_slot(path(slot_q.page, (LevelWidth + 1)'(slot_q.top)));
        op_valid_o = op_valid_o && token_i && !slot_q.parent_root;
      end
      PhaseInstall: begin
        op_o.kind = PipeInstall;
        op_o.zero = !level_live[level];
        op_o.reserve = (level != '0);
        op_o.root = (level == slot_q.top) && slot_q.parent_root;
        op_o.way = (level == slot_q.top) ? slot_q.parent_way : slot_q.child_way;
      end
      PhaseMacFill: begin
        op_o.kind = PipeMacFill;
        op_o.mshr = mshr_q[NumLevels];
        op_o.way  = slot_q.hold_way;
      end
      PhaseUnpin: begin
        op_o.kind = PipeUnpin;
        if (level == slot_q.top) begin
          op_o.tree_id = path(slot_q.page, slot_q.top + 1'b1);
          op_o.way = slot_q.parent_way;
        end else begin
          op_o.tree_id = path(slot_q.page, slot_q.level + 1'b1);
          op_o.way = slot_q.child_way;
        end
      end
      default: op_valid_o = 1'b0;
    endcase
  end

  // sequencing
  logic mine;
  assign mine = result_i.valid && (result_i.owner == OwnerWidth'(Index))
      && (result_i.kind != PipeMacWrite) && (result_i.kind != PipeParentRead);

  always_comb begin
    slot_d = slot_q;
    done_o = 1'b0;
    retry_pass_o = 1'b0;
    if (slot_q.delay != '0) slot_d.delay = slot_q.delay - 1'b1;
    if (op_taken_i) slot_d.waiting = 1'b1;

    unique case (slot_q.phase)
      PhaseIdle: begin
        if (start_i) begin
          slot_d = '0;
          slot_d.kind = start_kind_i;
          slot_d.page = start_page_i;
          slot_d.fault = ErrNone;
          unique case (start_kind_i)
            WalkInitFirst: begin
              slot_d.phase = PhaseDrop;
              slot_d.first = 3'd2;
            end
            WalkInitNext: begin
              slot_d.phase = PhaseProbe;
              slot_d.first = 3'd1;
              slot_d.level = 4'd1;
            end
            default: slot_d.phase = PhaseProbe;
          endcase
        end
      end

      PhaseDrop: begin
        if (mine) begin
          slot_d.waiting = 1'b0;
          if (!result_i.ok) begin
            slot_d.delay = 4'(RetryDelay);
          end else if (slot_q.level == (LevelWidth + 1)'(NumLevels)) begin
            slot_d.phase = PhaseProbe;
            slot_d.level = 4'd2;
          end else begin
            slot_d.level = slot_q.level + 1'b1;
          end
        end
      end

      PhaseProbe: begin
        if (mine) begin
          slot_d.waiting = 1'b0;
          if (result_i.conflict || ((slot_q.level == '0) && !result_i.hit
                                    && !result_i.mac_hit && result_i.mac_conflict)) begin
            slot_d.delay = 4'(RetryDelay);
            slot_d.level = (LevelWidth + 1)'(slot_q.first);
            slot_d.mac_need = 1'b0;
          end else if (result_i.hit && (slot_q.level == '0)) begin
            slot_d.phase = PhaseDone;
            slot_d.hold = 1'b1;
            slot_d.hold_way = result_i.way;
          end else if (result_i.hit) begin
            slot_d.parent_root = 1'b0;
            slot_d.parent_way = result_i.way;
            slot_d.parent_counter = result_i.counter;
            slot_d.top = LevelWidth'(slot_q.level - 1'b1);
            slot_d.phase = PhaseAdmit;
          end else begin
            if (slot_q.level == '0) begin
              slot_d.mac_need  = !result_i.mac_hit;
              slot_d.block_mac = result_i.mac;
            end
            if (LevelWidth'(slot_q.level) == top_level_i) begin
              slot_d.parent_root = 1'b1;
              slot_d.parent_counter = root_i[top_slot];
              slot_d.top = top_level_i;
              slot_d.phase = PhaseAdmit;
            end else begin
              slot_d.level = slot_q.level + 1'b1;
            end
          end
        end
      end

      PhaseAdmit: begin
        // a block under a zero counter is all zero and needs no mac line
        if (slot_q.parent_counter == '0) slot_d.mac_need = 1'b0;
        if (alloc_i) slot_d.phase = PhaseFetch;
      end

      PhaseFetch: begin
        if (fetch_done) begin
          slot_d.issued  = '0;
          slot_d.checked = '0;
          slot_d.passed  = '0;
          if (fetch_failed) begin
            slot_d.fault = ErrMetaRead;
            slot_d.phase = PhaseDone;
          end else begin
            slot_d.phase = PhaseVerify;
          end
        end
      end

      PhaseVerify: begin
        if (read_i) slot_d.issued[read_level_i] = 1'b1;
        if ((slot_d.issued & level_live) == level_live) slot_d.phase = PhaseCheck;
      end

      PhaseCheck: begin
        if ((slot_q.checked & level_live) == level_live) begin
          if ((slot_q.passed & level_live) == level_live) begin
            retry_pass_o = slot_q.refetched;
            slot_d.phase = PhasePin;
            slot_d.level = (LevelWidth + 1)'(slot_q.top);
          end else if (slot_q.stale || slot_q.overtaken) begin
            slot_d.phase = PhaseRestart;
          end else if (!slot_q.refetched) begin
            // the retry probes again as well, in case a parent counter moved on
            slot_d.refetched = 1'b1;
            slot_d.phase = PhaseRestart;
          end else begin
            slot_d.fault = ErrTree;
            slot_d.phase = PhaseDone;
          end
        end
      end

      PhaseInstall: begin
        // the line installed last keeps a count for this level, given back here
        if (slot_q.stale && !slot_q.waiting && !op_taken_i) begin
          slot_d.phase = ((LevelWidth'(slot_q.level) != slot_q.top) || slot_q.reserved)
              ? PhaseUnpin : PhaseRestart;
          slot_d.refused = 1'b0;
        end
        if (mine) begin
          slot_d.waiting = 1'b0;
          slot_d.refused = !result_i.ok;
          if (!result_i.ok) begin
            slot_d.delay = 4'(RetryDelay);
          end else if (slot_q.level == '0) begin
            slot_d.phase = slot_q.mac_need && level_live[0] ? PhaseMacFill : PhaseDone;
            slot_d.hold = 1'b1;
            slot_d.hold_way = result_i.way;
          end else begin
            slot_d.child_way = result_i.way;
            slot_d.level = slot_q.level - 1'b1;
          end
        end
      end

      PhaseMacFill: begin
        if (mine) begin
          slot_d.waiting = 1'b0;
          if (!result_i.ok) slot_d.delay = 4'(RetryDelay);
          else slot_d.phase = PhaseDone;
        end
      end

      // the parent is looked up again and reserved before the first install
      PhasePin: begin
        if (token_i && slot_q.parent_root) slot_d.phase = PhaseInstall;
        if (slot_q.stale && !slot_q.waiting && !op_taken_i) slot_d.phase = PhaseRestart;
        if (mine) begin
          slot_d.waiting = 1'b0;
          slot_d.parent_way = result_i.way;
          if (result_i.hit && !result_i.conflict
              && (result_i.counter == slot_q.parent_counter)) begin
            slot_d.reserved = 1'b1;
            slot_d.parent_way = result_i.way;
            slot_d.phase = PhaseInstall;
          end else begin
            // a reservation taken on a parent whose counter moved on is given back
            slot_d.phase = (result_i.hit && !result_i.conflict) ? PhaseUnpin : PhaseRestart;
          end
        end
      end

      PhaseUnpin: begin
        if (mine) begin
          slot_d.waiting = 1'b0;
          slot_d.phase   = PhaseRestart;
        end
      end

      PhaseDone: begin
        if (release_i) begin
          done_o = 1'b1;
          slot_d.phase = PhaseIdle;
        end
      end

      // the parent left the cache, so the walk starts over
      PhaseRestart: begin
        if (release_i) begin
          slot_d.phase = PhaseProbe;
          slot_d.level = (LevelWidth + 1)'(slot_q.first);
          slot_d.mac_need = 1'b0;
          slot_d.reserved = 1'b0;
          slot_d.stale = 1'b0;
          slot_d.overtaken = 1'b0;
          slot_d.mac_stale = 1'b0;
          slot_d.restarted = 1'b1;
          slot_d.delay = 4'(RetryDelay);
        end
      end

      default: slot_d.phase = PhaseIdle;
    endcase

    if (stale_i && (slot_q.phase != PhaseIdle)) slot_d.stale = 1'b1;
    if (overtaken_i && (slot_q.phase != PhaseIdle)) slot_d.overtaken = 1'b1;

    // a write of the mac line after the read leaves the fetched fields older
    // than memory, so the fill installs none of them
    if (mac_written_i && slot_q.mac_need && !(slot_q.phase inside {PhaseIdle, PhaseDrop,
        PhaseProbe, PhaseAdmit, PhaseRestart})) begin
      slot_d.mac_stale = 1'b1;
    end

    // tag results of verify jobs
    if (job_result_valid_i && (job_result_owner_i == OwnerWidth'(Index))) begin
      logic [MacWidth-1:0] expected;
      expected = (job_result_level_i == '0) ? slot_q.block_mac : stored_mac_q[job_result_level_i];
      slot_d.checked[job_result_level_i] = 1'b1;
      slot_d.passed[job_result_level_i] = (job_result_tag_i == expected);
    end
  end

  // counters, stored macs and the block mac, captured as lines arrive
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      mshr_q <= '0;
    end else begin
      slot_q <= slot_d;
      if (alloc_i) mshr_q <= alloc_idx_i;
      if (fill_valid_i && !fill_err_i && (slot_q.phase == PhaseFetch)
          && (fill_idx_i == mshr_q[NumLevels]) && slot_q.mac_need) begin
        slot_q.block_mac <= mac_field(fill_data_i, FieldWidth'(BlockField));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 1; l < NumLevels; l++) begin
      if (fill_valid_i && !fill_err_i && (slot_q.phase == PhaseFetch)
          && (fill_idx_i == mshr_q[l])) begin
        counter_q[l] <= node_counter(
            fill_data_i, child_slot(path(slot_q.page, (LevelWidth + 1)'(l - 1)))
        );
        stored_mac_q[l] <= mac_field(fill_data_i, FieldWidth'(BlockField));
      end
    end
    counter_q[0] <= '0;
    stored_mac_q[0] <= '0;
  end

  `ANG_ASSERT(walk_slot_start_idle, start_i |-> idle_o)
  `ANG_ASSERT(walk_slot_alloc_admit, alloc_i |-> (slot_q.phase == PhaseAdmit))
  `ANG_ASSERT(walk_slot_read_verify, read_i |-> verify_o && level_live[read_level_i])
  `ANG_ASSERT(walk_slot_release_finish, release_i |-> finish_o)
  `ANG_ASSERT(walk_slot_taken_valid, op_taken_i |-> op_valid_o)
  `ANG_ASSERT(walk_slot_mac_pin_unanswered,
              mac_fetch_o |-> !mshr_done_i[mshr_q[NumLevels]] && !mshr_failed_i[mshr_q[NumLevels]])
  `ANG_ASSERT_KNOWN(walk_slot_phase_known, slot_q.phase)

endmodule
