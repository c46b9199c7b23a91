#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include <openssl/evp.h>

#include "svdpi.h"

#define BLOCK_BYTES 16
#define LINE_BYTES 64
#define KEY_FIELD_BYTES 32
#define SELF_CHECK_CASES 64

/* byte k of a vector is bits 8k+7:8k at the sv boundary */
static void vec_to_bytes(const svBitVecVal *vec, uint8_t *bytes, int count)
{
  for (int k = 0; k < count; k++)
    bytes[k] = (uint8_t)(vec[k / 4] >> (8 * (k % 4)));
}

static void bytes_to_vec(const uint8_t *bytes, svBitVecVal *vec, int count)
{
  for (int word = 0; word < count / 4; word++)
    vec[word] = (svBitVecVal)bytes[4 * word] |
                ((svBitVecVal)bytes[4 * word + 1] << 8) |
                ((svBitVecVal)bytes[4 * word + 2] << 16) |
                ((svBitVecVal)bytes[4 * word + 3] << 24);
}

static void report_error(const char *what)
{
  fprintf(stderr, "ang_crypto_dpi: %s failed in libcrypto\n", what);
}

/* aes on one or more whole blocks */
static int aes_ecb(int aes256, int decrypt, const uint8_t *key,
                   const uint8_t *in, uint8_t *out, int bytes)
{
  const EVP_CIPHER *cipher = aes256 ? EVP_aes_256_ecb() : EVP_aes_128_ecb();
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
  int length = 0;
  int ok = ctx != NULL &&
           EVP_CipherInit_ex(ctx, cipher, NULL, key, NULL, !decrypt) == 1 &&
           EVP_CIPHER_CTX_set_padding(ctx, 0) == 1 &&
           EVP_CipherUpdate(ctx, out, &length, in, bytes) == 1 &&
           length == bytes;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok)
    report_error("aes ecb");
  return ok ? 0 : 1;
}

/* gf(2^128) multiply in gcm bit order, bit 0 being the msb of byte 0 */
static void gf128_mul(const uint8_t *x, const uint8_t *y, uint8_t *z)
{
  uint8_t v[BLOCK_BYTES];
  uint8_t acc[BLOCK_BYTES] = {0};

  memcpy(v, y, BLOCK_BYTES);
  for (int bit = 0; bit < 128; bit++) {
    if ((x[bit / 8] >> (7 - bit % 8)) & 1)
      for (int k = 0; k < BLOCK_BYTES; k++)
        acc[k] ^= v[k];
    int carry = v[BLOCK_BYTES - 1] & 1;
    for (int k = BLOCK_BYTES - 1; k > 0; k--)
      v[k] = (uint8_t)((v[k] >> 1) | (v[k - 1] << 7));
    v[0] >>= 1;
    if (carry)
      v[0] ^= 0xe1;
  }
  memcpy(z, acc, BLOCK_BYTES);
}

/* horner form over any number of blocks, starting from zero */
static void ghash(const uint8_t *h, const uint8_t *data, int blocks, uint8_t *out)
{
  uint8_t y[BLOCK_BYTES] = {0};

  for (int j = 0; j < blocks; j++) {
    for (int k = 0; k < BLOCK_BYTES; k++)
      y[k] ^= data[BLOCK_BYTES * j + k];
    gf128_mul(y, h, y);
  }
  memcpy(out, y, BLOCK_BYTES);
}

/* xts doubling, little-endian as in ieee 1619 */
static void xts_double(uint8_t *t)
{
  int carry = t[BLOCK_BYTES - 1] >> 7;
  for (int k = BLOCK_BYTES - 1; k > 0; k--)
    t[k] = (uint8_t)((t[k] << 1) | (t[k - 1] >> 7));
  t[0] = (uint8_t)(t[0] << 1);
  if (carry)
    t[0] ^= 0x87;
}

/* xts of one line built from aes blocks, with the tweak already encrypted */
static int xts_from_t(int aes256, int decrypt, const uint8_t *k1,
                      const uint8_t *t_in, const uint8_t *in, uint8_t *out)
{
  uint8_t t[BLOCK_BYTES];
  uint8_t block[BLOCK_BYTES];

  memcpy(t, t_in, BLOCK_BYTES);
  for (int j = 0; j < LINE_BYTES / BLOCK_BYTES; j++) {
    for (int k = 0; k < BLOCK_BYTES; k++)
      block[k] = in[BLOCK_BYTES * j + k] ^ t[k];
    if (aes_ecb(aes256, decrypt, k1, block, block, BLOCK_BYTES))
      return 1;
    for (int k = 0; k < BLOCK_BYTES; k++)
      out[BLOCK_BYTES * j + k] = block[k] ^ t[k];
    xts_double(t);
  }
  return 0;
}

