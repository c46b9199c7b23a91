`include "ang_assert.svh"

// the inverse round adds its key before InvMixColumns, so both directions use
// the same round keys, and InvMixColumns is a premix followed by MixColumns
module ang_aes_round
  import ang_pkg::*;
#(
  parameter bit FinalRound = 1'b0,
  parameter bit EnableInverse = 1'b1
) (
  input  logic                  inverse_i,
  input  logic [BlockWidth-1:0] state_i,
  input  logic [BlockWidth-1:0] round_key_i,
  output logic [BlockWidth-1:0] state_o
);

  localparam int unsigned BlockBytes = BlockWidth / 8;
  localparam int unsigned Rows = 4;
  localparam int unsigned Columns = BlockBytes / Rows;
  localparam int unsigned ColumnWidth = 8 * Rows;

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic logic [ColumnWidth-1:0] mix_column(input logic [ColumnWidth-1:0] column);
    logic [Rows-1:0][7:0] in_bytes, out_bytes;
    in_bytes = column;
    for (int unsigned row = 0; row < Rows; row++) begin
      out_bytes[row] = xtime(in_bytes[row] ^ in_bytes[(row+1)%Rows]) ^ in_bytes[(row+1)%Rows] ^
          in_bytes[(row+2)%Rows] ^ in_bytes[(row+3)%Rows];
    end
    return out_bytes;
  endfunction

  // multiply by 04x^2 + 05, which turns MixColumns into InvMixColumns
  function automatic logic [ColumnWidth-1:0] inverse_premix(input logic [ColumnWidth-1:0] column);
    logic [Rows-1:0][7:0] in_bytes;
    logic [7:0] even, odd;
    in_bytes = column;
    even = xtime(xtime(in_bytes[0] ^ in_bytes[2]));
    odd = xtime(xtime(in_bytes[1] ^ in_bytes[3]));
    return {in_bytes[3] ^ odd, in_bytes[2] ^ even, in_bytes[1] ^ odd, in_bytes[0] ^ even};
  endfunction

  logic use_inverse;
  logic [BlockBytes-1:0][7:0] in_bytes, shifted, substituted;

  assign use_inverse = EnableInverse && inverse_i;
  assign in_bytes = state_i;

  // row shift, before the s-box since both act per byte
  for (genvar column = 0; column < Columns; column++) begin : gen_shift_column
    for (genvar row = 0; row < Rows; row++) begin : gen_shift_row
      localparam int unsigned Target = row + Rows * column;
      localparam int unsigned ForwardSource = row + Rows * ((column + row) % Columns);
      localparam int unsigned InverseSource = row + Rows * ((column + Columns - row) % Columns);
      assign shifted[Target] = use_inverse ? in_bytes[InverseSource] : in_bytes[ForwardSource];
    end
  end

  for (genvar index = 0; index < BlockBytes; index++) begin : gen_sbox
    ang_aes_sbox #(
      .EnableInverse(EnableInverse)
    ) u_sbox (
      .inverse_i(use_inverse),
      .data_i(shifted[index]),
      .data_o(substituted[index])
    );
  end

  if (FinalRound) begin : gen_final
    assign state_o = substituted ^ round_key_i;
  end else begin : gen_full
    logic [Columns-1:0][ColumnWidth-1:0] keyed, premixed, mixed;

    assign keyed = substituted ^ round_key_i;

    for (genvar column = 0; column < Columns; column++) begin : gen_mix
      assign premixed[column] = use_inverse ? inverse_premix(
          keyed[column]
      ) : substituted[Rows*column+:Rows];
      assign mixed[column] = mix_column(premixed[column]);
    end

    assign state_o = use_inverse ? mixed : mixed ^ round_key_i;
  end

  `ANG_ASSERT_INIT(round_mix_inverse, mix_column(inverse_premix(mix_column(32'h455313db))
                   ) == 32'h455313db)

endmodule
