`include "ang_assert.svh"

// one read and one write port with a bit mask. read data changes only on an
// enabled read, and a read of the word being written in the same cycle
// returns the old word.
module fakeregfile_model #(
  parameter int unsigned Words = 64,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = $clog2(Words)
) (
  input  logic                 rclk,
  input  logic                 wclk,
  input  logic                 ren_in,
  input  logic [AddrWidth-1:0] raddr_in,
  output logic [    Width-1:0] rdata_out,
  input  logic                 wen_in,
  input  logic [AddrWidth-1:0] waddr_in,
  input  logic [    Width-1:0] wdata_in,
  input  logic [    Width-1:0] wmask_in
);

  logic [Width-1:0] storage[Words];

  // write port
  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int word = 0; word < Words; word++) storage[word] <= 'x;
      end else if (wen_in !== 1'b1) begin
        storage[waddr_in] <= 'x;
      end else begin
        storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end
  end

  // read port
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      rdata_out <= (ren_in === 1'b1 && !$isunknown(raddr_in)) ? storage[raddr_in] : 'x;
    end
  end

  `ANG_ASSERT_INIT(regfile_words_fill_address, Words == 2 ** AddrWidth)

endmodule
