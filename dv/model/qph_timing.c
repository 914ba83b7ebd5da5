/* Timing recovery loop */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "qph_model.h"

#define TED_LAT 17
#define DD_LAT 4
#define TED_MAX 8191
#define INTEG_F 8
#define QUEUE_LEN 32

struct qph_timing {
  qph_timing_config_t cfg;
  int fixed;
  int64_t cycle;
  uint8_t s1[QPH_PILOT_LEN];
  uint8_t s2[QPH_S2_BITS];

  /* Pilot-aided detector */
  int ted_prev_valid;
  qph_pos_t ted_prev_tag;
  int ted_clean;
  int64_t h_early, h_main, h_late, e_main;
  int64_t ted_due[QUEUE_LEN];
  int ted_value[QUEUE_LEN];
  double ted_float[QUEUE_LEN];
  int ted_s1[QUEUE_LEN];
  int ted_head, ted_count;
  int ted_out;
  double ted_out_float;

  /* Decision-directed detector */
  int dd_prev_valid;
  double dd_prev_z;
  qph_pos_t dd_prev_tag;
  int64_t dd_sum;
  double dd_sum_float;
  int dd_pairs;
  int64_t dd_due[QUEUE_LEN];
  int dd_value[QUEUE_LEN];
  double dd_float[QUEUE_LEN];
  int dd_head, dd_count;
  int dd_out;
  double dd_out_float;

  /* Decision-directed mean and offset, 1/16 of the error unit */
  int64_t dd_mean, dd_offset;
  double dd_mean_float, dd_offset_float;
  int dd_mean_primed;
  int dd_held;
  int s2_seen;

  /* Loop */
  int closed;
  int64_t coarse;
  int coarse_fresh;
  int64_t integ, freq;
  double integ_float, freq_float;
  int step_valid, prop_valid;
  int64_t step, prop, prop_held;
  double step_float, prop_float, prop_held_float;
  int dd_wait, dd_wait_value;
  double dd_wait_float;
  int gear, gear_count;
  int pulse;
  int64_t pulse_delta;
  double pulse_delta_float;

  /* Lock detector */
  int primed, compare, below, above;
  int64_t avg;
  double avg_float;
  int lock, lock_seen, lost;
  int64_t falls;
};

static int tag_follows(const qph_pos_t *tag, const qph_pos_t *prev) {
  return tag->kind == prev->kind && tag->sb_index == prev->sb_index && tag->small_index == prev->small_index &&
         tag->sym == prev->sym + 1;
}

/* Reset values of the timing loop registers */
void qph_timing_default_config(qph_timing_config_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->gear_kp[0] = 7;
  cfg->gear_ki[0] = 10;
  cfg->gear_kp[1] = 8;
  cfg->gear_ki[1] = 11;
  cfg->gear_kp[2] = 9;
  cfg->gear_ki[2] = 13;
  cfg->gear_length[0] = 8;
  cfg->gear_length[1] = 13;
  cfg->dd_kp = 1;
  cfg->dd_ki = 6;
  cfg->dd_length = 8;
  cfg->dd_shift = 10;
  cfg->pilot_in_data = 0;
  cfg->pilot_s1 = 0;
  cfg->ted_offset = -1638;
  cfg->lock_thresh = 409;
  cfg->unlock_thresh = 1228;
  cfg->lock_count = 4;
  cfg->unlock_count = 1;
  cfg->phase_load_enable = 1;
  cfg->phase_load_length = 12;
  cfg->phase_offset = 0;
  cfg->main_lag = 2;
  cfg->pilot_clip = 1024;
  cfg->s1_kp = 11;
  cfg->s1_ki = 12;
  cfg->dd_mean = 4;
  cfg->dd_track = 4;
  cfg->dd_bias = 0;
  cfg->dd_limit = 96;
}