static int xts_evp(int aes256, int decrypt, const uint8_t *k1, const uint8_t *k2,
                   const uint8_t *tweak, const uint8_t *in, uint8_t *out)
{
  int key_bytes = aes256 ? 32 : 16;
  uint8_t key[2 * KEY_FIELD_BYTES];
  const EVP_CIPHER *cipher = aes256 ? EVP_aes_256_xts() : EVP_aes_128_xts();
  EVP_CIPHER_CTX *ctx;
  int length = 0;
  int ok;

  memcpy(key, k1, key_bytes);
  memcpy(key + key_bytes, k2, key_bytes);
  ctx = EVP_CIPHER_CTX_new();
  ok = ctx != NULL &&
       EVP_CipherInit_ex(ctx, cipher, NULL, key, tweak, !decrypt) == 1 &&
       EVP_CipherUpdate(ctx, out, &length, in, LINE_BYTES) == 1 &&
       length == LINE_BYTES;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok)
    report_error("aes xts");
  return ok ? 0 : 1;
}

static int xts_line(int aes256, int decrypt, const uint8_t *k1, const uint8_t *k2,
                    const uint8_t *tweak, const uint8_t *in, uint8_t *out)
{
  int key_bytes = aes256 ? 32 : 16;
  uint8_t t[BLOCK_BYTES];

  if (memcmp(k1, k2, key_bytes) != 0)
    return xts_evp(aes256, decrypt, k1, k2, tweak, in, out);

  /* libcrypto refuses equal key halves, which a zeroized slot has, so that
     case is built from single blocks. The load check compares both forms
     on distinct keys. */
  if (aes_ecb(aes256, 0, k2, tweak, t, BLOCK_BYTES))
    return 1;
  return xts_from_t(aes256, decrypt, k1, t, in, out);
}

/* sv entry points */

int ang_aes_block(svBit aes256, svBit decrypt, const svBitVecVal *key,
                  const svBitVecVal *block_in, svBitVecVal *block_out)
{
  uint8_t k[KEY_FIELD_BYTES], in[BLOCK_BYTES], out[BLOCK_BYTES];

  vec_to_bytes(key, k, KEY_FIELD_BYTES);
  vec_to_bytes(block_in, in, BLOCK_BYTES);
  if (aes_ecb(aes256, decrypt, k, in, out, BLOCK_BYTES))
    return 1;
  bytes_to_vec(out, block_out, BLOCK_BYTES);
  return 0;
}

int ang_aes_ecb_line(svBit aes256, svBit decrypt, const svBitVecVal *key,
                     const svBitVecVal *line_in, svBitVecVal *line_out)
{
  uint8_t k[KEY_FIELD_BYTES], in[LINE_BYTES], out[LINE_BYTES];

  vec_to_bytes(key, k, KEY_FIELD_BYTES);
  vec_to_bytes(line_in, in, LINE_BYTES);
  if (aes_ecb(aes256, decrypt, k, in, out, LINE_BYTES))
    return 1;
  bytes_to_vec(out, line_out, LINE_BYTES);
  return 0;
}

int ang_xts_tweak(svBit aes256, const svBitVecVal *tweak_key,
                  const svBitVecVal *tweak, svBitVecVal *t_out)
{
  return ang_aes_block(aes256, 0, tweak_key, tweak, t_out);
}

int ang_xts_line(svBit aes256, svBit decrypt, const svBitVecVal *data_key,
                 const svBitVecVal *tweak_key, const svBitVecVal *tweak,
                 const svBitVecVal *line_in, svBitVecVal *line_out)
{
  uint8_t k1[KEY_FIELD_BYTES], k2[KEY_FIELD_BYTES], iv[BLOCK_BYTES];
  uint8_t in[LINE_BYTES], out[LINE_BYTES];

  vec_to_bytes(data_key, k1, KEY_FIELD_BYTES);
  vec_to_bytes(tweak_key, k2, KEY_FIELD_BYTES);
  vec_to_bytes(tweak, iv, BLOCK_BYTES);
  vec_to_bytes(line_in, in, LINE_BYTES);
  if (xts_line(aes256, decrypt, k1, k2, iv, in, out))
    return 1;
  bytes_to_vec(out, line_out, LINE_BYTES);
  return 0;
}

