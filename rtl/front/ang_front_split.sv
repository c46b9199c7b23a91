`include "ang_assert.svh"

// protected burst to line operations, one per cycle. The first is taken
// straight from the request, so a burst of one line costs no cycle here.
module ang_front_split
  import ang_pkg::*;
  import ang_front_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            req_valid_i,
  output logic                            req_ready_o,
  // a protected burst has no refusal response
  /* verilator lint_off UNUSEDSIGNAL */
  input  front_req_t                      req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                            line_valid_o,
  input  logic                            line_ready_i,
  output logic       [   SIdMaxWidth-1:0] line_id_o,
  output logic       [  LineIdxWidth-1:0] line_o,
  output logic       [BeatCountWidth-1:0] line_beats_o,
  output logic                            line_first_o,
  output logic                            line_last_o,
  output logic                            line_epoch_o
);

  logic busy_q;
  logic [SIdMaxWidth-1:0] id_q;
  logic epoch_q;
  logic [LineIdxWidth-1:0] line_d, line_q;
  logic [BeatCountWidth-1:0] left_d, left_q;
  logic [BeatCountWidth-1:0] beats_d, beats_q;
  logic [LineBeatsWidth-1:0] line_beats_q;
  logic [LinesPerPageWidth-1:0] step_q;

  logic [BeatCountWidth-1:0] req_beats, rest;
  logic [LineBeatsWidth-1:0] full_beats;
  logic take;

  assign req_beats = burst_beats(req_i.ax.len);

  // output
  always_comb begin
    if (busy_q) begin
      line_id_o = id_q;
      line_o = line_q;
      line_beats_o = beats_q;
      line_first_o = 1'b0;
      line_last_o = (beats_q == left_q);
      line_epoch_o = epoch_q;
    end else begin
      line_id_o = req_i.ax.id;
      line_o = req_i.ax.addr[AddrWidth-1:LineOffsetWidth];
      line_beats_o = req_i.first_beats;
      line_first_o = 1'b1;
      line_last_o = (req_i.first_beats == req_beats);
      line_epoch_o = req_i.epoch;
    end
  end

  assign line_valid_o = busy_q || req_valid_i;
  assign req_ready_o = !busy_q && line_ready_i;
  assign take = line_valid_o && line_ready_i;

  // following line
  assign full_beats = busy_q ? line_beats_q : req_i.line_beats;
  assign rest = busy_q ? left_q - beats_q : req_beats - req_i.first_beats;
  assign line_d = next_line(line_o, busy_q ? step_q : req_i.step_mask);
  assign left_d = rest;
  assign beats_d = (rest < BeatCountWidth'(full_beats)) ? rest : BeatCountWidth'(full_beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= 1'b0;
    else if (take) busy_q <= !line_last_o;
  end

  always_ff @(posedge clk_i) begin
    if (take && !line_last_o) begin
      line_q <= line_d;
      left_q <= left_d;
      beats_q <= beats_d;
    end
    if (req_valid_i && req_ready_o) begin
      id_q <= req_i.ax.id;
      epoch_q <= req_i.epoch;
      line_beats_q <= req_i.line_beats;
      step_q <= req_i.step_mask;
    end
  end

  `ANG_ASSERT_HANDSHAKE(split_line, line_valid_o, line_ready_i, {
                        line_id_o, line_o, line_beats_o, line_first_o, line_last_o, line_epoch_o})
  `ANG_ASSERT(split_beats_nonzero, line_valid_o |-> line_beats_o != '0)
  `ANG_ASSERT(split_beats_fit_line, busy_q |-> beats_q <= BeatCountWidth'(line_beats_q))
  `ANG_ASSERT(split_left_covers_beats, busy_q |-> left_q >= beats_q)
  `ANG_ASSERT(split_request_protected, req_valid_i |-> req_i.path == PathProtected)
  `ANG_ASSERT(
    split_same_page,
    take && !line_last_o |-> line_d[LineIdxWidth-1:LinesPerPageWidth] == line_o[LineIdxWidth-1:LinesPerPageWidth])

endmodule
