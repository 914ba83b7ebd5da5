/* Receive chain model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "qph_model.h"

#define RING 64

int qph_ffe_fixed(const int taps[QPH_NUM_TAPS], const int window[QPH_NUM_TAPS]) {
  int64_t sum = 0;
  int i;
  for (i = 0; i < QPH_NUM_TAPS; i++) sum += (int64_t)taps[i] * window[i];
  return qph_sat(qph_asr(sum + (1 << 5), 6), QPH_FFE_OUT_W);
}

double qph_ffe_float(const double taps[QPH_NUM_TAPS], const double window[QPH_NUM_TAPS]) {
  double sum = 0.0;
  int i;
  for (i = 0; i < QPH_NUM_TAPS; i++) sum += taps[i] * window[i];
  return sum;
}

int qph_fbf_fixed(int z, const int taps[QPH_NUM_TAPS], const int past[QPH_NUM_TAPS]) {
  int64_t sum = 0;
  int i;
  for (i = 0; i < QPH_NUM_TAPS; i++) sum += (int64_t)taps[i] * past[i];
  return qph_sat((int64_t)z - qph_asr(sum + (1 << 7), 8), QPH_FFE_OUT_W);
}

double qph_fbf_float(double z, const double taps[QPH_NUM_TAPS], const double past[QPH_NUM_TAPS]) {
  double sum = 0.0;
  int i;
  for (i = 0; i < QPH_NUM_TAPS; i++) sum += taps[i] * past[i];
  return z - sum / 16.0;
}

int qph_l2_coord_fixed(int z, int flip) {
  int value = flip ? qph_wrap(-(int64_t)z, QPH_FFE_OUT_W) : z;
  return qph_wrap(qph_asr((int64_t)value + 2, 2), QPH_L2_COORD_W);
}

double qph_l2_coord_float(double z, int flip) { return qph_mod32(flip ? -z : z); }

typedef struct {
  int delay;
  int ffe[QPH_NUM_TAPS];
  int fb[QPH_NUM_TAPS];
  double ffe_float[QPH_NUM_TAPS];
  double fb_float[QPH_NUM_TAPS];
} coef_set_t;

struct qph_rx {
  qph_rx_config_t cfg;
  int block_len;
  int trace;

  double adc[RING];
  int64_t adc_count;
  int64_t next_sym;

  coef_set_t active;
  coef_set_t armed;
  int is_armed;
  int64_t partner_switch;
  int partner_tx_set;
  int partner_next_set;
  int armed_set;

  uint8_t s1[QPH_PILOT_LEN];
  uint8_t s2[QPH_S2_BITS];
  int past[QPH_NUM_TAPS];
  double past_float[QPH_NUM_TAPS];

  uint8_t hdr_line[QPH_HDR_CW_BITS];
  uint8_t hdr_msg[QPH_HDR_MSG_BITS];
  qph_hdr_status_t hdr_status;

  int q[QPH_CW_SYMS];
  double q_float[QPH_CW_SYMS];
  qph_lfsr_t sscr;
  qph_lfsr_t bscr;
  qph_cw_decode_t dec;

  int phase;
  int phase_known;
  int header_phase;
  int64_t header_phase_block;
  int aligned;
  int skip;
  qph_blk65_t acc;
  int acc_bits;
  int acc_error;
  qph_dec65_t dec65;
  qph_gmii_t held[8];
  int held_valid;

  qph_fifo_t bytes;
  qph_fifo_t cws;
  qph_fifo_t syms;
  qph_fifo_t points;
  qph_fifo_t blks;
  qph_fifo_t hdrs;
  qph_rx_stats_t stats;
};

void qph_rx_default_config(qph_rx_config_t *cfg, int cw_per_sb, int fixed) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->cw_per_sb = cw_per_sb;
  cfg->fixed = fixed;
  cfg->pilot_amp = QPH_PILOT_AMP_DEFAULT;
  cfg->hdr_amp = QPH_HDR_AMP_DEFAULT;
}

static void load_set(coef_set_t *set, int delay, const int *ffe, const int *fb, const double *ffe_float,
                     const double *fb_float) {
  memset(set, 0, sizeof(*set));
  set->delay = delay;
  if (ffe) memcpy(set->ffe, ffe, sizeof(set->ffe));
  if (fb) memcpy(set->fb, fb, sizeof(set->fb));
  if (ffe_float) memcpy(set->ffe_float, ffe_float, sizeof(set->ffe_float));
  if (fb_float) memcpy(set->fb_float, fb_float, sizeof(set->fb_float));
}

qph_rx_t *qph_rx_create(const qph_rx_config_t *cfg) {
  qph_rx_t *rx = (qph_rx_t *)calloc(1, sizeof(qph_rx_t));

  if (!rx) abort();
  rx->cfg = *cfg;
  rx->block_len = qph_block_len(cfg->cw_per_sb);
  load_set(&rx->active, cfg->ffe_delay, cfg->ffe_taps, cfg->fb_taps, cfg->ffe_taps_float, cfg->fb_taps_float);
  rx->partner_switch = -1;
  rx->partner_tx_set = -1;
  rx->header_phase_block = -1;
  qph_s1_bits(rx->s1);
  qph_s2_bits(rx->s2);
  qph_bch_init();
  qph_dec65_init(&rx->dec65);
  qph_fifo_init(&rx->bytes, sizeof(qph_gmii_t));
  qph_fifo_init(&rx->cws, sizeof(qph_rx_cw_t));
  qph_fifo_init(&rx->syms, sizeof(qph_rx_sym_t));
  qph_fifo_init(&rx->points, sizeof(qph_rx_point_t));
  qph_fifo_init(&rx->blks, sizeof(qph_rx_blk_t));
  qph_fifo_init(&rx->hdrs, sizeof(qph_rx_hdr_t));
  if (cfg->phase65 >= 0) {
    rx->phase = cfg->phase65 % 65;
    rx->phase_known = 1;
  }
  return rx;
}

void qph_rx_free(qph_rx_t *rx) {
  if (!rx) return;
  qph_fifo_free(&rx->bytes);
  qph_fifo_free(&rx->cws);
  qph_fifo_free(&rx->syms);
  qph_fifo_free(&rx->points);
  qph_fifo_free(&rx->blks);
  qph_fifo_free(&rx->hdrs);
  free(rx);
}

void qph_rx_arm(qph_rx_t *rx, int partner_set, int ffe_delay, const int ffe_taps[QPH_NUM_TAPS], const int fb_taps[QPH_NUM_TAPS],
                const double *ffe_taps_float, const double *fb_taps_float) {
  load_set(&rx->armed, ffe_delay, ffe_taps, fb_taps, ffe_taps_float, fb_taps_float);
  rx->is_armed = 1;
  rx->armed_set = partner_set & 15;
}

void qph_rx_trace(qph_rx_t *rx, int mask) { rx->trace = mask; }

int qph_rx_pull_byte(qph_rx_t *rx, qph_gmii_t *byte) { return qph_fifo_pop(&rx->bytes, byte); }

int qph_rx_pull_cw(qph_rx_t *rx, qph_rx_cw_t *cw) { return qph_fifo_pop(&rx->cws, cw); }

int qph_rx_pull_sym(qph_rx_t *rx, qph_rx_sym_t *sym) { return qph_fifo_pop(&rx->syms, sym); }

int qph_rx_pull_point(qph_rx_t *rx, qph_rx_point_t *point) { return qph_fifo_pop(&rx->points, point); }

int qph_rx_pull_blk(qph_rx_t *rx, qph_rx_blk_t *blk) { return qph_fifo_pop(&rx->blks, blk); }

int qph_rx_pull_hdr(qph_rx_t *rx, qph_rx_hdr_t *hdr) { return qph_fifo_pop(&rx->hdrs, hdr); }

void qph_rx_stats(const qph_rx_t *rx, qph_rx_stats_t *stats) { *stats = rx->stats; }

static double adc_at(const qph_rx_t *rx, int64_t index) {
  if (index < 0 || index >= rx->adc_count || index < rx->adc_count - RING) return 0.0;
  return rx->adc[index & (RING - 1)];
}

static void payload_bit(qph_rx_t *rx, int bit, int error) {
  if (!rx->aligned) return;
  if (rx->skip > 0) {
    rx->skip--;
    return;
  }
  qph_blk65_set_bit(&rx->acc, rx->acc_bits, bit);
  rx->acc_error |= error;
  if (++rx->acc_bits == 65) {
    qph_gmii_t out[8];
    int lane;
    qph_dec65_block(&rx->dec65, &rx->acc, rx->acc_error, out);

    /* Hold each block's lanes until the next block, which may still mark or drop its last byte */
    if (rx->held_valid) {
      qph_dec65_apply_fix(rx->dec65.fix, rx->held);
      for (lane = 0; lane < 8; lane++) qph_fifo_push(&rx->bytes, &rx->held[lane]);
    }
    memcpy(rx->held, out, sizeof(rx->held));
    rx->held_valid = 1;
    if (rx->trace & QPH_TRACE_BLK) {
      qph_rx_blk_t rec;
      rec.blk = rx->acc;
      rec.error = rx->acc_error;
      qph_fifo_push(&rx->blks, &rec);
    }
    rx->stats.blocks_decoded++;
    if (rx->acc_error) rx->stats.blocks_marked++;
    rx->acc_bits = 0;
    rx->acc_error = 0;
  }
}

