`include "ang_assert.svh"

module ang_tree_pipe_wbuf
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // stage-4 line write
  input logic                 write_i,
  input logic [ SetWidth-1:0] write_set_i,
  input logic [ WayWidth-1:0] write_way_i,
  input logic [DataWidth-1:0] write_data_i,

  // stage-1 lookup and bank read
  input  logic                read_i,
  input  logic                stage1_use_i,
  input  logic [SetWidth-1:0] stage1_set_i,
  input  logic [    Ways-1:0] stage1_match_i,
  output logic                skip_o,
  output logic                busy_o,

  // line data of stages 2 and 3
  input  logic [ SetWidth-1:0] stage2_set_i,
  input  logic [ WayWidth-1:0] stage2_way_i,
  input  logic [DataWidth-1:0] stage2_data_i,
  output logic [DataWidth-1:0] stage2_data_o,
  input  logic [ SetWidth-1:0] stage3_set_i,
  input  logic [ WayWidth-1:0] stage3_way_i,
  input  logic [DataWidth-1:0] stage3_data_i,
  output logic [DataWidth-1:0] stage3_data_o,

  // bank write
  output logic                 bank_write_o,
  output logic [ SetWidth-1:0] bank_set_o,
  output logic [ WayWidth-1:0] bank_way_o,
  output logic [DataWidth-1:0] bank_data_o
);

  // a line write waits here and goes to the bank in the next cycle without a
  // read of the bank. A read is held back only when the next write would find
  // the buffer still full.
  logic buffer_q, held_q;
  logic [SetWidth-1:0] buffer_set_q;
  logic [WayWidth-1:0] buffer_way_q;
  logic [DataWidth-1:0] buffer_data_q;
  logic drain;

  // a stage-1 hit on the line that the buffer holds after this edge takes the
  // line from the buffer in stage 2, which leaves the bank free to drain it
  always_comb begin
    logic [SetWidth-1:0] next_set;
    logic [WayWidth-1:0] next_way;
    next_set = write_i ? write_set_i : buffer_set_q;
    next_way = write_i ? write_way_i : buffer_way_q;
    skip_o   = (write_i || held_q) && (next_set == stage1_set_i) && stage1_match_i[next_way];
  end

  // forwarding to the reads that the writes overtake
  always_comb begin
    stage2_data_o = stage2_data_i;
    if (held_q && (buffer_set_q == stage2_set_i) && (buffer_way_q == stage2_way_i)) begin
      stage2_data_o = buffer_data_q;
    end
    if (write_i && (write_set_i == stage2_set_i) && (write_way_i == stage2_way_i)) begin
      stage2_data_o = write_data_i;
    end
    stage3_data_o = stage3_data_i;
    if (write_i && (write_set_i == stage3_set_i) && (write_way_i == stage3_way_i)) begin
      stage3_data_o = write_data_i;
    end
  end

  assign busy_o = write_i || (buffer_q && stage1_use_i);
  assign drain  = buffer_q && !read_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= 1'b0;
      held_q <= 1'b0;
      buffer_set_q <= '0;
      buffer_way_q <= '0;
    end else if (write_i) begin
      buffer_q <= 1'b1;
      held_q <= 1'b1;
      buffer_set_q <= write_set_i;
      buffer_way_q <= write_way_i;
    end else if (drain) begin
      buffer_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) buffer_data_q <= write_data_i;
  end

  assign bank_write_o = drain;
  assign bank_set_o   = buffer_set_q;
  assign bank_way_o   = buffer_way_q;
  assign bank_data_o  = buffer_data_q;

  // a write that finds the buffer full drains it in a cycle without a read
  `ANG_ASSERT(wbuf_drains, write_i && buffer_q |-> drain)
  `ANG_ASSERT(wbuf_held, buffer_q |-> held_q)

endmodule
