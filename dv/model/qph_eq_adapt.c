/* Equalizer adaptation model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "qph_model.h"

#define RING 64
#define CA_W 24
#define BA_W 22
#define ACC_SHIFT 8
#define ERR_POWER_MAX 65535
#define UPD_NONE 0
#define UPD_TRAIN 1
#define UPD_TRACK 2
#define BANK_L 0
#define BANK_T 1
#define BANK_MGMT 2

typedef struct {
  int64_t ca[QPH_NUM_TAPS];
  int64_t ba[QPH_NUM_TAPS];
  double c[QPH_NUM_TAPS];
  double b[QPH_NUM_TAPS];
} bank_t;

typedef struct {
  int valid;
  int adc;
  double adc_float;
  int kind;
  int sym;
  int small_index;
  int blk_start;
} sample_t;

/* Everything fixed for a position in its decision cycle */
typedef struct {
  int delay;
  int anchor;
  int ffe[QPH_NUM_TAPS];
  int fb[QPH_NUM_TAPS];
  double ffe_float[QPH_NUM_TAPS];
  double fb_float[QPH_NUM_TAPS];
  int update;
  int bank;
  int fb_update;
  int ffe_shift;
  int fb_shift;
  int training;
  int discarded;
  int has_delta;
  int64_t delta_c[QPH_NUM_TAPS];
  int64_t delta_b[QPH_NUM_TAPS];
  double delta_c_float[QPH_NUM_TAPS];
  double delta_b_float[QPH_NUM_TAPS];
  int sent;
} decision_t;

struct qph_eq_adapt {
  int fixed;
  int pilot_amp;
  int hdr_amp;
  uint8_t s1[QPH_PILOT_LEN];
  uint8_t s2[QPH_S2_BITS];

  int64_t pushed;
  int64_t decided;
  int64_t computed;
  sample_t samples[RING];
  decision_t decisions[RING];

  bank_t live;
  bank_t train;
  int gear;
  int gear_count;
  int run;
  int converged;
  int offer_valid;
  int offer[QPH_NUM_TAPS];
  double offer_float[QPH_NUM_TAPS];
  int stopped;

  /* Partner pilots, decided at the input */
  int presence_sum;
  int presence_whole;
  int presence_ref;
  int presence_ref_valid;
  int presence_phs_loud;
  int presence_s2_loud;
  int pilots;

  int64_t power;
  double power_float;
  int seen_start;
  int block_dropped;
  int err_power;
  double err_power_float;

  int64_t est_sums[QPH_EQ_NUM_LAGS];
  double est_sums_float[QPH_EQ_NUM_LAGS];
  int est_seen;
  int est_valid;
  int est_lag;
  int est_taps[QPH_EQ_NUM_LAGS];
  double est_pub_float[QPH_EQ_NUM_LAGS];

  int mode;
  int lag;
  int live_delay;
  int64_t blocks_shown;
  int64_t estimates;
  int64_t switches;

  qph_fifo_t outputs;
};

void qph_eq_adapt_default_cfg(qph_eq_adapt_cfg_t *cfg) {
  static const int ffe_shift[QPH_EQ_NUM_GEARS] = {6, 4, 5, 6};
  static const int fb_shift[QPH_EQ_NUM_GEARS] = {3, 3, 4, 8};
  static const int length[QPH_EQ_NUM_GEARS] = {6, 13, 13, 0};

  memset(cfg, 0, sizeof(*cfg));
  cfg->train_lead = 6;
  cfg->est_shift = 3;
  memcpy(cfg->ffe_shift, ffe_shift, sizeof(ffe_shift));
  memcpy(cfg->fb_shift, fb_shift, sizeof(fb_shift));
  memcpy(cfg->length, length, sizeof(length));
  cfg->track_shift = 14;
  cfg->conv_threshold = 336;
  cfg->conv_run = 2;
}

qph_eq_adapt_t *qph_eq_adapt_create(int fixed, int pilot_amp, int hdr_amp) {
  qph_eq_adapt_t *eq = (qph_eq_adapt_t *)calloc(1, sizeof(qph_eq_adapt_t));

  if (!eq) abort();
  eq->fixed = fixed;
  eq->pilot_amp = pilot_amp;
  eq->hdr_amp = hdr_amp;
  qph_s1_bits(eq->s1);
  qph_s2_bits(eq->s2);
  qph_fifo_init(&eq->outputs, sizeof(qph_eq_out_t));
  qph_eq_adapt_reset(eq);
  return eq;
}

