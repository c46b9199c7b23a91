`include "ang_assert.svh"

module ang_tracker_ctr
  import ang_pkg::*;
  import ang_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // keystreams from the data lanes and pads from the pad lane
    input logic                       keystream_write_i,
    input logic [TrackerIdxWidth-1:0] keystream_write_idx_i,
    input logic [      DataWidth-1:0] keystream_write_data_i,
    input logic                       pad_write_i,
    input logic [TrackerIdxWidth-1:0] pad_write_idx_i,
    input logic [     BlockWidth-1:0] pad_write_data_i,

    // a check or commit starts: stores read now, line data next cycle
    output logic                          room_o,
    input  logic                          start_valid_i,
    input  logic    [TrackerIdxWidth-1:0] start_idx_i,
    input  source_e                       start_source_i,
    input  logic                          start_commit_i,
    input  logic                          start_plain_i,
    input  logic    [       MacWidth-1:0] start_expected_i,
    input  slot_t                         start_slot_i,
    input  logic    [      DataWidth-1:0] port_data_i,
    input  logic    [      DataWidth-1:0] park_data_i,
    input  logic    [      DataWidth-1:0] buffer_data_i,

    output logic     mac_valid_o,
    input  logic     mac_ready_i,
    output mac_req_t mac_req_o,
    input  logic     mac_rsp_valid_i,
    // the hash value itself is not needed, only its compare and tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  mac_rsp_t mac_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // check outcome, a passed read gives up its lock and tracker here
    output logic                       result_valid_o,
    output logic [TrackerIdxWidth-1:0] result_idx_o,
    output logic                       result_match_o,
    output logic                       release_valid_o,
    output logic [   LockIdxWidth-1:0] release_entry_o,

    // completion slot
    input  logic                  slot_free_i,
    output logic                  slot_want_o,
    output logic                  insert_valid_o,
    output slot_t                 insert_slot_o,
    output logic  [DataWidth-1:0] data_o,

    // tags of committed lines for the tree
    output logic                          store_valid_o,
    input  logic                          store_ready_i,
    output mac_store_t                    store_o,
    output logic       [LockIdxWidth-1:0] store_lock_o,

    output logic [1:0] epoch_busy_o
);

  localparam int unsigned QueueCountWidth = $clog2(CtrQueueDepth + 1);
  localparam int unsigned DoneCountWidth = $clog2(CtrDoneDepth + 1);
  localparam int unsigned StoreCountWidth = $clog2(StoreFifoDepth + 1);
  localparam int unsigned EpochCountWidth = 4;

  typedef struct packed {
    logic [DataWidth-1:0] mac_line;
    logic [BlockWidth-1:0] pad;
    logic [MacWidth-1:0] expected;
    logic [DataWidth-1:0] data;
    logic commit;
    slot_t slot;
  } candidate_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic commit;
    slot_t slot;
  } flight_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    slot_t slot;
  } done_t;

  typedef struct packed {
    logic [LockIdxWidth-1:0] lock;
    mac_store_t store;
  } store_t;

  // keystream and pad stores, one word per tracker

  logic [ DataWidth-1:0] keystream_read_data;
  logic [BlockWidth-1:0] pad_read_data;

  ang_ram_1r1w #(
      .Depth(NumTrackers),
      .Width(DataWidth)
  ) u_keystream (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_en_i(start_valid_i),
      .read_addr_i(start_idx_i),
      .read_data_o(keystream_read_data),
      .write_en_i(keystream_write_i),
      .write_addr_i(keystream_write_idx_i),
      .write_data_i(keystream_write_data_i),
      .write_mask_i('1)
  );

  ang_ram_1r1w #(
      .Depth(NumTrackers),
      .Width(BlockWidth)
  ) u_pad (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_en_i(start_valid_i),
      .read_addr_i(start_idx_i),
      .read_data_o(pad_read_data),
      .write_en_i(pad_write_i),
      .write_addr_i(pad_write_idx_i),
      .write_data_i(pad_write_data_i),
      .write_mask_i('1)
  );

  // candidate, the cycle after the start

  logic start_valid_q, start_commit_q, start_plain_q;
  source_e start_source_q;
  logic [MacWidth-1:0] start_expected_q;
  slot_t start_slot_q;
  logic [DataWidth-1:0] raw, mixed;
  candidate_t candidate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= start_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i) begin
      start_source_q <= start_source_i;
      start_commit_q <= start_commit_i;
      start_plain_q <= start_plain_i;
      start_expected_q <= start_expected_i;
      start_slot_q <= start_slot_i;
    end
  end

  always_comb begin
    unique case (start_source_q)
      SrcPort:   raw = port_data_i;
      SrcBuffer: raw = buffer_data_i;
      default:   raw = park_data_i;
    endcase
  end

  // a table line is stored in plaintext and has no keystream
  assign mixed = raw ^ (start_plain_q ? '0 : keystream_read_data);

  // a check hashes the stored line and delivers the plaintext, a commit
  // hashes and writes the ciphertext
  assign candidate = '{
          mac_line: start_commit_q ? mixed : raw,
          pad: pad_read_data,
          expected: start_expected_q,
          data: mixed,
          commit: start_commit_q,
          slot: start_slot_q
      };

  // tag requests wait here when the mac is taken or a queue behind it is full

  logic queue_valid, queue_push, queue_pop, issue_room, present_valid, fire, candidate_direct;
  logic [QueueCountWidth-1:0] queue_count;
  candidate_t queue_head, present;
  logic [1:0] flight_valid_q, flight_commit_q;
  flight_t flight_q[2];
  logic [DoneCountWidth-1:0] done_count;
  logic [StoreCountWidth-1:0] store_count;

  // only a line straight from the port goes to the mac in the cycle after its
  // start, because its hash input is a register. lines from the stores wait a
  // cycle in the queue, keeping the ram reads off the multiplier path
  assign candidate_direct = start_valid_q && (start_source_q == SrcPort);
  assign present = queue_valid ? queue_head : candidate;
  assign issue_room = (32'(done_count) + 32'(flight_valid_q[0]) + 32'(flight_valid_q[1])
                       < CtrDoneDepth)
                      && (!present.commit
                          || (32'(store_count) + 32'(flight_commit_q[0])
                              + 32'(flight_commit_q[1]) < StoreFifoDepth));
  assign present_valid = (queue_valid || candidate_direct) && issue_room;
  assign fire = present_valid && mac_ready_i;
  assign queue_pop = queue_valid && fire;
  assign queue_push = start_valid_q && (queue_valid || !candidate_direct || !fire);

  // the two lines and the rest wait in separate queues side by side, each
  // small enough to stay in flops
  typedef struct packed {
    logic [BlockWidth-1:0] pad;
    logic [MacWidth-1:0] expected;
    logic commit;
    slot_t slot;
  } candidate_info_t;

  candidate_info_t candidate_info, queue_info;
  logic [DataWidth-1:0] queue_mac_line, queue_data;

  assign candidate_info = '{
          pad: candidate.pad,
          expected: candidate.expected,
          commit: candidate.commit,
          slot: candidate.slot
      };
  assign queue_head = '{
          mac_line: queue_mac_line,
          pad: queue_info.pad,
          expected: queue_info.expected,
          data: queue_data,
          commit: queue_info.commit,
          slot: queue_info.slot
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(candidate_info_t)),
      .Depth(CtrQueueDepth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(queue_push),
      .push_ready_o(),
      .push_data_i(candidate_info),
      .pop_valid_o(queue_valid),
      .pop_ready_i(queue_pop),
      .pop_data_o(queue_info),
      .count_o(queue_count)
  );

  ang_fifo #(
      .Width(DataWidth),
      .Depth(CtrQueueDepth)
  ) u_queue_mac_line (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(queue_push),
      .push_ready_o(),
      .push_data_i(candidate.mac_line),
      .pop_valid_o(),
      .pop_ready_i(queue_pop),
      .pop_data_o(queue_mac_line),
      .count_o()
  );

  ang_fifo #(
      .Width(DataWidth),
      .Depth(CtrQueueDepth)
  ) u_queue_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(queue_push),
      .push_ready_o(),
      .push_data_i(candidate.data),
      .pop_valid_o(),
      .pop_ready_i(queue_pop),
      .pop_data_o(queue_data),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the candidate arriving next cycle must find room
  assign room_o = (32'(queue_count) + 32'(start_valid_q) < CtrQueueDepth);

  assign mac_valid_o = present_valid;
  assign mac_req_o = '{
          line: present.mac_line,
          mask: present.pad,
          expected: present.expected,
          tag: {MacKindCounter, (MacTagWidth - 2)'(present.slot.tracker)}
      };

  // two cycles in the mac
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q  <= '0;
      flight_commit_q <= '0;
    end else begin
      flight_valid_q  <= {flight_valid_q[0], fire};
      flight_commit_q <= {flight_commit_q[0], fire && present.commit};
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) flight_q[0] <= '{data: present.data, commit: present.commit, slot: present.slot};
    flight_q[1] <= flight_q[0];
  end

  // tag result

  logic arrive, pass, complete;
  flight_t landing;

  assign landing = flight_q[1];
  assign arrive = flight_valid_q[1];
  assign pass = arrive && (landing.commit || mac_rsp_i.match);
  assign complete = pass;

  assign result_valid_o = arrive && !landing.commit;
  assign result_idx_o = landing.slot.tracker;
  assign result_match_o = mac_rsp_i.match;

  assign release_valid_o = pass && (landing.slot.kind inside {EvRead, EvIntRead});
  assign release_entry_o = landing.slot.lock;

  // completion, older lines first

  logic done_valid, done_push, done_pop;
  done_t done_head, done_in;
  logic data_load;
  logic [DataWidth-1:0] data_q;

  assign done_in = '{data: landing.data, slot: landing.slot};
  assign done_pop = done_valid && slot_free_i;
  assign done_push = complete && (done_valid || !slot_free_i);
  assign insert_valid_o = done_pop || (complete && !done_valid && slot_free_i);
  assign insert_slot_o = done_valid ? done_head.slot : landing.slot;
  assign data_load = insert_valid_o;
  assign slot_want_o = done_valid || arrive;

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(done_t)),
      .Depth(CtrDoneDepth)
  ) u_done (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(done_push),
      .push_ready_o(),
      .push_data_i(done_in),
      .pop_valid_o(done_valid),
      .pop_ready_i(done_pop),
      .pop_data_o(done_head),
      .count_o(done_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    if (data_load) data_q <= done_valid ? done_head.data : landing.data;
  end

  assign data_o = data_q;

  // tags of commits go to the tree before their data write

  logic store_push;
  store_t store_in, store_head;

  assign store_push = arrive && landing.commit;
  assign store_in = '{
          lock: landing.slot.lock,
          store: '{line: landing.slot.line, mac: mac_rsp_i.tag56}
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(store_t)),
      .Depth(StoreFifoDepth)
  ) u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(store_push),
      .push_ready_o(),
      .push_data_i(store_in),
      .pop_valid_o(store_valid_o),
      .pop_ready_i(store_ready_i),
      .pop_data_o(store_head),
      .count_o(store_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign store_o = store_head.store;
  assign store_lock_o = store_head.lock;

  // internal operations still in here keep their epoch busy
  logic [1:0][EpochCountWidth-1:0] epoch_count_q;
  logic enter_internal, insert_internal, drop_internal;

  assign enter_internal = start_valid_i && fenced(start_slot_i.client, start_slot_i.table_line);
  assign insert_internal = insert_valid_o && fenced(insert_slot_o.client, insert_slot_o.table_line);
  assign drop_internal = arrive && !pass && fenced(landing.slot.client, landing.slot.table_line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_count_q <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        epoch_count_q[e] <= epoch_count_q[e]
                            + EpochCountWidth'(enter_internal && start_slot_i.epoch == e[0])
                            - EpochCountWidth'(insert_internal && insert_slot_o.epoch == e[0])
                            - EpochCountWidth'(drop_internal && landing.slot.epoch == e[0]);
      end
    end
  end

  assign epoch_busy_o = {epoch_count_q[1] != '0, epoch_count_q[0] != '0};

  `ANG_ASSERT(ctr_start_has_room, start_valid_i |-> room_o)
  `ANG_ASSERT(ctr_queue_no_overflow, queue_push |-> queue_count < QueueCountWidth'(CtrQueueDepth))
  `ANG_ASSERT(ctr_done_no_overflow, done_push |-> done_count < DoneCountWidth'(CtrDoneDepth))
  `ANG_ASSERT(ctr_store_no_overflow, store_push |-> store_count < StoreCountWidth'(StoreFifoDepth))
  `ANG_ASSERT(ctr_rsp_when_due, mac_rsp_valid_i == arrive)
  `ANG_ASSERT(ctr_rsp_tag,
              arrive |-> mac_rsp_i.tag[MacTagWidth-3:0] == (MacTagWidth - 2)'(landing.slot.tracker))
  `ANG_ASSERT_HANDSHAKE(ctr_mac_req, mac_valid_o, mac_ready_i, mac_req_o)
  `ANG_ASSERT_HANDSHAKE(ctr_store, store_valid_o, store_ready_i, store_o)

endmodule
