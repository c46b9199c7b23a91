`include "ang_assert.svh"

// both directions share one inverter in gf(((2^2)^2)^2) with normal bases, as in
// Canright, "A Very Compact S-Box for AES", and the basis matrices carry the
// affine map of fips-197
module ang_aes_sbox #(
  parameter bit EnableInverse = 1'b1
) (
  input  logic       inverse_i,
  input  logic [7:0] data_i,
  output logic [7:0] data_o
);

  typedef logic [7:0][7:0] basis_t;

  // column k is the image of input bit k
  localparam basis_t AesToTower = {8'h98, 8'hf3, 8'hf2, 8'h48, 8'h09, 8'h81, 8'ha9, 8'hff};
  localparam basis_t TowerToAes = {8'h64, 8'h78, 8'h6e, 8'h8c, 8'h68, 8'h29, 8'hde, 8'h60};
  localparam basis_t TowerToSbox = {8'h58, 8'h2d, 8'h9e, 8'h0b, 8'hdc, 8'h04, 8'h03, 8'h24};
  localparam basis_t SboxToTower = {8'h8c, 8'h79, 8'h05, 8'heb, 8'h12, 8'h04, 8'h51, 8'h53};
  localparam logic [7:0] AffineConstant = 8'h63;

  function automatic logic [7:0] change_basis(input logic [7:0] value, input basis_t columns);
    logic [7:0] result;
    result = '0;
    for (int unsigned k = 0; k < 8; k++) begin
      if (value[k]) result = result ^ columns[k];
    end
    return result;
  endfunction

  // gf(2^2)
  function automatic logic [1:0] gf4_mul(input logic [1:0] a, input logic [1:0] b);
    logic shared;
    shared = (a[1] ^ a[0]) & (b[1] ^ b[0]);
    return {(a[1] & b[1]) ^ shared, (a[0] & b[0]) ^ shared};
  endfunction

  // squaring equals inversion in gf(2^2)
  function automatic logic [1:0] gf4_square(input logic [1:0] a);
    return {a[0], a[1]};
  endfunction

  function automatic logic [1:0] gf4_scale_n(input logic [1:0] a);
    return {a[0], a[1] ^ a[0]};
  endfunction

  function automatic logic [1:0] gf4_scale_n2(input logic [1:0] a);
    return {a[1] ^ a[0], a[1]};
  endfunction

  // gf(2^4)
  function automatic logic [3:0] gf16_mul(input logic [3:0] a, input logic [3:0] b);
    logic [1:0] middle;
    middle = gf4_scale_n(gf4_mul(a[3:2] ^ a[1:0], b[3:2] ^ b[1:0]));
    return {gf4_mul(a[3:2], b[3:2]) ^ middle, gf4_mul(a[1:0], b[1:0]) ^ middle};
  endfunction

  function automatic logic [3:0] gf16_square_scale(input logic [3:0] a);
    return {gf4_square(a[3:2] ^ a[1:0]), gf4_scale_n2(gf4_square(a[1:0]))};
  endfunction

  function automatic logic [3:0] gf16_inverse(input logic [3:0] a);
    logic [1:0] norm, norm_inverse;
    norm = gf4_scale_n(gf4_square(a[3:2] ^ a[1:0])) ^ gf4_mul(a[3:2], a[1:0]);
    norm_inverse = gf4_square(norm);
    return {gf4_mul(norm_inverse, a[1:0]), gf4_mul(norm_inverse, a[3:2])};
  endfunction

  // gf(2^8), zero maps to zero
  function automatic logic [7:0] gf256_inverse(input logic [7:0] a);
    logic [3:0] norm, norm_inverse;
    norm = gf16_square_scale(a[7:4] ^ a[3:0]) ^ gf16_mul(a[7:4], a[3:0]);
    norm_inverse = gf16_inverse(norm);
    return {gf16_mul(norm_inverse, a[3:0]), gf16_mul(norm_inverse, a[7:4])};
  endfunction

  function automatic bit basis_pair_ok(input basis_t forward, input basis_t backward);
    bit ok;
    ok = 1'b1;
    for (int unsigned k = 0; k < 8; k++) begin
      if (change_basis(change_basis(8'(1 << k), forward), backward) != 8'(1 << k)) ok = 1'b0;
    end
    return ok;
  endfunction

  logic use_inverse;
  logic [7:0] tower_in, tower_out;

  assign use_inverse = EnableInverse && inverse_i;

  always_comb begin
    if (use_inverse) tower_in = change_basis(data_i ^ AffineConstant, SboxToTower);
    else tower_in = change_basis(data_i, AesToTower);
  end

  assign tower_out = gf256_inverse(tower_in);

  always_comb begin
    if (use_inverse) data_o = change_basis(tower_out, TowerToAes);
    else data_o = change_basis(tower_out, TowerToSbox) ^ AffineConstant;
  end

  `ANG_ASSERT_INIT(sbox_basis_pair, basis_pair_ok(AesToTower, TowerToAes))

endmodule