void qph_eq_adapt_free(qph_eq_adapt_t *eq) {
  if (!eq) return;
  qph_fifo_free(&eq->outputs);
  free(eq);
}

void qph_eq_adapt_reset(qph_eq_adapt_t *eq) {
  qph_fifo_t outputs = eq->outputs;
  int fixed = eq->fixed, pilot_amp = eq->pilot_amp, hdr_amp = eq->hdr_amp;
  uint8_t s1[QPH_PILOT_LEN], s2[QPH_S2_BITS];

  memcpy(s1, eq->s1, sizeof(s1));
  memcpy(s2, eq->s2, sizeof(s2));
  memset(eq, 0, sizeof(*eq));
  eq->fixed = fixed;
  eq->pilot_amp = pilot_amp;
  eq->hdr_amp = hdr_amp;
  memcpy(eq->s1, s1, sizeof(s1));
  memcpy(eq->s2, s2, sizeof(s2));
  eq->outputs = outputs;
  qph_fifo_clear(&eq->outputs);
}

static sample_t *sample_at(qph_eq_adapt_t *eq, int64_t n) { return &eq->samples[n & (RING - 1)]; }

static decision_t *decision_at(qph_eq_adapt_t *eq, int64_t n) { return &eq->decisions[n & (RING - 1)]; }

static int adc_at(qph_eq_adapt_t *eq, int64_t n) {
  if (n < 0 || n >= eq->pushed) return 0;
  return sample_at(eq, n)->adc;
}

static double adc_float_at(qph_eq_adapt_t *eq, int64_t n) {
  if (n < 0 || n >= eq->pushed) return 0.0;
  return sample_at(eq, n)->adc_float;
}

static int sent_at(qph_eq_adapt_t *eq, int64_t n) {
  if (n < 0) return 0;
  return decision_at(eq, n)->sent;
}

static int64_t rnd(int64_t x, int shift) {
  if (shift == 0) return x;
  return qph_asr(x + ((int64_t)1 << (shift - 1)), shift);
}

/* Pilot value of a position in DAC codes, 0 outside the active part */
static int pilot_at(const qph_eq_adapt_t *eq, const sample_t *s) {
  int active = s->sym - QPH_GUARD_LEN;
  int bit;

  if (!s->valid || active < 0 || active >= QPH_PILOT_LEN) return 0;
  if (s->kind == QPH_SB_S1)
    bit = eq->s1[active];
  else if (s->kind == QPH_SB_S2)
    bit = eq->s2[(QPH_PILOT_LEN * s->small_index + active) % QPH_S2_BITS];
  else
    return 0;
  return bit ? -eq->pilot_amp : eq->pilot_amp;
}

/* Sum the magnitudes over every small sub-block; a PHS or S2 is loud at a quarter of the S1 sum */
static void presence_sample(qph_eq_adapt_t *eq, const sample_t *s) {
  int active = s->sym - QPH_GUARD_LEN;
  int counted = s->valid && s->kind != QPH_SB_DATA && active >= 0 && active < QPH_PILOT_LEN;
  int last = active == QPH_PILOT_LEN - 1;
  int sum, loud;

  if (!s->valid) {
    eq->presence_whole = 0;
    return;
  }
  if (!counted) return;
  sum = (active == 0 ? 0 : eq->presence_sum) + abs(s->adc);
  if (last && s->kind == QPH_SB_S1 && eq->presence_whole) {
    eq->presence_ref = sum;
    eq->presence_ref_valid = 1;
  }
  loud = eq->presence_whole && eq->presence_ref_valid && 4 * sum >= eq->presence_ref;

  /* A loud S2 stands in for a quiet PHS when the PHS before it was quiet too (weak headers) */
  if (last && s->kind == QPH_SB_PHS) {
    eq->pilots = loud || (eq->presence_s2_loud && !eq->presence_phs_loud);
    eq->presence_phs_loud = loud;
  }
  if (last && s->kind == QPH_SB_S2) eq->presence_s2_loud = loud;
  if (active == 0) eq->presence_whole = 1;
  eq->presence_sum = sum;
}

