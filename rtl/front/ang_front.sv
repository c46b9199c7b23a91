`include "ang_assert.svh"

module ang_front
  import ang_pkg::*;
  import ang_front_pkg::*;
(
  input  logic     clk_i,
  // rst_ni also gates the s_axi readies
  /* verilator lint_off SYNCASYNCNET */
  input  logic     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  cfg_t     cfg_i,
  input  logic     s_aw_valid_i,
  output logic     s_aw_ready_o,
  input  axi_ax_t  s_aw_i,
  input  logic     s_w_valid_i,
  output logic     s_w_ready_o,
  input  axi_w_t   s_w_i,
  output logic     s_b_valid_o,
  input  logic     s_b_ready_i,
  output axi_b_t   s_b_o,
  input  logic     s_ar_valid_i,
  output logic     s_ar_ready_o,
  input  axi_ax_t  s_ar_i,
  output logic     s_r_valid_o,
  input  logic     s_r_ready_i,
  output axi_r_t   s_r_o,
  output logic     s_r_poison_o,
  output logic     byp_ar_valid_o,
  input  logic     byp_ar_ready_i,
  output axi_ax_t  byp_ar_o,
  output logic     byp_aw_valid_o,
  input  logic     byp_aw_ready_i,
  output axi_ax_t  byp_aw_o,
  output logic     byp_w_valid_o,
  input  logic     byp_w_ready_i,
  output axi_w_t   byp_w_o,
  input  logic     byp_r_valid_i,
  output logic     byp_r_ready_o,
  input  axi_r_t   byp_r_i,
  input  logic     byp_b_valid_i,
  output logic     byp_b_ready_o,
  input  axi_b_t   byp_b_i,
  output logic     rd_line_valid_o,
  input  logic     rd_line_ready_i,
  output rd_line_t rd_line_o,
  output logic     wr_line_valid_o,
  input  logic     wr_line_ready_i,
  output wr_line_t wr_line_o,
  output logic     wr_beat_valid_o,
  input  logic     wr_beat_ready_i,
  output wr_beat_t wr_beat_o,
  input  logic     prot_r_valid_i,
  output logic     prot_r_ready_o,
  input  prot_r_t  prot_r_i,
  input  logic     prot_b_valid_i,
  output logic     prot_b_ready_o,
  input  prot_b_t  prot_b_i,
  output logic     [1:0] epoch_busy_o
);

  // read requests
  logic ar_valid, ar_ready;
  front_req_t ar;
  logic r_release_valid;
  logic [SIdMaxWidth-1:0] r_release_id;

  ang_front_req u_ar_req (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg_i),
    .s_valid_i(s_ar_valid_i),
    .s_ready_o(s_ar_ready_o),
    .s_i(s_ar_i),
    .req_valid_o(ar_valid),
    .req_ready_i(ar_ready),
    .req_o(ar),
    .release_valid_i(r_release_valid),
    .release_id_i(r_release_id)
  );

  // read dispatch
  logic byp_ar_ready, rd_split_ready, rd_refuse_ready;

  always_comb begin
    unique case (ar.path)
      PathBypass: ar_ready = byp_ar_ready;
      PathProtected: ar_ready = rd_split_ready;
      default: ar_ready = rd_refuse_ready;
    endcase
  end

  ang_skid #(
    .Width($bits(axi_ax_t))
  ) u_byp_ar (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(ar_valid && (ar.path == PathBypass)),
    .in_ready_o(byp_ar_ready),
    .in_data_i(ar.ax),
    .out_valid_o(byp_ar_valid_o),
    .out_ready_i(byp_ar_ready_i),
    .out_data_o(byp_ar_o)
  );

  logic [SIdMaxWidth-1:0] rd_id;
  logic [LineIdxWidth-1:0] rd_line;
  logic [BeatCountWidth-1:0] rd_beats;
  logic rd_last, rd_epoch;

  ang_front_split u_rd_split (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_i(ar_valid && (ar.path == PathProtected)),
    .req_ready_o(rd_split_ready),
    .req_i(ar),
    .line_valid_o(rd_line_valid_o),
    .line_ready_i(rd_line_ready_i),
    .line_id_o(rd_id),
    .line_o(rd_line),
    .line_beats_o(rd_beats),
    /* verilator lint_off PINCONNECTEMPTY */
    .line_first_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .line_last_o(rd_last),
    .line_epoch_o(rd_epoch)
  );

  assign rd_line_o = '{
      id: rd_id,
      line: rd_line,
      beats: rd_beats,
      last: rd_last,
      epoch: rd_epoch
    };

  // write requests
  logic aw_valid, aw_ready;
  front_req_t aw;
  logic b_release_valid;
  logic [SIdMaxWidth-1:0] b_release_id;

  ang_front_req u_aw_req (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg_i),
    .s_valid_i(s_aw_valid_i),
    .s_ready_o(s_aw_ready_o),
    .s_i(s_aw_i),
    .req_valid_o(aw_valid),
    .req_ready_i(aw_ready),
    .req_o(aw),
    .release_valid_i(b_release_valid),
    .release_id_i(b_release_id)
  );

  // write dispatch
  // every write takes a routing entry, and a protected one also hands its
  // first line to the tracker in the same cycle
  logic route_ready, wr_split_ready, aw_protected;

  assign aw_protected = (aw.path == PathProtected);
  assign aw_ready = route_ready && (!aw_protected || wr_split_ready);

  logic [ SIdMaxWidth-1:0] wr_id;
  logic [LineIdxWidth-1:0] wr_line;
  logic wr_first, wr_last, wr_epoch;

  ang_front_split u_wr_split (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_i(aw_valid && aw_protected && route_ready),
    .req_ready_o(wr_split_ready),
    .req_i(aw),
    .line_valid_o(wr_line_valid_o),
    .line_ready_i(wr_line_ready_i),
    .line_id_o(wr_id),
    .line_o(wr_line),
    /* verilator lint_off PINCONNECTEMPTY */
    .line_beats_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .line_first_o(wr_first),
    .line_last_o(wr_last),
    .line_epoch_o(wr_epoch)
  );

  assign wr_line_o = '{
      id: wr_id,
      line: wr_line,
      first: wr_first,
      last: wr_last,
      epoch: wr_epoch
    };

  // w routing
  logic w_valid, w_ready, w_skid_ready;
  axi_w_t w;
  logic refused_b_valid, refused_b_ready;
  axi_b_t refused_b;
  route_entry_t route_push;

  assign route_push = '{
      path: aw.path,
      refuse_resp: aw.refuse_resp,
      line_breaks: (aw.step_mask != '0),
      ax: aw.ax
    };

  // w credit
  // a w beat is taken only once the aw of its burst has been accepted, and
  // the credit that says so is kept in a flop to leave wready registered
  localparam int unsigned WCreditWidth = 16;

  logic [WCreditWidth-1:0] w_credit_d, w_credit_q;
  logic w_open_q, aw_taken, w_taken;

  assign aw_taken = s_aw_valid_i && s_aw_ready_o;
  assign w_taken = s_w_valid_i && s_w_ready_o;
  assign w_credit_d = w_credit_q + (aw_taken ? WCreditWidth'(burst_beats(s_aw_i.len)) : '0) -
      WCreditWidth'(w_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_credit_q <= '0;
      w_open_q <= 1'b0;
    end else begin
      w_credit_q <= w_credit_d;
      w_open_q <= (w_credit_d != '0);
    end
  end

  ang_skid #(
    .Width($bits(axi_w_t))
  ) u_w_skid (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(s_w_valid_i && w_open_q),
    .in_ready_o(w_skid_ready),
    .in_data_i(s_w_i),
    .out_valid_o(w_valid),
    .out_ready_i(w_ready),
    .out_data_o(w)
  );

  assign s_w_ready_o = w_open_q && w_skid_ready && rst_ni;

  ang_front_wroute u_wroute (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(aw_valid && (!aw_protected || wr_split_ready)),
    .push_ready_o(route_ready),
    .push_i(route_push),
    .w_valid_i(w_valid),
    .w_ready_o(w_ready),
    .w_i(w),
    .byp_aw_valid_o(byp_aw_valid_o),
    .byp_aw_ready_i(byp_aw_ready_i),
    .byp_aw_o(byp_aw_o),
    .byp_w_valid_o(byp_w_valid_o),
    .byp_w_ready_i(byp_w_ready_i),
    .byp_w_o(byp_w_o),
    .beat_valid_o(wr_beat_valid_o),
    .beat_ready_i(wr_beat_ready_i),
    .beat_o(wr_beat_o),
    .refused_valid_o(refused_b_valid),
    .refused_ready_i(refused_b_ready),
    .refused_o(refused_b)
  );

  // responses
  ang_front_rmerge u_rmerge (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .prot_r_valid_i(prot_r_valid_i),
    .prot_r_ready_o(prot_r_ready_o),
    .prot_r_i(prot_r_i),
    .byp_r_valid_i(byp_r_valid_i),
    .byp_r_ready_o(byp_r_ready_o),
    .byp_r_i(byp_r_i),
    .refuse_valid_i(ar_valid && (ar.path == PathRefused)),
    .refuse_ready_o(rd_refuse_ready),
    .refuse_i('{id: ar.ax.id, len: ar.ax.len, resp: ar.refuse_resp}),
    .s_r_valid_o(s_r_valid_o),
    .s_r_ready_i(s_r_ready_i),
    .s_r_o(s_r_o),
    .s_r_poison_o(s_r_poison_o),
    .release_valid_o(r_release_valid),
    .release_id_o(r_release_id)
  );

  ang_front_bmerge u_bmerge (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .prot_b_valid_i(prot_b_valid_i),
    .prot_b_ready_o(prot_b_ready_o),
    .prot_b_i(prot_b_i),
    .byp_b_valid_i(byp_b_valid_i),
    .byp_b_ready_o(byp_b_ready_o),
    .byp_b_i(byp_b_i),
    .refused_valid_i(refused_b_valid),
    .refused_ready_o(refused_b_ready),
    .refused_i(refused_b),
    .s_b_valid_o(s_b_valid_o),
    .s_b_ready_i(s_b_ready_i),
    .s_b_o(s_b_o),
    .release_valid_o(b_release_valid),
    .release_id_o(b_release_id)
  );

`ifndef ANG_SYNTHESIS
  // bursts accepted and not yet answered
  logic [15:0] reads_open_q, writes_open_q;
  logic ar_accept, aw_accept, r_done, b_done;

  assign ar_accept = s_ar_valid_i && s_ar_ready_o;
  assign aw_accept = s_aw_valid_i && s_aw_ready_o;
  assign r_done = s_r_valid_o && s_r_ready_i && s_r_o.last;
  assign b_done = s_b_valid_o && s_b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open_q <= '0;
      writes_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 16'(ar_accept) - 16'(r_done);
      writes_open_q <= writes_open_q + 16'(aw_accept) - 16'(b_done);
    end
  end