int ang_xts_line_from_t(svBit aes256, svBit decrypt, const svBitVecVal *data_key,
                        const svBitVecVal *t_in, const svBitVecVal *line_in,
                        svBitVecVal *line_out)
{
  uint8_t k1[KEY_FIELD_BYTES], t[BLOCK_BYTES], in[LINE_BYTES], out[LINE_BYTES];

  vec_to_bytes(data_key, k1, KEY_FIELD_BYTES);
  vec_to_bytes(t_in, t, BLOCK_BYTES);
  vec_to_bytes(line_in, in, LINE_BYTES);
  if (xts_from_t(aes256, decrypt, k1, t, in, out))
    return 1;
  bytes_to_vec(out, line_out, LINE_BYTES);
  return 0;
}

void ang_gf128_mul(const svBitVecVal *a, const svBitVecVal *b, svBitVecVal *product)
{
  uint8_t x[BLOCK_BYTES], y[BLOCK_BYTES], z[BLOCK_BYTES];

  vec_to_bytes(a, x, BLOCK_BYTES);
  vec_to_bytes(b, y, BLOCK_BYTES);
  gf128_mul(x, y, z);
  bytes_to_vec(z, product, BLOCK_BYTES);
}

void ang_ghash_line(const svBitVecVal *hash_key, const svBitVecVal *line,
                    svBitVecVal *value)
{
  uint8_t h[BLOCK_BYTES], data[LINE_BYTES], y[BLOCK_BYTES];

  vec_to_bytes(hash_key, h, BLOCK_BYTES);
  vec_to_bytes(line, data, LINE_BYTES);
  ghash(h, data, LINE_BYTES / BLOCK_BYTES, y);
  bytes_to_vec(y, value, BLOCK_BYTES);
}

/* Finds the parent counter under which a metadata tag was made: tries
   counters outward from a centre, both sides, up to span values each way.
   base is the pad input with the counter bytes zero. Returns 1 and the
   counter when a tag matches. */
int ang_meta_counter_search(const svBitVecVal *integrity_key, const svBitVecVal *base,
                            const svBitVecVal *hash, const svBitVecVal *tag,
                            long long centre, int span, long long *found)
{
  uint8_t key[BLOCK_BYTES], block[BLOCK_BYTES], pad[BLOCK_BYTES];
  uint8_t y[BLOCK_BYTES], mac[BLOCK_BYTES];
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
  int length = 0;
  int hit = 0;

  vec_to_bytes(integrity_key, key, BLOCK_BYTES);
  vec_to_bytes(base, block, BLOCK_BYTES);
  vec_to_bytes(hash, y, BLOCK_BYTES);
  vec_to_bytes(tag, mac, 8);
  if (ctx == NULL || EVP_EncryptInit_ex(ctx, EVP_aes_128_ecb(), NULL, key, NULL) != 1 ||
      EVP_CIPHER_CTX_set_padding(ctx, 0) != 1) {
    report_error("aes ecb");
    EVP_CIPHER_CTX_free(ctx);
    return 0;
  }
  for (long long step = 0; step <= 2 * (long long)span && !hit; step++) {
    long long counter = (step & 1) ? centre - (step + 1) / 2 : centre + step / 2;
    if (counter <= 0 || counter >= (1ll << 56))
      continue;
    for (int b = 0; b < 7; b++)
      block[7 + b] = (uint8_t)(counter >> (8 * b));
    if (EVP_EncryptUpdate(ctx, pad, &length, block, BLOCK_BYTES) != 1) {
      report_error("aes ecb");
      break;
    }
    hit = 1;
    for (int b = 0; b < 7; b++)
      if ((uint8_t)(pad[b] ^ y[b]) != mac[b])
        hit = 0;
    if (hit)
      *found = counter;
  }
  EVP_CIPHER_CTX_free(ctx);
  return hit;
}

/* Searches (major, minor) for a line tag whose counters the model does not
   know. Majors go outwards from centre within low to high, each under every
   minor from minor_low to minor_high, and take bytes 7 to 14 of the block and
   the minor byte 15. A bound tag encrypts the hash XOR the block, a padded
   tag is the hash XOR the encrypted block. */