static void align(qph_rx_t *rx, int phase) {
  rx->phase = phase;
  rx->phase_known = 1;
  rx->aligned = 1;
  rx->skip = (65 - phase) % 65;
  rx->acc_bits = 0;
  rx->acc_error = 0;
}

static void start_block(qph_rx_t *rx, int64_t block) {
  int step = qph_phase65_step(rx->cfg.cw_per_sb);

  /* Count the phase and check it against the last header */
  if (block > 0 && rx->phase_known) rx->phase = (rx->phase + step) % 65;
  if (rx->header_phase_block == block) {
    if (!rx->phase_known || !rx->aligned) {
      align(rx, rx->header_phase);
    } else if (rx->header_phase != rx->phase) {
      rx->stats.phase_mismatch++;
      align(rx, rx->header_phase);
    }
  } else if (block == 0 && rx->phase_known) {
    align(rx, rx->phase);
  }

  /* Restart the descramblers and the header */
  qph_sscr_init(&rx->sscr);
  qph_bscr_init(&rx->bscr);
  memset(&rx->hdr_status, 0, sizeof(rx->hdr_status));
}

/* Apply an armed set at the block the partner's countdown names for its set, or at the next block start
   while the partner runs that set and announces no switch. Any other armed set waits. */
static void maybe_switch(qph_rx_t *rx, int64_t block) {
  if (!rx->is_armed) return;
  if (rx->partner_switch >= 0 && rx->partner_next_set == rx->armed_set) {
    if (rx->partner_switch > block) return;
  } else if (rx->partner_switch >= 0 || rx->partner_tx_set != rx->armed_set) {
    return;
  }
  rx->active = rx->armed;
  rx->is_armed = 0;
  rx->stats.switches++;
}