`endif

  `ANG_ASSERT_HANDSHAKE(front_s_aw, s_aw_valid_i, s_aw_ready_o, s_aw_i)
  `ANG_ASSERT_HANDSHAKE(front_s_w, s_w_valid_i, s_w_ready_o, s_w_i)
  `ANG_ASSERT_HANDSHAKE(front_s_ar, s_ar_valid_i, s_ar_ready_o, s_ar_i)
  `ANG_ASSERT_HANDSHAKE(front_s_b, s_b_valid_o, s_b_ready_i, s_b_o)
  `ANG_ASSERT_HANDSHAKE(front_s_r, s_r_valid_o, s_r_ready_i, {s_r_o, s_r_poison_o})
  `ANG_ASSERT_HANDSHAKE(front_byp_ar, byp_ar_valid_o, byp_ar_ready_i, byp_ar_o)
  `ANG_ASSERT_HANDSHAKE(front_byp_aw, byp_aw_valid_o, byp_aw_ready_i, byp_aw_o)
  `ANG_ASSERT_HANDSHAKE(front_byp_w, byp_w_valid_o, byp_w_ready_i, byp_w_o)
  `ANG_ASSERT_HANDSHAKE(front_rd_line, rd_line_valid_o, rd_line_ready_i, rd_line_o)
  `ANG_ASSERT_HANDSHAKE(front_wr_line, wr_line_valid_o, wr_line_ready_i, wr_line_o)
  `ANG_ASSERT_HANDSHAKE(front_wr_beat, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o)
  `ANG_ASSERT(front_w_after_aw, w_taken |-> w_credit_q != '0)
  `ANG_ASSERT(front_w_credit_no_wrap, aw_taken |-> w_credit_q < {1'b0, {(WCreditWidth - 1) {1'b1}}})
  `ANG_ASSERT(front_rlast_answers_read, r_done |-> reads_open_q != '0)
  `ANG_ASSERT(front_b_answers_write, b_done |-> writes_open_q != '0)

  // requests of each epoch not yet handed to the tracker. A request is
  // counted from its s_axi handshake until it leaves the request stage, and
  // the split covers the lines of a burst after its first.
  localparam int unsigned PendingWidth = 4;

  logic [1:0][PendingWidth-1:0] pending_d, pending_q;

  always_comb begin
    pending_d = pending_q;
    for (int unsigned epoch = 0; epoch < 2; epoch++) begin
      pending_d[epoch] = pending_d[epoch]
                         + PendingWidth'(s_ar_valid_i && s_ar_ready_o && (cfg_i.epoch == epoch[0]))
                         + PendingWidth'(s_aw_valid_i && s_aw_ready_o && (cfg_i.epoch == epoch[0]))
                         - PendingWidth'(ar_valid && ar_ready && (ar.epoch == epoch[0]))
                         - PendingWidth'(aw_valid && aw_ready && (aw.epoch == epoch[0]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_q <= '0;
    else pending_q <= pending_d;
  end

  for (genvar epoch = 0; epoch < 2; epoch++) begin : gen_epoch_busy
    assign epoch_busy_o[epoch] = (pending_q[epoch] != '0)
        || (rd_line_valid_o && (rd_line_o.epoch == epoch[0]))
        || (wr_line_valid_o && (wr_line_o.epoch == epoch[0]));
  end

  `ANG_ASSERT(front_pending_no_wrap, pending_q[0] != '1 && pending_q[1] != '1)

endmodule
