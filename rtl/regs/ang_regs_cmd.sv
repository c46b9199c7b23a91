`include "ang_assert.svh"

module ang_regs_cmd
  import ang_pkg::*;
  import ang_regs_pkg::*;
#(
  parameter bit EnableTree = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,

  // queue access from the registers
  input  logic                           push_i,
  input  cmd_entry_t                     push_entry_i,
  output logic                           full_o,
  input  logic                           pop_i,
  output logic       [CmdCountWidth-1:0] count_o,
  output logic                           busy_o,
  output logic                           done_o,
  output logic       [              3:0] head_opcode_o,
  output cmd_code_e                      head_code_o,
  output logic       [ CmdDataWidth-1:0] head_rdata_o,
  output logic                           idle_o,

  // configuration and key state
  input  cmd_cfg_t cfg_i,
  input  logic     ikey_valid_i,
  input  logic     keys_ready_i,
  input  logic     load_busy_i,
  output logic     epoch_o,

  // internal line operations
  output logic     cmd_req_valid_o,
  input  logic     cmd_req_ready_i,
  output int_req_t cmd_req_o,
  input  logic     cmd_rsp_valid_i,
  input  int_rsp_t cmd_rsp_i,

  // policy caches
  output logic       inval_valid_o,
  input  logic       inval_ready_i,
  output inval_req_t inval_o,
  input  logic       inval_done_i,

  // page initialization hold and request drain
  output logic                    init_hold_valid_o,
  output logic [PageIdxWidth-1:0] init_hold_page_o,
  input  logic [             1:0] epoch_busy_i,

  // sweep contexts
  input logic [NumSweepCtx-1:0]                   sweep_busy_i,
  input logic [NumSweepCtx-1:0][PageIdxWidth-1:0] sweep_page_i,
  input logic [NumSweepCtx-1:0][  KeyIdWidth-1:0] sweep_key_id_i,
  input logic [NumSweepCtx-1:0]                   sweep_keyed_i,

  // key retirement
  output logic                  retire_start_o,
  output logic                  retire_invalidate_o,
  output logic                  retire_done_o,
  output logic [KeyIdWidth-1:0] retire_id_o,
  output logic                  key_zero_valid_o,
  input  logic                  key_zero_ready_i,
  output logic [KeyIdWidth-1:0] key_zero_id_o,
  output logic                  contain_clear_valid_o,
  output logic [KeyIdWidth-1:0] contain_clear_id_o
);

  localparam int unsigned IdxWidth = CmdPtrWidth - 1;
  localparam int unsigned NumTags = 2 ** IntTagWidth;
  localparam int unsigned LinesPerPage = 2 ** LinesPerPageWidth;
  localparam int unsigned LineCountWidth = LinesPerPageWidth + 1;
  localparam int unsigned OffsetWidth = AddrWidth + 1;
  localparam int unsigned PolicyBytes = NumKeys * 8;
  localparam int unsigned DwordIdxWidth = LineOffsetWidth - 3;

  typedef enum logic [3:0] {
    EngIdle,
    EngPrepare,
    EngCheck,
    EngFence,
    EngInitFirstLine,
    EngInitFirstLineWait,
    EngInitIssue,
    EngTableRequest,
    EngTableResponse,
    EngInval,
    EngInvalWait,
    EngRetireWait,
    EngKeyZero,
    EngFinish
  } eng_state_e;

  // queue pointers carry a wrap bit
  logic [CmdPtrWidth-1:0] head_q, exec_q, tail_q;
  logic [IdxWidth-1:0] head_idx, exec_idx, tail_idx;
  cmd_entry_t entry_q[CmdQueueDepth];
  cmd_code_e  code_q [CmdQueueDepth];
  logic push, pop, complete;
  logic [CmdPtrWidth-1:0] count;

  assign head_idx = head_q[IdxWidth-1:0];
  assign exec_idx = exec_q[IdxWidth-1:0];
  assign tail_idx = tail_q[IdxWidth-1:0];
  assign count = tail_q - head_q;

  assign full_o = (count == CmdPtrWidth'(CmdQueueDepth));
  assign push = push_i && !full_o;
  assign done_o = (head_q != exec_q);
  assign pop = pop_i && done_o;
  assign busy_o = (tail_q != exec_q);
  assign count_o = CmdCountWidth'(count);

  // engine state
  eng_state_e state_d, state_q;
  cmd_entry_t cmd_q;
  cmd_code_e result_d, result_q;
  logic epoch_d, epoch_q;
  logic hold_d, hold_q;
  logic contain_clear_d, contain_clear_q;
  logic [OffsetWidth-1:0] table_offset_q;
  logic in_range, in_tables, in_page_table, in_table_region;
  logic table_line_q, page_line_q;
  logic req_fire, inval_fire, zero_fire, inval_finished;
  logic fence_clear;

  assign req_fire = cmd_req_valid_o && cmd_req_ready_i;
  assign inval_fire = inval_valid_o && inval_ready_i;
  assign zero_fire = key_zero_valid_o && key_zero_ready_i;

  // argument decode, one cycle after the table offset is taken
  assign in_range = cfg_i.range_legal && ((cmd_q.addr & ~cfg_i.range_mask) == cfg_i.range_base);
  // the page table size is a power of two of at least 4 KiB, so the policy
  // table end is an OR
  assign in_tables = !table_offset_q[AddrWidth] &&
      (table_offset_q[AddrWidth-1:0] < (cfg_i.page_table_size | AddrWidth'(PolicyBytes)));
  assign in_page_table = !table_offset_q[AddrWidth] &&
      (table_offset_q[AddrWidth-1:0] < cfg_i.page_table_size);
  assign in_table_region = !table_offset_q[AddrWidth] &&
      (table_offset_q[AddrWidth-1:0] < cfg_i.table_size);

  assign fence_clear = !epoch_busy_i[!epoch_q];

  // a sweep still writes its page under the old counters, so the counter
  // step of the page waits for it. the counter step holds the page's first
  // line, which the sweep may still need, so this wait cannot move into the
  // tree. sweeps of the other pages of a PAGE_INIT_FIRST group are ordered
  // against its node reset in the tree
  logic sweep_on_page;

  always_comb begin
    sweep_on_page = 1'b0;
    for (int c = 0; c < NumSweepCtx; c++) begin
      if (sweep_busy_i[c] && (sweep_page_i[c] == init_hold_page_o)) sweep_on_page = 1'b1;
    end
  end

  // sweep lines run under the key their context holds, with no policy check,
  // so retirement zeroizes the slot only once no context holds the key id. a
  // table page's sweep holds none
  logic sweep_on_key;

  always_comb begin
    sweep_on_key = 1'b0;
    for (int c = 0; c < NumSweepCtx; c++) begin
      if (sweep_keyed_i[c] && (sweep_key_id_i[c] == cmd_q.key_id)) sweep_on_key = 1'b1;
    end
  end

  // page initialization lines
  logic [LineCountWidth-1:0] issued_q, returned_q;
  logic [NumTags-1:0] tag_busy_q;
  logic [IntTagWidth-1:0] issue_tag;
  logic init_issue_open, init_drained, init_waiting, first_line_written;
  err_type_e fault_q;
  logic fault_seen_q;

  assign issue_tag = IntTagWidth'(issued_q);
  assign init_issue_open = (state_q == EngInitIssue) && !issued_q[LinesPerPageWidth] &&
      !tag_busy_q[issue_tag];
  assign init_drained = (returned_q == LineCountWidth'(LinesPerPage));
  assign init_waiting = (state_q == EngInitIssue) && (issued_q != returned_q);
  assign first_line_written = !EnableTree && (cmd_rsp_i.fault inside {ErrDataWrite, ErrMetaWrite});

  // a table line operation
  logic [DwordIdxWidth-1:0] dword;
  logic [ CmdDataWidth-1:0] read_dword;

  assign dword = cmd_q.addr[LineOffsetWidth-1:3];
  assign read_dword = cmd_rsp_i.data[CmdDataWidth*dword+:CmdDataWidth];

  always_comb begin
    cmd_req_valid_o = 1'b0;
    cmd_req_o = '{
      op: IntInitWrite,
      table_line: table_line_q,
      line: {init_hold_page_o, issued_q[LinesPerPageWidth-1:0]},
      data: '0,
      strb: '1,
      key: '0,
      tag: issue_tag
    };
    if (state_q == EngInitIssue) begin
      cmd_req_valid_o = init_issue_open;
    end else if (state_q == EngInitFirstLine) begin
      // the page's new major, installed on its first line before the zero
      // fill. without the tree the first line's own zero fill goes ahead
      cmd_req_valid_o = 1'b1;
      if (EnableTree) cmd_req_o.op = (cmd_q.opcode == CmdPageInitFirst) ? IntInitFirst : IntInitNext;
      cmd_req_o.line = {init_hold_page_o, LinesPerPageWidth'(0)};
      cmd_req_o.tag = '0;
    end else if (state_q == EngTableRequest) begin
      cmd_req_valid_o = 1'b1;
      cmd_req_o.table_line = 1'b1;
      cmd_req_o.line = cmd_q.addr[AddrWidth-1:LineOffsetWidth];
      cmd_req_o.tag = '0;
      if (cmd_q.opcode == CmdTableRead) begin
        cmd_req_o.op   = IntRead;
        cmd_req_o.strb = '0;
      end else begin
        cmd_req_o.op   = IntWrite;
        cmd_req_o.data = DataWidth'(cmd_q.data) << (CmdDataWidth * dword);
        cmd_req_o.strb = StrbWidth'(cmd_q.mask) << (CmdMaskWidth * dword);
      end
    end
  end

  // cache invalidation
  always_comb begin
    inval_o = '{pages: page_line_q, all: 1'b0, addr: '0, key_id: '0};
    unique case (cmd_q.opcode)
      CmdInvalidatePages: begin
        inval_o.pages = 1'b1;
        inval_o.all   = cmd_q.all;
        inval_o.addr  = cmd_q.addr;
      end
      CmdInvalidatePolicies: begin
        inval_o.pages = 1'b0;
        inval_o.all = cmd_q.all;
        inval_o.key_id = cmd_q.key_id;
      end
      default: begin
        // a page-table byte at offset n holds the entry of protected page n
        inval_o.addr   = cfg_i.range_base | (table_offset_q[AddrWidth-1:0] << PageOffsetWidth);
        inval_o.key_id = table_offset_q[KeyIdWidth+2:3];
      end
    endcase
  end

  assign inval_valid_o = (state_q == EngInval);
  assign inval_finished = ((state_q == EngInval) && inval_fire && inval_done_i) ||
      ((state_q == EngInvalWait) && inval_done_i);

  // engine sequence
  always_comb begin
    state_d = state_q;
    result_d = result_q;
    epoch_d = epoch_q;
    hold_d = hold_q;
    retire_start_o = 1'b0;
    retire_invalidate_o = 1'b0;
    retire_done_o = 1'b0;
    contain_clear_d = 1'b0;
    complete = 1'b0;

    unique case (state_q)
      EngIdle: begin
        if (busy_o && keys_ready_i) state_d = EngPrepare;
      end

      EngPrepare: begin
        result_d = CodeOk;
        state_d  = EngCheck;
      end

      EngCheck: begin
        state_d = EngFinish;
        unique case (cmd_q.opcode)
          CmdPageInitFirst, CmdPageInitNext: begin
            if (!cfg_i.lock || !ikey_valid_i) begin
              result_d = CodeNotReady;
            end else if (!in_range) begin
              result_d = CodeBadArg;
            end else begin
              hold_d  = 1'b1;
              epoch_d = !epoch_q;
              state_d = EngFence;
            end
          end
          CmdTableRead, CmdTableWrite: begin
            if (!cfg_i.lock || !ikey_valid_i) begin
              result_d = CodeNotReady;
            end else if (!in_tables ||
                         ((cmd_q.opcode == CmdTableWrite) && (cmd_q.mask == '0))) begin
              result_d = CodeBadArg;
            end else begin
              state_d = EngTableRequest;
            end
          end
          CmdInvalidatePages: begin
            if (!cmd_q.all && !in_range) result_d = CodeBadArg;
            else state_d = EngInval;
          end
          CmdInvalidatePolicies: state_d = EngInval;
          CmdKeyRetire: begin
            retire_start_o = 1'b1;
            state_d = EngRetireWait;
          end
          default: result_d = CodeBadArg;
        endcase
      end

      EngFence: begin
        if (fence_clear) begin
          unique case (cmd_q.opcode)
            CmdPageInitFirst, CmdPageInitNext: if (!sweep_on_page) state_d = EngInitFirstLine;
            CmdKeyRetire: if (!sweep_on_key) state_d = EngKeyZero;
            default: state_d = EngFinish;
          endcase
        end
      end

      EngInitFirstLine: begin
        if (req_fire) state_d = EngInitFirstLineWait;
      end

      // the first step walks the page entry for the whole page, so a refused
      // or failed first step ends the command without the fill. without the
      // tree the step is the first line's zero fill, and an error response
      // to its write is no failure of the walk, so the fill goes on
      EngInitFirstLineWait: begin
        if (cmd_rsp_valid_i) begin
          if (cmd_rsp_i.fault != ErrNone && !first_line_written) begin
            hold_d = 1'b0;
            result_d = fault_code(cmd_rsp_i.fault);
            state_d = EngFinish;
          end else begin
            state_d = EngInitIssue;
          end
        end
      end

      EngInitIssue: begin
        if (init_drained) begin
          hold_d = 1'b0;
          if (fault_seen_q) result_d = fault_code(fault_q);
          state_d = EngFinish;
        end
      end

      EngTableRequest: begin
        if (req_fire) state_d = EngTableResponse;
      end

      EngTableResponse: begin
        if (cmd_rsp_valid_i) begin
          result_d = fault_code(cmd_rsp_i.fault);
          if ((cmd_q.opcode == CmdTableWrite) && (cmd_rsp_i.fault == ErrNone)) state_d = EngInval;
          else state_d = EngFinish;
        end
      end

      EngInval, EngInvalWait: begin
        if (state_q == EngInval && inval_fire) state_d = EngInvalWait;
        if (inval_finished) begin
          if (cmd_q.opcode == CmdTableWrite) begin
            state_d = EngFinish;
          end else begin
            epoch_d = !epoch_q;
            state_d = EngFence;
          end
        end
      end

      // a load already running into the slot finishes before the slot is
      // invalidated, so it cannot leave the slot valid after retirement
      EngRetireWait: begin
        if (!load_busy_i) begin
          retire_invalidate_o = 1'b1;
          epoch_d = !epoch_q;
          state_d = EngFence;
        end
      end

      EngKeyZero: begin
        if (zero_fire) begin
          retire_done_o = 1'b1;
          contain_clear_d = 1'b1;
          state_d = EngFinish;
        end
      end

      EngFinish: begin
        complete = 1'b1;
        state_d  = EngIdle;
      end

      default: state_d = EngIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= EngIdle;
      result_q <= CodeOk;
      epoch_q  <= 1'b0;
      hold_q   <= 1'b0;
      contain_clear_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      result_q <= result_d;
      epoch_q  <= epoch_d;
      hold_q   <= hold_d;
      contain_clear_q <= contain_clear_d;
    end
  end

  // working copy of the command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
      table_offset_q <= '0;
      table_line_q <= 1'b0;
      page_line_q <= 1'b0;
    end else begin
      if ((state_q == EngIdle) && busy_o) cmd_q <= entry_q[exec_idx];
      if (state_q == EngPrepare) begin
        table_offset_q <= {1'b0, cmd_q.addr} - {1'b0, cfg_i.table_base};
      end
      if (state_q == EngCheck) begin
        table_line_q <= in_table_region;
        page_line_q  <= in_page_table;
        if (cmd_q.opcode == CmdTableRead) cmd_q.data <= '0;
      end
      if ((state_q == EngTableResponse) && cmd_rsp_valid_i && (cmd_q.opcode == CmdTableRead) &&
          (cmd_rsp_i.fault == ErrNone)) begin
        cmd_q.data <= read_dword;
      end
    end
  end

  // line counts and tags of a page initialization
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      returned_q <= '0;
      tag_busy_q <= '0;
      fault_q <= ErrNone;
      fault_seen_q <= 1'b0;
    end else begin
      if (state_q == EngCheck) begin
        issued_q <= '0;
        returned_q <= '0;
        fault_q <= ErrNone;
        fault_seen_q <= 1'b0;
      end
      // without the tree the fill goes on from the second line
      if (!EnableTree && (state_q == EngInitFirstLineWait) && cmd_rsp_valid_i) begin
        issued_q <= LineCountWidth'(1);
        returned_q <= LineCountWidth'(1);
        fault_q <= cmd_rsp_i.fault;
        fault_seen_q <= (cmd_rsp_i.fault != ErrNone);
      end
      if ((state_q == EngInitIssue) && req_fire) issued_q <= issued_q + 1'b1;
      if ((state_q == EngInitIssue) && cmd_rsp_valid_i) begin
        returned_q <= returned_q + 1'b1;
        if (!fault_seen_q && (cmd_rsp_i.fault != ErrNone)) begin
          fault_q <= cmd_rsp_i.fault;
          fault_seen_q <= 1'b1;
        end
      end
      for (int t = 0; t < NumTags; t++) begin
        if ((state_q == EngInitIssue) && req_fire && (issue_tag == IntTagWidth'(t))) begin
          tag_busy_q[t] <= 1'b1;
        end else if ((state_q == EngInitIssue) && cmd_rsp_valid_i &&
                     (cmd_rsp_i.tag == IntTagWidth'(t))) begin
          tag_busy_q[t] <= 1'b0;
        end
      end
    end
  end

  // queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      exec_q <= '0;
      tail_q <= '0;
    end else begin
      if (push) tail_q <= tail_q + 1'b1;
      if (complete) exec_q <= exec_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
    end
  end

  // entries are read only between push and pop, so they need no reset
  always_ff @(posedge clk_i) begin
    if (push) entry_q[tail_idx] <= push_entry_i;
    if (complete) begin
      code_q[exec_idx] <= result_q;
      entry_q[exec_idx].data <= cmd_q.data;
    end
  end

  // oldest entry
  assign head_opcode_o = (count != '0) ? entry_q[head_idx].opcode : '0;
  assign head_code_o = done_o ? code_q[head_idx] : CodeOk;
  assign head_rdata_o = (done_o && (entry_q[head_idx].opcode == CmdTableRead)) ?
      entry_q[head_idx].data : '0;

  assign idle_o = (state_q == EngIdle) && !busy_o;
  assign epoch_o = epoch_q;
  assign init_hold_valid_o = hold_q;
  assign init_hold_page_o = cmd_q.addr[AddrWidth-1:PageOffsetWidth];
  assign retire_id_o = cmd_q.key_id;
  assign key_zero_valid_o = (state_q == EngKeyZero);
  assign key_zero_id_o = cmd_q.key_id;
  // the clear leaves a cycle after the zeroization, from a register, while
  // cmd_q still holds the key ID in EngFinish
  assign contain_clear_valid_o = contain_clear_q;
  assign contain_clear_id_o = cmd_q.key_id;

  // queue checks
  `ANG_ASSERT(cmd_count_range, count <= CmdPtrWidth'(CmdQueueDepth))
  `ANG_ASSERT(cmd_exec_in_queue, (exec_q - head_q) <= count)
  `ANG_ASSERT(cmd_complete_pending, complete |-> busy_o)
  `ANG_ASSERT(cmd_push_known, !$isunknown({push_i, pop_i}))

  // engine checks
  `ANG_ASSERT_HANDSHAKE(cmd_req, cmd_req_valid_o, cmd_req_ready_i, cmd_req_o)
  `ANG_ASSERT_HANDSHAKE(inval, inval_valid_o, inval_ready_i, inval_o)
  `ANG_ASSERT_HANDSHAKE(key_zero, key_zero_valid_o, key_zero_ready_i, key_zero_id_o)
  `ANG_ASSERT(cmd_rsp_expected, cmd_rsp_valid_i |-> (state_q == EngTableResponse) || init_waiting
                                                    || (state_q == EngInitFirstLineWait))
  `ANG_ASSERT(init_first_line_once, EnableTree || (state_q != EngInitIssue) || (issued_q != '0))
  `ANG_ASSERT(cmd_rsp_tag_busy,
              cmd_rsp_valid_i && (state_q == EngInitIssue) |-> tag_busy_q[cmd_rsp_i.tag])
  `ANG_ASSERT(inval_done_expected,
              inval_done_i |-> (state_q == EngInval) || (state_q == EngInvalWait))
  `ANG_ASSERT(init_lines_bounded, issued_q <= LineCountWidth'(LinesPerPage))
  `ANG_ASSERT(hold_only_for_init,
              hold_q |-> (cmd_q.opcode == CmdPageInitFirst) || (cmd_q.opcode == CmdPageInitNext))
  `ANG_ASSERT(contain_clear_in_finish, contain_clear_q |-> (state_q == EngFinish))
  `ANG_ASSERT(no_start_in_sweep, (state_q == EngIdle) && (state_d != EngIdle) |-> keys_ready_i)
  `ANG_ASSERT_KNOWN(cmd_rsp_valid_known, cmd_rsp_valid_i)
  `ANG_ASSERT_KNOWN(inval_done_known, inval_done_i)
  `ANG_ASSERT_KNOWN(epoch_busy_known, epoch_busy_i)
  `ANG_ASSERT_KNOWN(engine_state_known, state_q)

endmodule
