`include "ang_assert.svh"

module ang_regs
  import ang_pkg::*;
  import ang_regs_pkg::*;
#(
  parameter bit EnableTree = 1'b1,
  parameter bit EnableAes256 = 1'b1,
  parameter int unsigned SIdWidth = 8,
  parameter int unsigned McacheKiB = 32,
  localparam int unsigned LogCountWidth = $clog2(ErrLogDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // apb
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [ApbAddrWidth-1:0] paddr_i,
  input  logic [ApbDataWidth-1:0] pwdata_i,
  input  logic [             3:0] pstrb_i,
  input  logic [             2:0] pprot_i,
  output logic [ApbDataWidth-1:0] prdata_o,
  output logic                    pready_o,
  output logic                    pslverr_o,

  output cfg_t cfg_o,

  // keys
  output logic                              key_load_valid_o,
  input  logic                              key_load_ready_i,
  output key_load_t                         key_load_o,
  output logic                              key_zero_valid_o,
  input  logic                              key_zero_ready_i,
  output logic      [       KeyIdWidth-1:0] key_zero_id_o,
  output logic                              integrity_key_valid_o,
  input  logic                              integrity_key_ready_i,
  output logic      [IntegrityKeyWidth-1:0] integrity_key_o,
  input  logic                              keys_ready_i,
  input  logic                              hash_key_ready_i,
  output logic      [          NumKeys-1:0] key_valid_o,
  output logic      [          NumKeys-1:0] key_aes256_o,
  output logic      [          NumKeys-1:0] key_retiring_o,

  // command engine
  output logic                          cmd_req_valid_o,
  input  logic                          cmd_req_ready_i,
  output int_req_t                      cmd_req_o,
  input  logic                          cmd_rsp_valid_i,
  input  int_rsp_t                      cmd_rsp_i,
  output logic                          inval_valid_o,
  input  logic                          inval_ready_i,
  output inval_req_t                    inval_o,
  input  logic                          inval_done_i,
  output logic                          init_hold_valid_o,
  output logic       [PageIdxWidth-1:0] init_hold_page_o,
  input  logic       [             1:0] epoch_busy_i,
  input  logic       [ NumSweepCtx-1:0] sweep_busy_i,
  input  logic       [ NumSweepCtx-1:0][PageIdxWidth-1:0] sweep_page_i,
  input  logic       [ NumSweepCtx-1:0][  KeyIdWidth-1:0] sweep_key_id_i,
  input  logic       [ NumSweepCtx-1:0]                   sweep_keyed_i,
  input  logic                                            tree_idle_i,

  // errors
  input  logic           [      NumKeys-1:0] contained_i,
  output logic                               contain_clear_valid_o,
  output logic           [   KeyIdWidth-1:0] contain_clear_id_o,
  input  logic           [LogCountWidth-1:0] log_count_i,
  input  err_log_entry_t                     log_head_i,
  output logic                               log_pop_o,
  input  logic           [   CountWidth-1:0] log_overflow_i,
  input  logic           [   CountWidth-1:0] failfast_count_i,
  input  logic           [   CountWidth-1:0] retry_count_i,
  input  logic           [   MajorWidth-1:0] ctr_source_i,

  output logic irq_o
);

  // apb access
  // The address is taken in every cycle, so in an access phase the decode and
  // the read multiplexer start from flops. An access phase in the first cycle
  // after reset still completes without a wait state.
  logic [RegWordWidth-1:0] word_q;
  logic access, write;
  logic [2:0] unused_pprot;
  logic [1:0] unused_paddr;

  assign unused_pprot = pprot_i;
  assign unused_paddr = paddr_i[1:0];

  always_ff @(posedge clk_i) begin
    word_q <= paddr_i[ApbAddrWidth-1:2];
  end

  assign access = psel_i && penable_i && rst_ni;
  assign write  = access && pwrite_i;

  // decode
  logic known_word, sel_ctrl, sel_pbase_lo, sel_pbase_hi, sel_range;
  logic sel_mbase_lo, sel_mbase_hi, sel_tbase_lo, sel_tbase_hi, sel_mdcap;
  logic sel_key_ctrl, sel_ikey_ctrl, sel_failfast, sel_retry;
  logic sel_cmd_addr_lo, sel_cmd_addr_hi, sel_cmd_data_lo, sel_cmd_data_hi, sel_cmd_arg;
  logic sel_cmd_push, sel_cmd_pop, sel_err_overflow, sel_err_pop, sel_irq_enable;
  logic [KeyWords-1:0] sel_k1, sel_k2;
  logic [IntegrityKeyWords-1:0] sel_ikey;

  always_comb begin
    sel_ctrl = (word_q == RegCtrl);
    sel_pbase_lo = (word_q == RegPbaseLo);
    sel_pbase_hi = (word_q == RegPbaseHi);
    sel_range = (word_q == RegRange);
    sel_mbase_lo = (word_q == RegMbaseLo);
    sel_mbase_hi = (word_q == RegMbaseHi);
    sel_tbase_lo = (word_q == RegTbaseLo);
    sel_tbase_hi = (word_q == RegTbaseHi);
    sel_mdcap = (word_q == RegMdcap);
    sel_key_ctrl = (word_q == RegKeyCtrl);
    sel_ikey_ctrl = (word_q == RegIkeyCtrl);
    sel_failfast = (word_q == RegFailfastCount);
    sel_retry = (word_q == RegRetryCount);
    sel_cmd_addr_lo = (word_q == RegCmdAddrLo);
    sel_cmd_addr_hi = (word_q == RegCmdAddrHi);
    sel_cmd_data_lo = (word_q == RegCmdDataLo);
    sel_cmd_data_hi = (word_q == RegCmdDataHi);
    sel_cmd_arg = (word_q == RegCmdArg);
    sel_cmd_push = (word_q == RegCmdPush);
    sel_cmd_pop = (word_q == RegCmdPop);
    sel_err_overflow = (word_q == RegErrOverflow);
    sel_err_pop = (word_q == RegErrPop);
    sel_irq_enable = (word_q == RegIrqEnable);
    for (int w = 0; w < KeyWords; w++) begin
      sel_k1[w] = (word_q == RegKeyK1 + RegWordWidth'(w));
      sel_k2[w] = (word_q == RegKeyK2 + RegWordWidth'(w));
    end
    for (int w = 0; w < IntegrityKeyWords; w++) begin
      sel_ikey[w] = (word_q == RegIkey + RegWordWidth'(w));
    end
  end

  // unstrobed lanes of an action register count as zero
  logic [3:0] action_opcode;
  logic action_bit0;

  assign action_opcode = pstrb_i[0] ? pwdata_i[3:0] : '0;
  assign action_bit0   = pstrb_i[0] && pwdata_i[0];

  // range and bases
  logic [5:0] range_log2_q;
  logic [AddrWidth-1:BaseAlignWidth] pbase_q, mbase_q;
  logic [AddrWidth-1:PageOffsetWidth] tbase_q;
  logic [3:0] mdcap_q;
  logic enable_q, lock_q, cfg_error_q;
  logic [AddrWidth-1:0] pbase, mbase, tbase;

  assign pbase = {pbase_q, {BaseAlignWidth{1'b0}}};
  assign mbase = {mbase_q, {BaseAlignWidth{1'b0}}};
  assign tbase = {tbase_q, {PageOffsetWidth{1'b0}}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_log2_q <= '0;
      pbase_q <= '0;
      mbase_q <= '0;
      tbase_q <= '0;
    end else if (write && !lock_q) begin
      if (sel_range && pstrb_i[0]) range_log2_q <= pwdata_i[5:0];
      if (sel_pbase_lo && pstrb_i[3]) pbase_q[31:24] <= pwdata_i[31:24];
      if (sel_pbase_hi && pstrb_i[0]) pbase_q[39:32] <= pwdata_i[7:0];
      if (sel_pbase_hi && pstrb_i[1]) pbase_q[47:40] <= pwdata_i[15:8];
      if (sel_mbase_lo && pstrb_i[3]) mbase_q[31:24] <= pwdata_i[31:24];
      if (sel_mbase_hi && pstrb_i[0]) mbase_q[39:32] <= pwdata_i[7:0];
      if (sel_mbase_hi && pstrb_i[1]) mbase_q[47:40] <= pwdata_i[15:8];
      if (sel_tbase_lo && pstrb_i[1]) tbase_q[15:12] <= pwdata_i[15:12];
      if (sel_tbase_lo && pstrb_i[2]) tbase_q[23:16] <= pwdata_i[23:16];
      if (sel_tbase_lo && pstrb_i[3]) tbase_q[31:24] <= pwdata_i[31:24];
      if (sel_tbase_hi && pstrb_i[0]) tbase_q[39:32] <= pwdata_i[7:0];
      if (sel_tbase_hi && pstrb_i[1]) tbase_q[47:40] <= pwdata_i[15:8];
    end
  end

  // sizes of the protected range and the regions placed by it
  logic range_legal;
  logic [AddrWidth-1:0] range_size, range_mask, meta_size, page_table_size, table_size;

  assign range_legal = (range_log2_q >= RangeLog2Min) && (range_log2_q <= RangeLog2Max);
  assign range_size = AddrWidth'(1) << range_log2_q;
  assign range_mask = range_size - 1'b1;
  assign page_table_size = range_size >> PageOffsetWidth;
  assign table_size = page_table_size + (AddrWidth'(1) << PageOffsetWidth);

  if (EnableTree) begin : gen_meta_tree
    // the three terms have disjoint bits
    assign meta_size = (range_size >> 3) | (range_size >> 6) | (range_size >> 8);
  end else begin : gen_meta_macs
    assign meta_size = range_size >> 3;
  end

  // lock check
  // The check is registered because it compares wide values. A register
  // written in one access is still seen by the next access phase.
  logic config_consistent, consistent_q;

  assign config_consistent = range_legal && ((pbase & range_mask) == '0) &&
      ((mbase & range_mask) == '0) && (pbase != mbase) && (((tbase ^ pbase) & ~range_mask) == '0) &&
      ((tbase & range_mask) <= (range_size - table_size));

  // control
  logic ikey_valid;
  logic lock_request, enable_request, lock_next, enable_allowed, ctrl_refused;

  assign lock_request = pwdata_i[1];
  assign enable_request = pwdata_i[0];
  assign lock_next = lock_q || (lock_request && consistent_q);
  assign enable_allowed = lock_next && ikey_valid && keys_ready_i;
  assign ctrl_refused = (lock_request && !lock_next) || (enable_request && !enable_allowed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) consistent_q <= 1'b0;
    else consistent_q <= config_consistent;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      lock_q <= 1'b0;
      cfg_error_q <= 1'b0;
    end else if (write && sel_ctrl && pstrb_i[0]) begin
      enable_q <= enable_request && enable_allowed;
      lock_q <= lock_next;
      cfg_error_q <= ctrl_refused;
    end
  end

  // other read-write registers
  logic [AddrWidth-1:0] cmd_addr_q;
  logic [CmdDataWidth-1:0] cmd_data_q;
  logic [CmdMaskWidth-1:0] cmd_mask_q;
  logic [KeyIdWidth-1:0] cmd_key_id_q;
  logic cmd_all_q;
  logic [1:0] irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mdcap_q <= MdcapReset;
      cmd_addr_q <= '0;
      cmd_data_q <= '0;
      cmd_mask_q <= '0;
      cmd_key_id_q <= '0;
      cmd_all_q <= 1'b0;
      irq_enable_q <= '0;
    end else if (write) begin
      if (sel_mdcap && pstrb_i[0]) mdcap_q <= pwdata_i[3:0];
      if (sel_cmd_addr_lo) cmd_addr_q[31:0] <= merge_bytes(cmd_addr_q[31:0], pwdata_i, pstrb_i);
      if (sel_cmd_addr_hi && pstrb_i[0]) cmd_addr_q[39:32] <= pwdata_i[7:0];
      if (sel_cmd_addr_hi && pstrb_i[1]) cmd_addr_q[47:40] <= pwdata_i[15:8];
      if (sel_cmd_data_lo) cmd_data_q[31:0] <= merge_bytes(cmd_data_q[31:0], pwdata_i, pstrb_i);
      if (sel_cmd_data_hi) cmd_data_q[63:32] <= merge_bytes(cmd_data_q[63:32], pwdata_i, pstrb_i);
      if (sel_cmd_arg) begin
        if (pstrb_i[0]) cmd_mask_q <= pwdata_i[7:0];
        if (pstrb_i[1]) cmd_key_id_q <= pwdata_i[13:8];
        if (pstrb_i[2]) cmd_all_q <= pwdata_i[16];
      end
      if (sel_irq_enable && pstrb_i[0]) irq_enable_q <= pwdata_i[1:0];
    end
  end

  // configuration to the units
  // a range of illegal size decodes nothing, because the front checks range_log2
  cfg_t cfg_d, cfg_q;
  logic epoch;

  always_comb begin
    cfg_d = '{
      enable: enable_q,
      range_base: pbase,
      range_mask: range_mask,
      range_log2: range_log2_q,
      meta_base: mbase,
      meta_limit: mbase + meta_size,
      table_base: tbase,
      table_limit: tbase + table_size,
      meta_cap: mdcap_q,
      epoch: 1'b0
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      cfg_q.meta_cap <= MdcapReset;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  always_comb begin
    cfg_o = cfg_q;
    cfg_o.epoch = epoch;
  end

  // configuration seen by the command engine
  cmd_cfg_t cmd_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_cfg_q <= '0;
    end else begin
      cmd_cfg_q <= '{
        lock: lock_q,
        range_legal: range_legal,
        range_base: pbase,
        range_mask: range_mask,
        table_base: tbase,
        page_table_size: page_table_size,
        table_size: table_size
      };
    end
  end

  // keys
  logic [NumKeys-1:0] key_retired;
  logic load_busy, load_error, ikey_busy, ikey_error;
  logic retire_start, retire_invalidate, retire_done;
  logic [KeyIdWidth-1:0] retire_id;

  ang_regs_keys #(
    .EnableAes256(EnableAes256)
  ) u_keys (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_data_i(pwdata_i),
    .write_strb_i(pstrb_i),
    .k1_write_i(sel_k1 & {KeyWords{write}}),
    .k2_write_i(sel_k2 & {KeyWords{write}}),
    .ikey_write_i(sel_ikey & {IntegrityKeyWords{write}}),
    .key_ctrl_write_i(write && sel_key_ctrl),
    .ikey_ctrl_write_i(write && sel_ikey_ctrl),
    .key_load_valid_o(key_load_valid_o),
    .key_load_ready_i(key_load_ready_i),
    .key_load_o(key_load_o),
    .integrity_key_valid_o(integrity_key_valid_o),
    .integrity_key_ready_i(integrity_key_ready_i),
    .integrity_key_o(integrity_key_o),
    .hash_key_ready_i(hash_key_ready_i),
    .retire_start_i(retire_start),
    .retire_invalidate_i(retire_invalidate),
    .retire_done_i(retire_done),
    .retire_id_i(retire_id),
    .key_valid_o(key_valid_o),
    .key_aes256_o(key_aes256_o),
    .key_retiring_o(key_retiring_o),
    .key_retired_o(key_retired),
    .load_busy_o(load_busy),
    .load_error_o(load_error),
    .ikey_valid_o(ikey_valid),
    .ikey_busy_o(ikey_busy),
    .ikey_error_o(ikey_error)
  );

  // command queue and engine
  cmd_entry_t push_entry;
  logic cmd_full, cmd_busy, cmd_done, cmd_idle;
  logic [CmdCountWidth-1:0] cmd_count;
  logic [3:0] head_opcode;
  cmd_code_e head_code;
  logic [CmdDataWidth-1:0] head_rdata;

  assign push_entry = '{
      opcode: action_opcode,
      addr: cmd_addr_q,
      data: cmd_data_q,
      mask: cmd_mask_q,
      key_id: cmd_key_id_q,
      all: cmd_all_q
    };

  ang_regs_cmd #(
    .EnableTree(EnableTree)
  ) u_cmd (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(write && sel_cmd_push),
    .push_entry_i(push_entry),
    .full_o(cmd_full),
    .pop_i(write && sel_cmd_pop && action_bit0),
    .count_o(cmd_count),
    .busy_o(cmd_busy),
    .done_o(cmd_done),
    .head_opcode_o(head_opcode),
    .head_code_o(head_code),
    .head_rdata_o(head_rdata),
    .idle_o(cmd_idle),
    .cfg_i(cmd_cfg_q),
    .ikey_valid_i(ikey_valid),
    .keys_ready_i(keys_ready_i),
    .load_busy_i(load_busy),
    .epoch_o(epoch),
    .cmd_req_valid_o(cmd_req_valid_o),
    .cmd_req_ready_i(cmd_req_ready_i),
    .cmd_req_o(cmd_req_o),
    .cmd_rsp_valid_i(cmd_rsp_valid_i),
    .cmd_rsp_i(cmd_rsp_i),
    .inval_valid_o(inval_valid_o),
    .inval_ready_i(inval_ready_i),
    .inval_o(inval_o),
    .inval_done_i(inval_done_i),
    .init_hold_valid_o(init_hold_valid_o),
    .init_hold_page_o(init_hold_page_o),
    .epoch_busy_i(epoch_busy_i),
    .sweep_busy_i(sweep_busy_i),
    .sweep_page_i(sweep_page_i),
    .sweep_key_id_i(sweep_key_id_i),
    .sweep_keyed_i(sweep_keyed_i),
    .retire_start_o(retire_start),
    .retire_invalidate_o(retire_invalidate),
    .retire_done_o(retire_done),
    .retire_id_o(retire_id),
    .key_zero_valid_o(key_zero_valid_o),
    .key_zero_ready_i(key_zero_ready_i),
    .key_zero_id_o(key_zero_id_o),
    .contain_clear_valid_o(contain_clear_valid_o),
    .contain_clear_id_o(contain_clear_id_o)
  );

  // status counters
  logic [CountWidth-1:0] failfast_count, retry_count, log_overflow;

  ang_regs_count u_failfast_count (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .source_i(failfast_count_i),
    .clear_i(write && sel_failfast),
    .value_o(failfast_count)
  );

  ang_regs_count u_retry_count (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .source_i(retry_count_i),
    .clear_i(write && sel_retry),
    .value_o(retry_count)
  );

  ang_regs_count u_overflow_count (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .source_i(log_overflow_i),
    .clear_i(write && sel_err_overflow),
    .value_o(log_overflow)
  );

  // error log head, popped in the access phase so that the next read sees the
  // following entry
  // The pop is decoded in the setup phase and registered, so that no apb pin
  // reaches the error log. An apb access phase always follows its setup phase
  // with the same address and data. A setup phase during reset arms nothing,
  // and the log is empty then.
  logic log_valid, pop_armed_q;

  assign log_valid = (log_count_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_armed_q <= 1'b0;
    end else begin
      pop_armed_q <= psel_i && !penable_i && pwrite_i &&
          (paddr_i[ApbAddrWidth-1:2] == RegErrPop) && pstrb_i[0] && pwdata_i[0];
    end
  end

  assign log_pop_o = pop_armed_q;

  // interrupt
  logic [1:0] irq_status;
  logic irq_q;

  assign irq_status = {cmd_done, log_valid};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) irq_q <= 1'b0;
    else irq_q <= |(irq_status & irq_enable_q);
  end

  assign irq_o = irq_q;

  // read data
  logic idle;
  logic [ApbDataWidth-1:0] build_word;

  // sweeps, walks and write-backs run on after the requests that started them
  assign idle = cmd_idle && (epoch_busy_i == '0) && tree_idle_i;
  assign build_word = {
    8'h0, 8'(EnableTree ? McacheKiB : 0), 3'h0, 5'(SIdWidth), 6'h0, EnableAes256, EnableTree
  };

  always_comb begin
    known_word = 1'b1;
    prdata_o   = '0;
    unique case (word_q)
      RegId: prdata_o = IdValue;
      RegBuild: prdata_o = build_word;
      RegCtrl: prdata_o = {30'h0, lock_q, enable_q};
      RegStatus: prdata_o = {29'h0, idle, cfg_error_q, !keys_ready_i};
      RegPbaseLo: prdata_o = {pbase_q[31:BaseAlignWidth], {BaseAlignWidth{1'b0}}};
      RegPbaseHi: prdata_o = 32'(pbase_q[47:32]);
      RegRange: prdata_o = 32'(range_log2_q);
      RegMbaseLo: prdata_o = {mbase_q[31:BaseAlignWidth], {BaseAlignWidth{1'b0}}};
      RegMbaseHi: prdata_o = 32'(mbase_q[47:32]);
      RegTbaseLo: prdata_o = {tbase_q[31:PageOffsetWidth], {PageOffsetWidth{1'b0}}};
      RegTbaseHi: prdata_o = 32'(tbase_q[47:32]);
      RegMdcap: prdata_o = 32'(mdcap_q);
      RegCtrsrcLo: prdata_o = ctr_source_i[ApbDataWidth-1:0];
      RegCtrsrcHi: prdata_o = ctr_source_i[MajorWidth-1:ApbDataWidth];
      RegKeyK1, RegKeyK1 + 10'd1, RegKeyK1 + 10'd2, RegKeyK1 + 10'd3,
      RegKeyK1 + 10'd4, RegKeyK1 + 10'd5, RegKeyK1 + 10'd6, RegKeyK1 + 10'd7:
      prdata_o = '0;
      RegKeyK2, RegKeyK2 + 10'd1, RegKeyK2 + 10'd2, RegKeyK2 + 10'd3,
      RegKeyK2 + 10'd4, RegKeyK2 + 10'd5, RegKeyK2 + 10'd6, RegKeyK2 + 10'd7:
      prdata_o = '0;
      RegKeyCtrl: prdata_o = '0;
      RegKeyStatus:
      prdata_o = {21'h0, ikey_error, ikey_busy, ikey_valid, 6'h0, load_error, load_busy};
      RegIkeyCtrl: prdata_o = '0;
      RegIkey, RegIkey + 10'd1, RegIkey + 10'd2, RegIkey + 10'd3: prdata_o = '0;
      RegKeyValidLo: prdata_o = key_valid_o[31:0];
      RegKeyValidHi: prdata_o = key_valid_o[63:32];
      RegKeySizeLo: prdata_o = key_aes256_o[31:0];
      RegKeySizeHi: prdata_o = key_aes256_o[63:32];
      RegContainedLo: prdata_o = contained_i[31:0];
      RegContainedHi: prdata_o = contained_i[63:32];
      RegRetiredLo: prdata_o = key_retired[31:0];
      RegRetiredHi: prdata_o = key_retired[63:32];
      RegFailfastCount: prdata_o = 32'(failfast_count);
      RegRetryCount: prdata_o = 32'(retry_count);
      RegCmdAddrLo: prdata_o = cmd_addr_q[31:0];
      RegCmdAddrHi: prdata_o = 32'(cmd_addr_q[47:32]);
      RegCmdDataLo: prdata_o = cmd_data_q[31:0];
      RegCmdDataHi: prdata_o = cmd_data_q[63:32];
      RegCmdArg: prdata_o = {15'h0, cmd_all_q, 2'h0, cmd_key_id_q, cmd_mask_q};
      RegCmdPush: prdata_o = '0;
      RegCmdStatus: prdata_o = {22'h0, cmd_done, cmd_busy, 4'h0, 4'(cmd_count)};
      RegCmdResult: prdata_o = {20'h0, head_code, 4'h0, head_opcode};
      RegCmdRdataLo: prdata_o = head_rdata[31:0];
      RegCmdRdataHi: prdata_o = head_rdata[63:32];
      RegCmdPop: prdata_o = '0;
      RegErrStatus: prdata_o = 32'(log_count_i);
      RegErrOverflow: prdata_o = 32'(log_overflow);
      RegErrInfo: begin
        if (log_valid) begin
          prdata_o = {
            1'b1,
            15'h0,
            log_head_i.key_valid,
            1'b0,
            log_head_i.key_valid ? log_head_i.key_id : '0,
            3'h0,
            log_head_i.write,
            log_head_i.err_type
          };
        end
      end
      RegErrAddrLo: prdata_o = log_valid ? log_head_i.addr[31:0] : '0;
      RegErrAddrHi: prdata_o = log_valid ? 32'(log_head_i.addr[47:32]) : '0;
      RegErrPop: prdata_o = '0;
      RegIrqStatus: prdata_o = 32'(irq_status);
      RegIrqEnable: prdata_o = 32'(irq_enable_q);
      default: known_word = 1'b0;
    endcase
  end

  assign pready_o  = access;
  assign pslverr_o = access && (!known_word || (pwrite_i && sel_cmd_push && cmd_full));

  `ANG_ASSERT_INIT(regs_sid_width, SIdWidth <= SIdMaxWidth)
  `ANG_ASSERT_INIT(regs_mcache_size, (McacheKiB == 8) || (McacheKiB == 16) || (McacheKiB == 32))
  `ANG_ASSERT(apb_addr_stable, access |-> (paddr_i[ApbAddrWidth-1:2] == word_q))
  `ANG_ASSERT(log_pop_in_access, log_pop_o |-> write && sel_err_pop && action_bit0)
  `ANG_ASSERT(log_pop_armed, write && sel_err_pop && action_bit0 && $past(rst_ni) |-> log_pop_o)
  `ANG_ASSERT(lock_freezes_config, lock_q |=> $stable({range_log2_q, pbase_q, mbase_q, tbase_q}))
  `ANG_ASSERT(lock_consistent, $rose(lock_q) |-> $past(consistent_q))
  `ANG_ASSERT(enable_needs_lock, enable_q |-> lock_q)
  `ANG_ASSERT(irq_follows_causes, irq_o == $past(|(irq_status & irq_enable_q)))
  `ANG_ASSERT_KNOWN(apb_control_known, {psel_i, penable_i})
  `ANG_ASSERT(apb_access_known, psel_i |-> !$isunknown({pwrite_i, paddr_i}))
  `ANG_ASSERT(apb_write_known, write |-> !$isunknown({pwdata_i, pstrb_i}))
  `ANG_ASSERT_KNOWN(pready_known, pready_o)
  `ANG_ASSERT_KNOWN(irq_known, irq_o)

endmodule