static void header_done(qph_rx_t *rx, int64_t block) {
  qph_rx_hdr_t rec;

  /* Check the CRC over the whole message */
  rx->hdr_status.crc_ok = qph_crc16(rx->hdr_msg, QPH_HDR_MSG_BITS) == 0;
  rx->hdr_status.valid = rx->hdr_status.crc_ok && !rx->hdr_status.fail_mask;
  qph_hdr_unpack(rx->hdr_msg, &rec.fields);
  rec.block = block;
  rec.status = rx->hdr_status;
  if (rx->trace & QPH_TRACE_HDR) qph_fifo_push(&rx->hdrs, &rec);

  if (!rec.status.valid) {
    rx->stats.headers_bad++;
    return;
  }
  /* Take the next phase and any pending switch */
  rx->stats.headers_good++;
  rx->header_phase = rec.fields.phase65;
  rx->header_phase_block = block + 1;
  rx->partner_switch = rec.fields.countdown ? block + rec.fields.countdown : -1;
  rx->partner_tx_set = rec.fields.tx_set;
  rx->partner_next_set = rec.fields.next_set;
}

static void codeword_done(qph_rx_t *rx, int64_t block, const qph_pos_t *pos) {
  uint8_t payload[QPH_CW_PAYLOAD_BITS];
  qph_rx_cw_t rec;
  int i, k;

  /* Decode both levels */
  if (rx->cfg.fixed)
    qph_mlcc_decode_fixed(rx->q, payload, &rx->dec);
  else
    qph_mlcc_decode_float(rx->q_float, payload, &rx->dec);

  rec.block = block;
  rec.cw_num = pos->sb_index * rx->cfg.cw_per_sb + pos->cw;
  rec.fail = rx->dec.fail;
  rec.count = rx->dec.count;
  qph_fifo_push(&rx->cws, &rec);
  rx->stats.codewords++;
  rx->stats.failed += rec.fail;
  rx->stats.corrected_bits += rec.count;

  /* Trace hard, corrected and level-2 bits per point */
  if (rx->trace & QPH_TRACE_POINT) {
    for (k = 0; k < QPH_CW_POINTS; k++) {
      qph_rx_point_t point;
      point.block = block;
      point.cw_num = rec.cw_num;
      point.point = k;
      point.hard = point.corrected = point.level2 = 0;
      for (i = 0; i < 4; i++) {
        point.hard |= rx->dec.hard[4 * k + i] << i;
        point.corrected |= rx->dec.corrected[4 * k + i] << i;
      }
      for (i = 0; i < 3; i++) point.level2 |= rx->dec.level2[3 * k + i] << i;
      point.fail = rec.fail;
      qph_fifo_push(&rx->points, &point);
    }
  }

  /* Descramble into the 65-bit stream */
  for (i = 0; i < QPH_CW_PAYLOAD_BITS; i++) payload_bit(rx, payload[i] ^ qph_lfsr_next(&rx->bscr), rec.fail);
}