void qph_eq_adapt_sample(qph_eq_adapt_t *eq, int valid, double adc, const qph_pos_t *pos, int blk_start) {
  sample_t *s = sample_at(eq, eq->pushed);

  memset(s, 0, sizeof(*s));
  s->valid = valid;
  s->adc_float = valid ? adc : 0.0;
  s->adc = valid ? (int)lrint(adc) : 0;
  s->kind = pos->kind;
  s->sym = pos->sym;
  s->small_index = pos->small_index;
  s->blk_start = blk_start;
  eq->pushed++;
  presence_sample(eq, s);
}

int qph_eq_est_lag(const int64_t sums[QPH_EQ_NUM_LAGS], int shift) {
  int64_t peak = -1;
  int p = 0, f, k;

  for (k = 0; k < QPH_EQ_NUM_LAGS; k++) {
    int64_t mag = sums[k] < 0 ? -sums[k] : sums[k];
    if (mag > peak) {
      peak = mag;
      p = k;
    }
  }
  for (f = 0; f < p; f++) {
    int64_t mag = sums[f] < 0 ? -sums[f] : sums[f];
    if (mag * ((int64_t)1 << shift) >= peak) break;
  }
  return p - f + 1 > 15 ? 15 : p - f + 1;
}

static void clear_bank(bank_t *bank) { memset(bank, 0, sizeof(*bank)); }

/* Take the offer from the bank that trains and freeze its feedback part */
static void take_offer(qph_eq_adapt_t *eq, bank_t *bank) {
  int i;

  for (i = 0; i < QPH_NUM_TAPS; i++) {
    eq->offer[i] = qph_sat(rnd(bank->ba[i], ACC_SHIFT), QPH_THP_TAP_W);
    bank->ba[i] = (int64_t)eq->offer[i] << ACC_SHIFT;
    eq->offer_float[i] = bank->b[i];
  }
  eq->offer_valid = 1;
}

static void apply_update(qph_eq_adapt_t *eq, const decision_t *d) {
  bank_t *bank = d->bank == BANK_T ? &eq->train : &eq->live;
  int i;

  for (i = 0; i < QPH_NUM_TAPS; i++) {
    if (d->update == UPD_TRACK && i == d->anchor) continue;
    bank->ca[i] = qph_sat64(bank->ca[i] - d->delta_c[i], CA_W);
    bank->c[i] -= d->delta_c_float[i];
    if (d->update == UPD_TRAIN && d->fb_update) {
      bank->ba[i] = qph_sat64(bank->ba[i] + d->delta_b[i], BA_W);
      bank->b[i] += d->delta_b_float[i];
    }
  }
}

/* Publish the estimate of the block that ends, if it holds every S2 */
static void publish_estimate(qph_eq_adapt_t *eq, int shift) {
  int k;

  if (eq->est_seen == (1 << QPH_NUM_S2) - 1) {
    for (k = 0; k < QPH_EQ_NUM_LAGS; k++) {
      eq->est_taps[k] = (int)qph_asr(eq->est_sums[k], 4);
      eq->est_pub_float[k] = eq->est_sums_float[k];
    }
    if (eq->fixed) {
      eq->est_lag = qph_eq_est_lag(eq->est_sums, shift);
    } else {
      /* Pick the lags on the real sums with the same rule */
      double peak = -1.0;
      int p = 0, f;
      for (k = 0; k < QPH_EQ_NUM_LAGS; k++)
        if (fabs(eq->est_sums_float[k]) > peak) {
          peak = fabs(eq->est_sums_float[k]);
          p = k;
        }
      for (f = 0; f < p; f++)
        if (fabs(eq->est_sums_float[f]) * (double)(1 << shift) >= peak) break;
      eq->est_lag = p - f + 1 > 15 ? 15 : p - f + 1;
    }
    eq->est_valid = 1;
    eq->estimates++;
  }
  memset(eq->est_sums, 0, sizeof(eq->est_sums));
  memset(eq->est_sums_float, 0, sizeof(eq->est_sums_float));
  eq->est_seen = 0;
}

