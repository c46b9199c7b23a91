package ang_policy_pkg;

  import ang_pkg::*;

  // protected offsets and table lines
  localparam int unsigned RangeLog2Max = 36;
  localparam int unsigned OffsetPageWidth = RangeLog2Max - PageOffsetWidth;
  localparam int unsigned EntryIdxWidth = $clog2(LineBytes);
  localparam int unsigned GroupWidth = OffsetPageWidth - EntryIdxWidth;
  localparam int unsigned PolicyBytes = 8;
  localparam int unsigned PoliciesPerLine = LineBytes / PolicyBytes;
  localparam int unsigned PolicySlotWidth = $clog2(PoliciesPerLine);
  localparam int unsigned PolicyLineWidth = KeyIdWidth - PolicySlotWidth;

  // page cache ways, one table line each
  localparam int unsigned PageWays = 4;
  localparam int unsigned PageSets = PageCacheEntries / PageWays;
  localparam int unsigned SetWidth = $clog2(PageSets);
  localparam int unsigned WayWidth = $clog2(PageWays);
  localparam int unsigned PageTagWidth = GroupWidth - SetWidth;
  localparam int unsigned ChunkWidth = 64;
  localparam int unsigned ChunkBytes = ChunkWidth / 8;
  localparam int unsigned ChunksPerLine = DataWidth / ChunkWidth;
  localparam int unsigned ChunkIdxWidth = $clog2(ChunksPerLine);
  localparam int unsigned ChunkByteWidth = $clog2(ChunkBytes);
  localparam int unsigned PageRamDepth = PageSets * ChunksPerLine;

  // policy cache, walks and lookups waiting for them
  localparam int unsigned PolicyIdxWidth = $clog2(PolicyCacheEntries);
  localparam int unsigned WalkIdxWidth = $clog2(NumWalks);
  localparam int unsigned NumPending = 16;
  localparam int unsigned PendingIdxWidth = $clog2(NumPending);
  localparam int unsigned PendingCountWidth = $clog2(NumPending + 1);
  localparam int unsigned NumModes = 4;

  // page-table byte, mode above the key id
  typedef struct packed {
    page_mode_e mode;
    logic [KeyIdWidth-1:0] key_id;
  } page_entry_t;

  // the policy bits that the checks read, from bytes 0 and 1 of an entry
  typedef struct packed {
    logic [NumModes-1:0] modes;
    logic key256;
    logic contain;
    logic enable;
  } policy_t;

  typedef struct packed {
    logic valid;
    logic retiring;
    logic aes256;
    logic contained;
  } key_state_t;

  typedef enum logic {
    WalkPage   = 1'b0,
    WalkPolicy = 1'b1
  } walk_kind_e;

  typedef enum logic [1:0] {
    SlotFree  = 2'd0,
    SlotIssue = 2'd1,
    SlotSent  = 2'd2,
    SlotServe = 2'd3
  } slot_state_e;

  typedef enum logic [1:0] {
    PendNeedPage = 2'd0,
    PendNeedPolicy = 2'd1,
    PendWait = 2'd2
  } pend_state_e;

  function automatic policy_t policy_from_line(input logic [DataWidth-1:0] line,
                                               input logic [PolicySlotWidth-1:0] slot);
    policy_t policy;
    policy.enable  = line[8*PolicyBytes*slot];
    policy.contain = line[8*PolicyBytes*slot+1];
    policy.key256  = line[8*PolicyBytes*slot+2];
    policy.modes   = line[8*PolicyBytes*slot+8+:NumModes];
    return policy;
  endfunction

  // refusals in the order of the error table, walk failures aside
  // the contain bit refuses nothing, so it is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic err_type_e policy_fault(input policy_t policy, input page_mode_e mode,
                                             input key_state_t key, input bit enable_tree,
                                             input bit enable_aes256);
    logic needs_key;
    needs_key = (mode != ModeBypass);
    if (!policy.enable) return ErrPolicyDisabled;
    if (!policy.modes[mode]) return ErrModeDenied;
    if (mode == ModeCounter && !enable_tree) return ErrModeDenied;
    if (mode == ModeBypass && !enable_tree) return ErrModeDenied;
    if (key.contained) return ErrContained;
    if (needs_key && (!key.valid || key.retiring)) return ErrKeyInvalid;
    if (needs_key && policy.key256 && !key.aes256) return ErrKeySize;
    if (needs_key && key.aes256 && !enable_aes256) return ErrKeySize;
    return ErrNone;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