int ang_line_counter_search(const svBitVecVal *integrity_key, const svBitVecVal *base,
                            const svBitVecVal *hash, const svBitVecVal *tag, svBit bound,
                            int minor_low, int minor_high, long long low, long long high,
                            long long centre, long long *major, int *minor)
{
  uint8_t key[BLOCK_BYTES], block[BLOCK_BYTES], in[BLOCK_BYTES], out[BLOCK_BYTES];
  uint8_t y[BLOCK_BYTES], mac[BLOCK_BYTES];
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
  int length = 0;
  int hit = 0;

  vec_to_bytes(integrity_key, key, BLOCK_BYTES);
  vec_to_bytes(base, block, BLOCK_BYTES);
  vec_to_bytes(hash, y, BLOCK_BYTES);
  vec_to_bytes(tag, mac, 8);
  if (ctx == NULL || EVP_EncryptInit_ex(ctx, EVP_aes_128_ecb(), NULL, key, NULL) != 1 ||
      EVP_CIPHER_CTX_set_padding(ctx, 0) != 1) {
    report_error("aes ecb");
    EVP_CIPHER_CTX_free(ctx);
    return 0;
  }
  if (low < 0)
    low = 0;
  if (centre < low)
    centre = low;
  if (centre > high)
    centre = high;
  for (long long step = 0; !hit; step++) {
    long long above = centre + step / 2;
    long long below = centre - (step + 1) / 2;
    long long counter = (step & 1) ? below : above;
    if (above > high && below < low)
      break;
    if (counter < low || counter > high)
      continue;
    for (int b = 0; b < 8; b++)
      block[7 + b] = (uint8_t)((unsigned long long)counter >> (8 * b));
    for (int m = minor_low; m <= minor_high && !hit; m++) {
      block[15] = (uint8_t)m;
      for (int b = 0; b < BLOCK_BYTES; b++)
        in[b] = bound ? (uint8_t)(block[b] ^ y[b]) : block[b];
      if (EVP_EncryptUpdate(ctx, out, &length, in, BLOCK_BYTES) != 1) {
        report_error("aes ecb");
        EVP_CIPHER_CTX_free(ctx);
        return 0;
      }
      hit = 1;
      for (int b = 0; b < 7; b++)
        if ((uint8_t)(bound ? out[b] : out[b] ^ y[b]) != mac[b])
          hit = 0;
      if (hit) {
        *major = counter;
        *minor = m;
      }
    }
  }
  EVP_CIPHER_CTX_free(ctx);
  return hit;
}

/* load check */

static uint64_t check_state = 0x243f6a8885a308d3ull;

static void check_fill(uint8_t *bytes, int count)
{
  for (int k = 0; k < count; k++) {
    uint64_t z = (check_state += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    bytes[k] = (uint8_t)(z ^ (z >> 31));
  }
}

/* a gcm tag over 64 bytes of aad and no plaintext is aes_k(j0) xor
   ghash_h(a || lengths), which checks this ghash against libcrypto */
static int check_gcm(int aes256)
{
  int key_bytes = aes256 ? 32 : 16;
  uint8_t key[KEY_FIELD_BYTES], iv[12], aad[LINE_BYTES];
  uint8_t zero[BLOCK_BYTES] = {0}, h[BLOCK_BYTES], j0[BLOCK_BYTES];
  uint8_t y[BLOCK_BYTES], ek_j0[BLOCK_BYTES], tag[BLOCK_BYTES];
  uint8_t lengths[BLOCK_BYTES] = {0};
  const EVP_CIPHER *cipher = aes256 ? EVP_aes_256_gcm() : EVP_aes_128_gcm();
  EVP_CIPHER_CTX *ctx;
  int length = 0;
  int ok;

  check_fill(key, key_bytes);
  check_fill(iv, sizeof iv);
  check_fill(aad, sizeof aad);

  ctx = EVP_CIPHER_CTX_new();
  ok = ctx != NULL &&
       EVP_EncryptInit_ex(ctx, cipher, NULL, key, iv) == 1 &&
       EVP_EncryptUpdate(ctx, NULL, &length, aad, sizeof aad) == 1 &&
       EVP_EncryptFinal_ex(ctx, tag, &length) == 1 &&
       EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, BLOCK_BYTES, tag) == 1;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok) {
    report_error("aes gcm");
    return 1;
  }

  if (aes_ecb(aes256, 0, key, zero, h, BLOCK_BYTES))
    return 1;
  memcpy(j0, iv, sizeof iv);
  memset(j0 + sizeof iv, 0, 3);
  j0[BLOCK_BYTES - 1] = 1;
  if (aes_ecb(aes256, 0, key, j0, ek_j0, BLOCK_BYTES))
    return 1;

  /* aad length in bits, big-endian, then a zero plaintext length */
  lengths[6] = (uint8_t)((8 * sizeof aad) >> 8);
  lengths[7] = (uint8_t)(8 * sizeof aad);
  ghash(h, aad, LINE_BYTES / BLOCK_BYTES, y);
  for (int k = 0; k < BLOCK_BYTES; k++)
    y[k] ^= lengths[k];
  gf128_mul(y, h, y);
  for (int k = 0; k < BLOCK_BYTES; k++)
    y[k] ^= ek_j0[k];
  return memcmp(y, tag, BLOCK_BYTES) != 0;
}

