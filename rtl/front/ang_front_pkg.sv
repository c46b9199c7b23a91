package ang_front_pkg;

  import ang_pkg::*;

  // outstanding-id tables
  localparam int unsigned OrderEntries = 32;
  localparam int unsigned OrderCountWidth = 8;

  // queues
  localparam int unsigned RouteDepth = 8;
  localparam int unsigned RefuseDepth = 4;

  // legal values of cfg_t.range_log2, 16 MiB to 64 GiB
  localparam int unsigned RangeLog2Min = 24;
  localparam int unsigned RangeLog2Max = 36;

  // beats of one size that fit in a line, 1 to 64
  localparam int unsigned LineBeatsWidth = LineOffsetWidth + 1;

  typedef enum logic [1:0] {
    PathBypass = 2'd0,
    PathProtected = 2'd1,
    PathRefused = 2'd2
  } front_path_e;

  // decoded burst
  // step_mask holds the line index bits that advance from one line operation
  // to the next: all six for incr, the wrap bits for a wrap over several
  // lines, none for a burst inside one line
  typedef struct packed {
    axi_ax_t ax;
    logic epoch;
    front_path_e path;
    axi_resp_e refuse_resp;
    logic [BeatCountWidth-1:0] first_beats;
    logic [LineBeatsWidth-1:0] line_beats;
    logic [LinesPerPageWidth-1:0] step_mask;
  } front_req_t;

  typedef struct packed {
    front_path_e path;
    axi_resp_e refuse_resp;
    logic line_breaks;
    axi_ax_t ax;
  } route_entry_t;

  typedef struct packed {
    logic [SIdMaxWidth-1:0] id;
    logic [AxiLenWidth-1:0] len;
    axi_resp_e resp;
  } refused_rd_t;

  // r output slot, the beat on offer and the line it belongs to
  typedef struct packed {
    axi_r_t r;
    logic poison;
    logic line_last;
  } r_slot_t;

  function automatic logic [BeatCountWidth-1:0] burst_beats(input logic [AxiLenWidth-1:0] len);
    return BeatCountWidth'(len) + 1'b1;
  endfunction

  // next line of a burst inside its page
  function automatic logic [LineIdxWidth-1:0] next_line(input logic [LineIdxWidth-1:0] line,
                                                        input logic [LinesPerPageWidth-1:0] step);
    logic [LinesPerPageWidth-1:0] low;
    low = line[LinesPerPageWidth-1:0];
    return {line[LineIdxWidth-1:LinesPerPageWidth], (low & ~step) | ((low + 1'b1) & step)};
  endfunction

endpackage
