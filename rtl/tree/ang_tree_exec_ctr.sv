`include "ang_assert.svh"

module ang_tree_exec_ctr
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic     valid_i,
  // the park index and the lines of other kinds are read elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  input pipe_op_t op_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // the looked-up counter block and mac line
  input logic                        tree_hit_i,
  input tree_state_t                 hit_state_i,
  input logic        [DataWidth-1:0] tree_data_i,
  input logic                        mac_hit_i,
  input mac_state_t                  mac_hit_state_i,
  input logic        [DataWidth-1:0] mac_data_i,

  // lines in flight and walks
  input logic                    mac_mshr_hit_i,
  input logic [MshrIdxWidth-1:0] mac_mshr_idx_i,
  input logic                    mac_in_wb_i,
  input logic                    fill_ready_i,
  input logic                    fill_open_i,
  input logic                    fill_room_i,
  input logic [ParkIdxWidth-1:0] reserve_park_i,
  input turns_t                  turns_i,
  input logic [MshrIdxWidth-1:0] fill_idx_i,
  input logic                    walk_page_hit_i,
  input logic [WalkIdxWidth-1:0] walk_page_idx_i,
  input logic                    walk_group_hit_i,
  input logic [WalkIdxWidth-1:0] walk_group_idx_i,
  input logic                    hold_closed_i,
  input logic                    walk_free_i,
  input logic [WalkIdxWidth-1:0] walk_free_idx_i,

  // pending stores, sweep contexts, counter source
  input logic                                    store_field_hit_i,
  input logic       [              MacWidth-1:0] store_value_i,
  input sweep_ctx_t [           NumSweepCtx-1:0] ctx_i,
  input logic                                    init_wait_i,
  input logic       [PageRelWidth-SlotWidth-1:0] init_group_i,
  input logic       [            MajorWidth-1:0] source_i,

  // results
  output logic                             rsp_valid_o,
  output ctr_rsp_t                         rsp_o,
  output park_update_t                     park_o,
  output logic                             tree_write_o,
  output logic         [    DataWidth-1:0] tree_write_data_o,
  output logic                             tree_line_write_o,
  output tree_state_t                      tree_line_state_o,
  output logic                             mac_line_write_o,
  output mac_state_t                       mac_line_state_o,
  output logic                             fill_alloc_o,
  output logic                             walk_alloc_o,
  output walk_kind_e                       walk_kind_o,
  output logic                             advance_push_o,
  output advance_t                         advance_o,
  output logic                             source_take_o,
  output logic                             ctx_alloc_o,
  output logic         [SweepCtxWidth-1:0] ctx_idx_o,
  output sweep_ctx_t                       ctx_new_o,
  output logic                             ctx_mark_o,
  output logic                             init_first_o,
  output logic                             init_park_o,
  output logic                             block_changed_o
);

  tree_id_t parent;
  assign parent = parent_id(op_i.tree_id);

  logic [(1 << MacGroupShift)-1:0] line_fields;
  assign line_fields = mac_hit_state_i.fields[(1<<MacGroupShift)-1:0];

  // sweep context of the page
  logic under_sweep, unswept, ctx_free_any;
  logic [SweepCtxWidth-1:0] ctx_match, ctx_free;
  always_comb begin
    under_sweep = 1'b0;
    ctx_match = '0;
    ctx_free_any = 1'b0;
    ctx_free = '0;
    for (int c = NumSweepCtx - 1; c >= 0; c--) begin
      if (ctx_i[c].valid && (ctx_i[c].page == op_i.page)) begin
        under_sweep = 1'b1;
        ctx_match   = SweepCtxWidth'(c);
      end
      if (!ctx_i[c].valid) begin
        ctx_free_any = 1'b1;
        ctx_free = SweepCtxWidth'(c);
      end
    end
  end
  assign unswept = under_sweep && !ctx_i[ctx_match].swept[op_i.line];

  // while another operation has the context turn, an overflow takes a context
  // only when both are free
  logic ctx_turn_waits;
  always_comb begin
    ctx_turn_waits = turns_i.ctx_taken && (op_i.park != turns_i.ctx_owner);
    for (int c = 0; c < NumSweepCtx; c++) begin
      if (!ctx_i[c].valid && (ctx_free != SweepCtxWidth'(c))) ctx_turn_waits = 1'b0;
    end
  end

  // a first initialization and the sweeps of its group are ordered here, so
  // that no sweep runs over a sibling page whose counters the node reset drops
  logic [PageRelWidth-SlotWidth-1:0] group;
  logic group_under_sweep, group_init_waits;
  assign group = op_i.page[PageRelWidth-1:SlotWidth];
  always_comb begin
    group_under_sweep = 1'b0;
    for (int c = 0; c < NumSweepCtx; c++) begin
      if (ctx_i[c].valid && (ctx_i[c].page[PageRelWidth-1:SlotWidth] == group)) begin
        group_under_sweep = 1'b1;
      end
    end
  end
  assign group_init_waits = init_wait_i && (init_group_i == group);

  // counter block fields
  logic [MajorWidth-1:0] major;
  logic [MinorWidth-1:0] minor;
  logic [FieldWidth-1:0] field;
  assign major = tree_data_i[MajorWidth-1:0];
  assign minor = block_minor(tree_data_i, op_i.line);
  assign field = FieldWidth'(op_i.line[MacGroupShift-1:0]);

  always_comb begin
    logic [ DataWidth-1:0] block;
    logic [MinorWidth-1:0] new_minor;
    logic write_block, served;
    logic [MacWidth-1:0] mac_value;

    rsp_valid_o = 1'b0;
    rsp_o = '0;
    rsp_o.tag = op_i.tag;
    rsp_o.fault = ErrNone;
    park_o = '0;
    park_o.park = op_i.park;
    tree_write_o = 1'b0;
    tree_write_data_o = tree_data_i;
    tree_line_write_o = 1'b0;
    tree_line_state_o = hit_state_i;
    mac_line_write_o = 1'b0;
    mac_line_state_o = mac_hit_state_i;
    fill_alloc_o = 1'b0;
    walk_alloc_o = 1'b0;
    walk_kind_o = WalkNormal;
    advance_push_o = 1'b0;
    advance_o = '0;
    source_take_o = 1'b0;
    ctx_alloc_o = 1'b0;
    ctx_new_o = '0;
    ctx_mark_o = 1'b0;
    init_park_o = 1'b0;
    block_changed_o = 1'b0;

    block = tree_data_i;
    new_minor = minor;
    write_block = 1'b0;
    served = 1'b0;
    mac_value = '0;

    if (valid_i) begin
      park_o.valid = 1'b1;
      rsp_o.major  = unswept ? ctx_i[ctx_match].major : major;
      rsp_o.minor  = unswept ? ctx_i[ctx_match].minors[MinorWidth*op_i.line+:MinorWidth] : minor;
      if (op_i.fault != ErrNone) begin
        rsp_valid_o = 1'b1;
        rsp_o.major = '0;
        rsp_o.minor = '0;
        rsp_o.fault = op_i.fault;
        park_o.done = 1'b1;
      end else if ((op_i.ctr_op == CtrInitFirst) && !op_i.second && group_under_sweep) begin
        park_o.wait_kind = WaitContext;
        init_park_o = 1'b1;
      end else if (!tree_hit_i || ((op_i.ctr_op == CtrInitFirst) && !op_i.second)) begin
        // the page's path is walked, and a walk already on it is joined
        park_o.wait_kind = WaitAny;
        if (walk_page_hit_i) begin
          park_o.wait_kind = WaitWalk;
          park_o.wait_id   = MshrIdxWidth'(walk_page_idx_i);
        end else if (walk_free_i
            && (turns_i.walk_open || (op_i.park == turns_i.walk_owner))) begin
          walk_alloc_o = 1'b1;
          park_o.fresh = 1'b1;
          park_o.wait_kind = WaitWalk;
          park_o.wait_id = MshrIdxWidth'(walk_free_idx_i);
        end
        park_o.want_walk = (park_o.wait_kind == WaitAny);
        if (op_i.ctr_op == CtrInitFirst) begin
          walk_kind_o = WalkInitFirst;
          park_o.set_second = walk_alloc_o;
        end else if (op_i.ctr_op == CtrInitNext) begin
          walk_kind_o = WalkInitNext;
        end
      end else begin
        unique case (op_i.ctr_op)
          CtrRead: begin
            if (store_field_hit_i) begin
              served = 1'b1;
              mac_value = store_value_i;
            end else if (mac_hit_i && line_fields[field[MacGroupShift-1:0]] && !op_i.retry) begin
              served = 1'b1;
              mac_value = mac_field(mac_data_i, field);
            end else if (walk_group_hit_i && !op_i.hold_tree) begin
              // a fill would hold the block that the group's first
              // initialization must drop, so a read that no walk woke waits
              // for that walk instead
              park_o.wait_kind = WaitWalk;
              park_o.wait_id   = MshrIdxWidth'(walk_group_idx_i);
            end else if (hold_closed_i && !op_i.hold_tree && !mac_mshr_hit_i
                && (fill_open_i || (op_i.park != reserve_park_i))) begin
              // A fill would start a hold while the install token holder
              // waits for a way, so the read tries again at the next walk,
              // fill or write-back end. The owner of the MSHR reservation
              // goes on while the reservation keeps the last MSHR, because
              // reads that keep a walk's hold may wait for that MSHR.
              park_o.wait_kind = WaitAny;
            end else if (mac_mshr_hit_i) begin
              park_o.wait_kind = WaitMshr;
              park_o.wait_id = mac_mshr_idx_i;
              park_o.clear_retry = 1'b1;
            end else if (!mac_in_wb_i && fill_ready_i
                && ((fill_open_i && (fill_room_i || op_i.hold_tree))
                    || (op_i.park == reserve_park_i))) begin
              fill_alloc_o = 1'b1;
              park_o.fresh = 1'b1;
              park_o.wait_kind = WaitMshr;
              park_o.wait_id = fill_idx_i;
              park_o.clear_retry = 1'b1;
              if (mac_hit_i) begin
                mac_line_write_o = 1'b1;
                mac_line_state_o.filling = 1'b1;
              end
            end else begin
              // a read that its walk woke keeps the walk's hold on its
              // block while it waits for an mshr
              park_o.wait_kind = WaitAny;
              park_o.keep_hold = op_i.hold_tree;
              park_o.want_mshr = !mac_in_wb_i;
            end
            rsp_o.mac = mac_value;
          end
          CtrIncrement: begin
            if (unswept) begin
              new_minor = minor + 1'b1;
              write_block = 1'b1;
              ctx_mark_o = 1'b1;
              served = 1'b1;
            end else if (minor == MinorWidth'(MinorMax)) begin
              // overflow waits outside the pipeline until a context is free
              if (under_sweep || !ctx_free_any || group_init_waits || ctx_turn_waits) begin
                park_o.wait_kind = WaitContext;
                park_o.want_ctx  = !under_sweep && !group_init_waits;
              end else if (walk_page_hit_i) begin
                // a first initialization of the group may be dropping this block
                park_o.wait_kind = WaitWalk;
                park_o.wait_id   = MshrIdxWidth'(walk_page_idx_i);
              end else begin
                source_take_o = 1'b1;
                block = '0;
                block[MajorWidth-1:0] = source_i;
                new_minor = MinorWidth'(1);
                write_block = 1'b1;
                ctx_alloc_o = 1'b1;
                ctx_new_o.valid = 1'b1;
                ctx_new_o.page = op_i.page;
                ctx_new_o.key = op_i.key;
                ctx_new_o.major = major;
                ctx_new_o.minors = tree_data_i[DataWidth-1:MajorWidth];
                ctx_new_o.swept = LinesPerPage'(1) << op_i.line;
                served = 1'b1;
              end
            end else begin
              new_minor = minor + 1'b1;
              write_block = 1'b1;
              served = 1'b1;
            end
          end
          CtrSetWritten: begin
            served = 1'b1;
            if (minor == '0) begin
              new_minor   = MinorWidth'(1);
              write_block = 1'b1;
            end else begin
              rsp_o.fault = ErrWriteOnce;
            end
          end
          CtrInitFirst, CtrInitNext: begin
            source_take_o = 1'b1;
            block = '0;
            block[MajorWidth-1:0] = source_i;
            new_minor = '0;
            write_block = 1'b1;
            served = 1'b1;
          end
          CtrSweepCommit: begin
            new_minor = '0;
            write_block = (minor != '0);
            ctx_mark_o = under_sweep;
            served = 1'b1;
          end
          default: begin
            served = 1'b1;
            rsp_o.fault = ErrTree;
          end
        endcase

        // a write-class operation on a page that was never initialized
        if ((major == '0) && (op_i.ctr_op inside {CtrIncrement, CtrSetWritten, CtrSweepCommit})) begin
          served = 1'b1;
          write_block = 1'b0;
          source_take_o = 1'b0;
          ctx_alloc_o = 1'b0;
          ctx_mark_o = 1'b0;
          park_o.wait_kind = WaitNone;
          rsp_o.fault = ErrUninitialized;
        end
        rsp_o.unswept   = (op_i.ctr_op == CtrRead) && unswept;
        block_changed_o = write_block;
        if (write_block) begin
          block[MajorWidth+MinorWidth*op_i.line+:MinorWidth] = new_minor;
          tree_write_o = 1'b1;
          tree_write_data_o = block;
          tree_line_write_o = 1'b1;
          tree_line_state_o.dirty = 1'b1;
          advance_push_o = !hit_state_i.dirty;
          advance_o.root = 1'b0;
          advance_o.id = parent;
          advance_o.way = hit_state_i.parent_way;
          advance_o.slot = child_slot(op_i.tree_id);
        end
        if (served) begin
          rsp_valid_o = 1'b1;
          park_o.done = 1'b1;
          if (op_i.ctr_op != CtrRead) begin
            rsp_o.major = block[MajorWidth-1:0];
            rsp_o.minor = (rsp_o.fault == ErrNone) ? new_minor : minor;
          end
        end
      end
    end
    ctx_idx_o = ctx_alloc_o ? ctx_free : ctx_match;
    init_first_o = valid_i && (op_i.ctr_op == CtrInitFirst) && !op_i.second;
  end

  // an operation woken by the install of its line finds the line
  `ANG_ASSERT(exec_held_block_hit,
              valid_i && op_i.hold_tree && (op_i.fault == ErrNone) |-> tree_hit_i)
  `ANG_ASSERT(exec_held_mac_hit,
              valid_i && op_i.hold_mac && (op_i.fault == ErrNone) |-> tree_hit_i && rsp_valid_o)
  `ANG_ASSERT(exec_block_overflow_context, ctx_alloc_o |-> ctx_free_any)
  `ANG_ASSERT(exec_walk_turn,
              walk_alloc_o |-> turns_i.walk_open || (op_i.park == turns_i.walk_owner))
  `ANG_ASSERT(exec_ctx_turn, ctx_alloc_o |-> !ctx_turn_waits)
  `ANG_ASSERT(exec_init_first_alone, init_first_o |-> !ctx_alloc_o)
  `ANG_ASSERT(exec_overflow_outside_init, ctx_alloc_o |-> !group_init_waits)

endmodule
