package ang_tree_pkg;

  import ang_pkg::*;

  // range geometry
  localparam int unsigned RangeLog2Min = 24;
  localparam int unsigned RangeLog2Max = 36;
  localparam int unsigned PageRelWidth = RangeLog2Max - PageOffsetWidth;
  localparam int unsigned MacGroupShift = 3;
  localparam int unsigned MacRelWidth = PageRelWidth + LinesPerPageWidth - MacGroupShift;
  localparam int unsigned NumLevels = 8;
  localparam int unsigned LevelWidth = 3;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned NumRoot = 8;
  localparam int unsigned NumFields = 9;
  localparam int unsigned BlockField = 8;
  localparam int unsigned FieldWidth = 4;
  localparam int unsigned MinorMax = (1 << MinorWidth) - 1;
  localparam int unsigned LinesPerPage = 1 << LinesPerPageWidth;

  // cache and its bookkeeping
  localparam int unsigned Ways = 8;
  localparam int unsigned WayWidth = 3;
  localparam int unsigned ChildWidth = 4;
  localparam int unsigned NumMshrs = 16;
  localparam int unsigned NumFindPorts = 4;
  localparam int unsigned MshrIdxWidth = 4;
  localparam int unsigned WalkLines = NumLevels + 1;
  localparam int unsigned NumWalkSlots = 4;
  localparam int unsigned WalkIdxWidth = 2;
  localparam int unsigned NumTreeWb = 4;
  localparam int unsigned NumMacWb = 2;
  localparam int unsigned NumWb = NumTreeWb + NumMacWb;
  localparam int unsigned WbIdxWidth = 3;
  localparam int unsigned ParkDepth = 64;
  localparam int unsigned ParkIdxWidth = 6;
  localparam int unsigned NumFwb = 4;
  localparam int unsigned FwbIdxWidth = 2;
  localparam int unsigned NumStoreBuf = 4;
  localparam int unsigned NumJobs = 8;
  localparam int unsigned JobIdxWidth = 3;
  localparam int unsigned AdvanceDepth = 8;
  localparam int unsigned OwnerWidth = 4;
  localparam int unsigned RestoreOwner = 8;

  // walks and fills that one parked operation can wait for in a row
  localparam int unsigned ParkMissMax = 3;
  localparam int unsigned ParkMissWidth = 3;

  // Cycles from a replay's turn at the issue stage to its issue: 4 of tag
  // busy, and two for each advance of at most 7 chains of 8 levels.
  localparam int unsigned AdvanceChainsMax = 7;
  localparam int unsigned ReplayTurnMax = 4 + 2 * AdvanceChainsMax * NumLevels;
  localparam int unsigned ReplayTurnWidth = 8;

  // tree line identity, level 0 being the counter block of a page
  typedef struct packed {
    logic [LevelWidth-1:0]   level;
    logic [PageRelWidth-1:0] index;
  } tree_id_t;

  localparam int unsigned TreeIdWidth = $bits(tree_id_t);
  localparam int unsigned MacIdWidth = MacRelWidth;
  localparam int unsigned MetaIdWidth = TreeIdWidth;

  // a line held by an mshr, a write-back or the failed-write-back buffer
  typedef struct packed {
    logic is_mac;
    logic [MetaIdWidth-1:0] id;
  } meta_id_t;

  typedef struct packed {
    logic valid;
    logic dirty;
    logic [ChildWidth-1:0] children;
    logic [WayWidth-1:0] parent_way;
  } tree_state_t;

  typedef struct packed {
    logic valid;
    logic filling;
    logic [NumFields-1:0] fields;
    logic [NumFields-1:0] dirty;
  } mac_state_t;

  typedef enum logic [3:0] {
    PipeUser = 4'd0,
    PipeStore = 4'd1,
    PipeMacWrite = 4'd2,
    PipeProbe = 4'd3,
    PipeInstall = 4'd4,
    PipeMacFill = 4'd5,
    PipeAdvance = 4'd6,
    PipeParentRead = 4'd7,
    PipeEvict = 4'd8,
    PipeDrop = 4'd9,
    PipeUnpin = 4'd10
  } pipe_kind_e;

  typedef struct packed {
    pipe_kind_e kind;
    ctr_op_e ctr_op;
    logic retry;
    logic second;
    logic [TrackerTagWidth-1:0] tag;
    sweep_key_t key;
    logic [ParkIdxWidth-1:0] park;
    err_type_e fault;
    logic [PageRelWidth-1:0] page;
    logic [LinesPerPageWidth-1:0] line;
    tree_id_t tree_id;
    logic [MacIdWidth-1:0] mac_id;
    logic [WayWidth-1:0] way;
    logic [SlotWidth-1:0] slot;
    logic [FieldWidth-1:0] field;
    logic [MacWidth-1:0] mac;
    logic [OwnerWidth-1:0] owner;
    logic [LevelWidth-1:0] level;
    logic [MshrIdxWidth-1:0] mshr;
    logic zero;
    logic reserve;
    logic root;
    logic hold_tree;
    logic hold_mac;
  } pipe_op_t;

  // what a parked operation waits for
  typedef enum logic [2:0] {
    WaitNone = 3'd0,
    WaitWalk = 3'd1,
    WaitMshr = 3'd2,
    WaitContext = 3'd3,
    WaitAny = 3'd4
  } wait_e;

  typedef enum logic [1:0] {
    WalkNormal = 2'd0,
    WalkInitNext = 2'd1,
    WalkInitFirst = 2'd2
  } walk_kind_e;

  // outcome of an operation in the last pipeline stage
  typedef struct packed {
    logic valid;
    logic [ParkIdxWidth-1:0] park;
    logic done;
    wait_e wait_kind;
    logic [MshrIdxWidth-1:0] wait_id;
    logic clear_retry;
    logic set_second;
    logic fresh;
    logic keep_hold;
    logic want_mshr;
    logic want_walk;
    logic want_ctx;
  } park_update_t;

  // walk slots and sweep contexts kept for one parked operation each
  typedef struct packed {
    logic walk_open;
    logic [ParkIdxWidth-1:0] walk_owner;
    logic ctx_taken;
    logic [ParkIdxWidth-1:0] ctx_owner;
  } turns_t;

  // the tree-line write-back slot turn, and whether two slots are free
  typedef struct packed {
    logic valid;
    logic [WalkIdxWidth-1:0] owner;
    logic tree_two;
  } wb_room_t;

  // a walk's install at the execute stage
  typedef struct packed {
    logic valid;
    logic need;
    logic [WalkIdxWidth-1:0] walk;
  } wb_try_t;

  // Allocators that can claim a MAC-line write-back slot: the walk slots, the
  // fill unit, the block MAC writes of the tree-line slots and the store buffer.
  // One asks once it has waited MacClaimWait cycles for a slot.
  localparam int unsigned MacClaimFill = NumWalkSlots;
  localparam int unsigned MacClaimWb = NumWalkSlots + 1;
  localparam int unsigned MacClaimStore = MacClaimWb + NumTreeWb;
  localparam int unsigned NumMacClaimers = MacClaimStore + 1;
  localparam int unsigned MacClaimerWidth = 4;
  localparam int unsigned MacClaimWait = 256;

  // the MAC-line write-back slot claim, and whether two slots are free
  typedef struct packed {
    logic valid;
    logic [MacClaimerWidth-1:0] owner;
    logic mac_two;
  } mac_room_t;

  // a MAC-line allocation at the execute stage
  typedef struct packed {
    logic valid;
    logic need;
    logic [MacClaimerWidth-1:0] claimer;
  } mac_try_t;

  // results of the last pipeline stage for the walk and write-back engines
  typedef struct packed {
    logic valid;
    pipe_kind_e kind;
    logic [OwnerWidth-1:0] owner;
    logic [LevelWidth-1:0] level;
    logic ok;
    logic hit;
    logic [WayWidth-1:0] way;
    logic [NodeCounterWidth-1:0] counter;
    logic conflict;
    logic mac_hit;
    logic [MacWidth-1:0] mac;
    logic mac_conflict;
  } pipe_result_t;

  typedef struct packed {
    logic valid;
    logic is_mac;
    logic [MetaIdWidth-1:0] id;
    logic [NumFields-1:0] fields;
    logic [WayWidth-1:0] parent_way;
  } wb_alloc_t;

  // a mac line of the failed-write-back buffer offered for another write
  typedef struct packed {
    logic valid;
    logic [FwbIdxWidth-1:0] idx;
    meta_id_t line;
    logic [NumFields-1:0] fields;
  } fwb_retry_t;

  typedef struct packed {
    logic valid;
    logic [FwbIdxWidth-1:0] idx;
    logic ok;
  } fwb_retry_done_t;

  typedef struct packed {
    logic root;
    tree_id_t id;
    logic [WayWidth-1:0] way;
    logic [SlotWidth-1:0] slot;
  } advance_t;

  typedef struct packed {
    logic valid;
    logic [PageRelWidth-1:0] page;
    sweep_key_t key;
    logic [MajorWidth-1:0] major;
    logic [MinorWidth*LinesPerPage-1:0] minors;
    logic [LinesPerPage-1:0] swept;
  } sweep_ctx_t;

  // line-index bases of the tree levels, with the mac lines last
  typedef logic [NumLevels:0][LineIdxWidth-1:0] level_bases_t;

  // line geometry; the top level has no parent line, so its level bits wrap unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tree_id_t parent_id(input tree_id_t id);
    tree_id_t parent;
    parent.level = id.level + 1'b1;
    parent.index = id.index >> 3;
    return parent;
  endfunction

  function automatic logic [SlotWidth-1:0] child_slot(input tree_id_t id);
    return id.index[SlotWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tree_id_t path_id(input logic [PageRelWidth-1:0] page,
                                       input logic [LevelWidth-1:0] level);
    tree_id_t id;
    id.level = level;
    id.index = page >> (3 * level);
    return id;
  endfunction

  // the MAC line that holds a page's block MACs
  function automatic logic [MetaIdWidth-1:0] page_mac_id(input logic [PageRelWidth-1:0] page);
    return MetaIdWidth'({page, 3'b000});
  endfunction

  // operations that allocate a MAC line at the execute stage
  function automatic logic mac_allocates(input logic valid, input pipe_kind_e kind,
                                         input logic reserve);
    return valid && (((kind == PipeMacFill) && !reserve) || (kind == PipeMacWrite));
  endfunction

  function automatic logic [NodeCounterWidth-1:0] node_counter(input logic [DataWidth-1:0] line,
                                                               input logic [SlotWidth-1:0] slot);
    return line[NodeCounterWidth*slot+:NodeCounterWidth];
  endfunction

  function automatic logic [MacWidth-1:0] mac_field(input logic [DataWidth-1:0] line,
                                                    input logic [FieldWidth-1:0] field);
    logic [(1 << FieldWidth)-1:0][MacWidth-1:0] fields;
    fields = $bits(fields)'(line);
    return fields[field];
  endfunction

  // the major below the minors is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MinorWidth-1:0] block_minor(input logic [DataWidth-1:0] line,
                                                        input logic [LinesPerPageWidth-1:0] j);
    logic [LinesPerPage-1:0][MinorWidth-1:0] minors;
    minors = line[DataWidth-1:MajorWidth];
    return minors[j];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LineIdxWidth-1:0] meta_line(input meta_id_t id,
                                                        input level_bases_t bases);
    tree_id_t tree;
    tree = id.id;
    if (id.is_mac) return bases[NumLevels] | LineIdxWidth'(id.id[MacRelWidth-1:0]);
    return bases[tree.level] | LineIdxWidth'(tree.index);
  endfunction

  // set of a tree line; levels are folded in so that a node and its blocks spread
  function automatic logic [LevelWidth+PageRelWidth-1:0] tree_set_hash(input tree_id_t id);
    return (LevelWidth + PageRelWidth)'(id.index ^ PageRelWidth'(id.level));
  endfunction

  // d21 pad input of a node or counter block
  function automatic logic [BlockWidth-1:0] meta_pad_block(
      input logic [LineIdxWidth-1:0] line, input logic [NodeCounterWidth-1:0] counter);
    logic [BlockWidth-1:0] block;
    block = '0;
    block[7:0] = DomainMetaPad;
    block[8+:LineIdxWidth] = line;
    block[56+:NodeCounterWidth] = counter;
    return block;
  endfunction

endpackage
