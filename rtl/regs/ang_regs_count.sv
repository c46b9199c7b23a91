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

  logic [CountWidth-1:0] source_q, value_d, value_q, step;
  logic [CountWidth:0] sum;

  // The source is a running count that wraps. The retry count can take two
  // events in one cycle (tracker and tree), so the step is the difference.
  assign step = source_i - source_q;
  assign sum  = {1'b0, value_q} + {1'b0, step};

  // a step in the clearing cycle is kept
  always_comb begin
    if (clear_i) value_d = step;
    else if (sum[CountWidth]) value_d = '1;
    else value_d = sum[CountWidth-1:0];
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

  `ANG_ASSERT(count_step_range, (source_i - source_q) <= CountWidth'(MaxCountStep))
  `ANG_ASSERT(count_saturates, !clear_i && (value_q == '1) |=> (value_q == '1))
  `ANG_ASSERT_KNOWN(count_source_known, source_i)
  `ANG_ASSERT_KNOWN(count_clear_known, clear_i)

endmodule
