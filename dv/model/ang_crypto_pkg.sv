// byte k of every vector is bits 8k+7:8k, as on the data bus. Keys are the
// full 256-bit field, and an AES-128 key uses bytes 0 to 15. An import returns
// nonzero when libcrypto refuses a call, and the wrappers make that fatal.
package ang_crypto_pkg;

  import ang_pkg::*;

  // imports
  import "DPI-C" function int ang_crypto_self_check();
  import "DPI-C" function int ang_crypto_self_check_cases();

  import "DPI-C" function int ang_aes_block(
    input bit aes256,
    input bit decrypt,
    input bit [KeyWidth-1:0] key,
    input bit [BlockWidth-1:0] block_in,
    output bit [BlockWidth-1:0] block_out
  );

  import "DPI-C" function int ang_aes_ecb_line(
    input bit aes256,
    input bit decrypt,
    input bit [KeyWidth-1:0] key,
    input bit [DataWidth-1:0] line_in,
    output bit [DataWidth-1:0] line_out
  );

  import "DPI-C" function int ang_xts_tweak(
    input bit aes256,
    input bit [KeyWidth-1:0] tweak_key,
    input bit [BlockWidth-1:0] tweak,
    output bit [BlockWidth-1:0] t_out
  );

  import "DPI-C" function int ang_xts_line(
    input bit aes256,
    input bit decrypt,
    input bit [KeyWidth-1:0] data_key,
    input bit [KeyWidth-1:0] tweak_key,
    input bit [BlockWidth-1:0] tweak,
    input bit [DataWidth-1:0] line_in,
    output bit [DataWidth-1:0] line_out
  );

  import "DPI-C" function int ang_xts_line_from_t(
    input bit aes256,
    input bit decrypt,
    input bit [KeyWidth-1:0] data_key,
    input bit [BlockWidth-1:0] t_in,
    input bit [DataWidth-1:0] line_in,
    output bit [DataWidth-1:0] line_out
  );

  import "DPI-C" function void ang_gf128_mul(
    input bit [BlockWidth-1:0] a,
    input bit [BlockWidth-1:0] b,
    output bit [BlockWidth-1:0] product
  );

  import "DPI-C" function void ang_ghash_line(
    input bit [BlockWidth-1:0] hash_key,
    input bit [DataWidth-1:0] line,
    output bit [BlockWidth-1:0] value
  );

  import "DPI-C" function int ang_meta_counter_search(
    input bit [BlockWidth-1:0] integrity_key,
    input bit [BlockWidth-1:0] base,
    input bit [BlockWidth-1:0] hash,
    input bit [63:0] tag,
    input longint centre,
    input int span,
    output longint found
  );

  import "DPI-C" function int ang_line_counter_search(
    input bit [BlockWidth-1:0] integrity_key,
    input bit [BlockWidth-1:0] base,
    input bit [BlockWidth-1:0] hash,
    input bit [63:0] tag,
    input bit bound,
    input int minor_low,
    input int minor_high,
    input longint low,
    input longint high,
    input longint centre,
    output longint major,
    output int minor
  );

  // checked wrappers
  function automatic void reference_check();
    int failures;
    failures = ang_crypto_self_check();
    if (failures != 0) begin
      $fatal(1, "crypto reference: load check failed in %0d of %0d cases", failures,
             ang_crypto_self_check_cases());
    end
  endfunction

  function automatic void reference_status(input int status, input string what);
    if (status != 0) begin
      $fatal(1, "crypto reference: %s refused by libcrypto", what);
    end
  endfunction

  function automatic bit [BlockWidth-1:0] aes_encrypt(input bit aes256,
                                                      input bit [KeyWidth-1:0] key,
                                                      input bit [BlockWidth-1:0] block);
    bit [BlockWidth-1:0] result;
    reference_status(ang_aes_block(aes256, 1'b0, key, block, result), "aes encrypt");
    return result;
  endfunction

  function automatic bit [BlockWidth-1:0] aes_decrypt(input bit aes256,
                                                      input bit [KeyWidth-1:0] key,
                                                      input bit [BlockWidth-1:0] block);
    bit [BlockWidth-1:0] result;
    reference_status(ang_aes_block(aes256, 1'b1, key, block, result), "aes decrypt");
    return result;
  endfunction

  function automatic bit [DataWidth-1:0] ecb_line(input bit aes256,
                                                  input bit [KeyWidth-1:0] key,
                                                  input bit [DataWidth-1:0] line);
    bit [DataWidth-1:0] result;
    reference_status(ang_aes_ecb_line(aes256, 1'b0, key, line, result), "ecb line");
    return result;
  endfunction

  function automatic bit [BlockWidth-1:0] xts_tweak(input bit aes256,
                                                    input bit [KeyWidth-1:0] tweak_key,
                                                    input bit [BlockWidth-1:0] tweak);
    bit [BlockWidth-1:0] result;
    reference_status(ang_xts_tweak(aes256, tweak_key, tweak, result), "xts tweak");
    return result;
  endfunction

  function automatic bit [DataWidth-1:0] xts_line(input bit aes256, input bit decrypt,
                                                  input bit [KeyWidth-1:0] data_key,
                                                  input bit [KeyWidth-1:0] tweak_key,
                                                  input bit [BlockWidth-1:0] tweak,
                                                  input bit [DataWidth-1:0] line);
    bit [DataWidth-1:0] result;
    reference_status(ang_xts_line(aes256, decrypt, data_key, tweak_key, tweak, line, result),
                     "xts line");
    return result;
  endfunction

  function automatic bit [DataWidth-1:0] xts_line_from_t(input bit aes256, input bit decrypt,
                                                         input bit [KeyWidth-1:0] data_key,
                                                         input bit [BlockWidth-1:0] t,
                                                         input bit [DataWidth-1:0] line);
    bit [DataWidth-1:0] result;
    reference_status(ang_xts_line_from_t(aes256, decrypt, data_key, t, line, result),
                     "xts line from t");
    return result;
  endfunction

  function automatic bit [BlockWidth-1:0] gf128_mul(input bit [BlockWidth-1:0] a,
                                                    input bit [BlockWidth-1:0] b);
    bit [BlockWidth-1:0] result;
    ang_gf128_mul(a, b, result);
    return result;
  endfunction

  function automatic bit [BlockWidth-1:0] ghash_line(input bit [BlockWidth-1:0] hash_key,
                                                     input bit [DataWidth-1:0] line);
    bit [BlockWidth-1:0] result;
    ang_ghash_line(hash_key, line, result);
    return result;
  endfunction

  // random bulk data
  function automatic bit [DataWidth-1:0] random_line();
    bit [DataWidth-1:0] line;
    for (int word = 0; word < DataWidth / 32; word++) begin
      line[32*word+:32] = $urandom();
    end
    return line;
  endfunction

  function automatic bit [BlockWidth-1:0] random_block();
    bit [DataWidth-1:0] line;
    line = random_line();
    return line[BlockWidth-1:0];
  endfunction

  function automatic bit [KeyWidth-1:0] random_key(input bit aes256);
    bit [DataWidth-1:0] line;
    line = random_line();
    return aes256 ? line[KeyWidth-1:0] : {{(KeyWidth - 128) {1'b0}}, line[127:0]};
  endfunction

  // hex text lists byte 0 first, so $sscanf leaves it at the top of the value.
  // This moves byte k of the text to bits 8k+7:8k.
  function automatic bit [DataWidth-1:0] bytes_from_text(input bit [DataWidth-1:0] value,
                                                         input int count);
    bit [DataWidth-1:0] result;
    result = '0;
    for (int k = 0; k < count; k++) begin
      result[8*k+:8] = value[8*(count-1-k)+:8];
    end
    return result;
  endfunction

endpackage
