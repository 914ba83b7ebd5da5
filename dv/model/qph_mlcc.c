/* Two-level coset code */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "qph_model.h"

static int gray_coord(int g1, int g0) { return 2 * (2 * g1 + (g1 ^ g0)) - 3; }

void qph_l1_map(int c0, int c1, int c2, int c3, int u[2]) {
  u[0] = gray_coord(c0 & 1, c1 & 1);
  u[1] = gray_coord(c2 & 1, c3 & 1);
}

void qph_l2_map(int l0, int l1, int l2, int w[2]) {
  int ax = 2 * (l0 & 1) + ((l0 ^ l1) & 1);
  int ay = 2 * (l2 & 1) + (ax & 1);
  w[0] = 8 * ax - 12;
  w[1] = 8 * ay - 12;
}

static int gray_bits(int index) {
  int g1 = (index >> 1) & 1;
  return (g1 << 1) | (g1 ^ (index & 1));
}

/* Slice one coordinate, first stream bit in bit 1 */
int qph_l1_slice_fixed(int q) {
  int r = qph_wrap((int64_t)q - 128, 8);
  return gray_bits((r + 128) >> 6);
}

int qph_l1_slice_float(double q) {
  double r = q - 4.0;
  int index;
  r -= 8.0 * floor((r + 4.0) / 8.0);
  index = (int)floor((r + 4.0) / 2.0);
  if (index < 0) index = 0;
  if (index > 3) index = 3;
  return gray_bits(index);
}

static int l2_bits(int ax, int ay) {
  int l0 = (ax >> 1) & 1;
  int l1 = l0 ^ (ax & 1);
  int l2 = (ay >> 1) & 1;
  return l0 | (l1 << 1) | (l2 << 2);
}

/* Detect one point, l0 in bit 0 */
int qph_l2_detect_fixed(const int q[2], const int u[2]) {
  int64_t t[2], rounded[2], error[2];
  int i;

  for (i = 0; i < 2; i++) {
    t[i] = (int64_t)q[i] - 32 * (int64_t)u[i] + 384;
    rounded[i] = qph_asr(t[i] + 128, 8);
    error[i] = t[i] - 256 * rounded[i];
  }
  if ((rounded[0] + rounded[1]) & 1) {
    int move = llabs(error[0]) >= llabs(error[1]) ? 0 : 1;
    rounded[move] += error[move] >= 0 ? 1 : -1;
  }
  return l2_bits((int)(rounded[0] & 3), (int)(rounded[1] & 3));
}

int qph_l2_detect_float(const double q[2], const int u[2]) {
  double t[2], error[2];
  int64_t rounded[2];
  int i;

  for (i = 0; i < 2; i++) {
    t[i] = (q[i] - u[i] + 12.0) / 8.0;
    rounded[i] = (int64_t)floor(t[i] + 0.5);
    error[i] = t[i] - (double)rounded[i];
  }
  if ((rounded[0] + rounded[1]) & 1) {
    int move = fabs(error[0]) >= fabs(error[1]) ? 0 : 1;
    rounded[move] += error[move] >= 0.0 ? 1 : -1;
  }
  return l2_bits((int)(rounded[0] & 3), (int)(rounded[1] & 3));
}

/* Map point k, taking its payload bits in stream order from next_bit */
void qph_mlcc_point(qph_bch_enc_t *enc, int k, int (*next_bit)(void *), void *source, int sym[2], int level1[4]) {
  int c[4], l[3], u[2], w[2];
  int j;

  /* Take message bits or parity for level 1 */
  for (j = 0; j < 4; j++) {
    if (k < QPH_INFO_POINTS) {
      c[j] = next_bit(source) & 1;
      qph_bch_enc_bit(enc, c[j]);
    } else {
      c[j] = qph_bch_enc_parity(enc, 4 * (k - QPH_INFO_POINTS) + j);
    }
    if (level1) level1[j] = c[j];
  }

  /* Add the level-2 point */
  for (j = 0; j < 3; j++) l[j] = next_bit(source) & 1;
  qph_l1_map(c[0], c[1], c[2], c[3], u);
  qph_l2_map(l[0], l[1], l[2], w);
  sym[0] = u[0] + w[0];
  sym[1] = u[1] + w[1];
}

