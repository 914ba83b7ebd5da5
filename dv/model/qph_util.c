/* Model helpers */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "qph_model.h"

int qph_data_sb_len(int cw_per_sb) { return cw_per_sb * QPH_CW_SYMS; }

int qph_block_len(int cw_per_sb) { return QPH_NUM_SUBBLOCKS * (QPH_SMALL_LEN + qph_data_sb_len(cw_per_sb)); }

int qph_block_payload_bits(int cw_per_sb) { return QPH_NUM_SUBBLOCKS * cw_per_sb * QPH_CW_PAYLOAD_BITS; }

int qph_phase65_step(int cw_per_sb) { return qph_block_payload_bits(cw_per_sb) % 65; }

void qph_position(int cw_per_sb, int n, qph_pos_t *pos) {
  int period = QPH_SMALL_LEN + qph_data_sb_len(cw_per_sb);
  int sb = n / period;
  int offset = n % period;

  memset(pos, 0, sizeof(*pos));
  pos->sb_index = sb;
  if (offset < QPH_SMALL_LEN) {
    pos->sym = offset;
    if (sb == 0) {
      pos->kind = QPH_SB_S1;
    } else if (sb & 1) {
      pos->kind = QPH_SB_PHS;
      pos->small_index = (sb - 1) / 2;
    } else {
      pos->kind = QPH_SB_S2;
      pos->small_index = (sb - 2) / 2;
    }
  } else {
    pos->kind = QPH_SB_DATA;
    pos->sym = offset - QPH_SMALL_LEN;
    pos->cw = pos->sym / QPH_CW_SYMS;
    pos->cw_sym = pos->sym % QPH_CW_SYMS;
  }
}

/* Pilot and header level of one bit, with amplitudes above the DAC range saturated */
int qph_pam2_level(int bit, int amp) {
  int level = bit ? -amp : amp;
  if (level > QPH_DAC_MAX) return QPH_DAC_MAX;
  if (level < QPH_DAC_MIN) return QPH_DAC_MIN;
  return level;
}

int qph_sat(int64_t x, int width) {
  int64_t hi = ((int64_t)1 << (width - 1)) - 1;
  int64_t lo = -((int64_t)1 << (width - 1));
  if (x > hi) return (int)hi;
  if (x < lo) return (int)lo;
  return (int)x;
}

int64_t qph_sat64(int64_t x, int width) {
  int64_t hi = ((int64_t)1 << (width - 1)) - 1;
  int64_t lo = -((int64_t)1 << (width - 1));
  if (x > hi) return hi;
  if (x < lo) return lo;
  return x;
}

/* Quotient rounded toward minus infinity */
int64_t qph_floor_div(int64_t num, int64_t den) {
  int64_t q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return q;
}

int qph_clip(int x, int lo, int hi) { return x < lo ? lo : (x > hi ? hi : x); }

double qph_clip_float(double x, double lo, double hi) { return x < lo ? lo : (x > hi ? hi : x); }

int qph_wrap(int64_t x, int width) {
  uint64_t mask = ((uint64_t)1 << width) - 1;
  uint64_t u = (uint64_t)x & mask;
  if (u >> (width - 1)) return (int)((int64_t)u - ((int64_t)1 << width));
  return (int)u;
}

int64_t qph_asr(int64_t x, int shift) {
  if (x >= 0) return x >> shift;
  return -((-x + ((int64_t)1 << shift) - 1) >> shift);
}

int qph_quantize(double x, int frac, int width) {
  return qph_sat((int64_t)floor(x * (double)(1 << frac) + 0.5), width);
}

void qph_fifo_init(qph_fifo_t *fifo, size_t rec) {
  memset(fifo, 0, sizeof(*fifo));
  fifo->rec = rec;
}

void qph_fifo_free(qph_fifo_t *fifo) {
  free(fifo->data);
  fifo->data = NULL;
  fifo->cap = fifo->head = fifo->count = 0;
}

void qph_fifo_clear(qph_fifo_t *fifo) { fifo->head = fifo->count = 0; }

void qph_fifo_push(qph_fifo_t *fifo, const void *rec) {
  size_t tail;

  if (fifo->count == fifo->cap) {
    size_t cap = fifo->cap ? fifo->cap * 2 : 64;
    unsigned char *data = (unsigned char *)malloc(cap * fifo->rec);
    size_t first = fifo->cap - fifo->head;
    if (!data) abort();
    if (fifo->count) {
      if (first > fifo->count) first = fifo->count;
      memcpy(data, fifo->data + fifo->head * fifo->rec, first * fifo->rec);
      memcpy(data + first * fifo->rec, fifo->data, (fifo->count - first) * fifo->rec);
    }
    free(fifo->data);
    fifo->data = data;
    fifo->cap = cap;
    fifo->head = 0;
  }
  tail = (fifo->head + fifo->count) % fifo->cap;
  memcpy(fifo->data + tail * fifo->rec, rec, fifo->rec);
  fifo->count++;
}

int qph_fifo_pop(qph_fifo_t *fifo, void *rec) {
  if (!fifo->count) return 0;
  if (rec) memcpy(rec, fifo->data + fifo->head * fifo->rec, fifo->rec);
  fifo->head = (fifo->head + 1) % fifo->cap;
  fifo->count--;
  return 1;
}

size_t qph_fifo_count(const qph_fifo_t *fifo) { return fifo->count; }

void qph_lfsr_init(qph_lfsr_t *lfsr, int len, int tap, uint32_t seed) {
  lfsr->len = len;
  lfsr->tap = tap;
  lfsr->reg = seed & ((1u << len) - 1);
}

/* Step the register, with r[i] held in bit L-1-i */
int qph_lfsr_next(qph_lfsr_t *lfsr) {
  int len = lfsr->len;
  int out = (int)((lfsr->reg >> (len - 1)) & 1u);
  uint32_t feedback = ((lfsr->reg >> (len - lfsr->tap)) ^ lfsr->reg) & 1u;
  lfsr->reg = (lfsr->reg >> 1) | (feedback << (len - 1));
  return out;
}

void qph_s1_bits(uint8_t bits[QPH_PILOT_LEN]) {
  qph_lfsr_t lfsr;
  int i;

  qph_lfsr_init(&lfsr, QPH_S1_LEN, QPH_S1_TAP, QPH_S1_SEED);
  for (i = 0; i < QPH_PILOT_LEN; i++) bits[i] = (uint8_t)qph_lfsr_next(&lfsr);
}

void qph_s2_bits(uint8_t bits[QPH_S2_BITS]) {
  qph_lfsr_t lfsr;
  int i;

  qph_lfsr_init(&lfsr, QPH_S2_LEN, QPH_S2_TAP, QPH_S2_SEED);
  for (i = 0; i < QPH_S2_BITS; i++) bits[i] = (uint8_t)qph_lfsr_next(&lfsr);
}

void qph_bscr_init(qph_lfsr_t *lfsr) { qph_lfsr_init(lfsr, QPH_BSCR_LEN, QPH_BSCR_TAP, QPH_BSCR_SEED); }

void qph_hscr_init(qph_lfsr_t *lfsr) { qph_lfsr_init(lfsr, QPH_HSCR_LEN, QPH_HSCR_TAP, QPH_HSCR_SEED); }

void qph_sscr_init(qph_lfsr_t *lfsr) { qph_lfsr_init(lfsr, QPH_SSCR_LEN, QPH_SSCR_TAP, QPH_SSCR_SEED); }
