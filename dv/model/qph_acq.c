/* Acquisition model */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "qph_model.h"

#define HISTORY 1024
#define EVENTS 8
#define PEAK_READ 129
#define S1_SIDELOBE (-7)
#define GAIN_STEP_MAX 24
#define GAIN_MAX 255

enum { SEARCH, CONFIRM, TRACK };

typedef struct {
  int64_t due;
  int phase;
  double phase_float;
} phase_event_t;

struct qph_acq {
  int cw_per_sb;
  int fixed;
  int block_len;
  int window;
  uint8_t s1[QPH_PILOT_LEN];

  /* Samples and their index since reset, -1 in reset */
  int64_t cycle;
  int64_t since_reset;
  int adc[HISTORY];
  int64_t age[HISTORY];

  /* Inputs of the cycle before */
  qph_acq_in_t last;
  int reset_seen;
  int restart_seen;
  int hold_hist[3];

  /* Block timing */
  int state;
  int pos;
  int misses;
  int64_t expected;
  int first_phase;
  double first_phase_float;
  int64_t lock_due;
  int coarse_pending;
  double coarse_pending_float;
  phase_event_t phase_queue[EVENTS];
  int phase_count;

  /* AGC */
  int64_t agc_due;
  int agc_step;
  double agc_step_float;
  int gain;
  double gain_float;

  /* Output registers */
  int locked;
  int peak;
  int coarse_phase;
  double coarse_phase_float;
  int coarse_freq;
  double coarse_freq_float;
};

int qph_acq_window(int cw_per_sb) { return qph_block_len(cw_per_sb) / 4096 + 8; }

int64_t qph_acq_freq_scale(int cw_per_sb) {
  int64_t len = qph_block_len(cw_per_sb);
  return (((int64_t)1 << 36) / len + 1) / 2;
}

int qph_acq_log16(int64_t x) {
  int k = 0;
  if (x <= 0) return 0;
  while ((x >> (k + 1)) != 0) k++;
  return 16 * k + (int)((x * 16) >> k) - 16;
}

int qph_acq_agc_step(int64_t target_power, int64_t energy) {
  int delta = qph_acq_log16(target_power) - qph_acq_log16(energy);
  int step = (int)qph_floor_div(3 * (int64_t)delta, 4);
  if (step >= -1 && step <= 1) step = 0;
  return qph_clip(step, -GAIN_STEP_MAX, GAIN_STEP_MAX);
}

double qph_acq_agc_step_float(double target_power, double energy) {
  double lg_target = target_power > 0.0 ? 16.0 * log2(target_power) : 0.0;
  double lg_energy = energy > 0.0 ? 16.0 * log2(energy) : 0.0;
  double step = 0.75 * (lg_target - lg_energy);
  if (step >= -1.0 && step <= 1.0) step = 0.0;
  return qph_clip_float(step, -GAIN_STEP_MAX, GAIN_STEP_MAX);
}

int qph_acq_phase(int c, int early, int late) {
  int r = (int)qph_floor_div((int64_t)c * S1_SIDELOBE, QPH_PILOT_LEN);
  int e = early - r;
  int l = late - r;
  int is_late = l > e;
  int n = qph_clip(is_late ? l : e, 0, c);
  int q = c + n > 0 ? (int)((32 * (int64_t)n) / (c + n)) : 0;
  return is_late ? q : -q;
}

double qph_acq_phase_float(int c, int early, int late) {
  double r = (double)c * S1_SIDELOBE / QPH_PILOT_LEN;
  double e = early - r;
  double l = late - r;
  int is_late = l > e;
  double n = qph_clip_float(is_late ? l : e, 0.0, c);
  double q = c + n > 0.0 ? 32.0 * n / (c + n) : 0.0;
  return is_late ? q : -q;
}

int qph_acq_coarse_freq(int cw_per_sb, int d, int p1, int p2) {
  int64_t spacing = 32 * (int64_t)d + p2 - p1;
  int64_t word = -qph_floor_div(spacing * qph_acq_freq_scale(cw_per_sb), 256);
  return qph_sat(word, QPH_FREQ_W);
}

double qph_acq_coarse_freq_float(int cw_per_sb, int d, double p1, double p2) {
  double spacing = 32.0 * d + p2 - p1;
  return -spacing * ldexp(1.0, 35) / qph_block_len(cw_per_sb) / 256.0;
}

qph_acq_t *qph_acq_create(int cw_per_sb, int fixed) {
  qph_acq_t *acq = (qph_acq_t *)calloc(1, sizeof(*acq));
  if (!acq) return NULL;
  acq->cw_per_sb = cw_per_sb;
  acq->fixed = fixed;
  acq->block_len = qph_block_len(cw_per_sb);
  acq->window = qph_acq_window(cw_per_sb);
  qph_s1_bits(acq->s1);
  acq->cycle = 0;
  acq->since_reset = -1;
  qph_acq_reset(acq);
  return acq;
}

void qph_acq_free(qph_acq_t *acq) { free(acq); }

