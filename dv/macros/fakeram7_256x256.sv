// simulation model of the asap7 single-port macro. a write leaves the read
// data as it was, and read data holds while the macro is not enabled.
module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  localparam int unsigned Words = 256;

  logic [255:0] storage[Words];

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

endmodule
