`include "ang_assert.svh"

module ang_fifo #(
  parameter int unsigned Width = 8,
  parameter int unsigned Depth = 4,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  clear_i,
  input  logic                  push_valid_i,
  output logic                  push_ready_o,
  input  logic [Width-1:0]      push_data_i,
  output logic                  pop_valid_o,
  input  logic                  pop_ready_i,
  output logic [Width-1:0]      pop_data_o,
  output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] storage_q[Depth];
  logic [PtrWidth-1:0] read_ptr_d, read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_d, write_ptr_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic push, pop;

  assign push_ready_o = (count_q != CountWidth'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = storage_q[read_ptr_q];
  assign count_o = count_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    read_ptr_d = read_ptr_q;
    write_ptr_d = write_ptr_q;
    count_d = count_q;
    if (clear_i) begin
      read_ptr_d = '0;
      write_ptr_d = '0;
      count_d = '0;
    end else begin
      if (push) write_ptr_d = next_ptr(write_ptr_q);
      if (pop) read_ptr_d = next_ptr(read_ptr_q);
      if (push && !pop) count_d = count_q + 1'b1;
      else if (pop && !push) count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      read_ptr_q <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      count_q <= count_d;
    end
  end

  // payload storage needs no reset
  always_ff @(posedge clk_i) begin
    if (push && !clear_i) storage_q[write_ptr_q] <= push_data_i;
  end

  `ANG_ASSERT(fifo_count_range, count_q <= CountWidth'(Depth))
  `ANG_ASSERT(fifo_no_overflow, push_valid_i && !push_ready_o |-> !push)
  `ANG_ASSERT(fifo_pop_known, pop_valid_o |-> !$isunknown(pop_data_o))
  `ANG_ASSERT_KNOWN(fifo_push_valid_known, push_valid_i)
  `ANG_ASSERT_INIT(fifo_depth_nonzero, Depth > 0)

endmodule