/* Clear the control state, keeping the sample history and the cycle count */
void qph_acq_reset(qph_acq_t *acq) {
  acq->since_reset = -1;
  memset(&acq->last, 0, sizeof(acq->last));
  acq->restart_seen = 0;
  acq->hold_hist[0] = acq->hold_hist[1] = acq->hold_hist[2] = 1;
  acq->state = SEARCH;
  acq->pos = 0;
  acq->misses = 0;
  acq->expected = 0;
  acq->first_phase = 0;
  acq->first_phase_float = 0.0;
  acq->lock_due = -1;
  acq->phase_count = 0;
  acq->agc_due = -1;
  acq->gain = 1 << (QPH_GAIN_W - 1);
  acq->gain_float = acq->gain;
  acq->locked = 0;
  acq->peak = 0;
  acq->coarse_phase = 0;
  acq->coarse_phase_float = 0.0;
  acq->coarse_freq = 0;
  acq->coarse_freq_float = 0.0;
}

static int sample_at(const qph_acq_t *acq, int64_t n) { return acq->adc[n & (HISTORY - 1)]; }

/* Correlation with S1 of the 128 samples that end at sample n */
static int64_t correlation(const qph_acq_t *acq, int64_t n) {
  int64_t sum = 0;
  int i;
  for (i = 0; i < QPH_PILOT_LEN; i++) {
    int a = sample_at(acq, n - QPH_PILOT_LEN + 1 + i);
    sum += acq->s1[i] ? -a : a;
  }
  return sum;
}

static int64_t energy(const qph_acq_t *acq, int64_t n) {
  int64_t sum = 0;
  int i;
  for (i = 0; i < QPH_PILOT_LEN; i++) {
    int64_t a = sample_at(acq, n - QPH_PILOT_LEN + 1 + i);
    sum += a * a;
  }
  return sum;
}

/* Threshold and peak rule at sample n, the earliest sample winning a tie */
static int is_peak(const qph_acq_t *acq, int64_t n, int thresh, int64_t corr[5]) {
  int k;
  corr[2] = correlation(acq, n);
  if (corr[2] <= 0 || 2 * corr[2] * corr[2] < (int64_t)thresh * energy(acq, n)) return 0;
  for (k = 0; k < 5; k++)
    if (k != 2) corr[k] = correlation(acq, n - 2 + k);
  return corr[2] > corr[0] && corr[2] > corr[1] && corr[2] >= corr[3] && corr[2] >= corr[4];
}

static void push_phase(qph_acq_t *acq, const int64_t corr[5]) {
  phase_event_t *event;
  if (acq->phase_count == EVENTS) return;
  event = &acq->phase_queue[acq->phase_count++];
  event->due = acq->cycle + QPH_ACQ_PHASE_LAT;
  event->phase = qph_acq_phase((int)corr[2], (int)corr[1], (int)corr[3]);
  event->phase_float = qph_acq_phase_float((int)corr[2], (int)corr[1], (int)corr[3]);
}

static int tag_sym(const qph_acq_t *acq) { return QPH_GUARD_LEN + QPH_PILOT_LEN - 1 + acq->last.main_lag; }

/* S1 found where expected, in confirm or track */
static void s1_hit(qph_acq_t *acq, int64_t n, const int64_t corr[5], qph_acq_out_t *out) {
  int64_t target = (int64_t)QPH_PILOT_LEN * acq->last.agc_target * acq->last.agc_target;
  int64_t e = energy(acq, n);
  out->s1_hit = 1;
  acq->peak = (int)corr[2];
  push_phase(acq, corr);
  acq->agc_due = acq->cycle + QPH_ACQ_GAIN_LAT;
  acq->agc_step = qph_acq_agc_step(target, e);
  acq->agc_step_float = qph_acq_agc_step_float((double)target, (double)e);
}

static void to_search(qph_acq_t *acq) {
  acq->state = SEARCH;
  acq->locked = 0;
  acq->misses = 0;
  acq->lock_due = -1;
}

