package ang_tracker_pkg;

  import ang_pkg::*;

  // one index space with user reads, internal reads, user writes and internal writes
  localparam int unsigned NumTrackers = NumReadTrackers + NumWriteTrackers;
  localparam int unsigned TrackerIdxWidth = $clog2(NumTrackers);
  localparam int unsigned FirstIntRead = NumUserReads;
  localparam int unsigned FirstWrite = NumReadTrackers;
  localparam int unsigned FirstIntWrite = NumReadTrackers + NumUserWrites;
  localparam int unsigned BufferIdxWidth = $clog2(NumWriteTrackers);

  // lock entries of each pool, and the user entries that writes may hold,
  // which leaves one for every user read
  localparam int unsigned FirstWalkLock = LockUserEntries;
  localparam int unsigned FirstSweepLock = FirstWalkLock + LockWalkEntries;
  localparam int unsigned FirstCmdLock = FirstSweepLock + LockSweepEntries;
  localparam int unsigned LockWriteCap = LockUserEntries - NumUserReads;
  localparam int unsigned NumLockRelease = 4;
  localparam int unsigned NumFree = 3;

  localparam int unsigned BurstIdxWidth = $clog2(BOrderDepth);

  // line k of a mac line keeps its written flag in bit 0 of byte FlagByte + k
  localparam int unsigned FlagByte = 56;

  // completion timeline, long enough for an aes-256 lane result
  localparam int unsigned SlotDepth = lane_latency(1'b1) + 1;

  // a keystream pick held this many cycles takes the data lanes from the step
  // and the port. it then waits only for the result cycles of aes-256 lines
  // launched before, so it launches within KeystreamWaitMax cycles of its pick
  localparam int unsigned KeystreamWaitLimit = 4;
  localparam int unsigned KeystreamWaitMax =
      KeystreamWaitLimit + lane_latency(1'b1) - lane_latency(1'b0);
  localparam int unsigned KeystreamWaitWidth = $clog2(KeystreamWaitMax + 2);

  // an aes-128 lane step that has held its turn this many cycles is chosen in
  // every cycle it could launch, and no aes-256 lane issue is made but a
  // keystream pick that has waited its own limit. the aes-256 results issued
  // before take 4 more cycles to pass, the choice ahead of the launch one, and
  // a keystream pick and a completion gap at most 3, so a delivery or merge
  // launches within ShortWaitMax cycles of taking its turn
  localparam int unsigned ShortWaitLimit = 4;
  localparam int unsigned ShortWaitMax =
      ShortWaitLimit + lane_latency(1'b1) - lane_latency(1'b0) + 4;

  // a commit's wait counts only cycles with queue room. once it is at the
  // limit every other commit launches only with two places free, so the queue
  // keeps room. it may then wait out the turn of the step that took over while
  // the queue was full and one free cycle, and then its own turn from the limit
  localparam int unsigned CommitWaitMax = ShortWaitMax + ShortWaitMax + 2;
  localparam int unsigned ShortWaitWidth = $clog2(CommitWaitMax + 2);

  // a completion without a lane that has waited this many cycles for its
  // slot leaves one lane issue cycle empty. a round is the wait for aes-256
  // results issued before and the gap's travel to the end of the timeline.
  // it may first wait out a round of the other kind and the travel time kept
  // clear after a plain step's gap
  localparam int unsigned CompletionWaitLimit = 2;
  localparam int unsigned CompletionRound = lane_latency(1'b1) - 1;
  localparam int unsigned CompletionWaitMax =
      CompletionWaitLimit + CompletionRound + lane_latency(1'b0) + CompletionRound;
  localparam int unsigned CompletionWaitWidth = $clog2(CompletionWaitMax + 2);
  localparam int unsigned GapTravel = lane_latency(1'b0) - 1;
  localparam int unsigned GapTravelWidth = $clog2(GapTravel + 1);

  // an aes-256 lane holds a commit in flight per cycle of its latency, all
  // with a place reserved
  localparam int unsigned CommitFifoDepth = lane_latency(1'b1) + 6;
  localparam int unsigned PadFifoDepth = 8;
  localparam int unsigned MetaFifoDepth = 16;
  localparam int unsigned ErrFifoDepth = 4;
  localparam int unsigned SweepQueueDepth = 2 ** IntTagWidth;

  typedef enum logic [1:0] {
    ClientUser  = 2'd0,
    ClientWalk  = 2'd1,
    ClientCmd   = 2'd2,
    ClientSweep = 2'd3
  } client_e;

  // a line operation between acceptance and its line lock
  typedef struct packed {
    logic [TrackerIdxWidth-1:0] idx;
    logic write;
    client_e client;
    int_op_e int_op;
    logic [IntTagWidth-1:0] int_tag;
    logic table_line;
    logic zero_fill;
    sweep_key_t key;
    logic epoch;
    logic [LineIdxWidth-1:0] line;
    logic [RobIdxWidth-1:0] rob;
    logic [BurstIdxWidth-1:0] burst;
  } hold_t;

  // tracker taken at acceptance, with the data of an internal write
  typedef struct packed {
    logic [TrackerIdxWidth-1:0] idx;
    logic user_write;
    logic int_write;
    logic [LineIdxWidth-1:0] line;
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
  } claim_t;

  // operation leaving its holding register with its line lock
  typedef struct packed {
    logic [TrackerIdxWidth-1:0] idx;
    client_e client;
    int_op_e int_op;
    logic [IntTagWidth-1:0] int_tag;
    logic table_line;
    logic zero_fill;
    sweep_key_t key;
    logic [LineIdxWidth-1:0] line;
    logic [RobIdxWidth-1:0] rob;
    logic [BurstIdxWidth-1:0] burst;
    logic epoch;
    logic [LockIdxWidth-1:0] lock;
    logic lock_wait;
  } start_t;

  // next step of a tracker
  typedef enum logic [3:0] {
    ActNone = 4'd0,
    ActFail = 4'd1,
    ActDeliverLane = 4'd2,
    ActDeliverPlain = 4'd3,
    ActMergeLane = 4'd4,
    ActMergePlain = 4'd5,
    ActCommitLane = 4'd6,
    ActCommitPlain = 4'd7,
    ActCheck = 4'd8,
    ActCtrCheck = 4'd10,
    ActCommitCtr = 4'd11
  } action_e;

  // what a timeline slot completes
  typedef enum logic [2:0] {
    EvNone = 3'd0,
    EvRead = 3'd1,
    EvIntRead = 3'd2,
    EvMerge = 3'd3,
    EvCommit = 3'd4,
    EvDrop = 3'd5
  } event_e;

  // where the slot's line comes from
  typedef enum logic [2:0] {
    SrcZero   = 3'd0,
    SrcLane   = 3'd1,
    SrcPark   = 3'd2,
    SrcBuffer = 3'd3,
    SrcPort   = 3'd4,
    SrcCtr    = 3'd5
  } source_e;

  typedef struct packed {
    event_e kind;
    source_e source;
    logic [TrackerIdxWidth-1:0] tracker;
    logic [LockIdxWidth-1:0] lock;
    logic [RobIdxWidth-1:0] rob;
    logic [BurstIdxWidth-1:0] burst;
    client_e client;
    logic [IntTagWidth-1:0] int_tag;
    err_type_e fault;
    logic [LineIdxWidth-1:0] line;
    logic key_valid;
    logic [KeyIdWidth-1:0] key_id;
    logic epoch;
    logic mac;
    logic table_line;
    logic [MajorWidth-1:0] major;
    logic [MinorWidth-1:0] minor;
    logic flags_valid;
    logic written;
    logic [StrbWidth-1:0] strb;
  } slot_t;

  // tag layouts on the shared units
  localparam logic [1:0] PadKindTweak = 2'd0;
  localparam logic [1:0] PadKindCheck = 2'd1;
  localparam logic [1:0] PadKindCommit = 2'd2;
  localparam logic [1:0] PadKindCounter = 2'd3;
  localparam logic [1:0] MacKindCheck = 2'd0;
  localparam logic [1:0] MacKindCommit = 2'd1;
  localparam logic [1:0] MacKindCounter = 2'd2;

  // counter-mode queues between the tag check and the completion slot
  localparam int unsigned CtrQueueDepth = 4;
  localparam int unsigned CtrDoneDepth = 4;
  localparam int unsigned StoreFifoDepth = 8;

  function automatic logic poison_of(input err_type_e fault);
    return fault inside {ErrDataMac, ErrTree, ErrDataRead, ErrMetaRead, ErrContained,
                         ErrKeyInvalid, ErrTableWalk};
  endfunction

  // failure action applies only to integrity failures
  function automatic logic contains(input err_type_e fault);
    return fault inside {ErrDataMac, ErrTree, ErrMetaRead};
  endfunction

  // integrity and memory failures, the only ones a command logs
  function automatic logic command_logged(input err_type_e fault);
    return fault inside {ErrDataMac, ErrTree, ErrDataRead, ErrMetaRead, ErrDataWrite,
                         ErrMetaWrite, ErrTableWalk};
  endfunction

  // a table line that fails its read is a table walk failure to the log
  function automatic err_type_e logged_type(input err_type_e fault, input logic table_line);
    if (table_line && fault inside {ErrDataMac, ErrDataRead, ErrMetaRead, ErrUninitialized}) begin
      return ErrTableWalk;
    end
    return fault;
  endfunction

  // internal operations that the command fence waits for. a table page's sweep
  // holds no key id and rewrites its lines unchanged, so its lines stay out
  function automatic logic fenced(input client_e client, input logic table_line);
    return (client != ClientUser) && !(client == ClientSweep && table_line);
  endfunction

  // block of a domain byte, the line index and the counters, as aes input
  function automatic logic [BlockWidth-1:0] counter_block(
      input logic [7:0] domain, input logic [LineIdxWidth-1:0] line,
      input logic [MajorWidth-1:0] major, input logic [MinorWidth-1:0] minor);
    return {1'b0, minor, major, 48'(line), domain};
  endfunction

  // address-bound block, with zero counters in the minimal build
  function automatic logic [BlockWidth-1:0] bound_block(
      input logic [LineIdxWidth-1:0] line, input logic table_line,
      input logic [MajorWidth-1:0] major, input logic [MinorWidth-1:0] minor);
    return counter_block(table_line ? DomainBoundTable : DomainBoundData, line, major, minor);
  endfunction

  // four keystream blocks of a counter-mode line
  function automatic logic [DataWidth-1:0] keystream_input(input logic [LineIdxWidth-1:0] line,
                                                           input logic [MajorWidth-1:0] major,
                                                           input logic [MinorWidth-1:0] minor);
    logic [DataWidth-1:0] blocks;
    for (int unsigned j = 0; j < BlocksPerLine; j++) begin
      blocks[BlockWidth*j+:BlockWidth] = counter_block(DomainKeystream + 8'(j), line, major, minor);
    end
    return blocks;
  endfunction

  // carter-wegman pad input of a counter-mode line or a table line
  function automatic logic [BlockWidth-1:0] pad_block(
      input logic [LineIdxWidth-1:0] line, input logic table_line,
      input logic [MajorWidth-1:0] major, input logic [MinorWidth-1:0] minor);
    return counter_block(table_line ? DomainTablePad : DomainDataPad, line, major, minor);
  endfunction

  // mac line of a data line, from the bases and the range mask only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LineIdxWidth-1:0] mac_line(input cfg_t cfg,
                                                       input logic [LineIdxWidth-1:0] line);
    logic [LineIdxWidth-1:0] offset;
    offset = line & cfg.range_mask[AddrWidth-1:LineOffsetWidth];
    return cfg.meta_base[AddrWidth-1:LineOffsetWidth] + (offset >> 3);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // entry state that chooses a tracker's requests and next step
  typedef struct packed {
    logic live;
    logic table_line;
    logic zero_fill;
    logic epoch;
    client_e client;
    int_op_e op;
    logic [IntTagWidth-1:0] int_tag;
    logic [LineIdxWidth-1:0] line;
    logic [RobIdxWidth-1:0] rob;
    logic [BurstIdxWidth-1:0] burst;
    logic [LockIdxWidth-1:0] lock;
    logic lock_wait;
    logic pol_pend;
    logic pol_out;
    logic pol_done;
    logic aes256;
    page_mode_e mode;
    logic [KeyIdWidth-1:0] key;
    logic key_valid;
    logic fail;
    err_type_e fault;
    logic rd_need;
    logic rd_out;
    logic here;
    logic tweak_out;
    logic tweak_done;
    logic ml_out;
    logic ml_done;
    logic check_busy;
    logic check_done;
    logic beats_done;
    logic merge_busy;
    logic merged;
    logic ctr_out;
    logic ctr_done;
    logic ctr_retry;
    logic sweep_skip;
    logic pad_out;
    logic pad_done;
    logic keystream_busy;
    logic keystream_done;
    logic [MajorWidth-1:0] major;
    logic [MinorWidth-1:0] minor;
    logic [StrbWidth-1:0] strb;
    logic full;
    logic none;
  } entry_state_t;

  // a tracker's own flags, all reset to zero
  typedef struct packed {
    logic valid;
    logic live;
    logic table_line;
    logic zero_fill;
    logic epoch;
    client_e client;
    int_op_e op;
    logic lock_wait;
    logic pol_pend;
    logic pol_out;
    logic pol_done;
    logic aes256;
    logic contain;
    page_mode_e mode;
    logic [KeyIdWidth-1:0] key;
    logic key_valid;
    logic fail;
    err_type_e fault;
    logic rd_need;
    logic rd_out;
    logic discard;
    logic here;
    logic tweak_out;
    logic tweak_done;
    logic ml_out;
    logic ml_done;
    logic ml_retry;
    logic ml_stale;
    logic check_busy;
    logic check_done;
    logic check_retry;
    logic merge_busy;
    logic merged;
    logic ctr_out;
    logic ctr_done;
    logic ctr_retry;
    logic ctr_failed;
    logic sweep_skip;
    logic read_retry;
    logic read_again;
    logic pad_out;
    logic pad_done;
    logic keystream_busy;
    logic keystream_done;
  } entry_flags_t;

endpackage
