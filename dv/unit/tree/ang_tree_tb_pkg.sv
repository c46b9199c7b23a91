package ang_tree_tb_pkg;

  import ang_pkg::*;
  import ang_crypto_pkg::*;

  // key that every counter operation of a page carries, so that a sweep
  // start can be checked against the page's overflowing write
  function automatic sweep_key_t page_key(longint number);
    sweep_key_t key;
    key.keyed = !number[3];
    key.key_id = KeyIdWidth'(number * 7 + 1);
    key.aes256 = number[1];
    key.contain = number[2];
    return key;
  endfunction

  typedef bit [DataWidth-1:0] line_t;
  typedef bit [StrbWidth-1:0] strb_t;
  typedef bit [LineIdxWidth-1:0] line_idx_t;
  typedef bit [AddrWidth-1:0] addr_t;
  typedef bit [MacWidth-1:0] mac_t;
  typedef bit [MajorWidth-1:0] major_t;
  typedef bit [MinorWidth-1:0] minor_t;
  typedef bit [NodeCounterWidth-1:0] node_ctr_t;

  localparam int unsigned LinesPerPage = 64;
  localparam int unsigned MaxNodeLevels = 7;
  localparam int unsigned MacFieldBytes = 7;
  localparam int unsigned MinorMax = 127;

  typedef enum int {
    KindMac,
    KindBlock,
    KindNode,
    KindOutside
  } meta_kind_e;

  typedef struct {
    meta_kind_e kind;
    int level;
    longint index;
  } meta_place_t;

  // metadata layout of one protected range
  class tree_layout;
    int log2;
    addr_t range_base;
    addr_t meta_base;
    int node_levels;
    addr_t level_base[MaxNodeLevels+2];

    function new(int log2, addr_t range_base, addr_t meta_base);
      longint pages;
      this.log2 = log2;
      this.range_base = range_base;
      this.meta_base = meta_base;
      pages = longint'(1) << (log2 - PageOffsetWidth);
      node_levels = 0;
      do node_levels++; while ((pages >> (3 * node_levels)) > 8);
      level_base[1] = meta_base + (size() >> 3) + (size() >> 6);
      for (int k = 1; k < node_levels; k++) level_base[k+1] = level_base[k] + (size() >> (6 + 3 * k));
    endfunction

    function addr_t size();
      return addr_t'(1) << log2;
    endfunction

    function longint pages();
      return longint'(size() >> PageOffsetWidth);
    endfunction

    function longint nodes_at(int level);
      return pages() >> (3 * level);
    endfunction

    function addr_t meta_size();
      return (size() >> 3) + (size() >> 6) + (size() >> 8);
    endfunction

    function line_idx_t data_line(longint page, int slot);
      return line_idx_t'((range_base + (addr_t'(page) << PageOffsetWidth) + (addr_t'(slot) << 6)) >> 6);
    endfunction

    function addr_t offset(line_idx_t line);
      return (addr_t'(line) << 6) - range_base;
    endfunction

    function longint page_of(line_idx_t line);
      return longint'(offset(line) >> PageOffsetWidth);
    endfunction

    function int slot_of(line_idx_t line);
      return int'(line & 63);
    endfunction

    function line_idx_t mac_line_of(line_idx_t line);
      return line_idx_t'((meta_base + ((offset(line) >> 9) << 6)) >> 6);
    endfunction

    function int mac_field_of(line_idx_t line);
      return int'(line & 7);
    endfunction

    function line_idx_t first_mac_line(longint page);
      return mac_line_of(data_line(page, 0));
    endfunction

    function line_idx_t block_line(longint page);
      return line_idx_t'((meta_base + (size() >> 3) + (addr_t'(page) << 6)) >> 6);
    endfunction

    function line_idx_t node_line(int level, longint index);
      return line_idx_t'((level_base[level] + (addr_t'(index) << 6)) >> 6);
    endfunction

    // a block is level 0, its parent is the level-1 node
    function line_idx_t tree_line(int level, longint index);
      return level == 0 ? block_line(index) : node_line(level, index);
    endfunction

    function line_idx_t child_line(int level, longint index, int slot);
      return tree_line(level - 1, index * 8 + slot);
    endfunction

    function meta_place_t place(line_idx_t line);
      meta_place_t result;
      addr_t addr;
      addr_t rel;
      addr = addr_t'(line) << 6;
      result.kind = KindOutside;
      result.level = -1;
      result.index = -1;
      if (addr < meta_base || addr >= meta_base + meta_size()) return result;
      rel = addr - meta_base;
      if (rel < (size() >> 3)) begin
        result.kind = KindMac;
        result.level = -1;
        result.index = longint'(rel >> 6);
        return result;
      end
      rel -= size() >> 3;
      if (rel < (size() >> 6)) begin
        result.kind = KindBlock;
        result.level = 0;
        result.index = longint'(rel >> 6);
        return result;
      end
      for (int k = 1; k <= node_levels; k++) begin
        if (addr >= level_base[k] && addr < level_base[k] + (addr_t'(nodes_at(k)) << 6)) begin
          result.kind = KindNode;
          result.level = k;
          result.index = longint'((addr - level_base[k]) >> 6);
          return result;
        end
      end
      return result;
    endfunction

    function string describe(line_idx_t line);
      meta_place_t where;
      where = place(line);
      case (where.kind)
        KindMac: return $sformatf("mac line %0d (%0h)", where.index, addr_t'(line) << 6);
        KindBlock: return $sformatf("counter block of page %0d (%0h)", where.index, addr_t'(line) << 6);
        KindNode: return $sformatf("level-%0d node %0d (%0h)", where.level, where.index, addr_t'(line) << 6);
        default: return $sformatf("line %0h outside the metadata region", addr_t'(line) << 6);
      endcase
    endfunction
  endclass

  // node and block images
  function automatic mac_t node_mac_field(line_t image);
    return image[8*56+:MacWidth];
  endfunction

  function automatic line_t node_hashed(line_t image);
    line_t result;
    result = image;
    result[8*56+:MacWidth] = '0;
    return result;
  endfunction

  function automatic node_ctr_t node_counter(line_t image, int slot);
    return image[8*MacFieldBytes*slot+:NodeCounterWidth];
  endfunction

  function automatic major_t block_major(line_t image);
    return image[63:0];
  endfunction

  function automatic minor_t block_minor(line_t image, int slot);
    return image[64+7*slot+:MinorWidth];
  endfunction

  function automatic mac_t mac_field(line_t image, int field);
    return image[8*MacFieldBytes*field+:MacWidth];
  endfunction

  function automatic bit [BlockWidth-1:0] meta_pad_block(line_idx_t line, node_ctr_t counter);
    bit [BlockWidth-1:0] block;
    block = '0;
    block[7:0] = DomainMetaPad;
    block[55:8] = 48'(line);
    block[111:56] = counter;
    return block;
  endfunction

  // memory contents, sparse; unwritten mac lines hold a fixed pattern
  class mem_image;
    line_t lines[line_idx_t];
    tree_layout layout;

    function new(tree_layout layout);
      this.layout = layout;
    endfunction

    function line_t initial_value(line_idx_t line);
      line_t value;
      bit [31:0] state;
      value = '0;
      if (layout.place(line).kind != KindMac) return value;
      state = 32'(line) ^ 32'h9e3779b9;
      for (int word = 0; word < 14; word++) begin
        state = state * 32'd1664525 + 32'd1013904223;
        value[32*word+:32] = state ^ (state >> 16);
      end
      return value;
    endfunction

    function line_t peek(line_idx_t line);
      return lines.exists(line) ? lines[line] : initial_value(line);
    endfunction

    function void poke(line_idx_t line, line_t data);
      lines[line] = data;
    endfunction

    function void write(line_idx_t line, line_t data, strb_t strb);
      line_t value;
      value = peek(line);
      for (int k = 0; k < StrbWidth; k++) if (strb[k]) value[8*k+:8] = data[8*k+:8];
      lines[line] = value;
    endfunction

    function void copy_from(mem_image other);
      lines = other.lines;
    endfunction
  endclass

  // contract state of one page
  class page_state;
    major_t major;
    minor_t minor[LinesPerPage];
    bit sweeping;
    major_t old_major;
    minor_t old_minor[LinesPerPage];
    bit swept[LinesPerPage];
    bit sweep_started;

    function new();
      major = '0;
      foreach (minor[j]) minor[j] = '0;
      sweeping = 1'b0;
      sweep_started = 1'b0;
    endfunction
  endclass

  // a counter operation between request and response
  class pending_op;
    ctr_req_t req;
    longint issue_cycle;
    bit solo;
    bit overdue;
    longint tampered_reads_at_issue;
    longint read_failures_at_issue;
    bit pre_valid;
    major_t pre_major;
    minor_t pre_minor;
    bit pre_unswept;
    mac_t pre_mac;
    ctr_rsp_t rsp;

    function string describe();
      return $sformatf("%s of line %0h (tag %0d%s) issued at cycle %0d", req.op.name(),
                       line_addr(req.line), req.tag, req.retry ? ", retry" : "", issue_cycle);
    endfunction
  endclass

  // reference model of the unit contract
  class tree_ref;
    tree_layout layout;
    mem_image honest;
    page_state pages[longint];
    mac_t stored_mac[line_idx_t];
    mac_t tampered_mac[line_idx_t][$];
    string source_owner[major_t];
    major_t max_claimed;
    longint sweeps_expected[$];
    longint ctx_page[NumSweepCtx];
    bit ctx_busy[NumSweepCtx];
    pending_op deferred[$];
    string errors[$];

    longint overflows;
    longint sweep_commits;
    longint reads_checked;
    longint increments_checked;
    longint stale_old_counter_reads;

    function new(tree_layout layout, mem_image honest);
      this.layout = layout;
      this.honest = honest;
      reset();
    endfunction

    function void reset();
      pages.delete();
      stored_mac.delete();
      tampered_mac.delete();
      source_owner.delete();
      max_claimed = '0;
      sweeps_expected.delete();
      early_starts.delete();
      deferred.delete();
      foreach (ctx_busy[k]) begin
        ctx_busy[k] = 1'b0;
        ctx_page[k] = -1;
      end
    endfunction

    function void error(string message);
      errors.push_back(message);
    endfunction

    function page_state page(longint number);
      if (!pages.exists(number)) pages[number] = new();
      return pages[number];
    endfunction

    function bit under_sweep(longint number);
      return pages.exists(number) && pages[number].sweeping;
    endfunction

    function bit line_unswept(line_idx_t line);
      page_state state;
      state = page(layout.page_of(line));
      return state.sweeping && !state.swept[layout.slot_of(line)];
    endfunction

    // counters a CtrRead is expected to return now
    function void read_view(line_idx_t line, output major_t major, output minor_t minor,
                            output bit unswept);
      page_state state;
      int slot;
      state = page(layout.page_of(line));
      slot = layout.slot_of(line);
      unswept = state.sweeping && !state.swept[slot];
      major = unswept ? state.old_major : state.major;
      minor = unswept ? state.old_minor[slot] : state.minor[slot];
    endfunction

    function mac_t expected_mac(line_idx_t line);
      if (stored_mac.exists(line)) return stored_mac[line];
      return mac_field(honest.peek(layout.mac_line_of(line)), layout.mac_field_of(line));
    endfunction

    function bit mac_acceptable(line_idx_t line, mac_t value);
      if (value == expected_mac(line)) return 1'b1;
      if (tampered_mac.exists(line)) begin
        for (int k = 0; k < tampered_mac[line].size(); k++) if (tampered_mac[line][k] == value) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void note_tampered_mac(line_idx_t line, mac_t value);
      if (value == expected_mac(line)) return;
      tampered_mac[line].push_back(value);
    endfunction

    function void clear_tampered_mac(line_idx_t line);
      if (tampered_mac.exists(line)) tampered_mac.delete(line);
    endfunction

    // every new major and node counter takes the next value of the source
    function void claim_source(major_t value, string owner, string context_text);
      if (value == '0) begin
        error($sformatf("%s: counter value 0 handed out as %s", context_text, owner));
        return;
      end
      if (source_owner.exists(value)) begin
        if (source_owner[value] != owner) begin
          error($sformatf("%s: counter value %0h repeated, given to %s and earlier to %s", context_text,
                          value, owner, source_owner[value]));
        end
        return;
      end
      source_owner[value] = owner;
      if (value > max_claimed) max_claimed = value;
    endfunction

    function void snapshot(pending_op op);
      op.pre_valid = 1'b1;
      read_view(op.req.line, op.pre_major, op.pre_minor, op.pre_unswept);
      op.pre_mac = expected_mac(op.req.line);
    endfunction

    function void store_mac(line_idx_t line, mac_t value);
      stored_mac[line] = value;
      clear_tampered_mac(line);
    endfunction

    // returns 1 when the response cannot be placed yet (an overflow response of
    // the same page may still be on its way)
    function bit check_success(pending_op op, ctr_rsp_t rsp);
      longint number;
      int slot;
      page_state state;
      string what;
      major_t major;
      minor_t minor;
      bit unswept;

      number = layout.page_of(op.req.line);
      slot = layout.slot_of(op.req.line);
      state = page(number);
      what = op.describe();

      case (op.req.op)
        CtrRead: begin
          reads_checked++;
          read_view(op.req.line, major, minor, unswept);
          if (rsp.major == major && rsp.minor == minor && rsp.unswept == unswept) begin
            if (unswept) stale_old_counter_reads++;
          end else if (!(op.pre_valid && rsp.major == op.pre_major && rsp.minor == op.pre_minor)) begin
            error($sformatf("%s: returned (major %0h, minor %0d, unswept %b), expected (%0h, %0d, %b)",
                            what, rsp.major, rsp.minor, rsp.unswept, major, minor, unswept));
          end
          if (!mac_acceptable(op.req.line, rsp.mac)) begin
            error($sformatf("%s: returned MAC %0h, expected the stored MAC %0h", what, rsp.mac,
                            expected_mac(op.req.line)));
          end
        end

        CtrIncrement: begin
          increments_checked++;
          if (state.sweeping && !state.swept[slot]) begin
            if (rsp.major == state.old_major && state.old_major != state.major) begin
              if (state.old_minor[slot] == 7'(MinorMax)) begin
                error($sformatf("%s: advanced minor 127 under the old major", what));
              end else if (rsp.minor != state.old_minor[slot] + 1'b1) begin
                error($sformatf("%s: minor %0d under the old major, expected %0d", what, rsp.minor,
                                state.old_minor[slot] + 1'b1));
              end
              state.old_minor[slot] = rsp.minor;
              return 1'b0;
            end
            if (rsp.major == state.major) begin
              if (rsp.minor != 7'd1) begin
                error($sformatf("%s: unswept line got minor %0d under the new major, expected 1", what,
                                rsp.minor));
              end
              state.minor[slot] = 7'd1;
              state.swept[slot] = 1'b1;
              return 1'b0;
            end
            return 1'b1;
          end
          if (rsp.major == state.major) begin
            if (state.minor[slot] == 7'(MinorMax)) begin
              error($sformatf("%s: minor 127 advanced without an overflow (minor %0d returned)", what,
                              rsp.minor));
            end else if (rsp.minor != state.minor[slot] + 1'b1) begin
              error($sformatf("%s: minor %0d, expected %0d", what, rsp.minor, state.minor[slot] + 1'b1));
            end
            state.minor[slot] = rsp.minor;
            return 1'b0;
          end
          if (state.minor[slot] != 7'(MinorMax)) return 1'b1;
          if (state.sweeping) begin
            error($sformatf("%s: overflowed a page whose sweep is still running", what));
          end
          overflows++;
          claim_source(rsp.major, $sformatf("major of page %0d", number), what);
          if (rsp.minor != 7'd1) error($sformatf("%s: overflow returned minor %0d, expected 1", what, rsp.minor));
          state.old_major = state.major;
          state.old_minor = state.minor;
          state.major = rsp.major;
          foreach (state.minor[j]) begin
            state.minor[j] = '0;
            state.swept[j] = 1'b0;
          end
          state.minor[slot] = 7'd1;
          state.swept[slot] = 1'b1;
          state.sweeping = 1'b1;
          state.sweep_started = 1'b0;
          overflow_seen(number);
          return 1'b0;
        end

        CtrSetWritten: begin
          if (rsp.major != state.major || rsp.minor != 7'd1 || state.minor[slot] != 7'd0) begin
            error($sformatf("%s: returned (%0h, %0d) from minor %0d under major %0h, expected (%0h, 1)",
                            what, rsp.major, rsp.minor, state.minor[slot], state.major, state.major));
          end
          state.minor[slot] = 7'd1;
        end

        CtrInitFirst, CtrInitNext: begin
          if (state.sweeping) error($sformatf("%s: page under sweep was initialized", what));
          claim_source(rsp.major, $sformatf("major of page %0d", number), what);
          if (rsp.minor != 7'd0) error($sformatf("%s: returned minor %0d, expected 0", what, rsp.minor));
          state.major = rsp.major;
          foreach (state.minor[j]) state.minor[j] = '0;
          if (op.req.op == CtrInitFirst) begin
            for (longint sibling = number & ~longint'(7); sibling < (number & ~longint'(7)) + 8; sibling++) begin
              if (sibling != number && pages.exists(sibling)) begin
                if (pages[sibling].sweeping) error($sformatf("%s: sibling page %0d under sweep", what, sibling));
                pages.delete(sibling);
              end
            end
          end
        end

        CtrSweepCommit: begin
          sweep_commits++;
          if (!state.sweeping || state.swept[slot]) begin
            error($sformatf("%s: sent for a line that is not unswept", what));
          end
          if (rsp.major != state.major || rsp.minor != 7'd0) begin
            error($sformatf("%s: returned (%0h, %0d), expected (%0h, 0)", what, rsp.major, rsp.minor,
                            state.major));
          end
          state.minor[slot] = 7'd0;
          state.swept[slot] = 1'b1;
        end

        default: error($sformatf("%s: response to an unknown operation", what));
      endcase
      return 1'b0;
    endfunction

    function bit fault_twelve_expected(pending_op op);
      if (op.req.op != CtrIncrement && op.req.op != CtrSetWritten && op.req.op != CtrSweepCommit) return 1'b0;
      return page(layout.page_of(op.req.line)).major == '0;
    endfunction

    // fault 9 is the only refusal the contract allows on honest memory
    function bit fault_nine_expected(pending_op op);
      page_state state;
      state = page(layout.page_of(op.req.line));
      return op.req.op == CtrSetWritten && state.major != '0 && state.minor[layout.slot_of(op.req.line)] == 7'd1;
    endfunction

    function void retry_deferred(longint number);
      pending_op still[$];
      bit progress;
      do begin
        progress = 1'b0;
        still.delete();
        foreach (deferred[k]) begin
          if (layout.page_of(deferred[k].req.line) == number && !check_success(deferred[k], deferred[k].rsp)) begin
            progress = 1'b1;
          end else begin
            still.push_back(deferred[k]);
          end
        end
        deferred = still;
      end while (progress && deferred.size() != 0);
    endfunction

    // the start may come before or after the overflow's response
    longint early_starts[$];

    // sweep_start names the physical page
    function void sweep_started(sweep_start_t start, longint cycle);
      page_state state;
      longint number;
      int found;
      number = longint'(start.page) - longint'(layout.range_base >> PageOffsetWidth);
      if (number < 0 || number >= layout.pages()) begin
        error($sformatf("cycle %0d: sweep_start names page %0h outside the protected range", cycle, start.page));
        return;
      end
      found = -1;
      foreach (sweeps_expected[k]) if (sweeps_expected[k] == number && found < 0) found = k;
      if (ctx_busy[start.ctx]) begin
        error($sformatf("cycle %0d: sweep_start reuses busy context %0d (page %0d)", cycle, start.ctx,
                        ctx_page[start.ctx]));
      end
      if (start.key != page_key(number)) begin
        error($sformatf("cycle %0d: sweep_start of page %0d carries key %p, not its write's %p",
                        cycle, number, start.key, page_key(number)));
      end
      ctx_busy[start.ctx] = 1'b1;
      ctx_page[start.ctx] = number;
      state = page(number);
      if (found < 0) begin
        early_starts.push_back(number);
        return;
      end
      sweeps_expected.delete(found);
      state.sweep_started = 1'b1;
    endfunction

    function void overflow_seen(longint number);
      page_state state;
      state = page(number);
      foreach (early_starts[k]) begin
        if (early_starts[k] == number) begin
          early_starts.delete(k);
          state.sweep_started = 1'b1;
          return;
        end
      end
      sweeps_expected.push_back(number);
    endfunction

    function void sweep_done(int ctx, longint cycle);
      page_state state;
      if (!ctx_busy[ctx]) begin
        error($sformatf("cycle %0d: sweep_done for idle context %0d", cycle, ctx));
        return;
      end
      state = page(ctx_page[ctx]);
      state.sweeping = 1'b0;
      state.sweep_started = 1'b0;
      foreach (state.swept[j]) state.swept[j] = 1'b0;
      ctx_busy[ctx] = 1'b0;
      ctx_page[ctx] = -1;
    endfunction
  endclass

endpackage
