// lines are keyed by line index, and byte k of a line is bits 8k+7:8k
package ang_ref_pkg;

  import ang_pkg::*;
  import ang_crypto_pkg::*;

  typedef bit [DataWidth-1:0] line_t;
  typedef bit [StrbWidth-1:0] lanes_t;
  typedef bit [LineIdxWidth-1:0] line_idx_t;
  typedef bit [AddrWidth-1:0] addr_t;
  typedef bit [KeyIdWidth-1:0] key_id_t;

  localparam longint Never = 64'sh3fff_ffff_ffff_ffff;
  localparam longint Before = -64'sh3fff_ffff_ffff_ffff;
  localparam int TbIdWidth = 16;

  typedef enum int {
    RegionBypass,
    RegionProtected,
    RegionTable,
    RegionMeta
  } region_e;

  typedef struct {
    int err_type;
    bit cause_write;
    bit key_valid;
    key_id_t key_id;
    addr_t addr;
  } log_entry_t;

  typedef struct {
    line_t data;
    lanes_t known;
    longint accept;
    longint complete;
  } version_t;

  typedef struct {
    line_idx_t line;
    int first_beat;
    int beats;
    line_t data;
    lanes_t mask;
    region_e region;
    bit bypass;
    bit decerr;
    bit [1:0] resp;
    bit poison;
    bit zero_data;
    int err_type;
    int version;
    bit either;
  } line_op_t;

  function automatic string region_name(region_e region);
    case (region)
      RegionBypass: return "bypass";
      RegionProtected: return "protected";
      RegionTable: return "table";
      default: return "metadata";
    endcase
  endfunction

  function automatic line_t expand_lanes(lanes_t lanes);
    line_t bits;
    for (int b = 0; b < StrbWidth; b++) begin
      bits[8*b+:8] = {8{lanes[b]}};
    end
    return bits;
  endfunction

  function automatic line_t merge_bytes(line_t base, line_t data, lanes_t lanes);
    line_t bits;
    bits = expand_lanes(lanes);
    return (base & ~bits) | (data & bits);
  endfunction

  // burst geometry
  function automatic addr_t beat_address(addr_t addr, int len, int size, int burst, int beat);
    longint bytes;
    longint total;
    addr_t aligned;
    addr_t lower;
    bytes = longint'(1) << size;
    aligned = (addr >> size) << size;
    case (burst)
      BurstFixed: return addr;
      BurstWrap: begin
        total = bytes * (len + 1);
        lower = (addr / total) * total;
        return lower + ((aligned - lower + beat * bytes) % total);
      end
      default: return beat == 0 ? addr : aligned + beat * bytes;
    endcase
  endfunction

  function automatic lanes_t beat_lanes(addr_t beat_addr, int size);
    lanes_t lanes;
    int lower;
    int upper;
    lower = int'(beat_addr % LineBytes);
    upper = int'(((beat_addr >> size) << size) % LineBytes) + (1 << size) - 1;
    lanes = '0;
    for (int b = lower; b <= upper; b++) begin
      lanes[b] = 1'b1;
    end
    return lanes;
  endfunction

  function automatic bit burst_refused(addr_t addr, int len, int size, int burst);
    longint bytes;
    addr_t last_byte;
    if (burst == 3 || size > 6) return 1'b1;
    bytes = longint'(1) << size;
    case (burst)
      BurstIncr: begin
        last_byte = ((addr >> size) << size) + (len + 1) * bytes - 1;
        return (addr >> 12) != (last_byte >> 12);
      end
      BurstWrap: return !(len inside {1, 3, 7, 15}) || (addr % bytes) != 0;
      default: return len > 15;
    endcase
  endfunction

  // one AXI burst at the subordinate port, with what the model expects of it
  class ang_axi_txn;
    bit write;
    bit [TbIdWidth-1:0] id;
    addr_t addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit lock;
    bit [3:0] cache;
    bit [2:0] prot;
    bit [3:0] qos;
    line_t wdata[$];
    lanes_t wstrb[$];
    string origin;

    longint accept_time = -1;
    longint done_time = -1;
    longint first_data_time = -1;
    bit predicted;
    bit decerr;
    bit bypass;
    region_e region;
    line_op_t ops[$];
    int beat_op[$];
    lanes_t beat_lane[$];
    bit [1:0] exp_bresp;
    bit either;

    int beats_done;
    line_t rdata[$];
    bit [1:0] rresp[$];
    bit ruser[$];
    bit [1:0] bresp;

    function int beats();
      return int'(len) + 1;
    endfunction

    function string describe();
      return $sformatf("%s %s id %0h addr %0h len %0d size %0d burst %0d lock %0d (%s)",
                       origin, write ? "write" : "read", id, addr, len, size, burst, lock,
                       decerr ? "refused" : region_name(region));
    endfunction
  endclass

  // memory content behind the manager port, initialized by a fixed pattern
  class ang_mem_image;
    line_t lines[line_idx_t];

    function line_t pattern(line_idx_t line);
      line_t value;
      bit [63:0] state;
      state = 64'(line) ^ 64'h9e37_79b9_7f4a_7c15;
      for (int word = 0; word < DataWidth / 64; word++) begin
        state = state * 64'h5851_f42d_4c95_7f2d + 64'h1405_7b7e_f767_814f;
        value[64*word+:64] = state ^ (state >> 29);
      end
      return value;
    endfunction

    function line_t peek(line_idx_t line);
      return lines.exists(line) ? lines[line] : pattern(line);
    endfunction

    function void poke(line_idx_t line, line_t data);
      lines[line] = data;
    endfunction

    function void write(line_idx_t line, line_t data, lanes_t lanes);
      lines[line] = merge_bytes(peek(line), data, lanes);
    endfunction
  endclass

  class ang_line_history;
    version_t versions[$];
  endclass

  class ang_ref_model;
    bit tree_build;
    bit aes256_build;
    ang_mem_image image;

    // configuration as software programmed it
    addr_t pbase;
    addr_t mbase;
    addr_t tbase;
    int range_log2;
    bit enable;

    // key slots and integrity key
    bit [KeyWidth-1:0] data_key[NumKeys];
    bit [KeyWidth-1:0] tweak_key[NumKeys];
    bit key256[NumKeys];
    bit key_valid[NumKeys];
    bit retired[NumKeys];
    bit contained[NumKeys];
    bit retiring[NumKeys];
    bit failfast_logged[NumKeys];
    bit [BlockWidth-1:0] integrity_key;
    bit [BlockWidth-1:0] hash_key;
    bit integrity_key_valid;

    // protected state
    line_t table_lines[line_idx_t];
    bit table_bad[line_idx_t];
    bit written[line_idx_t];
    bit line_bad[line_idx_t];
    ang_line_history history[line_idx_t];

    // memory error responses on chosen lines, always or for a number of reads
    bit read_error[line_idx_t];
    int read_error_budget[line_idx_t];
    bit write_error[line_idx_t];
    int write_error_budget[line_idx_t];

    // read responses delivered with one bit flipped, for a number of reads;
    // a MAC line needs the bit in the slot of the line being read
    int read_corrupt_budget[line_idx_t];
    int read_corrupt_bit[line_idx_t];

    // lines whose read data the test checks itself, for example under page
    // initialization, where old and cleared data are both legal
    bit data_unchecked[line_idx_t];

    // lines whose next read may fail its check instead of returning the data
    bit either_read[line_idx_t];

    // default build: pages initialized since reset, and the error type that
    // every access to a page gets while its metadata in memory is bad
    bit page_ready[bit [PageIdxWidth-1:0]];
    int meta_fail[bit [PageIdxWidth-1:0]];

    // counter uses seen on m_axi writes, keyed by key, line and counter or by
    // metadata line and counter, and the last data written to each line
    line_t nonce_use[string];
    line_t meta_use[string];
    line_t stored_last[line_idx_t];
    bit [MacWidth-1:0] write_tags[line_idx_t][$];
    bit [MacWidth-1:0] mac_pending[line_idx_t];
    longint counter_high;
    bit [MajorWidth-1:0] written_major[line_idx_t];
    bit [7:0] written_minor[line_idx_t];
    int nonce_checked;
    int meta_paired;
    int meta_unpaired;
    string monitor_errors[$];

    // A retired key stays here until its slot takes a new key, because
    // writes of a sweep and of requests in flight can still use it.
    bit [KeyWidth-1:0] nonce_key[NumKeys];
    bit [KeyWidth-1:0] nonce_tweak[NumKeys];
    bit nonce_key256[NumKeys];
    bit nonce_key_known[NumKeys];
    int nonce_generation[NumKeys];

    // default build: write-once and table-line MACs, found against the data
    // written to their lines under the page's major
    line_t stored_recent[line_idx_t][$];
    bit [MajorWidth-1:0] page_major[bit [PageIdxWidth-1:0]];
    line_t table_use[string];
    int write_once_macs_checked;
    int table_macs_checked;

    // counter blocks and MAC lines as memory took them, for the end-of-test
    // pairing of each block with its MAC
    longint block_taken[line_idx_t];
    bit block_failed[line_idx_t];
    line_t meta_taken[line_idx_t];
    longint mac_taken_aw[line_idx_t];
    int blocks_paired;
    int blocks_held;
    int blocks_skipped;

    // metadata lines whose memory reads and writes are printed
    bit watched[line_idx_t];

    // expected side effects, and every expected event whether or not the
    // log had room for it
    log_entry_t log_expected[$];
    log_entry_t log_all[$];
    int log_fill;
    int overflow_count;
    int failfast_count;
    int retry_count;
    int mismatches;
    string last_mismatch;

    function new(bit tree_build, bit aes256_build, ang_mem_image image);
      this.tree_build = tree_build;
      this.aes256_build = aes256_build;
      this.image = image;
      reset();
    endfunction

    // engine reset: registers, keys and caches clear, memory stays
    function void reset();
      pbase = '0;
      mbase = '0;
      tbase = '0;
      range_log2 = 0;
      enable = 1'b0;
      for (int k = 0; k < NumKeys; k++) begin
        data_key[k] = '0;
        tweak_key[k] = '0;
        key256[k] = 1'b0;
        key_valid[k] = 1'b0;
        retired[k] = 1'b0;
        contained[k] = 1'b0;
        retiring[k] = 1'b0;
        failfast_logged[k] = 1'b0;
      end
      integrity_key = '0;
      hash_key = '0;
      integrity_key_valid = 1'b0;
      table_lines.delete();
      table_bad.delete();
      written.delete();
      line_bad.delete();
      history.delete();
      log_expected.delete();
      log_fill = 0;
      overflow_count = 0;
      failfast_count = 0;
      retry_count = 0;
      either_read.delete();
      data_unchecked.delete();
      page_ready.delete();
      meta_fail.delete();
      nonce_use.delete();
      meta_use.delete();
      for (int k = 0; k < NumKeys; k++) begin
        nonce_key[k] = '0;
        nonce_tweak[k] = '0;
        nonce_key256[k] = 1'b0;
        nonce_key_known[k] = 1'b0;
      end
      stored_recent.delete();
      page_major.delete();
      table_use.delete();
      block_taken.delete();
      block_failed.delete();
      meta_taken.delete();
      mac_taken_aw.delete();
      stored_last.delete();
      write_tags.delete();
      mac_pending.delete();
      written_major.delete();
      written_minor.delete();
      counter_high = 0;
    endfunction

    // geometry
    function bit range_valid();
      return range_log2 >= 24 && range_log2 <= 36;
    endfunction

    function longint range_size();
      return longint'(1) << range_log2;
    endfunction

    function longint meta_size();
      longint size;
      size = range_size();
      return tree_build ? (size >> 3) + (size >> 6) + (size >> 8) : size >> 3;
    endfunction

    function addr_t offset(addr_t addr);
      return addr & addr_t'(range_size() - 1);
    endfunction

    function region_e region_of(addr_t addr);
      if (!range_valid()) return RegionBypass;
      if (addr >= tbase && addr < tbase + (range_size() >> 12) + 4096) return RegionTable;
      if (addr >= mbase && addr < mbase + meta_size()) return RegionMeta;
      if ((addr & ~addr_t'(range_size() - 1)) == pbase) return RegionProtected;
      return RegionBypass;
    endfunction

    function addr_t mac_line_addr(addr_t addr);
      return mbase + ((offset(addr) >> 9) << 6);
    endfunction

    function int mac_slot(addr_t addr);
      return int'((addr >> 6) & 7);
    endfunction

    function addr_t page_entry_addr(addr_t addr);
      return tbase + (offset(addr) >> 12);
    endfunction

    function addr_t policy_addr(key_id_t key_id);
      return tbase + (range_size() >> 12) + (addr_t'(key_id) << 3);
    endfunction

    function bit [7:0] table_byte(addr_t addr);
      line_idx_t line;
      line = line_idx_t'(addr >> 6);
      if (!table_lines.exists(line)) return 8'h00;
      return table_lines[line][8*(addr%64)+:8];
    endfunction

    function bit table_line_ok(addr_t addr);
      line_idx_t line;
      line = line_idx_t'(addr >> 6);
      if (tree_build && !page_ready.exists(addr >> 12)) return 1'b0;
      return table_lines.exists(line) && !table_bad.exists(line);
    endfunction

    function void page_entry(addr_t addr, output int mode, output key_id_t key_id);
      bit [7:0] entry;
      entry = table_byte(page_entry_addr(addr));
      mode = int'(entry[7:6]);
      key_id = entry[5:0];
    endfunction

    // cryptography
    function bit [BlockWidth-1:0] tweak_of(line_idx_t line);
      return BlockWidth'(line);
    endfunction

    function bit [BlockWidth-1:0] bound_block(bit [7:0] domain, line_idx_t line);
      bit [BlockWidth-1:0] block;
      block = '0;
      block[7:0] = domain;
      block[55:8] = 48'(line);
      return block;
    endfunction

    function bit [MacWidth-1:0] write_once_tag(line_idx_t line, line_t stored);
      bit [BlockWidth-1:0] value;
      value = ghash_line(hash_key, stored) ^ bound_block(DomainBoundData, line);
      value = aes_encrypt(1'b0, KeyWidth'(integrity_key), value);
      return value[MacWidth-1:0];
    endfunction

    function bit [MacWidth-1:0] table_tag(line_idx_t line, line_t stored);
      bit [BlockWidth-1:0] value;
      value = ghash_line(hash_key, stored) ^ bound_block(DomainBoundTable, line);
      value = aes_encrypt(1'b0, KeyWidth'(integrity_key), value);
      return value[MacWidth-1:0];
    endfunction

    function line_t xts_encrypt(key_id_t key_id, line_idx_t line, line_t plain);
      return xts_line(key256[key_id], 1'b0, data_key[key_id], tweak_key[key_id], tweak_of(line),
                      plain);
    endfunction

    function line_t xts_decrypt(key_id_t key_id, line_idx_t line, line_t stored);
      return xts_line(key256[key_id], 1'b1, data_key[key_id], tweak_key[key_id], tweak_of(line),
                      stored);
    endfunction

    // mac slot of a line in its mac line
    function bit [MacWidth-1:0] stored_mac(addr_t addr);
      line_t mac_line;
      mac_line = image.peek(line_idx_t'(mac_line_addr(addr) >> 6));
      return mac_line[MacWidth*mac_slot(addr)+:MacWidth];
    endfunction

    function bit stored_written(addr_t addr);
      line_t mac_line;
      mac_line = image.peek(line_idx_t'(mac_line_addr(addr) >> 6));
      return mac_line[8*(56+mac_slot(addr))];
    endfunction

    // software actions
    function void load_key(key_id_t key_id, bit aes256, bit [KeyWidth-1:0] k1,
                           bit [KeyWidth-1:0] k2);
      data_key[key_id] = k1;
      tweak_key[key_id] = k2;
      key256[key_id] = aes256;
      key_valid[key_id] = 1'b1;
      retired[key_id] = 1'b0;
      failfast_logged[key_id] = 1'b0;
      nonce_key[key_id] = k1;
      nonce_tweak[key_id] = k2;
      nonce_key256[key_id] = aes256;
      nonce_key_known[key_id] = 1'b1;
      nonce_generation[key_id]++;
    endfunction

    function void retire_key(key_id_t key_id);
      data_key[key_id] = '0;
      tweak_key[key_id] = '0;
      key256[key_id] = 1'b0;
      key_valid[key_id] = 1'b0;
      retired[key_id] = 1'b1;
      contained[key_id] = 1'b0;
      failfast_logged[key_id] = 1'b0;
    endfunction

    function void load_integrity_key(bit [BlockWidth-1:0] ki);
      integrity_key = ki;
      hash_key = aes_encrypt(1'b0, KeyWidth'(ki), '0);
      integrity_key_valid = 1'b1;
    endfunction

    function void page_init(addr_t addr, bit first = 1'b0);
      addr_t page;
      int mode;
      key_id_t key_id;
      line_idx_t line;
      bit [PageIdxWidth-1:0] index;
      page = addr & ~addr_t'(4095);
      page_entry(page, mode, key_id);
      index = page >> 12;
      if (tree_build && first) begin
        for (int sibling = 0; sibling < 8; sibling++) begin
          page_ready.delete((index & ~7) | sibling);
          meta_fail.delete((index & ~7) | sibling);
        end
      end
      page_ready[index] = 1'b1;
      meta_fail.delete(index);
      for (int k = 0; k < 64; k++) begin
        line = line_idx_t'((page >> 6) + k);
        written.delete(line);
        line_bad.delete(line);
        history.delete(line);
        if (region_of(page) == RegionTable) begin
          table_lines[line] = '0;
          table_bad.delete(line);
        end else begin
          start_history(line, '0, '1);
        end
      end
    endfunction

    function void table_write(addr_t addr, bit [63:0] data, bit [7:0] mask);
      line_idx_t line;
      int base;
      line = line_idx_t'(addr >> 6);
      base = int'(addr % 64) & ~7;
      for (int b = 0; b < 8; b++) begin
        if (mask[b]) table_lines[line][8*(base+b)+:8] = data[8*b+:8];
      end
    endfunction

    function bit [63:0] table_read(addr_t addr);
      bit [63:0] value;
      addr_t base;
      base = addr & ~addr_t'(7);
      for (int b = 0; b < 8; b++) begin
        value[8*b+:8] = table_byte(base + b);
      end
      return value;
    endfunction

    // value histories
    function void start_history(line_idx_t line, line_t data, lanes_t known);
      version_t version;
      history[line] = new();
      version.data = data;
      version.known = known;
      version.accept = Before;
      version.complete = Before;
      history[line].versions.push_back(version);
    endfunction

    // a line seen for the first time holds what memory holds, as the user sees it
    function ang_line_history history_of(line_idx_t line);
      addr_t addr;
      int mode;
      key_id_t key_id;
      if (!history.exists(line)) begin
        addr = addr_t'(line) << 6;
        case (region_of(addr))
          RegionBypass: start_history(line, image.peek(line), '1);
          RegionProtected: begin
            page_entry(addr, mode, key_id);
            if (mode == ModeXts && key_valid[key_id]) begin
              start_history(line, xts_decrypt(key_id, line, image.peek(line)), '1);
            end else begin
              start_history(line, '0, '0);
            end
          end
          default: start_history(line, '0, '0);
        endcase
      end
      return history[line];
    endfunction

    function version_t latest(line_idx_t line);
      ang_line_history lines;
      lines = history_of(line);
      return lines.versions[lines.versions.size()-1];
    endfunction

    // after the memory image was changed behind the engine
    function void resync_line(line_idx_t line);
      addr_t addr;
      int mode;
      key_id_t key_id;
      line_t stored;
      addr = addr_t'(line) << 6;
      stored = image.peek(line);
      case (region_of(addr))
        RegionTable: begin
          if (tree_build) begin
            if (table_lines.exists(line) && table_lines[line] == stored) table_bad.delete(line);
            else table_bad[line] = 1'b1;
          end else if (table_tag(line, stored) == stored_mac(addr)) begin
            table_bad.delete(line);
            table_lines[line] = stored;
          end else begin
            table_bad[line] = 1'b1;
          end
        end
        RegionProtected: begin
          page_entry(addr, mode, key_id);
          if (tree_build && mode inside {ModeCounter, ModeWriteOnce}) begin
            resync_counted(line, mode, key_id, stored);
            return;
          end
          history.delete(line);
          if (mode == ModeWriteOnce) begin
            if (write_once_tag(line, stored) == stored_mac(addr)) begin
              line_bad.delete(line);
              start_history(line, xts_decrypt(key_id, line, stored), '1);
            end else begin
              line_bad[line] = 1'b1;
              start_history(line, '0, '0);
            end
            if (stored_written(addr)) written[line] = 1'b1;
            else written.delete(line);
          end else if (mode == ModeXts) begin
            start_history(line, xts_decrypt(key_id, line, stored), '1);
          end
        end
        default: begin
          history.delete(line);
        end
      endcase
    endfunction

    // The default build keeps counters on chip, so a line is good exactly
    // when memory holds what the engine last wrote there. Written state stays.
    function void resync_counted(line_idx_t line, int mode, key_id_t key_id, line_t stored);
      version_t last;
      bit good;
      last = latest(line);
      if (mode == ModeWriteOnce) begin
        good = last.known == '1 && key_valid[key_id] && xts_encrypt(key_id, line, last.data) == stored;
      end else begin
        good = stored_last.exists(line) && stored_last[line] == stored;
      end
      if (good) begin
        line_bad.delete(line);
      end else begin
        line_bad[line] = 1'b1;
        history.delete(line);
        start_history(line, '0, '0);
      end
    endfunction

    function void expect_log(int err_type, bit cause_write, bit key_known, key_id_t key_id,
                             addr_t addr);
      log_entry_t entry;
      entry.err_type = err_type;
      entry.cause_write = cause_write;
      entry.key_valid = key_known;
      entry.key_id = key_known ? key_id : '0;
      entry.addr = addr & ~addr_t'(63);
      log_all.push_back(entry);
      if (log_fill >= ErrLogDepth) begin
        overflow_count++;
        return;
      end
      log_fill++;
      log_expected.push_back(entry);
    endfunction

    // the test has popped every entry
    function void log_emptied();
      log_expected.delete();
      log_all.delete();
      log_fill = 0;
    endfunction

    // reads still to be answered with an error, counted by the memory model
    function bit take_read_error(line_idx_t line);
      if (read_error.exists(line)) return 1'b1;
      if (read_error_budget.exists(line) && read_error_budget[line] > 0) begin
        read_error_budget[line]--;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit take_write_error(line_idx_t line);
      if (write_error.exists(line)) return 1'b1;
      if (write_error_budget.exists(line) && write_error_budget[line] > 0) begin
        write_error_budget[line]--;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function int read_errors_left(line_idx_t line);
      if (read_error.exists(line)) return 1 << 30;
      return read_error_budget.exists(line) ? read_error_budget[line] : 0;
    endfunction

    // bit to flip in the next response, or -1
    function int take_read_corrupt(line_idx_t line);
      if (read_corrupt_budget.exists(line) && read_corrupt_budget[line] > 0) begin
        read_corrupt_budget[line]--;
        return read_corrupt_bit.exists(line) ? read_corrupt_bit[line] : 0;
      end
      return -1;
    endfunction

    function int read_corrupts_left(line_idx_t line);
      return read_corrupt_budget.exists(line) ? read_corrupt_budget[line] : 0;
    endfunction

    // a line that now holds known data, as the test found it
    function void settle_line(line_idx_t line, line_t data, bit now_written);
      history.delete(line);
      line_bad.delete(line);
      start_history(line, data, '1);
      if (now_written) written[line] = 1'b1;
      else written.delete(line);
    endfunction

    // first refusal that applies to a line operation, 0 if none
    function int refusal(addr_t addr, bit is_write, output key_id_t key_id,
                         output bit key_known, output int mode);
      bit [7:0] flags;
      bit [7:0] modes;
      key_known = 1'b0;
      key_id = '0;
      mode = 0;
      if (!table_line_ok(page_entry_addr(addr))) return ErrTableWalk;
      page_entry(addr, mode, key_id);
      key_known = 1'b1;
      if (!table_line_ok(policy_addr(key_id))) return ErrTableWalk;
      flags = table_byte(policy_addr(key_id));
      modes = table_byte(policy_addr(key_id) + 1);
      if (!flags[0]) return ErrPolicyDisabled;
      if (!modes[mode]) return ErrModeDenied;
      if (!tree_build && (mode == ModeBypass || mode == ModeCounter)) return ErrModeDenied;
      if (contained[key_id]) return ErrContained;
      if (mode != ModeBypass && !key_valid[key_id]) return ErrKeyInvalid;
      if (mode != ModeBypass && flags[2] && !key256[key_id]) return ErrKeySize;
      if (tree_build && mode inside {ModeCounter, ModeWriteOnce} &&
          !page_ready.exists(addr >> 12)) begin
        return ErrUninitialized;
      end
      if (is_write && mode == ModeWriteOnce && written.exists(line_idx_t'(addr >> 6))) begin
        return ErrWriteOnce;
      end
      return 0;
    endfunction

    function bit poison_of(int err_type);
      return err_type inside {ErrDataMac, ErrTree, ErrDataRead, ErrMetaRead, ErrContained,
                              ErrKeyInvalid, ErrTableWalk};
    endfunction

    // failure of one protected line operation, with its log entry and side effects
    function void fail_op(ref line_op_t op, input int err_type, input bit is_write,
                          input key_id_t key_id, input bit key_known);
      bit [7:0] flags;
      op.resp = RespSlvErr;
      op.poison = is_write ? 1'b0 : poison_of(err_type);
      op.zero_data = 1'b1;
      op.err_type = err_type;
      if (err_type == ErrContained || err_type == ErrKeyInvalid) begin
        failfast_count++;
        if (!failfast_logged[key_id]) begin
          failfast_logged[key_id] = 1'b1;
          expect_log(err_type, is_write, 1'b1, key_id, addr_t'(op.line) << 6);
        end
      end else begin
        expect_log(err_type, is_write, key_known, key_id, addr_t'(op.line) << 6);
      end
      if (key_known && is_write && err_type inside {ErrTree, ErrMetaRead}) begin
        if (!contained[key_id]) begin
          contained[key_id] = 1'b1;
          failfast_logged[key_id] = 1'b0;
        end
      end else if (key_known && (err_type == ErrDataMac ||
                                 (!is_write && err_type inside {ErrTree, ErrMetaRead}))) begin
        flags = table_byte(policy_addr(key_id));
        if (flags[1] && !contained[key_id]) begin
          contained[key_id] = 1'b1;
          failfast_logged[key_id] = 1'b0;
        end
      end
    endfunction

    // split a burst into line operations and predict every outcome, at its
    // address handshake
    function void predict(ang_axi_txn txn, longint now);
      addr_t beat_addr;
      lanes_t lanes;
      line_idx_t line;
      line_op_t op;
      int err_type;
      int mode;
      key_id_t key_id;
      bit key_known;
      bit any_failed;
      bit any_error_line;
      version_t base;
      version_t next;
      ang_line_history lines;
      line_idx_t mac_line;
      bit checked;
      bit no_strobe;
      int corrupts;

      txn.accept_time = now;
      txn.predicted = 1'b1;
      txn.ops.delete();
      txn.beat_op.delete();
      txn.beat_lane.delete();
      txn.decerr = burst_refused(txn.addr, txn.len, txn.size, txn.burst);
      txn.region = txn.decerr ? RegionBypass : region_of(txn.addr);
      txn.bypass = !txn.decerr && txn.region == RegionBypass;

      // line operations, one per run of beats in one line
      for (int beat = 0; beat < txn.beats(); beat++) begin
        beat_addr = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat);
        lanes = beat_lanes(beat_addr, txn.size);
        line = line_idx_t'(beat_addr >> 6);
        if (beat == 0 || line != txn.ops[txn.ops.size()-1].line) begin
          op = '{line: line, first_beat: beat, beats: 0, data: '0, mask: '0,
                 region: txn.region, bypass: txn.bypass, decerr: txn.decerr,
                 resp: RespOkay, poison: 1'b0, zero_data: 1'b0, err_type: 0, version: -1,
                 either: 1'b0};
          txn.ops.push_back(op);
        end
        txn.ops[txn.ops.size()-1].beats++;
        if (txn.write) begin
          txn.ops[txn.ops.size()-1].data = merge_bytes(txn.ops[txn.ops.size()-1].data,
                                                       txn.wdata[beat], txn.wstrb[beat] & lanes);
          txn.ops[txn.ops.size()-1].mask |= txn.wstrb[beat] & lanes;
        end
        txn.beat_op.push_back(txn.ops.size() - 1);
        txn.beat_lane.push_back(lanes);
      end

      any_failed = 1'b0;
      any_error_line = 1'b0;
      foreach (txn.ops[i]) begin
        if (txn.decerr) begin
          txn.ops[i].resp = RespDecErr;
          txn.ops[i].zero_data = 1'b1;
          continue;
        end

        if (txn.bypass) begin
          if (txn.write ? write_error.exists(txn.ops[i].line) : read_error.exists(txn.ops[i].line))
          begin
            txn.ops[i].resp = RespSlvErr;
            any_error_line = 1'b1;
          end else begin
            txn.ops[i].resp = txn.lock ? RespExOkay : RespOkay;
          end
          if (txn.write && !write_error.exists(txn.ops[i].line)) begin
            add_version(txn.ops[i], now);
          end
          continue;
        end

        if (txn.region != RegionProtected || !enable) begin
          txn.ops[i].resp = RespSlvErr;
          any_failed = 1'b1;
          continue;
        end

        // protected line operation
        err_type = refusal(addr_t'(txn.ops[i].line) << 6, txn.write, key_id, key_known, mode);
        if (err_type == 0 && !txn.write && read_errors_left(txn.ops[i].line) > 0) begin
          err_type = ErrDataRead;
        end
        // A write without strobes is held to the policy alone. It reads no line
        // and changes no counter, so types 12 and 9 and the line checks pass it.
        no_strobe = txn.write && txn.ops[i].mask == '0;
        if (no_strobe && err_type inside {ErrUninitialized, ErrWriteOnce}) err_type = 0;
        checked = !no_strobe && (mode == ModeWriteOnce || (tree_build && mode == ModeCounter));
        // a failed MAC-line fetch is retried once; the default build caches
        // MAC lines, so there the test states the outcome itself
        if (err_type == 0 && !txn.write && mode == ModeWriteOnce && !tree_build) begin
          mac_line = line_idx_t'(mac_line_addr(addr_t'(txn.ops[i].line) << 6) >> 6);
          if (read_errors_left(mac_line) >= 2) err_type = ErrMetaRead;
          else if (read_errors_left(mac_line) == 1) retry_count++;
        end
        // A corrupted data or MAC line fails the check once. The retry fetches
        // both again, so one corruption passes on the retry and two fail.
        if (err_type == 0 && tree_build && checked && meta_fail.exists(txn.ops[i].line >> 6))
        begin
          err_type = meta_fail[txn.ops[i].line >> 6];
        end
        if (err_type == 0 && !txn.write && checked && !line_bad.exists(txn.ops[i].line)) begin
          mac_line = line_idx_t'(mac_line_addr(addr_t'(txn.ops[i].line) << 6) >> 6);
          corrupts = read_corrupts_left(txn.ops[i].line);
          if (!tree_build) corrupts += read_corrupts_left(mac_line);
          if (corrupts >= 2) err_type = ErrDataMac;
          else if (corrupts == 1) retry_count++;
        end
        if (err_type == 0 && checked && line_bad.exists(txn.ops[i].line) &&
            !(txn.write && txn.ops[i].mask == '1)) begin
          err_type = ErrDataMac;
        end
        if (err_type != 0) begin
          fail_op(txn.ops[i], err_type, txn.write, key_id, key_known);
          any_failed = 1'b1;
          continue;
        end
        // a request racing the retirement of its key may fail fast instead
        if (retiring[key_id]) begin
          txn.ops[i].either = 1'b1;
          txn.either = 1'b1;
        end
        if (!txn.write && either_read.exists(txn.ops[i].line)) begin
          either_read.delete(txn.ops[i].line);
          txn.ops[i].either = 1'b1;
        end
        // A write that gets an error B has been sent, so it stays in the
        // history. A write-once line counts as written only after an OKAY B.
        if (txn.write && txn.ops[i].mask != '0 && write_error.exists(txn.ops[i].line)) begin
          expect_log(ErrDataWrite, 1'b1, 1'b1, key_id, addr_t'(txn.ops[i].line) << 6);
          any_failed = 1'b1;
          add_version(txn.ops[i], now);
          continue;
        end
        // a full-line write needs no read, so it replaces a tampered line
        if (txn.write && txn.ops[i].mask != '0) begin
          if (mode == ModeWriteOnce) written[txn.ops[i].line] = 1'b1;
          if (txn.ops[i].mask == '1) line_bad.delete(txn.ops[i].line);
          add_version(txn.ops[i], now);
        end
      end

      if (txn.write) begin
        if (txn.decerr) txn.exp_bresp = RespDecErr;
        else if (txn.bypass) txn.exp_bresp = any_error_line ? RespSlvErr
                                                             : (txn.lock ? RespExOkay : RespOkay);
        else txn.exp_bresp = any_failed ? RespSlvErr : RespOkay;
      end
    endfunction

    function void add_version(ref line_op_t op, input longint now);
      ang_line_history lines;
      version_t base;
      version_t next;
      lines = history_of(op.line);
      base = lines.versions[lines.versions.size()-1];
      next.data = merge_bytes(base.data, op.data, op.mask);
      next.known = base.known | op.mask;
      next.accept = now;
      next.complete = Never;
      lines.versions.push_back(next);
      op.version = lines.versions.size() - 1;
    endfunction

    // the write's B was sent
    function void write_done(ang_axi_txn txn, longint now);
      ang_line_history lines;
      foreach (txn.ops[i]) begin
        if (txn.ops[i].version >= 0 && history.exists(txn.ops[i].line)) begin
          lines = history[txn.ops[i].line];
          lines.versions[txn.ops[i].version].complete = now;
          if (txn.ops[i].either && txn.bresp == RespSlvErr) begin
            for (int v = txn.ops[i].version; v < lines.versions.size(); v++) begin
              lines.versions[v].known = '0;
            end
          end
        end
      end
    endfunction

    // Some version that the line held between the read's acceptance and this
    // beat must match. A version is out once a later write completed before
    // the read was accepted, and a version accepted after the beat is not yet
    // in effect.
    function bit window_match(line_idx_t line, line_t data, lanes_t lanes, longint read_accept,
                              longint now, output line_t expected);
      ang_line_history lines;
      line_t bits;
      bit superseded;
      lines = history_of(line);
      superseded = 1'b0;
      expected = lines.versions[lines.versions.size()-1].data;
      for (int i = lines.versions.size() - 1; i >= 0; i--) begin
        if (!superseded && lines.versions[i].accept <= now) begin
          bits = expand_lanes(lanes & lines.versions[i].known);
          if (((data ^ lines.versions[i].data) & bits) == '0) return 1'b1;
          expected = lines.versions[i].data;
        end
        if (lines.versions[i].complete < read_accept) superseded = 1'b1;
      end
      return 1'b0;
    endfunction

    // returns an empty string when the beat is as expected
    function string check_read_beat(ang_axi_txn txn, int beat, line_t data, bit [1:0] resp,
                                    bit user, longint now);
      line_op_t op;
      lanes_t lanes;
      line_t expected;
      op = txn.ops[txn.beat_op[beat]];
      lanes = txn.beat_lane[beat];
      if (op.either && resp == RespSlvErr && user && data == '0) return "";
      if (resp != op.resp) begin
        return $sformatf("beat %0d line %0h: response %0d, expected %0d (error type %0d)", beat,
                         op.line, resp, op.resp, op.err_type);
      end
      if (user != op.poison) begin
        return $sformatf("beat %0d line %0h: poison %0d, expected %0d", beat, op.line, user,
                         op.poison);
      end
      if (op.zero_data) begin
        if (data != '0) return $sformatf("beat %0d line %0h: failed line returned data", beat,
                                         op.line);
        return "";
      end
      if (op.bypass && resp != RespSlvErr) begin
        if (!window_match(op.line, data, lanes, txn.accept_time, now, expected)) begin
          return $sformatf("beat %0d line %0h: bypass data %0h, expected %0h on lanes %0h", beat,
                           op.line, data & expand_lanes(lanes), expected & expand_lanes(lanes),
                           lanes);
        end
        return "";
      end
      if (!op.bypass && op.region == RegionProtected && resp == RespOkay &&
          !data_unchecked.exists(op.line)) begin
        if (!window_match(op.line, data, '1, txn.accept_time, now, expected)) begin
          return $sformatf("beat %0d line %0h: data %0h, expected %0h", beat, op.line, data,
                           expected);
        end
      end
      return "";
    endfunction


    // counter mode and Carter-Wegman tags
    function bit [BlockWidth-1:0] counter_input(bit [7:0] domain, line_idx_t line,
                                                bit [MajorWidth-1:0] major, bit [7:0] minor);
      bit [BlockWidth-1:0] block;
      block = '0;
      block[7:0] = domain;
      block[55:8] = 48'(line);
      block[119:56] = major;
      block[127:120] = minor;
      return block;
    endfunction

    function line_t keystream_under(bit aes256, bit [KeyWidth-1:0] k1, line_idx_t line,
                                    bit [MajorWidth-1:0] major, bit [7:0] minor);
      line_t stream;
      for (int j = 0; j < BlocksPerLine; j++) begin
        stream[BlockWidth*j+:BlockWidth] =
            aes_encrypt(aes256, k1, counter_input(DomainKeystream + 8'(j), line, major, minor));
      end
      return stream;
    endfunction

    function line_t keystream(key_id_t key_id, line_idx_t line, bit [MajorWidth-1:0] major,
                              bit [7:0] minor);
      return keystream_under(key256[key_id], data_key[key_id], line, major, minor);
    endfunction

    function bit [MacWidth-1:0] padded_tag(bit [BlockWidth-1:0] pad_input, line_t stored);
      bit [BlockWidth-1:0] value;
      value = ghash_line(hash_key, stored) ^
              aes_encrypt(1'b0, KeyWidth'(integrity_key), pad_input);
      return value[MacWidth-1:0];
    endfunction

    function bit [MacWidth-1:0] data_tag(line_idx_t line, line_t stored,
                                         bit [MajorWidth-1:0] major, bit [7:0] minor);
      return padded_tag(counter_input(DomainDataPad, line, major, minor), stored);
    endfunction

    function bit [MacWidth-1:0] table_pad_tag(line_idx_t line, line_t stored,
                                              bit [MajorWidth-1:0] major, bit [7:0] minor);
      return padded_tag(counter_input(DomainTablePad, line, major, minor), stored);
    endfunction

    function bit [BlockWidth-1:0] meta_input(line_idx_t meta_line, bit [NodeCounterWidth-1:0] parent);
      bit [BlockWidth-1:0] block;
      block = '0;
      block[7:0] = DomainMetaPad;
      block[55:8] = 48'(meta_line);
      block[111:56] = parent;
      return block;
    endfunction

    // metadata layout
    function addr_t counter_block_addr(addr_t addr);
      return mbase + addr_t'(range_size() >> 3) + ((offset(addr) >> 12) << 6);
    endfunction

    function int node_levels();
      int levels;
      levels = 1;
      while ((range_size() >> (12 + 3 * levels)) > 8) levels++;
      return levels;
    endfunction

    function addr_t level_base(int level);
      addr_t base;
      base = mbase + addr_t'(range_size() >> 3) + addr_t'(range_size() >> 6);
      for (int k = 1; k < level; k++) base += addr_t'(range_size() >> (6 + 3 * k));
      return base;
    endfunction

    function addr_t node_addr(addr_t addr, int level);
      return level_base(level) + ((offset(addr) >> (12 + 3 * level)) << 6);
    endfunction

    // -1 for a MAC line, 0 for a counter block, k for a level-k node, and
    // levels + 1 for the spare bytes at the end of the region
    function int meta_level(addr_t addr);
      if (addr < mbase + addr_t'(range_size() >> 3)) return -1;
      if (addr < level_base(1)) return 0;
      for (int k = 1; k <= node_levels(); k++) begin
        if (addr < level_base(k + 1)) return k;
      end
      return node_levels() + 1;
    endfunction

    // first line of the protected range that a MAC line serves
    function line_idx_t mac_group_line(addr_t mac_addr);
      return line_idx_t'((pbase + (((mac_addr - mbase) >> 6) << 9)) >> 6);
    endfunction

    // Finds the major and minor of a counter-mode line from its ciphertext
    // and one of the candidate plaintexts. Keystream block 0 decrypts to its
    // own counter input, so the candidate is right exactly when all four
    // blocks come out as keystream of one (major, minor).
    function bit recover_counter_under(bit aes256, bit [KeyWidth-1:0] k1, line_idx_t line,
                                       line_t stored, line_t candidates[$],
                                       output bit [MajorWidth-1:0] major,
                                       output bit [7:0] minor);
      line_t stream;
      bit [BlockWidth-1:0] block;
      foreach (candidates[n]) begin
        stream = stored ^ candidates[n];
        block = aes_decrypt(aes256, k1, stream[BlockWidth-1:0]);
        if (block[7:0] != DomainKeystream || block[55:8] != 48'(line)) continue;
        major = block[119:56];
        minor = block[127:120];
        if (keystream_under(aes256, k1, line, major, minor) == stream) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit recover_counter(key_id_t key_id, line_idx_t line, line_t stored,
                                 line_t candidates[$], output bit [MajorWidth-1:0] major,
                                 output bit [7:0] minor);
      return recover_counter_under(key256[key_id], data_key[key_id], line, stored, candidates,
                                   major, minor);
    endfunction

    function void monitor_fail(string message);
      monitor_errors.push_back(message);
    endfunction

    function void note_counter(longint value);
      if (value > counter_high) counter_high = value;
    endfunction

    // one data line written at m_axi under tag 1 or 3, failed or not
    function void observe_data_write(line_idx_t line, line_t stored, bit failed);
      addr_t addr;
      int mode;
      key_id_t key_id;
      line_t candidates[$];
      ang_line_history lines;
      bit [MajorWidth-1:0] major;
      bit [7:0] minor;
      string pair_key;
      bit [MacWidth-1:0] tag;
      addr = addr_t'(line) << 6;
      if (!failed) stored_last[line] = stored;
      if (!tree_build) return;
      if (region_of(addr) == RegionTable) begin
        keep_recent(line, stored);
        return;
      end
      if (region_of(addr) != RegionProtected) return;
      page_entry(addr, mode, key_id);
      if (mode == ModeWriteOnce) begin
        keep_recent(line, stored);
        return;
      end
      if (mode != ModeCounter || !nonce_key_known[key_id]) return;
      candidates.push_back('0);
      if (history.exists(line)) begin
        lines = history[line];
        for (int v = lines.versions.size() - 1; v >= 0 && v >= lines.versions.size() - 64; v--)
        begin
          if (lines.versions[v].known == '1) candidates.push_back(lines.versions[v].data);
        end
      end
      if (!recover_counter_under(nonce_key256[key_id], nonce_key[key_id], line, stored,
                                 candidates, major, minor)) begin
        monitor_fail($sformatf("m_axi W: counter-mode line %0h is not the keystream encryption of any value written to it under key %0d%s (block 0 under the newest value decrypts to %0h, stored %0h)",
                               line, key_id, key_valid[key_id] ? "" : ", since retired",
                               aes_decrypt(nonce_key256[key_id], nonce_key[key_id],
                                           stored[BlockWidth-1:0] ^
                                           candidates[candidates.size() > 1][BlockWidth-1:0]),
                               stored));
        return;
      end
      nonce_checked++;
      note_counter(longint'(major));
      written_major[line] = major;
      written_minor[line] = minor;
      if (minor > 127) begin
        monitor_fail($sformatf("m_axi W: line %0h written under minor %0d", line, minor));
      end
      if (major == 0) begin
        monitor_fail($sformatf("m_axi W: line %0h written under major 0", line));
      end
      pair_key = $sformatf("%0d.%0d/%0h/%0h/%0h", key_id, nonce_generation[key_id], line, major,
                           minor);
      if (nonce_use.exists(pair_key) && nonce_use[pair_key] != stored) begin
        monitor_fail($sformatf("m_axi W: line %0h major %0h minor %0d used for two contents under key %0d%s",
                               line, major, minor, key_id,
                               key_valid[key_id] ? "" : ", since retired"));
      end
      nonce_use[pair_key] = stored;
      tag = data_tag(line, stored, major, minor);
      write_tags[line].push_back(tag);
      if (write_tags[line].size() > 16) void'(write_tags[line].pop_front());
      if (mac_pending.exists(line) && mac_pending[line] == tag) mac_pending.delete(line);
    endfunction

    // A MAC written back before its line's data write reached memory waits
    // for that write.
    function void keep_recent(line_idx_t line, line_t stored);
      line_t written_now[$];
      stored_recent[line].push_back(stored);
      if (stored_recent[line].size() > 8) void'(stored_recent[line].pop_front());
      if (!mac_pending.exists(line)) return;
      written_now.push_back(stored);
      if (line_mac_found(line, mac_pending[line], written_now)) mac_pending.delete(line);
    endfunction

    // Finds the counters under which the MAC of a write-once or table line
    // covers one of the contents written to it, newest first. A write-once
    // line's minor is 1 once written, and 0 only while it holds the zeros of
    // initialization. The page's major comes from the source, so it is
    // searched for once and then kept.
    function bit line_mac_found(line_idx_t line, bit [MacWidth-1:0] mac, line_t contents[$]);
      addr_t addr;
      bit [PageIdxWidth-1:0] page;
      bit table_line;
      int mode;
      key_id_t key_id;
      bit [BlockWidth-1:0] base;
      bit [BlockWidth-1:0] hash;
      line_t cleared;
      int minor_low;
      int minor_high;
      longint major;
      int minor;
      bit hit;
      string pair_key;
      if (!integrity_key_valid) return 1'b0;
      addr = addr_t'(line) << 6;
      page = addr >> 12;
      table_line = region_of(addr) == RegionTable;
      page_entry(addr, mode, key_id);
      base = bound_block(table_line ? DomainTablePad : DomainBoundData, line);
      cleared = '0;
      if (!table_line && nonce_key_known[key_id]) begin
        cleared = xts_line(nonce_key256[key_id], 1'b0, nonce_key[key_id], nonce_tweak[key_id],
                           tweak_of(line), '0);
      end
      for (int n = contents.size() - 1; n >= 0; n--) begin
        hash = ghash_line(hash_key, contents[n]);
        minor_low = table_line ? 0 : 1;
        minor_high = table_line ? 127 : 1;
        if (!table_line && (!nonce_key_known[key_id] || contents[n] == cleared)) minor_low = 0;
        hit = 1'b0;
        if (page_major.exists(page)) begin
          hit = ang_line_counter_search(BlockWidth'(integrity_key), base, hash, 64'(mac),
                                        !table_line, minor_low, minor_high, page_major[page],
                                        page_major[page], page_major[page], major, minor) != 0;
        end
        if (!hit) begin
          hit = ang_line_counter_search(BlockWidth'(integrity_key), base, hash, 64'(mac),
                                        !table_line, minor_low, minor_high, 1,
                                        counter_high + (1 << 16), counter_high, major,
                                        minor) != 0;
        end
        if (!hit) continue;
        page_major[page] = major;
        note_counter(major);
        if (table_line) begin
          table_macs_checked++;
          pair_key = $sformatf("%0h/%0h/%0h", line, major, minor);
          if (table_use.exists(pair_key) && table_use[pair_key] != contents[n]) begin
            monitor_fail($sformatf("m_axi W: table line %0h major %0h minor %0d used for two contents",
                                   line, major, minor));
          end
          table_use[pair_key] = contents[n];
        end else begin
          write_once_macs_checked++;
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // parent counter of a metadata line's MAC, searched down to 1
    function bit find_meta_counter(line_idx_t meta_line, line_t content,
                                   bit [MacWidth-1:0] mac, output longint parent);
      int minor;
      if (!integrity_key_valid) return 1'b0;
      return ang_line_counter_search(BlockWidth'(integrity_key), meta_input(meta_line, '0),
                                     ghash_line(hash_key, content), 64'(mac), 1'b0, 0, 0, 1,
                                     counter_high + (1 << 16), counter_high, parent,
                                     minor) != 0;
    endfunction

    // a tag under its parent's counter; pairs found are kept per counter
    function bit pair_meta(line_idx_t meta_line, line_t content, bit [MacWidth-1:0] mac);
      bit [BlockWidth-1:0] hash;
      longint parent;
      string pair_key;
      if (!integrity_key_valid) return 1'b0;
      hash = ghash_line(hash_key, content);
      if (ang_meta_counter_search(BlockWidth'(integrity_key), meta_input(meta_line, '0), hash,
                                  64'(mac), counter_high, 1 << 16, parent) == 0) begin
        return 1'b0;
      end
      note_counter(parent);
      pair_key = $sformatf("%0h/%0h", meta_line, parent);
      if (meta_use.exists(pair_key) && meta_use[pair_key] != content) begin
        monitor_fail($sformatf("m_axi W: metadata line %0h and parent counter %0h used for two contents",
                               meta_line, parent));
      end
      meta_use[pair_key] = content;
      meta_paired++;
      return 1'b1;
    endfunction

    function addr_t block_page(addr_t block_addr);
      return pbase + (((block_addr - counter_block_addr(pbase)) >> 6) << 12);
    endfunction

    // a counter block pairs with bytes 56 to 62 of its page's first MAC line
    // once both have reached memory, so a failed pairing is not an error here
    function void pair_counter_block(addr_t block_addr);
      line_t content;
      line_t mac_line;
      content = image.peek(line_idx_t'(block_addr >> 6));
      mac_line = image.peek(line_idx_t'(mac_line_addr(block_page(block_addr)) >> 6));
      void'(pair_meta(line_idx_t'(block_addr >> 6), content, mac_line[8*56+:MacWidth]));
    endfunction

    // a metadata write at m_axi, after memory took it; accept is its AW cycle
    function void observe_meta_write(addr_t addr, lanes_t strb, longint accept, longint now);
      int level;
      line_t content;
      line_idx_t first;
      line_idx_t line;
      addr_t page;
      int mode;
      key_id_t key_id;
      bit [MacWidth-1:0] slot;
      if (!tree_build) return;
      level = meta_level(addr);
      content = image.peek(line_idx_t'(addr >> 6));
      meta_taken[line_idx_t'(addr >> 6)] = content;
      if (level == -1) begin
        first = mac_group_line(addr);
        if (strb[62:56] == '1 && ((first >> 3) & 7) == 0) begin
          mac_taken_aw[line_idx_t'(addr >> 6)] = accept;
          pair_counter_block(counter_block_addr(addr_t'(first) << 6));
        end
        page = addr_t'(first) << 6;
        if (region_of(page) == RegionTable) begin
          mode = -1;
        end else if (region_of(page) == RegionProtected) begin
          page_entry(page, mode, key_id);
        end else begin
          return;
        end
        if (mode == ModeCounter) begin
          for (int k = 0; k < 8; k++) begin
            if (strb[7*k+:7] != '1) continue;
            slot = content[MacWidth*k+:MacWidth];
            if (write_tags.exists(first + k) && slot inside {write_tags[first + k]}) begin
              mac_pending.delete(first + k);
            end else begin
              mac_pending[first + k] = slot;
            end
          end
        end else if (mode inside {-1, ModeWriteOnce} && page_ready.exists(page >> 12)) begin
          for (int k = 0; k < 8; k++) begin
            line = first + k;
            if (strb[7*k+:7] != '1) continue;
            if (mode == -1 ? table_bad.exists(line) : line_bad.exists(line)) continue;
            slot = content[MacWidth*k+:MacWidth];
            if (stored_recent.exists(line) && line_mac_found(line, slot, stored_recent[line]))
            begin
              mac_pending.delete(line);
            end else begin
              mac_pending[line] = slot;
            end
          end
        end
      end else if (level == 0) begin
        // only a block that memory has taken holds a counter; the block of a
        // MAC line written first may still be the memory's initial content
        line = line_idx_t'(addr >> 6);
        block_taken[line] = now;
        block_failed.delete(line);
        page_major[block_page(addr) >> 12] = content[63:0];
        note_counter(longint'(content[63:0]));
        pair_counter_block(addr);
      end else if (level <= node_levels()) begin
        if (content[8*63+:8] != 0) begin
          monitor_fail($sformatf("m_axi W: node %0h written with byte 63 %0h", addr,
                                 content[8*63+:8]));
        end
        for (int i = 0; i < 8; i++) note_counter(longint'(content[56*i+:56]));
        if (!pair_meta(line_idx_t'(addr >> 6), {content[511:504], 56'h0, content[447:0]},
                       content[8*56+:MacWidth])) begin
          meta_unpaired++;
          monitor_fail($sformatf("m_axi W: level-%0d node %0h carries a MAC under no parent counter near %0h",
                                 level, addr, counter_high));
        end
      end else begin
        monitor_fail($sformatf("m_axi W: write to %0h beyond the last tree level", addr));
      end
    endfunction

    // a metadata write answered with an error, which memory did not take
    function void observe_meta_error(addr_t addr);
      if (!tree_build || meta_level(addr) != 0) return;
      block_failed[line_idx_t'(addr >> 6)] = 1'b1;
    endfunction

    // At the end of a test every counter block that memory took must pair
    // with the MAC in its page's first MAC line. A block's MAC can still be
    // on chip in a dirty MAC line, so an unpaired block fails only when its
    // MAC line was written after it, from an AW after the block's B. Blocks
    // whose last write failed, and lines the attacker changed, are left out.
    function int check_block_macs(int report_limit);
      int errors;
      addr_t block_addr;
      line_idx_t mac_line;
      line_t content;
      line_t macs;
      longint parent;
      errors = 0;
      blocks_paired = 0;
      blocks_held = 0;
      blocks_skipped = 0;
      foreach (block_taken[line]) begin
        block_addr = addr_t'(line) << 6;
        mac_line = line_idx_t'(mac_line_addr(block_page(block_addr)) >> 6);
        content = image.peek(line);
        macs = image.peek(mac_line);
        if (block_failed.exists(line) || content != meta_taken[line] ||
            (meta_taken.exists(mac_line) && macs != meta_taken[mac_line])) begin
          blocks_skipped++;
        end else if (find_meta_counter(line, content, macs[8*56+:MacWidth], parent)) begin
          blocks_paired++;
        end else if (mac_taken_aw.exists(mac_line) && mac_taken_aw[mac_line] > block_taken[line])
        begin
          errors++;
          if (errors <= report_limit) begin
            $display("end of test: counter block %0h taken by memory at cycle %0d does not pair with the MAC %0h of its MAC line %0h, written from an AW at cycle %0d",
                     block_addr, block_taken[line], macs[8*56+:MacWidth],
                     addr_t'(mac_line) << 6, mac_taken_aw[mac_line]);
          end
        end else begin
          blocks_held++;
        end
      end
      foreach (mac_pending[line]) begin
        errors++;
        if (errors <= report_limit) begin
          $display("end of test: MAC %0h written back for line %0h matches no data written to it",
                   mac_pending[line], addr_t'(line) << 6);
        end
      end
      return errors;
    endfunction

    // node levels and top-level widths for RANGE.LOG2 24 to 36, as tabulated
    // in the specification, and every level inside the metadata region
    function string layout_self_check();
      int saved;
      int levels[13] = '{3, 4, 4, 4, 5, 5, 5, 6, 6, 6, 7, 7, 7};
      int top[13] = '{8, 2, 4, 8, 2, 4, 8, 2, 4, 8, 2, 4, 8};
      string message;
      saved = range_log2;
      message = "";
      for (int log2 = 24; log2 <= 36; log2++) begin
        range_log2 = log2;
        if (node_levels() != levels[log2-24] ||
            (range_size() >> (12 + 3 * node_levels())) != top[log2-24]) begin
          message = $sformatf("layout at RANGE.LOG2 %0d: %0d levels, %0d top nodes", log2,
                              node_levels(), range_size() >> (12 + 3 * node_levels()));
        end
        if (level_base(node_levels() + 1) > mbase + addr_t'(meta_size())) begin
          message = $sformatf("layout at RANGE.LOG2 %0d: tree ends past the metadata region",
                              log2);
        end
      end
      range_log2 = saved;
      return message;
    endfunction

    // the counter recovery and the tag search find what they were given
    function string counter_self_check(key_id_t key_id);
      line_t plain;
      line_t stored;
      line_t candidates[$];
      bit [MajorWidth-1:0] major;
      bit [7:0] minor;
      line_t node;
      bit [MacWidth-1:0] tag;
      longint found;
      plain = random_line();
      stored = plain ^ keystream(key_id, 42'h123_4567, 64'h77, 8'd5);
      candidates = '{random_line(), plain};
      if (!recover_counter(key_id, 42'h123_4567, stored, candidates, major, minor) ||
          major != 64'h77 || minor != 5) begin
        return "counter recovery missed a known line";
      end
      if (layout_self_check() != "") return layout_self_check();
      node = random_line();
      node[8*56+:64] = '0;
      tag = padded_tag(meta_input(42'h89_abcd, 56'h1234), node);
      if (ang_meta_counter_search(BlockWidth'(integrity_key), meta_input(42'h89_abcd, '0),
                                  ghash_line(hash_key, node), 64'(tag), 64'h1200, 1 << 10,
                                  found) == 0 || found != 64'h1234) begin
        return "metadata tag search missed a known counter";
      end
      return "";
    endfunction

    // memory must hold what the model predicts, checked while the engine is idle
    function int check_image(int report_limit);
      int errors;
      addr_t addr;
      int mode;
      key_id_t key_id;
      version_t last;
      line_t stored;
      line_t expected;
      line_t candidates[$];
      bit [MajorWidth-1:0] major;
      bit [7:0] minor;
      errors = 0;
      foreach (history[line]) begin
        addr = addr_t'(line) << 6;
        last = latest(line);
        stored = image.peek(line);
        case (region_of(addr))
          RegionBypass: begin
            expected = last.data;
            if (((stored ^ expected) & expand_lanes(last.known)) != '0) begin
              errors++;
              if (errors <= report_limit) begin
                $display("image: bypass line %0h holds %0h, expected %0h", line, stored, expected);
              end
            end
          end
          RegionProtected: begin
            page_entry(addr, mode, key_id);
            if (last.known != '1 || !key_valid[key_id] || line_bad.exists(line)) continue;
            if (tree_build && mode == ModeCounter) begin
              candidates.delete();
              candidates.push_back(last.data);
              if (!recover_counter(key_id, line, stored, candidates, major, minor)) begin
                errors++;
                if (errors <= report_limit) begin
                  $display("image: counter-mode line %0h holds %0h, not an encryption of %0h",
                           line, stored, last.data);
                end
              end
              continue;
            end
            if (mode != ModeXts && mode != ModeWriteOnce) continue;
            expected = xts_encrypt(key_id, line, last.data);
            if (stored != expected) begin
              errors++;
              if (errors <= report_limit) begin
                $display("image: line %0h holds %0h, expected ciphertext %0h", line, stored,
                         expected);
              end
            end else if (mode == ModeWriteOnce && !tree_build) begin
              if (stored_mac(addr) != write_once_tag(line, stored)) begin
                errors++;
                if (errors <= report_limit) begin
                  $display("image: mac of write-once line %0h is %0h, expected %0h", line,
                           stored_mac(addr), write_once_tag(line, stored));
                end
              end
              if (stored_written(addr) != written.exists(line)) begin
                errors++;
                if (errors <= report_limit) begin
                  $display("image: written flag of line %0h is %0d, expected %0d", line,
                           stored_written(addr), written.exists(line));
                end
              end
            end
          end
          default: ;
        endcase
      end
      foreach (table_lines[line]) begin
        addr = addr_t'(line) << 6;
        if (table_bad.exists(line)) continue;
        stored = image.peek(line);
        if (stored != table_lines[line] ||
            (!tree_build && stored_mac(addr) != table_tag(line, stored))) begin
          errors++;
          if (errors <= report_limit) begin
            $display("image: table line %0h holds %0h mac %0h, expected %0h mac %0h", line, stored,
                     stored_mac(addr), table_lines[line], table_tag(line, table_lines[line]));
          end
        end
      end
      foreach (mac_pending[line]) begin
        errors++;
        if (errors <= report_limit) begin
          $display("image: MAC %0h written back for line %0h matches no data written to it",
                   mac_pending[line], line);
        end
      end
      return errors;
    endfunction
  endclass

endpackage