/* Reset values that depend on the block size */
void qph_timing_size_config(qph_timing_config_t *cfg, int cw_per_sb) {
  if (cw_per_sb != 1) return;
  cfg->gear_kp[0] = 4;
  cfg->gear_ki[0] = 7;
  cfg->gear_kp[1] = 5;
  cfg->gear_ki[1] = 8;
  cfg->gear_kp[2] = 6;
  cfg->gear_ki[2] = 10;
  cfg->s1_kp = 8;
  cfg->s1_ki = 9;
  cfg->phase_load_enable = 0;
  cfg->phase_offset = 9;
}

qph_timing_t *qph_timing_create(const qph_timing_config_t *cfg, int fixed) {
  qph_timing_t *t = (qph_timing_t *)calloc(1, sizeof(*t));
  if (!t) return NULL;
  t->cfg = *cfg;
  t->fixed = fixed;
  qph_s1_bits(t->s1);
  qph_s2_bits(t->s2);
  qph_timing_reset(t);
  return t;
}

void qph_timing_free(qph_timing_t *t) { free(t); }

void qph_timing_set_config(qph_timing_t *t, const qph_timing_config_t *cfg) { t->cfg = *cfg; }

void qph_timing_reset(qph_timing_t *t) {
  qph_timing_config_t cfg = t->cfg;
  int fixed = t->fixed;
  uint8_t s1[QPH_PILOT_LEN];
  uint8_t s2[QPH_S2_BITS];
  memcpy(s1, t->s1, sizeof(s1));
  memcpy(s2, t->s2, sizeof(s2));
  memset(t, 0, sizeof(*t));
  t->cfg = cfg;
  t->fixed = fixed;
  memcpy(t->s1, s1, sizeof(s1));
  memcpy(t->s2, s2, sizeof(s2));
}

/* Pilot-aided detector, one input sample */
static void ted_sample(qph_timing_t *t, const qph_timing_in_t *in) {
  int m = t->cfg.main_lag;
  const qph_pos_t *tag = &in->smp_tag;
  int cont = in->smp_valid && t->ted_prev_valid && tag_follows(tag, &t->ted_prev_tag);
  int first = QPH_GUARD_LEN - 1 + m;
  int last = QPH_GUARD_LEN + QPH_PILOT_LEN + m;
  int sym = tag->sym;
  int sign;
  int i;
  int64_t a = in->smp;

  if (in->smp_valid && (tag->kind == QPH_SB_S1 || tag->kind == QPH_SB_S2) && sym >= first && sym <= last) {
    /* Start the sums on the first sample of the window */
    if (sym == first) {
      t->ted_clean = cont;
      t->h_early = t->h_main = t->h_late = t->e_main = 0;
    } else {
      t->ted_clean = t->ted_clean && cont;
    }

    /* Sample k meets pilot k - 15 - m early, k - 16 - m main, k - 17 - m late */
    for (i = 0; i < 3; i++) {
      int index = sym - (QPH_GUARD_LEN - 1 + m) - i;
      int bit;
      if (index < 0 || index >= QPH_PILOT_LEN) continue;
      if (tag->kind == QPH_SB_S1)
        bit = t->s1[index];
      else
        bit = t->s2[tag->small_index * QPH_PILOT_LEN + index];
      sign = bit ? -1 : 1;
      if (i == 0) t->h_early += sign * a;
      if (i == 1) {
        t->h_main += sign * a;
        t->e_main += a * a;
      }
      if (i == 2) t->h_late += sign * a;
    }

    /* Form the error on the last sample */
    if (sym == last && t->ted_clean && t->h_main > 0 && t->h_main * t->h_main >= 32 * t->e_main) {
      int64_t e = t->h_early - t->h_late;
      int64_t mag = e < 0 ? -e : e;
      int value;
      double value_float;
      if (mag >= 2 * t->h_main)
        value = TED_MAX;
      else
        value = (int)((mag * 4096) / t->h_main);
      if (e < 0) value = -value;
      value_float = 4096.0 * (double)e / (double)t->h_main;
      if (t->ted_count < QUEUE_LEN) {
        int slot = (t->ted_head + t->ted_count) % QUEUE_LEN;
        t->ted_due[slot] = t->cycle + TED_LAT;
        t->ted_value[slot] = value;
        t->ted_float[slot] = value_float;
        t->ted_s1[slot] = tag->kind == QPH_SB_S1;
        t->ted_count++;
      }
    }
  }
  t->ted_prev_valid = in->smp_valid;
  t->ted_prev_tag = *tag;
}

