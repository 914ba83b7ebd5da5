/* BCH codes of the line */

#include <stdlib.h>
#include <string.h>

#include "qph_model.h"

typedef struct {
  int m;
  int order;
  int poly;
  int *exp;
  int *log;
} gf_t;

static int gf11_exp[2 * QPH_BCH_N_FULL];
static int gf11_log[QPH_BCH_N_FULL + 1];
static int gf7_exp[2 * QPH_HDR_BCH_N];
static int gf7_log[QPH_HDR_BCH_N + 1];
static gf_t gf11 = {QPH_GF_M, QPH_BCH_N_FULL, QPH_GF_POLY, gf11_exp, gf11_log};
static gf_t gf7 = {QPH_HDR_GF_M, QPH_HDR_BCH_N, QPH_HDR_GF_POLY, gf7_exp, gf7_log};

static int initialized;
static uint8_t gen_bits[QPH_BCH_PARITY + 1];
static uint64_t gen_low[5];
static uint64_t rem_table[256][5];
static int hdr_gen;

#define TOP_WORD_BITS (QPH_BCH_PARITY - 256)
#define TOP_WORD_MASK ((1ull << TOP_WORD_BITS) - 1)

static void gf_build(gf_t *gf) {
  int x = 1;
  int i;

  for (i = 0; i < gf->order; i++) {
    gf->exp[i] = x;
    gf->exp[i + gf->order] = x;
    gf->log[x] = i;
    x <<= 1;
    if (x >> gf->m) x ^= gf->poly;
  }
  gf->log[0] = -1;
}

static int gf_mul(const gf_t *gf, int a, int b) {
  if (!a || !b) return 0;
  return gf->exp[gf->log[a] + gf->log[b]];
}

static int gf_inv(const gf_t *gf, int a) { return gf->exp[(gf->order - gf->log[a]) % gf->order]; }

/* Multiply (x + alpha^r) over the cyclotomic cosets of 1, 3, ..., 2t-1 */
static int gf_generator(const gf_t *gf, int t, uint8_t *bits) {
  char *is_root = (char *)calloc((size_t)gf->order, 1);
  int *poly = (int *)calloc((size_t)gf->order + 1, sizeof(int));
  int degree = 0;
  int i, j;

  if (!is_root || !poly) abort();
  for (j = 1; j < 2 * t; j += 2) {
    int r = j;
    do {
      is_root[r] = 1;
      r = (2 * r) % gf->order;
    } while (r != j);
  }

  poly[0] = 1;
  for (i = 0; i < gf->order; i++) {
    int a;
    if (!is_root[i]) continue;
    a = gf->exp[i];
    degree++;
    for (j = degree; j > 0; j--) poly[j] = poly[j - 1] ^ gf_mul(gf, a, poly[j]);
    poly[0] = gf_mul(gf, a, poly[0]);
  }

  for (i = 0; i <= degree; i++) {
    if (poly[i] > 1) abort();
    bits[i] = (uint8_t)poly[i];
  }
  free(is_root);
  free(poly);
  return degree;
}

static void reg_shift(uint64_t reg[5], int count) {
  int w;

  for (w = 4; w > 0; w--) reg[w] = (reg[w] << count) | (reg[w - 1] >> (64 - count));
  reg[0] <<= count;
  reg[4] &= TOP_WORD_MASK;
}

static int reg_bit(const uint64_t reg[5], int index) { return (int)((reg[index >> 6] >> (index & 63)) & 1u); }

void qph_bch_enc_reset(qph_bch_enc_t *enc) { memset(enc->reg, 0, sizeof(enc->reg)); }

void qph_bch_enc_bit(qph_bch_enc_t *enc, int bit) {
  int feedback = (bit & 1) ^ reg_bit(enc->reg, QPH_BCH_PARITY - 1);
  int w;

  reg_shift(enc->reg, 1);
  if (feedback)
    for (w = 0; w < 5; w++) enc->reg[w] ^= gen_low[w];
}

int qph_bch_enc_parity(const qph_bch_enc_t *enc, int index) {
  return reg_bit(enc->reg, QPH_BCH_PARITY - 1 - index);
}

void qph_bch_init(void) {
  int value, i;

  if (initialized) return;

  /* Build the fields and the level-1 generator */
  gf_build(&gf11);
  gf_build(&gf7);

  if (gf_generator(&gf11, QPH_BCH_T, gen_bits) != QPH_BCH_PARITY) abort();
  memset(gen_low, 0, sizeof(gen_low));
  for (i = 0; i < QPH_BCH_PARITY; i++)
    if (gen_bits[i]) gen_low[i >> 6] |= 1ull << (i & 63);

  /* Tabulate v(x) x^308 mod g(x) */
  for (value = 0; value < 256; value++) {
    qph_bch_enc_t enc;
    qph_bch_enc_reset(&enc);
    for (i = 7; i >= 0; i--) qph_bch_enc_bit(&enc, (value >> i) & 1);
    memcpy(rem_table[value], enc.reg, sizeof(enc.reg));
  }

  /* Build the header generator */
  {
    uint8_t bits[QPH_HDR_BCH_N + 1];
    int degree = gf_generator(&gf7, QPH_HDR_BCH_T, bits);
    hdr_gen = 0;
    for (i = 0; i <= degree; i++) hdr_gen |= bits[i] << i;
  }
  initialized = 1;
}

