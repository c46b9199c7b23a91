package ang_pkg;

  // bus and line geometry
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned DataWidth = 512;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineIdxWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned PageIdxWidth = AddrWidth - PageOffsetWidth;
  localparam int unsigned LinesPerPageWidth = PageOffsetWidth - LineOffsetWidth;
  localparam int unsigned BlockWidth = 128;
  localparam int unsigned BlocksPerLine = DataWidth / BlockWidth;

  // axi field widths
  localparam int unsigned SIdMaxWidth = 12;
  localparam int unsigned MIdMaxWidth = SIdMaxWidth + 2;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned AxiSizeWidth = 3;
  localparam int unsigned AxiCacheWidth = 4;
  localparam int unsigned AxiProtWidth = 3;
  localparam int unsigned AxiQosWidth = 4;
  localparam int unsigned BeatCountWidth = AxiLenWidth + 1;

  // apb
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // keys and cryptography
  localparam int unsigned NumKeys = 64;
  localparam int unsigned KeyIdWidth = 6;
  localparam int unsigned KeyWidth = 256;
  localparam int unsigned IntegrityKeyWidth = 128;
  localparam int unsigned Aes128Rounds = 10;
  localparam int unsigned Aes256Rounds = 14;
  localparam int unsigned MacWidth = 56;
  localparam int unsigned MajorWidth = 64;
  localparam int unsigned MinorWidth = 7;
  localparam int unsigned NodeCounterWidth = 56;

  // domain bytes of aes input blocks
  localparam logic [7:0] DomainKeystream = 8'h10;
  localparam logic [7:0] DomainDataPad = 8'h20;
  localparam logic [7:0] DomainMetaPad = 8'h21;
  localparam logic [7:0] DomainBoundData = 8'h30;
  localparam logic [7:0] DomainBoundTable = 8'h31;
  localparam logic [7:0] DomainTablePad = 8'h22;

  // trackers and tables
  localparam int unsigned NumUserReads = 64;
  localparam int unsigned NumUserWrites = 32;
  localparam int unsigned NumIntReads = 8;
  localparam int unsigned NumIntWrites = 8;
  localparam int unsigned NumReadTrackers = NumUserReads + NumIntReads;
  localparam int unsigned NumWriteTrackers = NumUserWrites + NumIntWrites;
  localparam int unsigned ReadTrackerIdxWidth = $clog2(NumReadTrackers);
  localparam int unsigned WriteTrackerIdxWidth = $clog2(NumWriteTrackers);
  localparam int unsigned RobDepth = 96;
  localparam int unsigned RobIdxWidth = $clog2(RobDepth);
  // line lock entries, in pools of user operations, walks, sweep lines and
  // commands. a committed write carries its entry as its memory write tag
  localparam int unsigned LockUserEntries = 184;
  localparam int unsigned LockWalkEntries = 8;
  localparam int unsigned LockSweepEntries = 32;
  localparam int unsigned LockCmdEntries = 32;
  localparam int unsigned NumLocks =
      LockUserEntries + LockWalkEntries + LockSweepEntries + LockCmdEntries;
  localparam int unsigned LockIdxWidth = $clog2(NumLocks);
  localparam int unsigned NumMemWriteIds = 96;
  localparam int unsigned BOrderDepth = 128;
  localparam int unsigned NumWalks = 4;
  localparam int unsigned PageCacheEntries = 64;
  localparam int unsigned PolicyCacheEntries = 16;
  localparam int unsigned CmdQueueDepth = 8;
  localparam int unsigned ErrLogDepth = 16;

  // tags carried through shared units
  localparam int unsigned TrackerTagWidth = 8;
  localparam int unsigned LaneTagWidth = TrackerTagWidth + 1;
  localparam int unsigned PadTagWidth = TrackerTagWidth + 3;
  localparam int unsigned MacTagWidth = TrackerTagWidth + 2;
  localparam int unsigned PolicyTagWidth = TrackerTagWidth + 1;
  localparam int unsigned EngineTagWidth = 8;
  localparam int unsigned IntTagWidth = 4;

  // fixed latencies, counted from the request handshake to the result
  localparam int unsigned MacLatency = 2;

  function automatic int unsigned lane_latency(input logic aes256);
    return aes256 ? Aes256Rounds : Aes128Rounds;
  endfunction

  function automatic int unsigned pad_latency(input logic aes256);
    return (aes256 ? Aes256Rounds : Aes128Rounds) + 1;
  endfunction

  typedef enum logic [1:0] {
    ModeBypass = 2'd0,
    ModeXts = 2'd1,
    ModeCounter = 2'd2,
    ModeWriteOnce = 2'd3
  } page_mode_e;

  typedef enum logic [1:0] {
    RespOkay = 2'd0,
    RespExOkay = 2'd1,
    RespSlvErr = 2'd2,
    RespDecErr = 2'd3
  } axi_resp_e;

  typedef enum logic [1:0] {
    BurstFixed = 2'd0,
    BurstIncr = 2'd1,
    BurstWrap = 2'd2,
    BurstReserved = 2'd3
  } axi_burst_e;

  typedef enum logic [3:0] {
    CmdNone = 4'd0,
    CmdPageInitFirst = 4'd1,
    CmdPageInitNext = 4'd2,
    CmdTableRead = 4'd3,
    CmdTableWrite = 4'd4,
    CmdInvalidatePages = 4'd5,
    CmdInvalidatePolicies = 4'd6,
    CmdKeyRetire = 4'd7
  } cmd_op_e;

  typedef enum logic [3:0] {
    ErrNone = 4'd0,
    ErrDataMac = 4'd1,
    ErrTree = 4'd2,
    ErrDataRead = 4'd3,
    ErrMetaRead = 4'd4,
    ErrDataWrite = 4'd5,
    ErrMetaWrite = 4'd6,
    ErrContained = 4'd7,
    ErrKeyInvalid = 4'd8,
    ErrWriteOnce = 4'd9,
    ErrModeDenied = 4'd10,
    ErrPolicyDisabled = 4'd11,
    ErrUninitialized = 4'd12,
    ErrTableWalk = 4'd13,
    ErrKeySize = 4'd14
  } err_type_e;

  // axi channels, ids zero-extended to the internal width
  typedef struct packed {
    logic [SIdMaxWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0] len;
    logic [AxiSizeWidth-1:0] size;
    axi_burst_e burst;
    logic lock;
    logic [AxiCacheWidth-1:0] cache;
    logic [AxiProtWidth-1:0] prot;
    logic [AxiQosWidth-1:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [SIdMaxWidth-1:0] id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    logic [SIdMaxWidth-1:0] id;
    logic [DataWidth-1:0] data;
    axi_resp_e resp;
    logic last;
  } axi_r_t;

  // manager side, with the class tag above the initiator or engine id
  typedef struct packed {
    logic [MIdMaxWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0] len;
    logic [AxiSizeWidth-1:0] size;
    axi_burst_e burst;
    logic lock;
    logic [AxiCacheWidth-1:0] cache;
    logic [AxiProtWidth-1:0] prot;
    logic [AxiQosWidth-1:0] qos;
  } maxi_ax_t;

  typedef struct packed {
    logic [MIdMaxWidth-1:0] id;
    axi_resp_e resp;
  } maxi_b_t;

  typedef struct packed {
    logic [MIdMaxWidth-1:0] id;
    logic [DataWidth-1:0] data;
    axi_resp_e resp;
    logic last;
  } maxi_r_t;

  // configuration from the register block, held stable while enabled
  typedef struct packed {
    logic enable;
    logic [AddrWidth-1:0] range_base;
    logic [AddrWidth-1:0] range_mask;
    logic [5:0] range_log2;
    logic [AddrWidth-1:0] meta_base;
    logic [AddrWidth-1:0] meta_limit;
    logic [AddrWidth-1:0] table_base;
    logic [AddrWidth-1:0] table_limit;
    logic [3:0] meta_cap;
    logic epoch;
  } cfg_t;

  // front to tracker: one protected line operation
  typedef struct packed {
    logic [SIdMaxWidth-1:0] id;
    logic [LineIdxWidth-1:0] line;
    logic [BeatCountWidth-1:0] beats;
    logic last;
    logic epoch;
  } rd_line_t;

  typedef struct packed {
    logic [SIdMaxWidth-1:0] id;
    logic [LineIdxWidth-1:0] line;
    logic first;
    logic last;
    logic epoch;
  } wr_line_t;

  // write beats of the oldest write line op that still takes data
  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    logic last;
  } wr_beat_t;

  // tracker to front: one line of read data, sent as beats
  typedef struct packed {
    logic [SIdMaxWidth-1:0] id;
    logic [DataWidth-1:0] data;
    axi_resp_e resp;
    logic poison;
    logic [BeatCountWidth-1:0] beats;
    logic last;
  } prot_r_t;

  typedef struct packed {
    logic [SIdMaxWidth-1:0] id;
    axi_resp_e resp;
  } prot_b_t;

  // data lanes: issue in cycle c (key ram read), payload in cycle c+1
  typedef enum logic [1:0] {
    LaneXtsEncrypt = 2'd0,
    LaneXtsDecrypt = 2'd1,
    LaneEcbEncrypt = 2'd2
  } lane_op_e;

  typedef struct packed {
    lane_op_e op;
    logic [KeyIdWidth-1:0] key_id;
  } lane_issue_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [BlockWidth-1:0] tweak;
    logic [LaneTagWidth-1:0] tag;
  } lane_payload_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [LaneTagWidth-1:0] tag;
  } lane_result_t;

  // pad lane
  typedef enum logic {
    PadKeyTweak = 1'b0,
    PadKeyIntegrity = 1'b1
  } pad_key_e;

  typedef struct packed {
    pad_key_e key_sel;
    logic [KeyIdWidth-1:0] key_id;
    logic [BlockWidth-1:0] block;
    logic [PadTagWidth-1:0] tag;
  } pad_req_t;

  typedef struct packed {
    logic [BlockWidth-1:0] block;
    logic [PadTagWidth-1:0] tag;
  } pad_rsp_t;

  // key slots
  typedef struct packed {
    logic [KeyIdWidth-1:0] key_id;
    logic aes256;
    logic [KeyWidth-1:0] data_key;
    logic [KeyWidth-1:0] tweak_key;
  } key_load_t;

  // mac: value = ghash(line) ^ mask, tag56 = trunc56(value)
  typedef struct packed {
    logic [DataWidth-1:0] line;
    logic [BlockWidth-1:0] mask;
    logic [MacWidth-1:0] expected;
    logic [MacTagWidth-1:0] tag;
  } mac_req_t;

  typedef struct packed {
    logic [BlockWidth-1:0] value;
    logic [MacWidth-1:0] tag56;
    logic match;
    logic [MacTagWidth-1:0] tag;
  } mac_rsp_t;

  // policy lookups
  typedef struct packed {
    logic [PageIdxWidth-1:0] page;
    logic write;
    logic [PolicyTagWidth-1:0] tag;
  } pol_req_t;

  typedef struct packed {
    page_mode_e mode;
    logic key_valid;
    logic [KeyIdWidth-1:0] key_id;
    logic aes256;
    logic contain;
    err_type_e fault;
    logic [PolicyTagWidth-1:0] tag;
  } pol_rsp_t;

  typedef struct packed {
    logic pages;
    logic all;
    logic [AddrWidth-1:0] addr;
    logic [KeyIdWidth-1:0] key_id;
  } inval_req_t;

  // key of a page under sweep, copied from the write that overflowed it, so
  // that sweep lines need no policy lookup. a table page has none
  typedef struct packed {
    logic keyed;
    logic [KeyIdWidth-1:0] key_id;
    logic aes256;
    logic contain;
  } sweep_key_t;

  // internal line operations from walker, command engine and sweeper
  typedef enum logic [2:0] {
    IntRead = 3'd0,
    IntWrite = 3'd1,
    IntInitWrite = 3'd2,
    IntInitFirst = 3'd3,
    IntInitNext = 3'd4,
    IntSweepLine = 3'd5
  } int_op_e;

  typedef struct packed {
    int_op_e op;
    logic table_line;
    logic [LineIdxWidth-1:0] line;
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    sweep_key_t key;
    logic [IntTagWidth-1:0] tag;
  } int_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    err_type_e fault;
    logic [IntTagWidth-1:0] tag;
  } int_rsp_t;

  // memory port engine classes
  typedef enum logic [1:0] {
    ClassBypass = 2'd0,
    ClassData = 2'd1,
    ClassMeta = 2'd2,
    ClassReenc = 2'd3
  } mem_class_e;

  typedef struct packed {
    logic [EngineTagWidth-1:0] tag;
    logic [LineIdxWidth-1:0] line;
  } mem_rd_req_t;

  typedef struct packed {
    logic [EngineTagWidth-1:0] tag;
    logic [LineIdxWidth-1:0] line;
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
  } mem_wr_req_t;

  typedef struct packed {
    logic [EngineTagWidth-1:0] tag;
    logic [DataWidth-1:0] data;
    logic err;
  } mem_rd_rsp_t;

  typedef struct packed {
    logic [EngineTagWidth-1:0] tag;
    logic err;
  } mem_wr_rsp_t;

  // counter and mac operations of the tree
  typedef enum logic [2:0] {
    CtrRead = 3'd0,
    CtrIncrement = 3'd1,
    CtrSetWritten = 3'd2,
    CtrInitFirst = 3'd3,
    CtrInitNext = 3'd4,
    CtrSweepCommit = 3'd5
  } ctr_op_e;

  typedef struct packed {
    ctr_op_e op;
    logic [LineIdxWidth-1:0] line;
    logic retry;
    sweep_key_t key;
    logic [TrackerTagWidth-1:0] tag;
  } ctr_req_t;

  typedef struct packed {
    logic [MajorWidth-1:0] major;
    logic [MinorWidth-1:0] minor;
    logic [MacWidth-1:0] mac;
    logic unswept;
    err_type_e fault;
    logic [TrackerTagWidth-1:0] tag;
  } ctr_rsp_t;

  typedef struct packed {
    logic [LineIdxWidth-1:0] line;
    logic [MacWidth-1:0] mac;
  } mac_store_t;

  // sweep contexts of overflowed pages
  localparam int unsigned NumSweepCtx = 2;
  localparam int unsigned SweepCtxWidth = $clog2(NumSweepCtx);

  typedef struct packed {
    logic [SweepCtxWidth-1:0] ctx;
    logic [PageIdxWidth-1:0] page;
    sweep_key_t key;
  } sweep_start_t;

  typedef logic [NumSweepCtx-1:0][(1 << LinesPerPageWidth)-1:0] sweep_swept_t;

  // error events and the log
  typedef struct packed {
    err_type_e err_type;
    logic write;
    logic [AddrWidth-1:0] addr;
    logic key_valid;
    logic [KeyIdWidth-1:0] key_id;
    logic contain;
  } err_event_t;

  typedef struct packed {
    err_type_e err_type;
    logic write;
    logic [AddrWidth-1:0] addr;
    logic key_valid;
    logic [KeyIdWidth-1:0] key_id;
  } err_log_entry_t;

  // helpers
  function automatic logic [MacWidth-1:0] trunc56(input logic [BlockWidth-1:0] value);
    return value[MacWidth-1:0];
  endfunction

  function automatic logic [AddrWidth-1:0] line_addr(input logic [LineIdxWidth-1:0] line);
    return {line, {LineOffsetWidth{1'b0}}};
  endfunction

endpackage
