`include "ang_assert.svh"

// single-port macro. a write leaves the read data as it was, and read data
// holds while the macro is not enabled.
module fakeram7_model #(
  parameter int unsigned Words = 64,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrWidth = $clog2(Words)
) (
  input  logic                 clk,
  input  logic                 ce_in,
  input  logic                 we_in,
  input  logic [AddrWidth-1:0] addr_in,
  input  logic [    Width-1:0] wd_in,
  output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] storage[Words];

  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || $isunknown({we_in, addr_in})) begin
        // an unknown control spoils the word it may have written and the read
        if (we_in !== 1'b0) begin
          if ($isunknown(addr_in)) begin
            for (int word = 0; word < Words; word++) storage[word] <= 'x;
          end else begin
            storage[addr_in] <= 'x;
          end
        end
        rd_out <= 'x;
      end else if (we_in) begin
        storage[addr_in] <= wd_in;
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

  `ANG_ASSERT_INIT(ram_words_fill_address, Words == 2 ** AddrWidth)

endmodule
