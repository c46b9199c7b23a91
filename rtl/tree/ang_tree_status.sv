`include "ang_assert.svh"

module ang_tree_status
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // fetches and checks that passed on their retry
  input  logic fetch_retry_pass_i,
  input  logic verify_retry_pass_i,
  output logic retry_pass_o,

  // ends of walks, fills, write-backs and sweeps
  input  logic [NumWalkSlots-1:0] walk_done_i,
  input  logic                    fill_done_i,
  input  logic [       NumWb-1:0] wb_active_i,
  input  logic                    sweep_done_i,
  output logic                    any_event_o,

  // work in flight
  input  logic                   pipe_busy_i,
  input  logic                   park_busy_i,
  input  logic                   walk_busy_i,
  input  logic                   wb_busy_i,
  input  logic                   crypto_busy_i,
  input  logic                   fetch_busy_i,
  input  logic [   NumMshrs-1:0] mshr_valid_i,
  input  logic                   sweep_start_i,
  input  logic [NumSweepCtx-1:0] ctx_valid_i,
  output logic                   idle_o
);

  // one pulse each, spread over the following cycles
  logic [1:0] retry_pending_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_pending_q <= '0;
    end else begin
      retry_pending_q <= retry_pending_q + 2'(fetch_retry_pass_i) + 2'(verify_retry_pass_i)
          - 2'(retry_pending_q != '0);
    end
  end
  assign retry_pass_o = (retry_pending_q != '0);

  // a parked operation retries after any walk, fill or write-back ends
  logic [NumWb-1:0] wb_active_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wb_active_q <= '0;
    else wb_active_q <= wb_active_i;
  end

  assign any_event_o = (walk_done_i != '0) || fill_done_i || ((wb_active_q & ~wb_active_i) != '0)
      || sweep_done_i;

  assign idle_o = !pipe_busy_i && !park_busy_i && !walk_busy_i && !wb_busy_i && !crypto_busy_i
      && !fetch_busy_i && (mshr_valid_i == '0) && !sweep_start_i && (ctx_valid_i == '0);

  `ANG_ASSERT(tree_retry_count_room, retry_pending_q != 2'd3)

endmodule
