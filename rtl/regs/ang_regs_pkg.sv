package ang_regs_pkg;

  import ang_pkg::*;

  // word offsets, byte offset >> 2
  localparam int unsigned RegWordWidth = ApbAddrWidth - 2;

  localparam logic [RegWordWidth-1:0] RegId = 10'h000;
  localparam logic [RegWordWidth-1:0] RegBuild = 10'h001;
  localparam logic [RegWordWidth-1:0] RegCtrl = 10'h002;
  localparam logic [RegWordWidth-1:0] RegStatus = 10'h003;
  localparam logic [RegWordWidth-1:0] RegPbaseLo = 10'h004;
  localparam logic [RegWordWidth-1:0] RegPbaseHi = 10'h005;
  localparam logic [RegWordWidth-1:0] RegRange = 10'h006;
  localparam logic [RegWordWidth-1:0] RegMbaseLo = 10'h008;
  localparam logic [RegWordWidth-1:0] RegMbaseHi = 10'h009;
  localparam logic [RegWordWidth-1:0] RegTbaseLo = 10'h00A;
  localparam logic [RegWordWidth-1:0] RegTbaseHi = 10'h00B;
  localparam logic [RegWordWidth-1:0] RegMdcap = 10'h00C;
  localparam logic [RegWordWidth-1:0] RegCtrsrcLo = 10'h00D;
  localparam logic [RegWordWidth-1:0] RegCtrsrcHi = 10'h00E;
  localparam logic [RegWordWidth-1:0] RegKeyK1 = 10'h010;
  localparam logic [RegWordWidth-1:0] RegKeyK2 = 10'h018;
  localparam logic [RegWordWidth-1:0] RegKeyCtrl = 10'h020;
  localparam logic [RegWordWidth-1:0] RegKeyStatus = 10'h021;
  localparam logic [RegWordWidth-1:0] RegIkeyCtrl = 10'h022;
  localparam logic [RegWordWidth-1:0] RegIkey = 10'h024;
  localparam logic [RegWordWidth-1:0] RegKeyValidLo = 10'h028;
  localparam logic [RegWordWidth-1:0] RegKeyValidHi = 10'h029;
  localparam logic [RegWordWidth-1:0] RegKeySizeLo = 10'h02A;
  localparam logic [RegWordWidth-1:0] RegKeySizeHi = 10'h02B;
  localparam logic [RegWordWidth-1:0] RegContainedLo = 10'h02C;
  localparam logic [RegWordWidth-1:0] RegContainedHi = 10'h02D;
  localparam logic [RegWordWidth-1:0] RegRetiredLo = 10'h02E;
  localparam logic [RegWordWidth-1:0] RegRetiredHi = 10'h02F;
  localparam logic [RegWordWidth-1:0] RegFailfastCount = 10'h030;
  localparam logic [RegWordWidth-1:0] RegRetryCount = 10'h031;
  localparam logic [RegWordWidth-1:0] RegCmdAddrLo = 10'h040;
  localparam logic [RegWordWidth-1:0] RegCmdAddrHi = 10'h041;
  localparam logic [RegWordWidth-1:0] RegCmdDataLo = 10'h042;
  localparam logic [RegWordWidth-1:0] RegCmdDataHi = 10'h043;
  localparam logic [RegWordWidth-1:0] RegCmdArg = 10'h044;
  localparam logic [RegWordWidth-1:0] RegCmdPush = 10'h045;
  localparam logic [RegWordWidth-1:0] RegCmdStatus = 10'h046;
  localparam logic [RegWordWidth-1:0] RegCmdResult = 10'h047;
  localparam logic [RegWordWidth-1:0] RegCmdRdataLo = 10'h048;
  localparam logic [RegWordWidth-1:0] RegCmdRdataHi = 10'h049;
  localparam logic [RegWordWidth-1:0] RegCmdPop = 10'h04A;
  localparam logic [RegWordWidth-1:0] RegErrStatus = 10'h060;
  localparam logic [RegWordWidth-1:0] RegErrOverflow = 10'h061;
  localparam logic [RegWordWidth-1:0] RegErrInfo = 10'h062;
  localparam logic [RegWordWidth-1:0] RegErrAddrLo = 10'h063;
  localparam logic [RegWordWidth-1:0] RegErrAddrHi = 10'h064;
  localparam logic [RegWordWidth-1:0] RegErrPop = 10'h065;
  localparam logic [RegWordWidth-1:0] RegIrqStatus = 10'h068;
  localparam logic [RegWordWidth-1:0] RegIrqEnable = 10'h069;

  localparam logic [ApbDataWidth-1:0] IdValue = 32'h414E_4701;

  // key staging
  localparam int unsigned KeyWords = KeyWidth / ApbDataWidth;
  localparam int unsigned IntegrityKeyWords = IntegrityKeyWidth / ApbDataWidth;

  // the protected and metadata bases keep address bits from 24 up
  localparam int unsigned BaseAlignWidth = 24;

  // protected range sizes, as RANGE.LOG2
  localparam logic [5:0] RangeLog2Min = 6'd24;
  localparam logic [5:0] RangeLog2Max = 6'd36;

  localparam logic [3:0] MdcapReset = 4'd8;

  // saturating status counters
  localparam int unsigned CountWidth = 16;
  // most events a count source can take in one cycle
  localparam int unsigned MaxCountStep = 2;

  // command queue
  localparam int unsigned CmdPtrWidth = $clog2(CmdQueueDepth) + 1;
  localparam int unsigned CmdDataWidth = 64;
  localparam int unsigned CmdMaskWidth = CmdDataWidth / 8;
  localparam int unsigned CmdCountWidth = $clog2(CmdQueueDepth + 1);

  typedef enum logic [3:0] {
    CodeOk = 4'd0,
    CodeNotReady = 4'd1,
    CodeBadArg = 4'd2,
    CodeRefused = 4'd3,
    CodeIntegrity = 4'd4,
    CodeMemory = 4'd5,
    CodeUninit = 4'd6
  } cmd_code_e;

  // one queue entry as pushed; a table read returns its doubleword in data
  typedef struct packed {
    logic [3:0] opcode;
    logic [AddrWidth-1:0] addr;
    logic [CmdDataWidth-1:0] data;
    logic [CmdMaskWidth-1:0] mask;
    logic [KeyIdWidth-1:0] key_id;
    logic all;
  } cmd_entry_t;

  // values the command engine takes from the configuration registers
  typedef struct packed {
    logic lock;
    logic range_legal;
    logic [AddrWidth-1:0] range_base;
    logic [AddrWidth-1:0] range_mask;
    logic [AddrWidth-1:0] table_base;
    logic [AddrWidth-1:0] page_table_size;
    logic [AddrWidth-1:0] table_size;
  } cmd_cfg_t;

  function automatic logic [ApbDataWidth-1:0] merge_bytes(input logic [ApbDataWidth-1:0] old_word,
                                                          input logic [ApbDataWidth-1:0] new_word,
                                                          input logic [3:0] strb);
    logic [ApbDataWidth-1:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  function automatic cmd_code_e fault_code(input err_type_e fault);
    unique case (fault)
      ErrNone: return CodeOk;
      ErrContained, ErrKeyInvalid, ErrWriteOnce, ErrModeDenied, ErrPolicyDisabled, ErrKeySize:
      return CodeRefused;
      ErrDataRead, ErrMetaRead, ErrDataWrite, ErrMetaWrite: return CodeMemory;
      ErrUninitialized: return CodeUninit;
      default: return CodeIntegrity;
    endcase
  endfunction

endpackage
