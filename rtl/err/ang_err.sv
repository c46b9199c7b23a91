`include "ang_assert.svh"

module ang_err
  import ang_pkg::*;
#(
  localparam int unsigned CountWidth = 16,
  localparam int unsigned LogCountWidth = $clog2(ErrLogDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // events from the tracker
  input  logic       event_valid_i,
  output logic       event_ready_o,
  input  err_event_t event_i,

  // containment
  output logic [   NumKeys-1:0] contained_o,
  input  logic                  contain_clear_valid_i,
  input  logic [KeyIdWidth-1:0] contain_clear_id_i,

  // log
  output logic           [LogCountWidth-1:0] log_count_o,
  output err_log_entry_t                     log_head_o,
  input  logic                               log_pop_i,

  // running counts that wrap, which the register block turns into the
  // saturating values that software clears
  output logic [CountWidth-1:0] log_overflow_o,
  output logic [CountWidth-1:0] failfast_count_o,
  input  logic [           1:0] retry_pass_i,
  output logic [CountWidth-1:0] retry_count_o
);

  // input register
  // The log never waits, so the input is always ready.
  logic event_fire, valid_q;
  err_event_t event_q;

  assign event_ready_o = 1'b1;
  assign event_fire = event_valid_i && event_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= event_fire;
  end

  always_ff @(posedge clk_i) begin
    if (event_fire) event_q <= event_i;
  end

  // classification
  logic failfast, keyed, contain, log_request;
  logic [NumKeys-1:0] key_onehot, clear_onehot;
  logic [NumKeys-1:0] contained_d, contained_q, reported_d, reported_q;

  assign failfast = (event_q.err_type == ErrContained) || (event_q.err_type == ErrKeyInvalid);
  assign keyed = valid_q && event_q.key_valid;
  assign contain = keyed && event_q.contain;
  assign key_onehot = NumKeys'(1) << event_q.key_id;
  assign clear_onehot = contain_clear_valid_i ? (NumKeys'(1) << contain_clear_id_i) : '0;

  // only the first fail-fast event of a key ID in its current state is logged
  assign log_request = valid_q && (event_q.err_type != ErrNone) &&
      !(failfast && keyed && reported_q[event_q.key_id]);

  // Entering containment starts a new state, so a later fail-fast event is
  // logged again. A clear that meets an event wins, because the retirement
  // that sends it has drained every request that could raise the event.
  always_comb begin
    contained_d = contained_q;
    reported_d  = reported_q;
    if (contain && !contained_q[event_q.key_id]) begin
      contained_d = contained_d | key_onehot;
      reported_d  = reported_d & ~key_onehot;
    end
    if (failfast && keyed) reported_d = reported_d | key_onehot;
    contained_d = contained_d & ~clear_onehot;
    reported_d  = reported_d & ~clear_onehot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contained_q <= '0;
      reported_q  <= '0;
    end else begin
      contained_q <= contained_d;
      reported_q  <= reported_d;
    end
  end

  assign contained_o = contained_q;

  // log, oldest entry first
  logic log_push_ready, log_valid, log_push, log_drop;
  err_log_entry_t log_entry, log_head;

  assign log_entry = '{
      err_type: event_q.err_type,
      write: event_q.write,
      addr: {event_q.addr[AddrWidth-1:LineOffsetWidth], {LineOffsetWidth{1'b0}}},
      key_valid: event_q.key_valid,
      key_id: event_q.key_valid ? event_q.key_id : '0
    };
  assign log_push = log_request && log_push_ready;
  assign log_drop = log_request && !log_push_ready;

  ang_fifo #(
    .Width($bits(err_log_entry_t)),
    .Depth(ErrLogDepth)
  ) u_log (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(1'b0),
    .push_valid_i(log_request),
    .push_ready_o(log_push_ready),
    .push_data_i(log_entry),
    .pop_valid_o(log_valid),
    .pop_ready_i(log_pop_i),
    .pop_data_o(log_head),
    .count_o(log_count_o)
  );

  assign log_head_o = log_valid ? log_head : '0;

  // counts
  logic [CountWidth-1:0] overflow_q, failfast_q, retry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
      failfast_q <= '0;
      retry_q <= '0;
    end else begin
      if (log_drop) overflow_q <= overflow_q + 1'b1;
      if (valid_q && failfast) failfast_q <= failfast_q + 1'b1;
      retry_q <= retry_q + CountWidth'(retry_pass_i[0]) + CountWidth'(retry_pass_i[1]);
    end
  end

  assign log_overflow_o = overflow_q;
  assign failfast_count_o = failfast_q;
  assign retry_count_o = retry_q;

  `ANG_ASSERT_HANDSHAKE(event_in, event_valid_i, event_ready_o, event_i)
  `ANG_ASSERT(event_known, event_valid_i |-> !$isunknown(event_i))
  `ANG_ASSERT(event_type_defined,
              event_valid_i |-> (event_i.err_type != ErrNone) && (event_i.err_type <= ErrKeySize))
  `ANG_ASSERT(contain_has_key, event_valid_i && event_i.contain |-> event_i.key_valid)
  `ANG_ASSERT(log_drop_only_full, log_drop |-> (log_count_o == LogCountWidth'(ErrLogDepth)))
  `ANG_ASSERT(log_overflow_step, log_drop |=> (log_overflow_o == $past(log_overflow_o) + 1'b1))
  `ANG_ASSERT(log_push_step, log_push && !(log_pop_i && log_valid) |=> (log_count_o == $past
                             (log_count_o) + 1'b1))
  `ANG_ASSERT(failfast_step, (failfast_count_o - $past(failfast_count_o)) <= CountWidth'(1))
  `ANG_ASSERT(contained_cleared, contain_clear_valid_i |=> !contained_o[$past(contain_clear_id_i)])
  `ANG_ASSERT(contained_only_by_event,
              (contained_d & ~contained_q & ~(contain ? key_onehot : '0)) == '0)
  `ANG_ASSERT(failfast_logged_once, log_push && failfast && keyed |-> !reported_q[event_q.key_id])
  `ANG_ASSERT_KNOWN(event_valid_known, event_valid_i)
  `ANG_ASSERT_KNOWN(contain_clear_known, contain_clear_valid_i)
  `ANG_ASSERT_KNOWN(log_pop_known, log_pop_i)
  `ANG_ASSERT_KNOWN(retry_pass_known, retry_pass_i)

endmodule