void qph_bch_generator(uint8_t gen[QPH_BCH_PARITY + 1]) {
  qph_bch_init();
  memcpy(gen, gen_bits, sizeof(gen_bits));
}

int qph_hdr_bch_generator(void) {
  qph_bch_init();
  return hdr_gen;
}

void qph_bch_encode(const uint8_t msg[QPH_BCH_K], uint8_t cw[QPH_BCH_N]) {
  qph_bch_enc_t enc;
  int i;

  qph_bch_init();
  qph_bch_enc_reset(&enc);
  for (i = 0; i < QPH_BCH_K; i++) {
    cw[i] = msg[i] & 1;
    qph_bch_enc_bit(&enc, cw[i]);
  }
  for (i = 0; i < QPH_BCH_PARITY; i++) cw[QPH_BCH_K + i] = (uint8_t)qph_bch_enc_parity(&enc, i);
}

/* Run Berlekamp-Massey over synd[1..2t], returning the register length L */
static int berlekamp_massey(const gf_t *gf, const int *synd, int two_t, int *lambda) {
  int size = 2 * two_t + 2;
  int *prev = (int *)calloc((size_t)size, sizeof(int));
  int *save = (int *)calloc((size_t)size, sizeof(int));
  int length = 0, gap = 1, last = 1;
  int n, i, degree;

  if (!prev || !save) abort();
  memset(lambda, 0, (size_t)size * sizeof(int));
  lambda[0] = 1;
  prev[0] = 1;

  for (n = 0; n < two_t; n++) {
    int d = synd[n + 1];
    int coef;
    for (i = 1; i <= length; i++) d ^= gf_mul(gf, lambda[i], synd[n + 1 - i]);
    if (!d) {
      gap++;
      continue;
    }
    coef = gf_mul(gf, d, gf_inv(gf, last));
    if (2 * length <= n) {
      memcpy(save, lambda, (size_t)size * sizeof(int));
      for (i = 0; i + gap < size; i++) lambda[i + gap] ^= gf_mul(gf, coef, prev[i]);
      length = n + 1 - length;
      memcpy(prev, save, (size_t)size * sizeof(int));
      last = d;
      gap = 1;
    } else {
      for (i = 0; i + gap < size; i++) lambda[i + gap] ^= gf_mul(gf, coef, prev[i]);
      gap++;
    }
  }

  /* A locator whose degree falls short of L is not a valid error pattern, so
     the caller compares roots with L and fails it */
  degree = 0;
  for (i = 0; i < size; i++)
    if (lambda[i]) degree = i;
  free(prev);
  free(save);
  return degree > length ? degree : length;
}

/* Search degrees 0..n-1 for roots of Lambda */
static int chien(const gf_t *gf, const int *lambda, int degree, int n, int *pos) {
  int lg[2 * QPH_BCH_T + 2];
  int roots = 0;
  int i, k;

  for (k = 0; k <= degree; k++) lg[k] = lambda[k] ? gf->log[lambda[k]] : -1;
  for (i = 0; i < n && roots < degree; i++) {
    int sum = 0;
    for (k = 0; k <= degree; k++)
      if (lg[k] >= 0) {
        sum ^= gf->exp[lg[k]];
        lg[k] -= k;
        if (lg[k] < 0) lg[k] += gf->order;
      }
    if (!sum) pos[roots++] = i;
  }
  return roots;
}