/* Decision-directed detector, one FFE output */
static void dd_sample(qph_timing_t *t, const qph_timing_in_t *in) {
  const qph_pos_t *tag = &in->ffe_tag;
  const qph_pos_t *prev = &t->dd_prev_tag;
  int length = t->cfg.dd_length < 4 ? 4 : t->cfg.dd_length;
  int pair = in->ffe_valid && t->dd_prev_valid && tag->kind == QPH_SB_DATA && prev->kind == QPH_SB_DATA &&
             tag->sb_index == prev->sb_index && tag->sym == prev->sym + 1;
  double z = t->fixed ? (double)in->ffe : in->ffe_float;

  if (!in->dd_enable || in->dd_hold) {
    t->dd_sum = 0;
    t->dd_sum_float = 0.0;
    t->dd_pairs = 0;
  } else if (pair) {
    int v = 2 * (int)floor(z / 256.0) + 1;
    int v_prev = 2 * (int)floor(t->dd_prev_z / 256.0) + 1;
    t->dd_sum += (int64_t)t->dd_prev_z * v - (int64_t)in->ffe * v_prev;
    t->dd_sum_float += t->dd_prev_z * v - z * v_prev;
    t->dd_pairs++;
    if (t->dd_pairs == (1 << length)) {
      int64_t value = qph_asr(t->dd_sum, t->cfg.dd_shift);
      if (value > TED_MAX) value = TED_MAX;
      if (value < -TED_MAX) value = -TED_MAX;
      if (t->dd_count < QUEUE_LEN) {
        int slot = (t->dd_head + t->dd_count) % QUEUE_LEN;
        t->dd_due[slot] = t->cycle + DD_LAT;
        t->dd_value[slot] = (int)value;
        t->dd_float[slot] = ldexp(t->dd_sum_float, -t->cfg.dd_shift);
        t->dd_count++;
      }
      t->dd_sum = 0;
      t->dd_sum_float = 0.0;
      t->dd_pairs = 0;
    }
  }
  t->dd_prev_valid = in->ffe_valid;
  t->dd_prev_z = z;
  t->dd_prev_tag = *tag;
}

static int first_gear(const qph_timing_config_t *cfg) {
  if (cfg->gear_length[0] != 0) return 0;
  if (cfg->gear_length[1] != 0) return 1;
  return 2;
}

static int64_t sat_freq(int64_t x) { return qph_sat64(x, QPH_FREQ_W); }