typedef struct {
  const uint8_t *bits;
  int pos;
} bit_reader_t;

static int read_bit(void *source) {
  bit_reader_t *reader = (bit_reader_t *)source;
  return reader->bits[reader->pos++];
}

void qph_mlcc_encode(const uint8_t payload[QPH_CW_PAYLOAD_BITS], int sym[QPH_CW_SYMS], uint8_t cw_bits[QPH_BCH_N]) {
  qph_bch_enc_t enc;
  bit_reader_t reader;
  int k, j;

  qph_bch_init();
  qph_bch_enc_reset(&enc);
  reader.bits = payload;
  reader.pos = 0;
  for (k = 0; k < QPH_CW_POINTS; k++) {
    int c[4];
    qph_mlcc_point(&enc, k, read_bit, &reader, sym + 2 * k, c);
    if (cw_bits)
      for (j = 0; j < 4; j++) cw_bits[4 * k + j] = (uint8_t)c[j];
  }
}

static void merge(const qph_cw_decode_t *dec, uint8_t payload[QPH_CW_PAYLOAD_BITS]) {
  int pos = 0;
  int k, j;

  for (k = 0; k < QPH_CW_POINTS; k++) {
    if (k < QPH_INFO_POINTS)
      for (j = 0; j < 4; j++) payload[pos++] = dec->corrected[4 * k + j];
    for (j = 0; j < 3; j++) payload[pos++] = dec->level2[3 * k + j];
  }
}

static void store_level2(qph_cw_decode_t *dec, int k, int bits) {
  int j;
  for (j = 0; j < 3; j++) dec->level2[3 * k + j] = (uint8_t)((bits >> j) & 1);
}

void qph_mlcc_decode_fixed(const int q[QPH_CW_SYMS], uint8_t payload[QPH_CW_PAYLOAD_BITS], qph_cw_decode_t *dec) {
  qph_bch_result_t res;
  int k;

  /* Slice level 1 and correct it */
  for (k = 0; k < QPH_CW_POINTS; k++) {
    int first = qph_l1_slice_fixed(q[2 * k]);
    int second = qph_l1_slice_fixed(q[2 * k + 1]);
    dec->hard[4 * k] = (uint8_t)(first >> 1);
    dec->hard[4 * k + 1] = (uint8_t)(first & 1);
    dec->hard[4 * k + 2] = (uint8_t)(second >> 1);
    dec->hard[4 * k + 3] = (uint8_t)(second & 1);
  }
  qph_bch_decode(dec->hard, dec->corrected, &res);
  dec->fail = res.fail;
  dec->count = res.count;

  /* Subtract the corrected level-1 point and detect level 2 */
  for (k = 0; k < QPH_CW_POINTS; k++) {
    const uint8_t *c = dec->corrected + 4 * k;
    int u[2];
    qph_l1_map(c[0], c[1], c[2], c[3], u);
    store_level2(dec, k, qph_l2_detect_fixed(q + 2 * k, u));
  }
  merge(dec, payload);
}

void qph_mlcc_decode_float(const double q[QPH_CW_SYMS], uint8_t payload[QPH_CW_PAYLOAD_BITS],
                           qph_cw_decode_t *dec) {
  qph_bch_result_t res;
  int k;

  /* Slice level 1 and correct it */
  for (k = 0; k < QPH_CW_POINTS; k++) {
    int first = qph_l1_slice_float(q[2 * k]);
    int second = qph_l1_slice_float(q[2 * k + 1]);
    dec->hard[4 * k] = (uint8_t)(first >> 1);
    dec->hard[4 * k + 1] = (uint8_t)(first & 1);
    dec->hard[4 * k + 2] = (uint8_t)(second >> 1);
    dec->hard[4 * k + 3] = (uint8_t)(second & 1);
  }
  qph_bch_decode(dec->hard, dec->corrected, &res);
  dec->fail = res.fail;
  dec->count = res.count;

  /* Subtract the corrected level-1 point and detect level 2 */
  for (k = 0; k < QPH_CW_POINTS; k++) {
    const uint8_t *c = dec->corrected + 4 * k;
    int u[2];
    qph_l1_map(c[0], c[1], c[2], c[3], u);
    store_level2(dec, k, qph_l2_detect_float(q + 2 * k, u));
  }
  merge(dec, payload);
}
