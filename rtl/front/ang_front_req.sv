`include "ang_assert.svh"

// one address channel, from the port to its dispatch
module ang_front_req
  import ang_pkg::*;
  import ang_front_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // meta_cap belongs to the memory port
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                         cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                         s_valid_i,
  output logic                         s_ready_o,
  input  axi_ax_t                      s_i,
  output logic                         req_valid_o,
  input  logic                         req_ready_i,
  output front_req_t                   req_o,
  input  logic                         release_valid_i,
  input  logic       [SIdMaxWidth-1:0] release_id_i
);

  localparam int unsigned PageBaseWidth = AddrWidth - PageOffsetWidth;
  localparam int unsigned EndWidth = PageOffsetWidth + 3;
  localparam logic [AxiSizeWidth-1:0] MaxSize = AxiSizeWidth'(LineOffsetWidth);
  localparam logic [AxiLenWidth-1:0] MaxFixedLen = AxiLenWidth'(15);

  // burst geometry
  logic [AxiSizeWidth-1:0] size;
  logic [LineOffsetWidth-1:0] beat_mask, offset;
  logic [LineBeatsWidth-1:0] line_beats, first_room;
  logic [BeatCountWidth-1:0] beats, room_beats;
  // only the bits above a page show whether the burst leaves it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EndWidth-1:0] incr_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LinesPerPageWidth-1:0] wrap_span;
  logic incr_cross, wrap_legal, wrap_multi;

  assign size = (s_i.size > MaxSize) ? MaxSize : s_i.size;
  assign beat_mask = ~({LineOffsetWidth{1'b1}} << size);
  assign line_beats = LineBeatsWidth'(LineBytes) >> size;
  assign offset = s_i.addr[LineOffsetWidth-1:0];
  assign beats = burst_beats(s_i.len);

  // beats left in the first line, counted from the aligned first beat
  assign first_room = line_beats - LineBeatsWidth'(offset >> size);
  assign room_beats = (beats < BeatCountWidth'(first_room)) ? beats : BeatCountWidth'(first_room);

  // the last byte of an incr burst is the aligned start plus len beats, with
  // the beat's own low bits set
  assign incr_end = (EndWidth'({s_i.addr[PageOffsetWidth-1:LineOffsetWidth], offset & ~beat_mask}) +
                     (EndWidth'(s_i.len) << size)) | EndWidth'(beat_mask);
  assign incr_cross = (incr_end[EndWidth-1:PageOffsetWidth] != '0);

  // a legal wrap length is one less than a power of two, so the lines the
  // wrap spans form a mask and need no adder
  assign wrap_span = LinesPerPageWidth'((PageOffsetWidth'(s_i.len) << size) >> LineOffsetWidth);
  assign wrap_legal = (s_i.len == 8'd1 || s_i.len == 8'd3 || s_i.len == 8'd7 || s_i.len == 8'd15) &&
      ((offset & beat_mask) == '0);
  assign wrap_multi = (wrap_span != '0);

  logic [LinesPerPageWidth-1:0] step_mask;
  logic [BeatCountWidth-1:0] first_beats;
  logic legal;

  always_comb begin
    step_mask = '0;
    first_beats = beats;
    legal = (s_i.size <= MaxSize);
    unique case (s_i.burst)
      BurstFixed: legal = legal && (s_i.len <= MaxFixedLen);
      BurstIncr: begin
        step_mask = '1;
        first_beats = room_beats;
        legal = legal && !incr_cross;
      end
      BurstWrap: begin
        step_mask = wrap_span;
        if (wrap_multi) first_beats = room_beats;
        legal = legal && wrap_legal;
      end
      default: legal = 1'b0;
    endcase
  end

  // region compares
  // every region boundary is a multiple of 4 KiB and a legal burst stays in
  // its page, so the page number alone decides the region
  logic [PageBaseWidth-1:0] page, range_page, mask_page, meta_base, meta_limit, table_base;
  logic [PageBaseWidth-1:0] table_limit;
  logic range_on, in_range, meta_hit, table_hit;
  front_path_e path;
  axi_resp_e   refuse_resp;

  assign page = s_i.addr[AddrWidth-1:PageOffsetWidth];
  assign range_page = cfg_i.range_base[AddrWidth-1:PageOffsetWidth];
  assign mask_page = cfg_i.range_mask[AddrWidth-1:PageOffsetWidth];
  assign meta_base = cfg_i.meta_base[AddrWidth-1:PageOffsetWidth];
  assign meta_limit = cfg_i.meta_limit[AddrWidth-1:PageOffsetWidth];
  assign table_base = cfg_i.table_base[AddrWidth-1:PageOffsetWidth];
  assign table_limit = cfg_i.table_limit[AddrWidth-1:PageOffsetWidth];

  assign range_on = (cfg_i.range_log2 >= 6'(RangeLog2Min)) && (cfg_i.range_log2 <= 6'(RangeLog2Max));
  assign in_range = range_on && (((page ^ range_page) & ~mask_page) == '0);
  assign meta_hit = range_on && (page >= meta_base) && (page < meta_limit);
  assign table_hit = range_on && (page >= table_base) && (page < table_limit);

  always_comb begin
    path = PathBypass;
    refuse_resp = RespSlvErr;
    if (!legal) begin
      path = PathRefused;
      refuse_resp = RespDecErr;
    end else if (meta_hit || table_hit || (in_range && !cfg_i.enable)) begin
      path = PathRefused;
    end else if (in_range) begin
      path = PathProtected;
    end
  end

  // input slice
  // decoding before the slice applies the configuration of the acceptance
  // cycle and leaves the next cycle to the order check
  logic skid_ready, a_valid;
  front_req_t s_req, a_req;

  assign s_req = '{
      ax: s_i,
      epoch: cfg_i.epoch,
      path: path,
      refuse_resp: refuse_resp,
      first_beats: first_beats,
      line_beats: line_beats,
      step_mask: step_mask
    };

  ang_skid #(
    .Width($bits(front_req_t))
  ) u_skid (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(s_valid_i),
    .in_ready_o(skid_ready),
    .in_data_i(s_req),
    .out_valid_o(a_valid),
    .out_ready_i(req_ready_i && req_valid_o),
    .out_data_o(a_req)
  );

  // ready is held low in reset, yet stays free of flops so that a transfer
  // can be accepted in the first cycle after reset
  assign s_ready_o = skid_ready && rst_ni;

  // order check
  logic order_ok;

  ang_front_order u_order (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .check_valid_i(a_valid),
    .check_id_i(a_req.ax.id),
    .check_path_i(a_req.path),
    .check_ok_o(order_ok),
    .commit_i(req_valid_o && req_ready_i),
    .release_valid_i(release_valid_i),
    .release_id_i(release_id_i)
  );

  assign req_valid_o = a_valid && order_ok;
  assign req_o = a_req;

`ifndef ANG_SYNTHESIS
  logic [BeatCountWidth-1:0] a_beats;
  logic regions_aligned;

  assign a_beats = burst_beats(a_req.ax.len);

  assign regions_aligned = (cfg_i.meta_base[PageOffsetWidth-1:0] == '0) &&
      (cfg_i.meta_limit[PageOffsetWidth-1:0] == '0) &&
      (cfg_i.table_base[PageOffsetWidth-1:0] == '0) &&
      (cfg_i.table_limit[PageOffsetWidth-1:0] == '0);
`endif

  `ANG_ASSERT_HANDSHAKE(req_s, s_valid_i, s_ready_o, s_i)
  `ANG_ASSERT_HANDSHAKE(req_out, req_valid_o, req_ready_i, req_o)
  `ANG_ASSERT(req_first_beats_nonzero,
              a_valid && a_req.path != PathRefused |-> a_req.first_beats != '0)
  `ANG_ASSERT(req_first_beats_fit,
              a_valid && a_req.path != PathRefused |-> a_req.first_beats <= a_beats)
  `ANG_ASSERT(req_regions_page_aligned, range_on |-> regions_aligned)

endmodule