/* the line hash must equal c0.h^4 + c1.h^3 + c2.h^2 + c3.h */
static int check_powers(void)
{
  uint8_t h[BLOCK_BYTES], data[LINE_BYTES], horner[BLOCK_BYTES];
  uint8_t power[BLOCK_BYTES], term[BLOCK_BYTES], sum[BLOCK_BYTES] = {0};

  check_fill(h, BLOCK_BYTES);
  check_fill(data, LINE_BYTES);
  ghash(h, data, LINE_BYTES / BLOCK_BYTES, horner);
  memcpy(power, h, BLOCK_BYTES);
  for (int j = LINE_BYTES / BLOCK_BYTES - 1; j >= 0; j--) {
    gf128_mul(data + BLOCK_BYTES * j, power, term);
    for (int k = 0; k < BLOCK_BYTES; k++)
      sum[k] ^= term[k];
    gf128_mul(power, h, power);
  }
  return memcmp(sum, horner, BLOCK_BYTES) != 0;
}

/* libcrypto xts against the form built from blocks, both directions */
static int check_xts(int aes256)
{
  uint8_t k1[KEY_FIELD_BYTES], k2[KEY_FIELD_BYTES], tweak[BLOCK_BYTES], t[BLOCK_BYTES];
  uint8_t plain[LINE_BYTES], by_evp[LINE_BYTES], by_blocks[LINE_BYTES], back[LINE_BYTES];

  check_fill(k1, sizeof k1);
  check_fill(k2, sizeof k2);
  check_fill(tweak, sizeof tweak);
  check_fill(plain, sizeof plain);
  if (xts_evp(aes256, 0, k1, k2, tweak, plain, by_evp) ||
      aes_ecb(aes256, 0, k2, tweak, t, BLOCK_BYTES) ||
      xts_from_t(aes256, 0, k1, t, plain, by_blocks) ||
      xts_evp(aes256, 1, k1, k2, tweak, by_evp, back))
    return 1;
  if (memcmp(by_evp, by_blocks, LINE_BYTES) != 0 || memcmp(back, plain, LINE_BYTES) != 0)
    return 1;
  if (xts_from_t(aes256, 1, k1, t, by_evp, back))
    return 1;
  return memcmp(back, plain, LINE_BYTES) != 0;
}

static int self_check_failures = -1;

int ang_crypto_self_check(void)
{
  if (self_check_failures >= 0)
    return self_check_failures;

  self_check_failures = 0;
  for (int n = 0; n < SELF_CHECK_CASES; n++) {
    int aes256 = n & 1;
    self_check_failures += check_gcm(aes256);
    self_check_failures += check_powers();
    self_check_failures += check_xts(aes256);
  }
  return self_check_failures;
}

int ang_crypto_self_check_cases(void)
{
  return 3 * SELF_CHECK_CASES;
}

/* stop while the library loads if the reference disagrees with libcrypto,
   before any test can use it */
__attribute__((constructor)) static void load_check(void)
{
  int failures = ang_crypto_self_check();

  if (failures != 0) {
    fprintf(stderr,
            "ang_crypto_dpi: FATAL: load check failed in %d of %d cases "
            "(ghash against libcrypto gcm, xts forms)\n",
            failures, ang_crypto_self_check_cases());
    exit(1);
  }
}
