`include "ang_assert.svh"

module ang_aes_key_step
  import ang_pkg::*;
#(
  parameter bit EnableInverse = 1'b1,
  parameter bit EnableAes256  = 1'b1
) (
  input  logic                  inverse_i,
  input  logic                  aes256_i,
  input  logic                  rotate_i,
  input  logic [           7:0] rcon_i,
  input  logic [BlockWidth-1:0] current_i,
  input  logic [BlockWidth-1:0] other_i,
  output logic [BlockWidth-1:0] next_o
);

  localparam int unsigned WordWidth = 32;
  localparam int unsigned Words = BlockWidth / WordWidth;

  logic use_inverse, use_aes256;
  logic [Words-1:0][WordWidth-1:0] current, base, next;
  logic [WordWidth-1:0] sbox_in, rotated, substituted, temp;

  assign use_inverse = EnableInverse && inverse_i;
  assign use_aes256 = EnableAes256 && aes256_i;
  assign current = current_i;

  // going backward, aes-128 first recovers the last word of the previous key
  assign sbox_in = (use_inverse && !use_aes256) ? current[Words-1] ^ current[Words-2]
                                                : current[Words-1];
  assign rotated = rotate_i ? {sbox_in[7:0], sbox_in[WordWidth-1:8]} : sbox_in;

  for (genvar index = 0; index < WordWidth / 8; index++) begin : gen_sbox
    ang_aes_sbox #(
      .EnableInverse(1'b0)
    ) u_sbox (
      .inverse_i(1'b0),
      .data_i(rotated[8*index+:8]),
      .data_o(substituted[8*index+:8])
    );
  end

  assign temp = substituted ^ {{(WordWidth - 8) {1'b0}}, rcon_i};

  // aes-256 steps from the key on the far side of current_i, which is the
  // previous key going forward and the next key going backward
  if (EnableAes256) begin : gen_base_aes256
    assign base = use_aes256 ? other_i : current_i;
  end else begin : gen_base_aes128
    logic [BlockWidth-1:0] unused_other;
    assign unused_other = other_i;
    assign base = current_i;
  end

  // forward prefix beside the s-box
  always_comb begin
    logic [WordWidth-1:0] prefix;
    prefix  = base[0];
    next[0] = base[0] ^ temp;
    for (int unsigned word = 1; word < Words; word++) begin
      prefix = prefix ^ base[word];
      if (use_inverse) next[word] = base[word] ^ base[word-1];
      else next[word] = prefix ^ temp;
    end
  end

  assign next_o = next;

  `ANG_ASSERT_INIT(key_step_words, Words == 4)

endmodule
