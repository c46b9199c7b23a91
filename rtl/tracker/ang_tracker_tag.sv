`include "ang_assert.svh"

module ang_tracker_tag
  import ang_pkg::*;
  import ang_tracker_pkg::*;
#(
    parameter bit EnableTree = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // mac checks and tweaks of the trackers
    input  logic     check_valid_i,
    input  mac_req_t check_i,
    output logic     check_room_o,
    input  logic     tweak_valid_i,
    output logic     tweak_ready_o,
    input  pad_req_t tweak_i,

    // write-once and table tags of committed lines
    input  logic     commit_tag_valid_i,
    output logic     commit_tag_ready_o,
    input  mac_req_t commit_tag_i,

    // carter-wegman tags, which go to the mac ahead of the rest
    input  logic     ctr_mac_valid_i,
    output logic     ctr_mac_ready_o,
    input  mac_req_t ctr_mac_i,
    output logic     ctr_mac_rsp_valid_o,

    output logic     mac_req_valid_o,
    input  logic     mac_req_ready_i,
    output mac_req_t mac_req_o,
    input  logic     mac_rsp_valid_i,
    // the value goes on to the pad lane, so the truncated tag is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mac_rsp_t mac_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     pad_req_valid_o,
    input  logic     pad_req_ready_i,
    output pad_req_t pad_req_o,
    input  logic     pad_rsp_valid_i,
    input  pad_rsp_t pad_rsp_i,

    // line of a commit tag, held by its line lock
    output logic [LockIdxWidth-1:0] info_entry_o,
    input  logic [LineIdxWidth-1:0] info_line_i,

    // written flags of the commit records
    input logic [NumLocks-1:0] flags_valid_i,
    input logic [NumLocks-1:0] written_i,

    // tags for the tree: counter-mode commits and, with the tree, write-once lines
    input  logic                          ctr_store_valid_i,
    output logic                          ctr_store_ready_o,
    input  mac_store_t                    ctr_store_i,
    input  logic       [LockIdxWidth-1:0] ctr_store_lock_i,
    output logic                          mac_store_valid_o,
    input  logic                          mac_store_ready_i,
    output mac_store_t                    mac_store_o,
    output logic                          store_fire_o,
    output logic       [LockIdxWidth-1:0] store_lock_o,

    // written flags to clear, of write-once lines whose line write failed
    input  logic                    clear_valid_i,
    output logic                    clear_ready_o,
    input  logic [LockIdxWidth-1:0] clear_lock_i,
    input  logic [LineIdxWidth-1:0] clear_line_i,

    output logic        meta_wr_req_valid_o,
    input  logic        meta_wr_req_ready_i,
    output mem_wr_req_t meta_wr_req_o
);

  localparam int unsigned PadCountWidth = $clog2(PadFifoDepth + 1);
  localparam int unsigned MetaCountWidth = $clog2(MetaFifoDepth + 1);

  typedef struct packed {
    logic [PadTagWidth-1:0] tag;
    logic [BlockWidth-1:0]  value;
  } pad_entry_t;

  typedef struct packed {
    logic [LockIdxWidth-1:0] lock;
    logic [LineIdxWidth-1:0] line;
    logic [LineIdxWidth-1:0] mac_line;
    logic [2:0] slot;
    logic [MacWidth-1:0] tag56;
  } meta_entry_t;

  typedef struct packed {
    logic [LockIdxWidth-1:0] lock;
    logic [LineIdxWidth-1:0] line;
    logic [LineIdxWidth-1:0] mac_line;
  } commit_line_t;

  // mac requests, checks first

  localparam int unsigned MacQueueDepth = 3;
  localparam int unsigned MacCountWidth = $clog2(MacQueueDepth + 1);

  logic mac_in_valid, mac_in_ready;
  logic queue_out_valid, queue_out_ready, queue_held_q, ctr_pick;
  mac_req_t queue_out;
  mac_req_t mac_in;
  logic [MacCountWidth-1:0] mac_count;
  logic [PadCountWidth:0] pad_used_q;
  logic [MetaCountWidth:0] meta_used_q;
  logic pad_fifo_push, pad_fifo_valid, pad_fifo_pop;
  pad_entry_t pad_fifo_in, pad_fifo_head;
  logic meta_fifo_push, meta_fifo_valid, meta_fifo_pop;
  meta_entry_t meta_fifo_in, meta_fifo_head;
  logic commit_mac_push;

  assign commit_tag_ready_o = !check_valid_i && mac_in_ready
                              && (32'(pad_used_q) + 1 <= PadFifoDepth)
                              && (32'(meta_used_q) < MetaFifoDepth);
  assign commit_mac_push = commit_tag_valid_i && commit_tag_ready_o;

  assign mac_in_valid = check_valid_i || commit_mac_push;
  assign mac_in = check_valid_i ? check_i : commit_tag_i;

  ang_fifo #(
      .Width($bits(mac_req_t)),
      .Depth(MacQueueDepth)
  ) u_mac_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(mac_in_valid),
      .push_ready_o(mac_in_ready),
      .push_data_i(mac_in),
      .pop_valid_o(queue_out_valid),
      .pop_ready_i(queue_out_ready),
      .pop_data_o(queue_out),
      .count_o(mac_count)
  );

  // a request shown and not taken is shown again, so the counter path waits
  // behind a held one
  assign ctr_pick = ctr_mac_valid_i && !queue_held_q;
  assign mac_req_valid_o = ctr_pick || queue_out_valid;
  assign mac_req_o = ctr_pick ? ctr_mac_i : queue_out;
  assign ctr_mac_ready_o = mac_req_ready_i && !queue_held_q;
  assign queue_out_ready = mac_req_ready_i && !ctr_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) queue_held_q <= 1'b0;
    else queue_held_q <= queue_out_valid && !ctr_pick && !mac_req_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_used_q  <= '0;
      meta_used_q <= '0;
    end else begin
      pad_used_q <= pad_used_q + (PadCountWidth + 1)'(mac_in_valid)
                    - (PadCountWidth + 1)'(pad_fifo_pop);
      meta_used_q <= meta_used_q + (MetaCountWidth + 1)'(commit_mac_push)
                     - (MetaCountWidth + 1)'(meta_fifo_pop);
    end
  end

  // a check launched now reaches the queue next cycle and must find room there,
  // after at most one other push. the room is judged from registers alone to
  // keep the launch choice short
  assign check_room_o = (mac_count <= MacCountWidth'(MacQueueDepth - 2))
                        && (32'(pad_used_q) + 2 <= PadFifoDepth);

  // pad lane, mac values before tweaks

  assign ctr_mac_rsp_valid_o = mac_rsp_valid_i
                               && (mac_rsp_i.tag[MacTagWidth-1-:2] == MacKindCounter);
  assign pad_fifo_push = mac_rsp_valid_i && !ctr_mac_rsp_valid_o;
  assign pad_fifo_in = '{
          tag: {
            (mac_rsp_i.tag[MacTagWidth-1-:2] == MacKindCommit) ? PadKindCommit : PadKindCheck,
            (PadTagWidth - 2)'(mac_rsp_i.tag[MacTagWidth-3:0])
          },
          value: mac_rsp_i.value
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(pad_entry_t)),
      .Depth(PadFifoDepth)
  ) u_pad_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(pad_fifo_push),
      .push_ready_o(),
      .push_data_i(pad_fifo_in),
      .pop_valid_o(pad_fifo_valid),
      .pop_ready_i(pad_fifo_pop),
      .pop_data_o(pad_fifo_head),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // tweaks and counter-mode pads wait in a register slice, so the pad
  // register loads from registers alone and the trackers' tweak pick sees a
  // registered ready
  logic tweak_valid, tweak_take;
  pad_req_t tweak;

  ang_skid #(
      .Width($bits(pad_req_t))
  ) u_tweak_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(tweak_valid_i),
      .in_ready_o(tweak_ready_o),
      .in_data_i(tweak_i),
      .out_valid_o(tweak_valid),
      .out_ready_i(tweak_take),
      .out_data_o(tweak)
  );

  logic pad_valid_q, pad_load;
  pad_req_t pad_q;

  assign pad_load = !pad_valid_q || pad_req_ready_i;
  assign pad_fifo_pop = pad_load && pad_fifo_valid;
  assign tweak_take = pad_load && !pad_fifo_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_valid_q <= 1'b0;
    end else if (pad_load) begin
      pad_valid_q <= pad_fifo_valid || tweak_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pad_load) begin
      if (pad_fifo_valid) begin
        pad_q <= '{
            key_sel: PadKeyIntegrity,
            key_id: '0,
            block: pad_fifo_head.value,
            tag: pad_fifo_head.tag
        };
      end else begin
        pad_q <= tweak;
      end
    end
  end

  assign pad_req_valid_o = pad_valid_q;
  assign pad_req_o = pad_q;

  // mac line writes

  // a commit tag's line and mac line are looked up when its pad request
  // leaves, so the pad lane's response reaches neither the lock table nor the
  // address adder. the pad lane returns blocks under Ki in the order they were
  // issued, so the response takes the oldest entry
  localparam int unsigned CommitLineDepth = 16;
  localparam int unsigned CommitLineCountWidth = $clog2(CommitLineDepth + 1);

  logic commit_line_push, commit_line_valid;
  logic [CommitLineCountWidth-1:0] commit_line_count;
  commit_line_t commit_line_in, commit_line_head;

  assign commit_line_push = pad_req_valid_o && pad_req_ready_i
                            && (pad_q.tag[PadTagWidth-1-:2] == PadKindCommit);
  assign info_entry_o = LockIdxWidth'(pad_q.tag);
  assign commit_line_in = '{
          lock: LockIdxWidth'(pad_q.tag),
          line: info_line_i,
          mac_line: mac_line(cfg_i, info_line_i)
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(commit_line_t)),
      .Depth(CommitLineDepth)
  ) u_commit_line (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(commit_line_push),
      .push_ready_o(),
      .push_data_i(commit_line_in),
      .pop_valid_o(commit_line_valid),
      .pop_ready_i(meta_fifo_push),
      .pop_data_o(commit_line_head),
      .count_o(commit_line_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign meta_fifo_push = pad_rsp_valid_i && (pad_rsp_i.tag[PadTagWidth-1-:2] == PadKindCommit);
  assign meta_fifo_in = '{
          lock: commit_line_head.lock,
          line: commit_line_head.line,
          mac_line: commit_line_head.mac_line,
          slot: commit_line_head.line[2:0],
          tag56: trunc56(pad_rsp_i.block)
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(meta_entry_t)),
      .Depth(MetaFifoDepth)
  ) u_meta_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(meta_fifo_push),
      .push_ready_o(),
      .push_data_i(meta_fifo_in),
      .pop_valid_o(meta_fifo_valid),
      .pop_ready_i(meta_fifo_pop),
      .pop_data_o(meta_fifo_head),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // flag clears wait in a register and go ahead of the tag writes, except
  // behind a tag write that was shown and not taken
  logic clear_valid_q, clear_show, clear_held_q, meta_held_q;
  logic [LockIdxWidth-1:0] clear_lock_q;
  logic [LineIdxWidth-1:0] clear_line_q;
  logic [2:0] meta_k, clear_k;

  assign clear_ready_o = !clear_valid_q;
  assign clear_show = !EnableTree && clear_valid_q && (clear_held_q || !meta_held_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_valid_q <= 1'b0;
      clear_held_q  <= 1'b0;
      meta_held_q   <= 1'b0;
    end else begin
      if (clear_valid_i) clear_valid_q <= 1'b1;
      else if (clear_show && meta_wr_req_ready_i) clear_valid_q <= 1'b0;
      clear_held_q <= clear_show && !meta_wr_req_ready_i;
      meta_held_q  <= !EnableTree && meta_fifo_valid && !clear_show && !meta_wr_req_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_valid_i) begin
      clear_lock_q <= clear_lock_i;
      clear_line_q <= clear_line_i;
    end
  end

  assign meta_k = meta_fifo_head.slot;
  assign clear_k = clear_line_q[2:0];

  always_comb begin
    meta_wr_req_o.data = '0;
    meta_wr_req_o.strb = '0;
    if (clear_show) begin
      meta_wr_req_o.tag = EngineTagWidth'(clear_lock_q);
      meta_wr_req_o.line = mac_line(cfg_i, clear_line_q);
      meta_wr_req_o.strb[FlagByte+32'(clear_k)] = 1'b1;
    end else begin
      meta_wr_req_o.tag = EngineTagWidth'(meta_fifo_head.lock);
      meta_wr_req_o.line = meta_fifo_head.mac_line;
      meta_wr_req_o.data[MacWidth*meta_k+:MacWidth] = meta_fifo_head.tag56;
      meta_wr_req_o.strb[7*meta_k+:7] = '1;
      if (flags_valid_i[meta_fifo_head.lock]) begin
        meta_wr_req_o.data[8*(FlagByte+32'(meta_k))] = written_i[meta_fifo_head.lock];
        meta_wr_req_o.strb[FlagByte+32'(meta_k)] = 1'b1;
      end
    end
  end

  // with the tree the tags of write-once lines go to the tree, so the mac
  // lines are never written here
  logic store_held_q, store_pick_ctr;

  assign meta_wr_req_valid_o = !EnableTree && (meta_fifo_valid || clear_show);
  assign store_pick_ctr = ctr_store_valid_i && !store_held_q;
  assign mac_store_valid_o = store_pick_ctr || (EnableTree && meta_fifo_valid);
  assign mac_store_o = store_pick_ctr ? ctr_store_i : '{
          line: meta_fifo_head.line,
          mac: meta_fifo_head.tag56
      };
  assign ctr_store_ready_o = mac_store_ready_i && !store_held_q;
  assign store_fire_o = mac_store_valid_o && mac_store_ready_i;
  assign store_lock_o = store_pick_ctr ? ctr_store_lock_i : meta_fifo_head.lock;
  assign meta_fifo_pop = meta_fifo_valid
                         && (EnableTree ? (mac_store_ready_i && !store_pick_ctr)
                                        : (meta_wr_req_ready_i && !clear_show));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) store_held_q <= 1'b0;
    else store_held_q <= EnableTree && meta_fifo_valid && !store_pick_ctr && !mac_store_ready_i;
  end

  `ANG_ASSERT(crypto_pad_no_overflow,
              pad_fifo_push |-> pad_used_q <= (PadCountWidth + 1)'(PadFifoDepth))
  `ANG_ASSERT(crypto_meta_no_overflow,
              meta_fifo_push |-> meta_used_q <= (MetaCountWidth + 1)'(MetaFifoDepth))
  `ANG_ASSERT(crypto_commit_line_room,
              commit_line_push |-> commit_line_count < CommitLineCountWidth'(CommitLineDepth))
  `ANG_ASSERT(
      crypto_commit_line_order,
      meta_fifo_push |-> commit_line_valid && commit_line_head.lock == LockIdxWidth'(pad_rsp_i.tag))
  `ANG_ASSERT(crypto_check_has_room, check_valid_i |-> mac_in_ready)
  `ANG_ASSERT_HANDSHAKE(crypto_commit_tag, commit_tag_valid_i, commit_tag_ready_o, commit_tag_i)
  `ANG_ASSERT_HANDSHAKE(crypto_meta_wr_req, meta_wr_req_valid_o, meta_wr_req_ready_i, meta_wr_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_pad_req, pad_req_valid_o, pad_req_ready_i, pad_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_mac_req, mac_req_valid_o, mac_req_ready_i, mac_req_o)
  `ANG_ASSERT_HANDSHAKE(crypto_mac_store, mac_store_valid_o, mac_store_ready_i, mac_store_o)
  `ANG_ASSERT(crypto_no_meta_write_with_tree, !EnableTree || !meta_wr_req_valid_o)
  `ANG_ASSERT(crypto_clear_register_free, clear_valid_i |-> clear_ready_o)

endmodule