void qph_bch_decode(const uint8_t rx[QPH_BCH_N], uint8_t out[QPH_BCH_N], qph_bch_result_t *res) {
  uint64_t reg[5] = {0, 0, 0, 0, 0};
  int synd[2 * QPH_BCH_T + 1];
  int lambda[4 * QPH_BCH_T + 2];
  int pos[2 * QPH_BCH_T + 2];
  int nonzero = 0;
  int byte, i, j, w, degree, roots;

  qph_bch_init();
  memcpy(out, rx, QPH_BCH_N);
  memset(res, 0, sizeof(*res));

  /* Divide r(x) by g(x) a byte at a time */
  for (byte = 0; byte < QPH_BCH_N / 8; byte++) {
    int top = (int)((reg[4] >> (TOP_WORD_BITS - 8)) & 0xFF);
    int value = 0;
    for (i = 0; i < 8; i++) value = (value << 1) | (rx[8 * byte + i] & 1);
    reg_shift(reg, 8);
    for (w = 0; w < 5; w++) reg[w] ^= rem_table[top][w];
    reg[0] ^= (uint64_t)value;
  }
  for (w = 0; w < 5; w++) nonzero |= reg[w] != 0;
  if (!nonzero) return;

  /* Evaluate odd syndromes, square for even ones */
  memset(synd, 0, sizeof(synd));
  for (i = 0; i < QPH_BCH_PARITY; i++) {
    if (!reg_bit(reg, i)) continue;
    for (j = 1; j < 2 * QPH_BCH_T; j += 2) synd[j] ^= gf11.exp[(i * j) % gf11.order];
  }
  for (j = 2; j <= 2 * QPH_BCH_T; j += 2) synd[j] = gf_mul(&gf11, synd[j / 2], synd[j / 2]);

  /* Locate the errors among the 1,976 real positions only */
  degree = berlekamp_massey(&gf11, synd, 2 * QPH_BCH_T, lambda);
  res->degree = degree;
  if (degree > QPH_BCH_T) {
    res->fail = 1;
    return;
  }
  roots = chien(&gf11, lambda, degree, QPH_BCH_N, pos);
  if (roots != degree) {
    res->fail = 1;
    return;
  }
  /* Flip the located bits */
  for (i = 0; i < roots; i++) out[QPH_BCH_N - 1 - pos[i]] ^= 1;
  res->count = roots;
}

void qph_hdr_cw_encode(const uint8_t msg[QPH_HDR_INFO_BITS], uint8_t cw[QPH_HDR_CW_BITS]) {
  int parity_len = QPH_HDR_BCH_N - QPH_HDR_INFO_BITS;
  int reg = 0, parity = 0;
  int i;

  qph_bch_init();
  for (i = 0; i < QPH_HDR_INFO_BITS; i++) {
    int feedback = (msg[i] & 1) ^ ((reg >> (parity_len - 1)) & 1);
    cw[i] = msg[i] & 1;
    reg = (reg << 1) & ((1 << parity_len) - 1);
    if (feedback) reg ^= hdr_gen & ((1 << parity_len) - 1);
  }
  for (i = 0; i < parity_len; i++) cw[QPH_HDR_INFO_BITS + i] = (uint8_t)((reg >> (parity_len - 1 - i)) & 1);
  for (i = 0; i < QPH_HDR_BCH_N; i++) parity ^= cw[i];
  cw[QPH_HDR_BCH_N] = (uint8_t)parity;
}

void qph_hdr_cw_decode(const uint8_t rx[QPH_HDR_CW_BITS], uint8_t out[QPH_HDR_CW_BITS], qph_bch_result_t *res) {
  int synd[2 * QPH_HDR_BCH_T + 1];
  int lambda[4 * QPH_HDR_BCH_T + 2];
  int pos[2 * QPH_HDR_BCH_T + 2];
  int parity = 0, nonzero = 0;
  int i, j, degree, roots;

  qph_bch_init();
  memcpy(out, rx, QPH_HDR_CW_BITS);
  memset(res, 0, sizeof(*res));

  memset(synd, 0, sizeof(synd));
  for (i = 0; i < QPH_HDR_CW_BITS; i++) parity ^= rx[i] & 1;
  for (i = 0; i < QPH_HDR_BCH_N; i++) {
    int degree_i = QPH_HDR_BCH_N - 1 - i;
    if (!(rx[i] & 1)) continue;
    for (j = 1; j <= 2 * QPH_HDR_BCH_T; j++) synd[j] ^= gf7.exp[(degree_i * j) % gf7.order];
  }
  for (j = 1; j <= 2 * QPH_HDR_BCH_T; j++) nonzero |= synd[j];

  /* Fix a lone parity-bit error */
  if (!nonzero) {
    if (parity) {
      out[QPH_HDR_BCH_N] ^= 1;
      res->count = 1;
    }
    return;
  }

  degree = berlekamp_massey(&gf7, synd, 2 * QPH_HDR_BCH_T, lambda);
  res->degree = degree;
  if (degree > QPH_HDR_BCH_T) {
    res->fail = 1;
    return;
  }
  roots = chien(&gf7, lambda, degree, QPH_HDR_BCH_N, pos);
  if (roots != degree) {
    res->fail = 1;
    return;
  }

  /* Reject two BCH errors with odd overall parity, which means three or more */
  if (degree == 2 && parity) {
    res->fail = 1;
    return;
  }
  for (i = 0; i < roots; i++) out[QPH_HDR_BCH_N - 1 - pos[i]] ^= 1;
  res->count = roots;
  if (degree == 1 && !parity) {
    out[QPH_HDR_BCH_N] ^= 1;
    res->count = 2;
  }
}
