`include "ang_assert.svh"

module ang_tracker_resp
  import ang_pkg::*;
  import ang_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // completions of the timeline and of committed lines
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t                       slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [  DataWidth-1:0] slot_data_i,
    input logic                        slot_internal_i,
    input logic                        int_done_valid_i,
    input client_e                     int_done_client_i,
    input logic      [IntTagWidth-1:0] int_done_tag_i,
    input err_type_e                   int_done_fault_i,

    // internal responses, one per cycle
    output logic     walk_rsp_valid_o,
    output int_rsp_t walk_rsp_o,
    output logic     cmd_rsp_valid_o,
    output int_rsp_t cmd_rsp_o,
    output logic     sweep_rsp_valid_o,
    output int_rsp_t sweep_rsp_o,

    // failed lines of the launches and of the write responses
    input  logic       ops_err_valid_i,
    output logic       ops_err_room_o,
    input  err_event_t ops_err_i,
    input  logic       crypto_err_valid_i,
    output logic       crypto_err_ready_o,
    input  err_event_t crypto_err_i,

    output logic       err_event_valid_o,
    input  logic       err_event_ready_i,
    output err_event_t err_event_o
);

  // internal responses, one per cycle

  logic int_rsp_valid_q;
  client_e int_rsp_client_q;
  int_rsp_t int_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_rsp_valid_q  <= 1'b0;
      int_rsp_client_q <= ClientUser;
    end else begin
      int_rsp_valid_q  <= slot_internal_i || int_done_valid_i;
      int_rsp_client_q <= slot_internal_i ? slot_i.client : int_done_client_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_internal_i) begin
      int_rsp_q <= '{
          data: (slot_i.kind == EvIntRead) ? slot_data_i : '0,
          fault: slot_i.fault,
          tag: slot_i.int_tag
      };
    end else if (int_done_valid_i) begin
      int_rsp_q <= '{data: '0, fault: int_done_fault_i, tag: int_done_tag_i};
    end
  end

  assign walk_rsp_valid_o = int_rsp_valid_q && int_rsp_client_q == ClientWalk;
  assign cmd_rsp_valid_o = int_rsp_valid_q && int_rsp_client_q == ClientCmd;
  assign sweep_rsp_valid_o = int_rsp_valid_q && int_rsp_client_q == ClientSweep;
  assign walk_rsp_o = int_rsp_q;
  assign cmd_rsp_o = int_rsp_q;
  assign sweep_rsp_o = int_rsp_q;

  // error events

  logic ops_fifo_valid, ops_fifo_pop;
  err_event_t ops_fifo_head;
  logic [1:0] err_request;
  logic err_grant_ops;

  /* verilator lint_off PINCONNECTEMPTY */
  ang_fifo #(
      .Width($bits(err_event_t)),
      .Depth(ErrFifoDepth)
  ) u_err_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_valid_i(ops_err_valid_i),
      .push_ready_o(ops_err_room_o),
      .push_data_i(ops_err_i),
      .pop_valid_o(ops_fifo_valid),
      .pop_ready_i(ops_fifo_pop),
      .pop_data_o(ops_fifo_head),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the choice is held while the log is not ready
  logic err_stuck_q, err_stuck_ops_q;

  assign err_request = {crypto_err_valid_i, ops_fifo_valid};

  /* verilator lint_off PINCONNECTEMPTY */
  ang_rr_arb #(
      .Num(2)
  ) u_err_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(err_request),
      .accept_i(err_event_valid_o && err_event_ready_i && !err_stuck_q),
      .grant_o(),
      .grant_idx_o(err_grant_ops),
      .grant_valid_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic err_from_ops;
  assign err_from_ops = err_stuck_q ? err_stuck_ops_q : (err_request[0] && !err_grant_ops);
  assign err_event_valid_o = err_stuck_q || (err_request != '0);
  assign err_event_o = err_from_ops ? ops_fifo_head : crypto_err_i;
  assign ops_fifo_pop = err_event_valid_o && err_event_ready_i && err_from_ops;
  assign crypto_err_ready_o = err_event_ready_i && !err_from_ops;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_stuck_q <= 1'b0;
      err_stuck_ops_q <= 1'b0;
    end else begin
      err_stuck_q <= err_event_valid_o && !err_event_ready_i;
      err_stuck_ops_q <= err_from_ops;
    end
  end

  `ANG_ASSERT_HANDSHAKE(tracker_err_event, err_event_valid_o, err_event_ready_i, err_event_o)
  `ANG_ASSERT(tracker_one_int_rsp, !(slot_internal_i && int_done_valid_i))

endmodule
