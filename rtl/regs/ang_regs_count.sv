`include "ang_assert.svh"

module ang_regs_count
  import ang_regs_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [CountWidth-1:0] source_i,
  input  logic                  clear_i,
  output logic [CountWidth-1:0] value_o
);

  logic [CountWidth-1:0] source_q, value_d, value_q;
  logic step;

  // The source is a running count that wraps and steps by at most one per
  // cycle, so any change is one event.
  assign step = (source_i != source_q);

  // a step in the clearing cycle is kept
  always_comb begin
    value_d = value_q;
    if (clear_i) value_d = CountWidth'(step);
    else if (step && (value_q != '1)) value_d = value_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= '0;
      value_q  <= '0;
    end else begin
      source_q <= source_i;
      value_q  <= value_d;
    end
  end

  assign value_o = value_q;

  `ANG_ASSERT(count_single_step, (source_i - source_q) <= CountWidth'(1))
  `ANG_ASSERT(count_saturates, !clear_i && (value_q == '1) |=> (value_q == '1))
  `ANG_ASSERT_KNOWN(count_source_known, source_i)
  `ANG_ASSERT_KNOWN(count_clear_known, clear_i)

endmodule