static void process(qph_rx_t *rx, int64_t n) {
  int64_t block = n / rx->block_len;
  int index = (int)(n % rx->block_len);
  int64_t newest = n + rx->cfg.start_offset + rx->active.delay;
  qph_rx_sym_t trace;
  qph_pos_t pos;
  int i;

  if (index == 0) start_block(rx, block);
  qph_position(rx->cfg.cw_per_sb, index, &pos);
  memset(&trace, 0, sizeof(trace));
  trace.block = block;
  trace.index = index;
  trace.kind = pos.kind;

  /* Equalize */
  if (rx->cfg.fixed) {
    int window[QPH_NUM_TAPS];
    for (i = 0; i < QPH_NUM_TAPS; i++) window[i] = (int)lrint(adc_at(rx, newest - i));
    trace.z = qph_ffe_fixed(rx->active.ffe, window);
  } else {
    double window[QPH_NUM_TAPS];
    for (i = 0; i < QPH_NUM_TAPS; i++) window[i] = adc_at(rx, newest - i);
    trace.z_float = qph_ffe_float(rx->active.ffe_float, window);
  }

  if (pos.kind != QPH_SB_DATA) {
    int active = pos.sym - QPH_GUARD_LEN;
    int known = 0;
    int bit = 0;

    /* Cancel the ISI of known symbols in this small sub-block */
    if (pos.sym == 0) {
      memset(rx->past, 0, sizeof(rx->past));
      memset(rx->past_float, 0, sizeof(rx->past_float));
    }
    if (rx->cfg.fixed) {
      trace.h = qph_fbf_fixed(trace.z, rx->active.fb, rx->past);
      bit = trace.h < 0;
    } else {
      double h = qph_fbf_float(trace.z_float, rx->active.fb_float, rx->past_float);
      trace.h_float = h;
      bit = h < 0.0;
    }
    /* Record the symbol sent, deciding header bits on H */
    if (active >= 0 && active < QPH_PILOT_LEN) {
      if (pos.kind == QPH_SB_S1) {
        known = qph_pam2_level(rx->s1[active], rx->cfg.pilot_amp);
      } else if (pos.kind == QPH_SB_S2) {
        known = qph_pam2_level(rx->s2[QPH_PILOT_LEN * pos.small_index + active], rx->cfg.pilot_amp);
      } else {
        known = qph_pam2_level(bit, rx->cfg.hdr_amp);
        rx->hdr_line[active] = (uint8_t)bit;
      }
    }
    memmove(rx->past + 1, rx->past, (QPH_NUM_TAPS - 1) * sizeof(int));
    memmove(rx->past_float + 1, rx->past_float, (QPH_NUM_TAPS - 1) * sizeof(double));
    rx->past[0] = known;
    rx->past_float[0] = known;

    /* Decode each PHS as soon as it is complete */
    if (pos.kind == QPH_SB_PHS && active == QPH_PILOT_LEN - 1) {
      qph_bch_result_t res;
      qph_hdr_decode_phs(pos.small_index, rx->hdr_line, rx->hdr_msg, &res);
      if (res.fail) rx->hdr_status.fail_mask |= 1 << pos.small_index;
      rx->hdr_status.corrected += res.count;
      if (pos.small_index == QPH_NUM_PHS - 1) header_done(rx, block);
    }
  } else {
    /* Descramble and reduce modulo 32 */
    int flip = qph_lfsr_next(&rx->sscr);
    if (rx->cfg.fixed) {
      trace.q = qph_l2_coord_fixed(trace.z, flip);
      rx->q[pos.cw_sym] = trace.q;
    } else {
      trace.q_float = qph_l2_coord_float(trace.z_float, flip);
      rx->q_float[pos.cw_sym] = trace.q_float;
    }
    if (pos.cw_sym == QPH_CW_SYMS - 1) codeword_done(rx, block, &pos);
  }

  if (rx->trace & QPH_TRACE_SYM) qph_fifo_push(&rx->syms, &trace);
}

void qph_rx_push(qph_rx_t *rx, double adc) {
  rx->adc[rx->adc_count & (RING - 1)] = adc;
  rx->adc_count++;

  /* Switch sets ahead of the readiness test, because the new set may have another delay */
  for (;;) {
    int64_t n = rx->next_sym;
    if (n % rx->block_len == 0) maybe_switch(rx, n / rx->block_len);
    if (n + rx->cfg.start_offset + rx->active.delay >= rx->adc_count) break;
    process(rx, n);
    rx->next_sym++;
  }
}