/* Block timing decision on the sample that leaves in this cycle */
static void block_timing(qph_acq_t *acq, qph_acq_out_t *out) {
  int64_t n = acq->cycle - QPH_ACQ_LAT;
  int64_t corr[5];
  int peak;

  if (acq->state != SEARCH) acq->pos = (acq->pos + 1) % acq->block_len;
  if (n < 0 || acq->age[n & (HISTORY - 1)] < 0) {
    out->smp_valid = acq->state != SEARCH;
    return;
  }
  peak = acq->age[n & (HISTORY - 1)] >= PEAK_READ && is_peak(acq, n, acq->last.thresh, corr);

  /* Search again from the first sample after an empty confirm window */
  if (acq->state == CONFIRM && n > acq->expected + acq->window) to_search(acq);

  switch (acq->state) {
    case SEARCH:
      if (peak) {
        acq->state = CONFIRM;
        acq->pos = tag_sym(acq);
        acq->expected = n + acq->block_len;
        acq->peak = (int)corr[2];
        acq->first_phase = qph_acq_phase((int)corr[2], (int)corr[1], (int)corr[3]);
        acq->first_phase_float = qph_acq_phase_float((int)corr[2], (int)corr[1], (int)corr[3]);
        push_phase(acq, corr);
      }
      break;

    case CONFIRM:
      if (peak && n >= acq->expected - acq->window && n <= acq->expected + acq->window) {
        int d = (int)(n - acq->expected);
        int p2 = qph_acq_phase((int)corr[2], (int)corr[1], (int)corr[3]);
        double p2_float = qph_acq_phase_float((int)corr[2], (int)corr[1], (int)corr[3]);
        acq->state = TRACK;
        acq->pos = tag_sym(acq);
        acq->misses = 0;
        s1_hit(acq, n, corr, out);
        acq->lock_due = acq->cycle + QPH_ACQ_LOCK_LAT;
        acq->coarse_pending = qph_acq_coarse_freq(acq->cw_per_sb, d, acq->first_phase, p2);
        acq->coarse_pending_float = qph_acq_coarse_freq_float(acq->cw_per_sb, d, acq->first_phase_float, p2_float);
      }
      break;

    default:
      if (acq->pos == tag_sym(acq)) {
        if (peak) {
          acq->misses = 0;
          s1_hit(acq, n, corr, out);
        } else {
          int limit = acq->last.miss_limit ? acq->last.miss_limit : 1;
          out->s1_miss = 1;
          acq->misses++;
          if (acq->misses >= limit) {
            out->s1_lost = 1;
            to_search(acq);
          }
        }
      }
      break;
  }
  out->smp_valid = acq->state != SEARCH;
}

/* Gain word: held, or stepped by an S1 hit two cycles back. A hold in either of
   the last two cycles loads GAIN, so the loop starts from GAIN after reset. */
static void update_gain(qph_acq_t *acq) {
  if (acq->hold_hist[2] || acq->hold_hist[1]) {
    acq->gain = acq->last.gain;
    acq->gain_float = acq->last.gain;
  } else if (acq->agc_due == acq->cycle && !acq->hold_hist[0]) {
    acq->gain = qph_clip(acq->gain + acq->agc_step, 0, GAIN_MAX);
    acq->gain_float = qph_clip_float(acq->gain_float + acq->agc_step_float, 0.0, GAIN_MAX);
  }
}

void qph_acq_cycle(qph_acq_t *acq, const qph_acq_in_t *in, qph_acq_out_t *out) {
  int64_t n = acq->cycle - QPH_ACQ_LAT;
  int slot = (int)(acq->cycle & (HISTORY - 1));
  int k;

  memset(out, 0, sizeof(*out));
  if (in->reset) {
    qph_acq_reset(acq);
  } else {
    /* Restart of the cycle before */
    if (acq->restart_seen) to_search(acq);

    /* Keep the reset gain in the first cycle out of reset */
    if (!acq->reset_seen) update_gain(acq);

    /* Lock and the coarse estimates due now */
    if (acq->lock_due == acq->cycle) {
      acq->locked = 1;
      acq->coarse_freq = acq->coarse_pending;
      acq->coarse_freq_float = acq->coarse_pending_float;
      out->coarse_valid = 1;
      acq->lock_due = -1;
    }
    while (acq->phase_count && acq->phase_queue[0].due == acq->cycle) {
      acq->coarse_phase = acq->phase_queue[0].phase;
      acq->coarse_phase_float = acq->phase_queue[0].phase_float;
      acq->phase_count--;
      memmove(acq->phase_queue, acq->phase_queue + 1, acq->phase_count * sizeof(phase_event_t));
    }

    block_timing(acq, out);
  }

  /* Outputs of this cycle */
  out->smp = n >= 0 ? sample_at(acq, n) : 0;
  qph_position(acq->cw_per_sb, acq->pos, &out->smp_tag);
  out->blk_start = acq->pos == 0;
  if (in->reset) out->smp_valid = 0;
  out->locked = acq->locked;
  out->peak = acq->peak;
  out->coarse_phase = acq->coarse_phase;
  out->coarse_phase_float = acq->coarse_phase_float;
  out->coarse_freq = acq->coarse_freq;
  out->coarse_freq_float = acq->coarse_freq_float;
  out->pga_gain = acq->gain;
  out->gain_float = acq->gain;

  /* Round the real words for the ports, where the PGA, the phase load and the loop take integers */
  if (!acq->fixed) {
    out->pga_gain = (int)lround(acq->gain_float);
    out->gain_float = acq->gain_float;
    out->coarse_phase = (int)lround(acq->coarse_phase_float);
    out->coarse_freq = qph_sat(llround(acq->coarse_freq_float), QPH_FREQ_W);
  } else {
    out->coarse_phase_float = acq->coarse_phase;
    out->coarse_freq_float = acq->coarse_freq;
  }

  /* Inputs of this cycle, used from the next one */
  acq->adc[slot] = in->adc;
  acq->age[slot] = in->reset ? -1 : ++acq->since_reset;
  acq->last = *in;
  acq->reset_seen = in->reset;
  acq->restart_seen = !in->reset && in->restart;
  for (k = 0; k < 2; k++) acq->hold_hist[k] = acq->hold_hist[k + 1];
  acq->hold_hist[2] = in->reset || !in->agc_enable;
  acq->cycle++;
}