static void accumulate_estimate(qph_eq_adapt_t *eq, int64_t n) {
  const sample_t *s = sample_at(eq, n);
  int k, sign;

  if (!s->valid) {
    memset(eq->est_sums, 0, sizeof(eq->est_sums));
    memset(eq->est_sums_float, 0, sizeof(eq->est_sums_float));
    eq->est_seen = 0;
    return;
  }
  /* Skip an S2 sub-block the partner did not send, so that its block publishes nothing */
  if (s->kind != QPH_SB_S2 || s->sym < 20 || s->sym > 143 || !eq->pilots) return;
  sign = eq->s2[(QPH_PILOT_LEN * s->small_index + s->sym - QPH_GUARD_LEN) % QPH_S2_BITS] ? -1 : 1;
  for (k = 0; k < QPH_EQ_NUM_LAGS; k++) {
    eq->est_sums[k] += sign * adc_at(eq, n + k - 4);
    eq->est_sums_float[k] += sign * adc_float_at(eq, n + k - 4);
  }
  if (s->sym == 143 && s->small_index < QPH_NUM_S2) eq->est_seen |= 1 << s->small_index;
}

/* Output, error and update of one position, once the sets it needs are chosen */
static void compute(qph_eq_adapt_t *eq, int64_t n) {
  sample_t *s = sample_at(eq, n);
  decision_t *d = decision_at(eq, n);
  qph_eq_out_t out;
  int64_t sum = 0;
  double sum_float = 0.0;
  int i, z, y, target = 0, error = 0;
  double z_float, y_float, error_float = 0.0;

  memset(&out, 0, sizeof(out));
  for (i = 0; i < QPH_NUM_TAPS; i++) {
    sum += (int64_t)d->ffe[i] * adc_at(eq, n + d->delay - i);
    sum_float += d->ffe_float[i] * adc_float_at(eq, n + d->delay - i);
  }
  z = qph_sat(qph_asr(sum + (1 << 5), 6), QPH_FFE_OUT_W);
  z_float = sum_float;
  y = z;
  y_float = z_float;
  d->sent = 0;

  /* Feedback filter in small sub-blocks */
  if (s->valid && s->kind != QPH_SB_DATA) {
    int64_t isi = 0;
    double isi_float = 0.0;
    for (i = 1; i <= QPH_NUM_TAPS; i++) {
      int past = sent_at(eq, n - i);
      int64_t chosen = n - i + 3;
      if (past == 0 || chosen < 0) continue;
      isi += (int64_t)decision_at(eq, chosen)->fb[i - 1] * past;
      isi_float += decision_at(eq, chosen)->fb_float[i - 1] * past;
    }
    y = qph_sat((int64_t)z - qph_asr(isi + (1 << 7), 8), QPH_FFE_OUT_W);
    y_float = z_float - isi_float / 16.0;
    if (s->kind == QPH_SB_PHS) {
      int active = s->sym - QPH_GUARD_LEN;
      int positive = eq->fixed ? y >= 0 : y_float >= 0.0;
      if (active >= 0 && active < QPH_PILOT_LEN) d->sent = positive ? eq->hdr_amp : -eq->hdr_amp;
    } else {
      d->sent = pilot_at(eq, s);
    }
  }

  /* Error against the pilot or the nearest odd integer */
  if (d->training || d->update == UPD_TRAIN) {
    target = 8 * d->sent;
    error = y - target;
    error_float = y_float - d->sent / 16.0;
  } else if (d->update == UPD_TRACK) {
    target = 256 * (int)qph_asr(y, 8) + 128;
    error = y - target;
    error_float = y_float - (2.0 * floor(y_float / 2.0) + 1.0);
  }
  if (d->training) {
    eq->power += (int64_t)error * error;
    eq->power_float += error_float * error_float;
  }

  /* Steps of the update, applied UPD_LAT positions later */
  if (d->update != UPD_NONE && !d->discarded) {
    double mu_c = ldexp(1.0, -(14 + d->ffe_shift));
    double mu_b = ldexp(1.0, -(8 + d->fb_shift));
    for (i = 0; i < QPH_NUM_TAPS; i++) {
      int a = adc_at(eq, n + d->delay - i);
      int past = sent_at(eq, n - 1 - i);
      d->delta_c[i] = rnd((int64_t)error * a, d->ffe_shift);
      d->delta_b[i] = rnd((int64_t)error * past, d->fb_shift);
      d->delta_c_float[i] = mu_c * error_float * adc_float_at(eq, n + d->delay - i);
      d->delta_b_float[i] = mu_b * error_float * past / 16.0;
    }
    d->has_delta = 1;
  }

  out.position = n;
  out.valid = s->valid;
  out.kind = s->kind;
  out.sym = s->sym;
  out.y = y;
  out.y_float = y_float;
  out.delay = d->delay;
  out.training = d->training;
  out.error = error;
  out.error_float = error_float;
  qph_fifo_push(&eq->outputs, &out);
}