void qph_timing_cycle(qph_timing_t *t, const qph_timing_in_t *in, qph_timing_out_t *out) {
  const qph_timing_config_t *cfg = &t->cfg;
  int closed = in->locked && !in->loop_hold;
  int closing = closed && !t->closed;
  int loading = closing && in->coarse_valid && cfg->phase_load_enable;
  int usable = closed && !loading && t->pulse == 0;
  int ted_valid = 0, dd_valid = 0, ted_s1 = 0, ted_used, hold;
  int ted_value = 0, dd_value = 0, pilot_error, pilot_clip;
  double ted_float = 0.0, dd_float = 0.0, pilot_error_float;
  int dd_error, dd_corrected;
  double dd_error_float, dd_corrected_float;
  int64_t mean_before = t->dd_mean, offset_before = t->dd_offset;
  double mean_before_float = t->dd_mean_float, offset_before_float = t->dd_offset_float;
  int mean_primed_before = t->dd_mean_primed;
  int pilot_take, dd_ready, take, held, zero_take;
  int take_value = 0;
  double take_float = 0.0;
  int gear_now, count_now, kp, ki;
  int gear_held = t->gear;
  int64_t integ_before = t->integ;
  double integ_before_float = t->integ_float;
  int lock_before = t->lock;

  /* Detector outputs due in this cycle */
  if (t->ted_count && t->ted_due[t->ted_head] == t->cycle) {
    ted_valid = 1;
    ted_value = t->ted_value[t->ted_head];
    ted_float = t->ted_float[t->ted_head];
    ted_s1 = t->ted_s1[t->ted_head];
    t->ted_head = (t->ted_head + 1) % QUEUE_LEN;
    t->ted_count--;
    t->ted_out = ted_value;
    t->ted_out_float = ted_float;
  }
  if (t->dd_count && t->dd_due[t->dd_head] == t->cycle) {
    dd_valid = 1;
    dd_value = t->dd_value[t->dd_head];
    dd_float = t->dd_float[t->dd_head];
    t->dd_head = (t->dd_head + 1) % QUEUE_LEN;
    t->dd_count--;
    t->dd_out = dd_value;
    t->dd_out_float = dd_float;
  }

  /* Outputs of this cycle */
  out->ted_valid = ted_valid;
  out->ted = t->ted_out;
  out->ted_float = t->ted_out_float;
  out->dd_valid = dd_valid;
  out->dd = t->dd_out;
  out->dd_float = t->dd_out_float;
  out->lock = t->lock;
  out->lock_lost = t->lost;
  out->gear = t->gear;
  if (closed && t->pulse != 0) {
    out->freq_word = (int)sat_freq(t->freq - t->pulse_delta);
    out->freq_float = t->freq_float - t->pulse_delta_float;
  } else {
    out->freq_word = (int)t->freq;
    out->freq_float = t->freq_float;
  }

  /* Pilot error in use, measured from the offset and limited */
  ted_used = ted_valid && (!ted_s1 || cfg->pilot_s1);
  hold = ted_valid && ted_s1 && !cfg->pilot_s1 && !t->s2_seen;
  pilot_clip = cfg->pilot_clip ? cfg->pilot_clip : TED_MAX;

  /* Leave a hold error the full range, because it is the only error the loop gets in a block */
  if (hold) pilot_clip = TED_MAX;
  pilot_error = qph_clip(ted_value - cfg->ted_offset, -pilot_clip, pilot_clip);
  pilot_error_float = ted_float - cfg->ted_offset;
  if (!hold) pilot_error_float = qph_clip_float(pilot_error_float, -pilot_clip, pilot_clip);

  /* Note whether S2 errors come between the S1 errors */
  if (closing || (ted_valid && ted_s1))
    t->s2_seen = 0;
  else if (ted_valid)
    t->s2_seen = 1;

  /* Bias the decision-directed error, then add the offset in Data */
  dd_error = qph_clip(dd_value + cfg->dd_bias, -TED_MAX, TED_MAX);
  dd_error_float = dd_float + cfg->dd_bias;
  if (in->dd_enable) {
    dd_corrected = qph_clip(dd_error + (int)qph_asr(offset_before, 4), -TED_MAX, TED_MAX);
    dd_corrected_float = dd_error_float + offset_before_float / 16.0;
  } else {
    dd_corrected = dd_error;
    dd_corrected_float = dd_error_float;
  }

  /* Mean of the decision-directed errors and the offset of the pilots from it, kept as they are in a hold */
  if (!in->dd_enable) {
    t->dd_mean = t->dd_offset = 0;
    t->dd_mean_float = t->dd_offset_float = 0.0;
    t->dd_mean_primed = 0;
  } else if (!in->dd_hold) {
    if (dd_valid) {
      int64_t target = 16 * (int64_t)dd_error;
      double target_float = 16.0 * dd_error_float;
      if (t->dd_mean_primed) {
        t->dd_mean = mean_before + qph_floor_div(target - mean_before, (int64_t)1 << cfg->dd_mean);
        t->dd_mean_float = mean_before_float + ldexp(target_float - mean_before_float, -cfg->dd_mean);
      } else {
        t->dd_mean = target;
        t->dd_mean_float = target_float;
      }
      t->dd_mean_primed = 1;
    }
    if (ted_used && mean_primed_before) {
      int64_t limit = 16 * (int64_t)cfg->dd_limit;
      int64_t target = 16 * (int64_t)pilot_error - mean_before;
      double target_float = 16.0 * pilot_error_float - mean_before_float;
      t->dd_offset = offset_before + qph_floor_div(target - offset_before, (int64_t)1 << cfg->dd_track);
      t->dd_offset_float = offset_before_float + ldexp(target_float - offset_before_float, -cfg->dd_track);
      if (t->dd_offset > limit) t->dd_offset = limit;
      if (t->dd_offset < -limit) t->dd_offset = -limit;
      t->dd_offset_float = qph_clip_float(t->dd_offset_float, (double)-limit, (double)limit);
    }
  }

  /* Pick the error taken in this cycle, a pilot first and a held one next */
  pilot_take = usable && ((ted_used && (!in->dd_enable || in->dd_hold || cfg->pilot_in_data)) || hold);
  dd_ready = (dd_valid || t->dd_wait) && !in->dd_hold;

  /* Take a zero error as a hold begins, so the proportional step of the last decision-directed error ends */
  held = in->dd_enable && in->dd_hold;
  zero_take = usable && held && !t->dd_held && !pilot_take;
  t->dd_held = held;
  take = pilot_take || (usable && dd_ready) || zero_take;
  if (pilot_take) {
    take_value = pilot_error;
    take_float = pilot_error_float;
  } else if (zero_take) {
    take_value = 0;
    take_float = 0.0;
  } else if (t->dd_wait) {
    take_value = t->dd_wait_value;
    take_float = t->dd_wait_float;
  } else {
    take_value = dd_corrected;
    take_float = dd_corrected_float;
  }
  if (pilot_take && dd_ready) {
    if (!t->dd_wait) {
      t->dd_wait_value = dd_corrected;
      t->dd_wait_float = dd_corrected_float;
    }
    t->dd_wait = 1;
  } else {
    t->dd_wait = 0;
  }

  /* Gains of the error */
  gear_now = closing ? first_gear(cfg) : t->gear;
  count_now = closing ? 0 : t->gear_count;
  if (pilot_take && hold) {
    kp = cfg->s1_kp;
    ki = cfg->s1_ki;
  } else if (pilot_take) {
    kp = cfg->gear_kp[gear_now];
    ki = cfg->gear_ki[gear_now];
  } else {
    kp = cfg->dd_kp;
    ki = cfg->dd_ki;
  }

  /* Integrator and loop word */
  if (in->loop_hold) {
    t->freq = in->freq_hold;
    t->integ = (int64_t)in->freq_hold * 256;
    t->freq_float = in->freq_hold;
    t->integ_float = 256.0 * in->freq_hold;
  } else if (closing) {
    int64_t seed = t->coarse_fresh ? t->coarse : 0;
    if (in->coarse_valid) seed = in->coarse_freq;
    t->freq = sat_freq(t->freq + seed);
    t->integ = t->freq * 256;
    t->freq_float = t->freq_float + (double)seed;
    t->integ_float = 256.0 * t->freq_float;
  } else {
    if (t->step_valid) {
      t->integ = qph_sat64(t->integ + t->step, 32);
      t->integ_float += t->step_float;
    }
    if (t->prop_valid) {
      t->freq = sat_freq(qph_floor_div(integ_before + t->prop_held, 1 << INTEG_F));
      t->freq_float = (integ_before_float + t->prop_held_float) / 256.0;
    }
  }
  if (t->step_valid) {
    t->prop_held = t->prop;
    t->prop_held_float = t->prop_float;
  }
  t->prop_valid = t->step_valid;
  t->step_valid = take;
  if (take) {
    int64_t g = (int64_t)take_value * ((int64_t)1 << 20);
    t->prop = qph_floor_div(g, (int64_t)1 << kp);
    t->step = qph_floor_div(g, (int64_t)1 << ki);
    t->prop_float = ldexp(take_float, 20 - kp);
    t->step_float = ldexp(take_float, 20 - ki);
  }

  /* Gear and its count */
  if (!closed) {
    t->gear = 0;
    t->gear_count = 0;
  } else if (pilot_take && !hold) {
    int count = count_now + 1;
    if (gear_now != 2 && count == cfg->gear_length[gear_now]) {
      t->gear = (gear_now == 0 && cfg->gear_length[1] != 0) ? 1 : 2;
      t->gear_count = 0;
    } else {
      t->gear = gear_now;
      t->gear_count = count > 255 ? 255 : count;
    }
  } else {
    t->gear = gear_now;
    t->gear_count = count_now;
  }

  /* Phase pulse */
  if (!closed) {
    t->pulse = 0;
  } else if (loading) {
    int length = cfg->phase_load_length < 10 ? 10 : cfg->phase_load_length;
    int phase = in->coarse_phase + cfg->phase_offset;
    t->pulse = 1 << length;
    t->pulse_delta = (int64_t)phase * ((int64_t)1 << (27 - length));
    t->pulse_delta_float = (double)t->pulse_delta;
  } else if (t->pulse != 0) {
    t->pulse--;
  }

  /* Lock detector on the pilot errors */
  t->lost = t->lock_seen && !t->lock;
  t->lock_seen = t->lock;
  if (!closed) {
    t->primed = 0;
    t->compare = 0;
    t->below = 0;
    t->above = 0;
    t->lock = 0;
  } else {
    if (t->compare) {
      int level = t->fixed ? (int)(t->avg >> 2) : 0;
      double level_float = t->avg_float / 4.0;
      int over = t->fixed ? level > cfg->unlock_thresh : level_float > cfg->unlock_thresh;
      int under = t->fixed ? level < cfg->lock_thresh : level_float < cfg->lock_thresh;
      int unlock_count = cfg->unlock_count ? cfg->unlock_count : 1;
      int lock_count = cfg->lock_count ? cfg->lock_count : 1;
      int tracking = gear_held == 2;
      if (over) {
        t->above = t->above < 255 ? t->above + 1 : 255;
        t->below = 0;
        if (t->above >= unlock_count) t->lock = 0;
      } else if (under) {
        t->below = t->below < 255 ? t->below + 1 : 255;
        t->above = 0;
        if (t->below >= lock_count && tracking) t->lock = 1;
      } else {
        t->below = 0;
        t->above = 0;
      }
    }
    t->compare = ted_used && usable;
    if (ted_used && usable) {
      int64_t limit = 2 * (int64_t)cfg->unlock_thresh;
      int64_t mag = pilot_error < 0 ? -pilot_error : pilot_error;
      double mag_float = fabs(pilot_error_float);
      if (mag > limit) mag = limit;
      if (mag_float > limit) mag_float = (double)limit;
      if (!t->primed) {
        t->avg = 4 * mag;
        t->avg_float = 4.0 * mag_float;
      } else {
        t->avg = t->avg + qph_floor_div(4 * mag - t->avg, 4);
        t->avg_float = t->avg_float + (4.0 * mag_float - t->avg_float) / 4.0;
      }
      t->primed = 1;
    }
  }
  if (lock_before && !t->lock) t->falls++;

  /* Latest unused coarse estimate */
  if (in->coarse_valid) {
    t->coarse = in->coarse_freq;
    t->coarse_fresh = !closing;
  } else if (closing) {
    t->coarse_fresh = 0;
  }
  t->closed = closed;
  out->dd_offset = (int)qph_asr(t->dd_offset, 4);
  out->dd_offset_float = t->dd_offset_float / 16.0;

  /* Detectors see this cycle's inputs */
  ted_sample(t, in);
  dd_sample(t, in);
  t->cycle++;
}
