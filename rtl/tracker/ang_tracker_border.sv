`include "ang_assert.svh"

module ang_tracker_border
  import ang_pkg::*;
#(
    parameter  int unsigned NumDone  = 2,
    localparam int unsigned IdxWidth = $clog2(BOrderDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // one line of a burst at acceptance
    input  logic                   line_valid_i,
    output logic                   line_ready_o,
    input  logic                   line_first_i,
    input  logic                   line_last_i,
    input  logic [SIdMaxWidth-1:0] line_id_i,
    input  logic                   line_epoch_i,
    output logic [   IdxWidth-1:0] line_burst_o,

    // lines that got their memory response or were dropped
    input logic [NumDone-1:0]               done_valid_i,
    input logic [NumDone-1:0][IdxWidth-1:0] done_burst_i,
    input logic [NumDone-1:0]               done_err_i,

    output logic    prot_b_valid_o,
    input  logic    prot_b_ready_i,
    output prot_b_t prot_b_o,

    output logic [1:0] epoch_busy_o
);

  localparam int unsigned CountWidth = BeatCountWidth + 1;

  logic [BOrderDepth-1:0] valid_q, closed_q, err_q, epoch_q;
  logic [CountWidth-1:0] count_q[BOrderDepth];
  logic [SIdMaxWidth-1:0] id_q[BOrderDepth];
  logic [IdxWidth-1:0] head_q, tail_q, current_q;
  logic [IdxWidth:0] used_q;
  logic full, push, pop, line_accept;

  assign full = (used_q == (IdxWidth + 1)'(BOrderDepth));
  assign line_ready_o = !line_first_i || !full;
  assign line_accept = line_valid_i && line_ready_o;
  assign push = line_accept && line_first_i;
  assign line_burst_o = line_first_i ? tail_q : current_q;

  // head response
  assign prot_b_valid_o = valid_q[head_q] && closed_q[head_q] && (count_q[head_q] == '0);
  assign prot_b_o = '{id: id_q[head_q], resp: err_q[head_q] ? RespSlvErr : RespOkay};
  assign pop = prot_b_valid_o && prot_b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      current_q <= '0;
      used_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
        current_q <= tail_q;
      end
      if (pop) head_q <= head_q + 1'b1;
      if (push && !pop) used_q <= used_q + 1'b1;
      else if (pop && !push) used_q <= used_q - 1'b1;
    end
  end

  // completions count a cycle late, which keeps the memory response ports
  // away from the counters
  logic [NumDone-1:0] done_valid_q, done_err_q;
  logic [NumDone-1:0][IdxWidth-1:0] done_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
      done_err_q   <= '0;
      done_burst_q <= '0;
    end else begin
      done_valid_q <= done_valid_i;
      done_err_q   <= done_err_i;
      done_burst_q <= done_burst_i;
    end
  end

  // per-burst line counts
  for (genvar entry = 0; entry < BOrderDepth; entry++) begin : gen_entry
    logic add, close, open;
    logic [1:0] done_count;
    logic done_err;

    assign open  = push && (tail_q == IdxWidth'(entry));
    assign add   = line_accept && (line_burst_o == IdxWidth'(entry));
    assign close = add && line_last_i;

    always_comb begin
      done_count = '0;
      done_err   = 1'b0;
      for (int unsigned port = 0; port < NumDone; port++) begin
        if (done_valid_q[port] && done_burst_q[port] == IdxWidth'(entry)) begin
          done_count = done_count + 1'b1;
          done_err   = done_err | done_err_q[port];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry] <= 1'b0;
        closed_q[entry] <= 1'b0;
        err_q[entry] <= 1'b0;
        epoch_q[entry] <= 1'b0;
        count_q[entry] <= '0;
      end else begin
        if (open) begin
          valid_q[entry] <= 1'b1;
          closed_q[entry] <= line_last_i;
          err_q[entry] <= 1'b0;
          epoch_q[entry] <= line_epoch_i;
          count_q[entry] <= CountWidth'(1);
        end else begin
          if (pop && head_q == IdxWidth'(entry)) valid_q[entry] <= 1'b0;
          if (close) closed_q[entry] <= 1'b1;
          if (done_err) err_q[entry] <= 1'b1;
          count_q[entry] <= count_q[entry] + CountWidth'(add) - CountWidth'(done_count);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (open) id_q[entry] <= line_id_i;
    end

    `ANG_ASSERT(border_done_of_open, done_count != '0 |-> valid_q[entry])
    `ANG_ASSERT(border_count_no_underflow,
                valid_q[entry] && !add |-> count_q[entry] >= CountWidth'(done_count))
  end

  always_comb begin
    epoch_busy_o = '0;
    for (int unsigned entry = 0; entry < BOrderDepth; entry++) begin
      if (valid_q[entry]) epoch_busy_o[epoch_q[entry]] = 1'b1;
    end
  end

  `ANG_ASSERT_HANDSHAKE(border_prot_b, prot_b_valid_o, prot_b_ready_i, prot_b_o)
  `ANG_ASSERT(border_line_to_open,
              line_accept && !line_first_i |-> valid_q[current_q] && !closed_q[current_q])

endmodule