void qph_eq_adapt_decide(qph_eq_adapt_t *eq, const qph_eq_decide_t *in) {
  int64_t p = eq->decided;
  sample_t *s = sample_at(eq, p);
  decision_t *d = decision_at(eq, p);
  const qph_eq_adapt_cfg_t *cfg = &in->cfg;
  int mode = in->mode & 3;
  int adapting;
  int event = 0;
  int block_start = s->valid && s->blk_start;
  int i;
  int64_t q;

  /* Restart */
  if (in->restart) {
    eq->gear = 0;
    eq->gear_count = 0;
    eq->run = 0;
    eq->converged = 0;
    eq->offer_valid = 0;
    memset(eq->offer, 0, sizeof(eq->offer));
    memset(eq->offer_float, 0, sizeof(eq->offer_float));
    eq->block_dropped = 1;
    eq->power = 0;
    eq->power_float = 0.0;
    eq->stopped = 0;
    if (mode == QPH_EQ_MODE_TRAIN) clear_bank(&eq->live);
    if (mode == QPH_EQ_MODE_FALLBACK) eq->train = eq->live;
    event = 1;
  }
  adapting = (mode == QPH_EQ_MODE_TRAIN || mode == QPH_EQ_MODE_FALLBACK) && !eq->stopped;

  /* Block start: error measure, convergence, offer, switch, estimate */
  if (block_start) {
    int shown = eq->seen_start && !eq->block_dropped;
    int offer_before = eq->offer_valid;
    if (shown) {
      int64_t e = eq->power >> 14;
      eq->err_power = (int)(e > ERR_POWER_MAX ? ERR_POWER_MAX : e);
      eq->err_power_float = eq->power_float;
      eq->blocks_shown++;
    }
    eq->power = 0;
    eq->power_float = 0.0;
    eq->seen_start = 1;
    eq->block_dropped = 0;

    if (shown && adapting) {
      int below = eq->fixed ? eq->err_power < cfg->conv_threshold
                            : eq->err_power_float < (double)cfg->conv_threshold;
      int needed = cfg->conv_run ? cfg->conv_run : 1;
      eq->run = below ? eq->run + 1 : 0;
      if (eq->run > 255) eq->run = 255;
      if (eq->run >= needed && !eq->converged) {
        eq->converged = 1;
        take_offer(eq, mode == QPH_EQ_MODE_FALLBACK ? &eq->train : &eq->live);
        event = 1;
      }
    }
    /* Swap the banks, so a later switch can return to the set that was live */
    if (mode == QPH_EQ_MODE_FALLBACK && (offer_before || eq->stopped) && in->psw_next) {
      bank_t held = eq->live;
      eq->live = eq->train;
      eq->train = held;
      eq->converged = 0;
      eq->offer_valid = 0;
      eq->stopped = 1;
      eq->switches++;
      event = 1;
    }
    publish_estimate(eq, cfg->est_shift);
  }
  accumulate_estimate(eq, p);
  adapting = (mode == QPH_EQ_MODE_TRAIN || mode == QPH_EQ_MODE_FALLBACK) && !eq->stopped;

  /* Drop the updates that have not taken effect, then apply the one due */
  if (event)
    for (q = p - QPH_EQ_UPD_LAT; q < p; q++)
      if (q >= 0) decision_at(eq, q)->discarded = 1;
  q = p - QPH_EQ_UPD_LAT;
  if (q >= 0) {
    decision_t *due = decision_at(eq, q);
    if (due->update != UPD_NONE && !due->discarded && due->has_delta) apply_update(eq, due);
  }

  /* Choose the set of this position */
  memset(d, 0, sizeof(*d));
  if (mode == QPH_EQ_MODE_FIXED) {
    d->delay = in->mgmt_delay & 15;
    d->bank = BANK_MGMT;
    memcpy(d->ffe, in->mgmt_ffe, sizeof(d->ffe));
    memcpy(d->fb, in->mgmt_fb, sizeof(d->fb));
    memcpy(d->ffe_float, in->mgmt_ffe_float, sizeof(d->ffe_float));
    memcpy(d->fb_float, in->mgmt_fb_float, sizeof(d->fb_float));
  } else {
    const bank_t *bank;
    d->delay = in->lag + cfg->train_lead > 15 ? 15 : in->lag + cfg->train_lead;
    d->anchor = d->delay - in->lag;
    d->bank = mode == QPH_EQ_MODE_FALLBACK && s->kind == QPH_SB_S2 ? BANK_T : BANK_L;
    bank = d->bank == BANK_T ? &eq->train : &eq->live;
    for (i = 0; i < QPH_NUM_TAPS; i++) {
      d->ffe[i] = (int)qph_asr(bank->ca[i], ACC_SHIFT);
      d->fb[i] = (int)qph_asr(bank->ba[i], ACC_SHIFT);
      d->ffe_float[i] = bank->c[i];
      d->fb_float[i] = bank->b[i];
    }
  }
  d->training = s->valid && s->kind == QPH_SB_S2 && s->sym >= 31 - d->delay && s->sym <= 159 - d->delay;

  /* Kind of update this position will make */
  if (!cfg->freeze) {
    int gear = eq->gear;
    if (d->training && adapting && d->bank != BANK_MGMT && eq->pilots) {
      d->update = UPD_TRAIN;
      d->fb_update = !eq->offer_valid;
      d->ffe_shift = cfg->ffe_shift[gear] & 15;
      d->fb_shift = cfg->fb_shift[gear] & 15;
    } else if (s->valid && s->kind == QPH_SB_DATA &&
               (mode == QPH_EQ_MODE_DATA || mode == QPH_EQ_MODE_FALLBACK)) {
      d->update = UPD_TRACK;
      d->bank = BANK_L;
      d->ffe_shift = cfg->track_shift & 15;
    }
  }

  /* Count S2 sub-blocks towards the next gear */
  if (adapting && !cfg->freeze && eq->pilots && s->valid && s->kind == QPH_SB_S2 && s->sym == 159) {
    int length = cfg->length[eq->gear] ? cfg->length[eq->gear] : 1;
    eq->gear_count++;
    if (eq->gear < QPH_EQ_NUM_GEARS - 1 && eq->gear_count >= length) {
      eq->gear++;
      eq->gear_count = 0;
    }
  }

  eq->mode = mode;
  eq->lag = in->lag;
  if (mode != QPH_EQ_MODE_FIXED) eq->live_delay = d->delay;
  eq->decided++;

  /* Every position whose feedback sets are now chosen */
  while (eq->computed + 2 < eq->decided) compute(eq, eq->computed++);
}

int qph_eq_adapt_pull(qph_eq_adapt_t *eq, qph_eq_out_t *out) { return qph_fifo_pop(&eq->outputs, out); }

int64_t qph_eq_adapt_decided(const qph_eq_adapt_t *eq) { return eq->decided; }

void qph_eq_adapt_state(const qph_eq_adapt_t *eq, qph_eq_state_t *state) {
  int i;

  memset(state, 0, sizeof(*state));
  state->mode = eq->mode;
  state->lag = eq->lag;
  state->gear = eq->gear;
  state->converged = eq->converged;
  state->offer_valid = eq->offer_valid;
  state->training = (eq->mode == QPH_EQ_MODE_TRAIN || eq->mode == QPH_EQ_MODE_FALLBACK) && !eq->stopped;
  memcpy(state->offer_taps, eq->offer, sizeof(state->offer_taps));
  memcpy(state->offer_taps_float, eq->offer_float, sizeof(state->offer_taps_float));
  state->est_valid = eq->est_valid;
  state->est_main_lag = eq->est_lag;
  memcpy(state->est_taps, eq->est_taps, sizeof(state->est_taps));
  memcpy(state->est_sums_float, eq->est_pub_float, sizeof(state->est_sums_float));
  state->err_power = eq->err_power;
  state->err_power_float = eq->err_power_float;
  for (i = 0; i < QPH_NUM_TAPS; i++) {
    state->live_ffe[i] = (int)qph_asr(eq->live.ca[i], ACC_SHIFT);
    state->live_fb[i] = (int)qph_asr(eq->live.ba[i], ACC_SHIFT);
    state->live_ffe_float[i] = eq->live.c[i];
    state->live_fb_float[i] = eq->live.b[i];
  }
  state->live_delay = eq->live_delay;
  state->blocks_shown = eq->blocks_shown;
  state->estimates = eq->estimates;
  state->switches = eq->switches;
}
