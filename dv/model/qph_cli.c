/* Codeword failure rate against SNR */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../channel/qph_channel.h"
#include "qph_model.h"

#define MAX_POINTS 64
#define MAX_PROFILES 3

enum { RUN_PLAIN, RUN_S1_ONLY, RUN_BAD_NOISE, RUN_BAD_INVERT, RUN_BAD_SKEW, RUN_STEP };

typedef struct {
  int full;
  int cw_per_sb;
  int min_blocks;
  int64_t max_codewords;
  int64_t target_failures;
  double snr[MAX_POINTS];
  int points;
  int profiles[MAX_PROFILES];
  int profile_count;
  uint64_t seed;
  int verbose;
  int adapt;
  int train_blocks;
  int track_blocks;
  int acq;
  int acq_blocks;
  int loop_reset;
  int run;
  double step_ppm;
  int fixed_only;
  int phases;
  const char *tim_set;
  double ppms[4];
  int ppm_count;
  int cw_given;
} options_t;

typedef struct {
  int64_t codewords;
  int64_t failed;
  int64_t hard_errors;
  int64_t hard_bits;
  int64_t marked;
  int64_t undetected;
  double noise_energy;
  int64_t noise_count;
} result_t;

static void usage(void) {
  printf("usage: qph_cli [--full] [--profile ideal|15m|50m]... [--snr FROM:TO:STEP]\n"
         "               [--codewords N] [--failures N] [--cw-per-sb N] [--seed N] [--verbose]\n"
         "               [--adapt] [--train-blocks N] [--track-blocks N]\n"
         "       qph_cli --acq [--profile 15m|50m]... [--cw-per-sb N] [--blocks N] [--seed N]\n"
         "               [--loop-reset] [--s1-only | --bad-pilot noise|invert|skew | --step PPM]\n"
         "               [--ppm X]... [--phases N] [--fixed-only] [--tim NAME=VALUE,...] [--verbose]\n"
         "       qph_cli --link [options], see qph_cli --link --help\n");
}

static int parse(int argc, char **argv, options_t *opt) {
  int i;

  memset(opt, 0, sizeof(*opt));
  opt->cw_per_sb = QPH_CW_PER_SB_FULL;
  opt->seed = 1;
  for (i = 1; i < argc; i++) {
    const char *arg = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!strcmp(arg, "--full")) {
      opt->full = 1;
    } else if (!strcmp(arg, "--verbose")) {
      opt->verbose = 1;
    } else if (!strcmp(arg, "--acq")) {
      opt->acq = 1;
    } else if (!strcmp(arg, "--loop-reset")) {
      opt->loop_reset = 1;
    } else if (!strcmp(arg, "--s1-only")) {
      opt->run = RUN_S1_ONLY;
    } else if (!strcmp(arg, "--bad-pilot") && value) {
      if (!strcmp(value, "noise"))
        opt->run = RUN_BAD_NOISE;
      else if (!strcmp(value, "invert"))
        opt->run = RUN_BAD_INVERT;
      else if (!strcmp(value, "skew"))
        opt->run = RUN_BAD_SKEW;
      else
        return -1;
      i++;
    } else if (!strcmp(arg, "--step") && value) {
      opt->run = RUN_STEP;
      opt->step_ppm = atof(value);
      i++;
    } else if (!strcmp(arg, "--fixed-only")) {
      opt->fixed_only = 1;
    } else if (!strcmp(arg, "--tim") && value) {
      opt->tim_set = value;
      i++;
    } else if (!strcmp(arg, "--phases") && value) {
      opt->phases = atoi(value);
      i++;
    } else if (!strcmp(arg, "--ppm") && value) {
      if (opt->ppm_count == 4) return -1;
      opt->ppms[opt->ppm_count++] = atof(value);
      i++;
    } else if (!strcmp(arg, "--blocks") && value) {
      opt->acq_blocks = atoi(value);
      i++;
    } else if (!strcmp(arg, "--adapt")) {
      opt->adapt = 1;
    } else if (!strcmp(arg, "--train-blocks") && value) {
      opt->train_blocks = atoi(value);
      i++;
    } else if (!strcmp(arg, "--track-blocks") && value) {
      opt->track_blocks = atoi(value);
      i++;
    } else if (!strcmp(arg, "--profile") && value) {
      int profile = qph_channel_profile(value);
      if (profile < 0 || opt->profile_count == MAX_PROFILES) return -1;
      opt->profiles[opt->profile_count++] = profile;
      i++;
    } else if (!strcmp(arg, "--snr") && value) {
      double from, to, step, snr;
      if (sscanf(value, "%lf:%lf:%lf", &from, &to, &step) != 3 || step <= 0.0) return -1;
      opt->points = 0;
      for (snr = from; snr <= to + 1e-9 && opt->points < MAX_POINTS; snr += step) opt->snr[opt->points++] = snr;
      i++;
    } else if (!strcmp(arg, "--codewords") && value) {
      opt->max_codewords = atoll(value);
      i++;
    } else if (!strcmp(arg, "--failures") && value) {
      opt->target_failures = atoll(value);
      i++;
    } else if (!strcmp(arg, "--cw-per-sb") && value) {
      opt->cw_per_sb = atoi(value);
      opt->cw_given = 1;
      i++;
    } else if (!strcmp(arg, "--seed") && value) {
      opt->seed = strtoull(value, NULL, 0);
      i++;
    } else {
      return -1;
    }
  }

  /* Acquisition runs on the fiber channels, at the short size unless asked */
  if (opt->acq) {
    if (!opt->cw_given) opt->cw_per_sb = 1;
    if (!opt->acq_blocks) opt->acq_blocks = 16;
    if (!opt->profile_count) {
      opt->profile_count = 2;
      opt->profiles[0] = QPH_PROFILE_15M;
      opt->profiles[1] = QPH_PROFILE_50M;
    }
  }

  /* Pick the short or the full grid */
  if (!opt->profile_count) {
    opt->profile_count = 3;
    opt->profiles[0] = QPH_PROFILE_IDEAL;
    opt->profiles[1] = QPH_PROFILE_15M;
    opt->profiles[2] = QPH_PROFILE_50M;
  }
  if (!opt->points) {
    if (opt->full) {
      for (i = 0; i < 6; i++) opt->snr[i] = 23.25 + 0.25 * i;
      opt->points = 6;
    } else {
      opt->snr[0] = 23.0;
      opt->snr[1] = 24.0;
      opt->snr[2] = 25.01;
      opt->points = 3;
    }
  }
  if (!opt->max_codewords) opt->max_codewords = opt->full ? 60000 : 400;
  if (!opt->target_failures) opt->target_failures = opt->full ? 200 : opt->max_codewords;
  if (!opt->train_blocks) opt->train_blocks = 6;
  if (!opt->track_blocks) opt->track_blocks = 4;
  opt->min_blocks = 1;
  return 0;
}

/* Train the equalizer with the model's own adaptation, in the mode of the run */
static int train(const options_t *opt, const qph_channel_config_t *ch_base, double snr, int fixed,
                 qph_coef_t *coef) {
  qph_tx_config_t tx_cfg;
  qph_channel_config_t ch_cfg = *ch_base;
  qph_eq_decide_t in;
  qph_eq_state_t state;
  qph_eq_out_t out;
  qph_tx_t *tx;
  qph_channel_t *chan;
  qph_eq_adapt_t *eq;
  int block_len = qph_block_len(opt->cw_per_sb);
  int64_t n, total = (int64_t)(opt->train_blocks + opt->track_blocks + 1) * block_len + QPH_EQ_DECIDE_AGE;
  int64_t data_from = (int64_t)(opt->train_blocks + 1) * block_len;
  int converged_at = -1;
  double data_power = 0.0;
  int64_t data_count = 0;
  int i;

  qph_tx_default_config(&tx_cfg, opt->cw_per_sb, fixed);
  ch_cfg.seed = opt->seed + 7919;
  tx = qph_tx_create(&tx_cfg);
  chan = qph_channel_create(&ch_cfg);
  eq = qph_eq_adapt_create(fixed, tx_cfg.pilot_amp, tx_cfg.hdr_amp);
  memset(&in, 0, sizeof(in));
  qph_eq_adapt_default_cfg(&in.cfg);

  /* Keep the threshold 1.7 dB above the MMSE when the SNR point is off the reference point */
  in.cfg.conv_threshold = (int)lrint(in.cfg.conv_threshold * pow(10.0, (25.01 - snr) / 10.0));

  /* Block 0 gives the channel estimate, a restart opens training at block 1 */
  for (n = 0; n < total; n++) {
    qph_tx_sym_t info;
    qph_pos_t pos;
    double dac;
    int index = (int)(n % block_len);

    /* Precode with the offer from the first Data block on */
    if (n == data_from) {
      qph_eq_adapt_state(eq, &state);
      if (!state.offer_valid) break;
      memcpy(tx_cfg.thp_taps, state.offer_taps, sizeof(tx_cfg.thp_taps));
      memcpy(tx_cfg.thp_taps_float, state.offer_taps_float, sizeof(tx_cfg.thp_taps_float));
      qph_tx_free(tx);
      tx = qph_tx_create(&tx_cfg);
    }
    dac = qph_tx_pull(tx, &info);
    if (info.pos.kind == QPH_SB_DATA && n < data_from) dac = 0.0;
    qph_channel_push(chan, dac);
    qph_position(opt->cw_per_sb, index, &pos);
    qph_eq_adapt_sample(eq, 1, qph_channel_pull(chan, 0, QPH_PGA_UNITY), &pos, index == 0);
    if (n < QPH_EQ_DECIDE_AGE) continue;

    in.restart = 0;
    if (n - QPH_EQ_DECIDE_AGE == block_len + 1) {
      qph_eq_adapt_state(eq, &state);
      if (!state.est_valid) break;
      in.mode = QPH_EQ_MODE_TRAIN;
      in.lag = state.est_main_lag;
      in.restart = 1;
    }
    if (n - QPH_EQ_DECIDE_AGE == data_from) in.mode = QPH_EQ_MODE_DATA;
    qph_eq_adapt_decide(eq, &in);
    while (qph_eq_adapt_pull(eq, &out)) {
      if (out.position >= data_from && out.kind == QPH_SB_DATA) {
        data_power += fixed ? (double)out.error * out.error / 16384.0 : out.error_float * out.error_float;
        data_count++;
      }
    }
    if (index == QPH_EQ_DECIDE_AGE && n > block_len) {
      qph_eq_adapt_state(eq, &state);
      if (state.converged && converged_at < 0) converged_at = (int)(n / block_len) - 1;
      if (opt->verbose)
        printf("  %s training block %lld: error power %.1f, gear %d, converged %d\n", fixed ? "fixed" : "float",
               (long long)(n / block_len) - 1, fixed ? (double)state.err_power : state.err_power_float,
               state.gear, state.converged);
    }
  }

  /* Load the trained FFE and the offer as the sets of the run */
  qph_eq_adapt_state(eq, &state);
  coef->delay = state.live_delay;
  for (i = 0; i < QPH_NUM_TAPS; i++) {
    coef->ffe_fixed[i] = state.live_ffe[i];
    coef->ffe_adc[i] = state.live_ffe_float[i];
    coef->fb_fixed[i] = state.offer_taps[i];
    coef->fb[i] = state.offer_taps_float[i];
  }
  if (opt->verbose) {
    printf("  %s adapted: lag %d, delay %d, converged after block %d, data error power %.1f\n  offer:",
           fixed ? "fixed" : "float",
           state.lag, state.live_delay, converged_at, data_power / (data_count ? data_count : 1) * 1677.0);
    for (i = 0; i < QPH_NUM_TAPS; i++)
      printf(fixed ? " %.0f" : " %.4f", fixed ? (double)state.offer_taps[i] : state.offer_taps_float[i]);
    printf("\n");
  }
  qph_eq_adapt_free(eq);
  qph_tx_free(tx);
  qph_channel_free(chan);
  return state.offer_valid ? 0 : -1;
}

/* Run transmitter, channel and receiver in one mode at one SNR */
static int run(const options_t *opt, int profile, double snr, int fixed, result_t *res) {
  double h[64];
  int len = qph_channel_symbol_taps(profile, h, 64);
  qph_coef_t coef;
  qph_tx_config_t tx_cfg;
  qph_rx_config_t rx_cfg;
  qph_channel_config_t ch_cfg;
  qph_tx_t *tx;
  qph_rx_t *rx;
  qph_channel_t *chan;
  qph_fifo_t sent;
  qph_fifo_t level1;
  int block_len = qph_block_len(opt->cw_per_sb);
  int64_t blocks = 0;

  memset(res, 0, sizeof(*res));
  qph_coef_design(h, len, snr, &coef);
  if (opt->verbose) {
    int i;
    printf("  %s at %.2f dB: delay %d, FFE noise gain %.2f, residual ISI %.1f dB below signal\n",
           qph_channel_name(profile), snr, coef.delay, coef.noise_gain,
           10.0 * log10(QPH_SIGNAL_POWER / (coef.residual_isi + 1e-30)));
    printf("  THP taps:");
    for (i = 0; i < QPH_NUM_TAPS; i++) printf(" %d", coef.fb_fixed[i]);
    printf("\n  FFE taps:");
    for (i = 0; i < QPH_NUM_TAPS; i++) printf(" %d", coef.ffe_fixed[i]);
    printf("\n");
  }

  qph_tx_default_config(&tx_cfg, opt->cw_per_sb, fixed);
  memcpy(tx_cfg.thp_taps, coef.fb_fixed, sizeof(tx_cfg.thp_taps));
  memcpy(tx_cfg.thp_taps_float, coef.fb, sizeof(tx_cfg.thp_taps_float));
  qph_rx_default_config(&rx_cfg, opt->cw_per_sb, fixed);
  rx_cfg.ffe_delay = coef.delay;
  memcpy(rx_cfg.ffe_taps, coef.ffe_fixed, sizeof(rx_cfg.ffe_taps));
  memcpy(rx_cfg.fb_taps, coef.fb_fixed, sizeof(rx_cfg.fb_taps));
  memcpy(rx_cfg.ffe_taps_float, coef.ffe_adc, sizeof(rx_cfg.ffe_taps_float));
  memcpy(rx_cfg.fb_taps_float, coef.fb, sizeof(rx_cfg.fb_taps_float));
  memset(&ch_cfg, 0, sizeof(ch_cfg));
  ch_cfg.profile = profile;
  ch_cfg.fixed = fixed;
  ch_cfg.adc_gain = coef.adc_gain;
  ch_cfg.noise_sigma = qph_channel_noise_sigma(coef.ffe_adc, QPH_NUM_TAPS, coef.adc_gain, snr);
  ch_cfg.seed = opt->seed;

  /* Replace the designed sets with trained ones; the design only sets the noise */
  if (opt->adapt) {
    if (train(opt, &ch_cfg, snr, fixed, &coef)) return -1;
    memcpy(tx_cfg.thp_taps, coef.fb_fixed, sizeof(tx_cfg.thp_taps));
    memcpy(tx_cfg.thp_taps_float, coef.fb, sizeof(tx_cfg.thp_taps_float));
    rx_cfg.ffe_delay = coef.delay;
    memcpy(rx_cfg.ffe_taps, coef.ffe_fixed, sizeof(rx_cfg.ffe_taps));
    memcpy(rx_cfg.fb_taps, coef.fb_fixed, sizeof(rx_cfg.fb_taps));
    memcpy(rx_cfg.ffe_taps_float, coef.ffe_adc, sizeof(rx_cfg.ffe_taps_float));
    memcpy(rx_cfg.fb_taps_float, coef.fb, sizeof(rx_cfg.fb_taps_float));
  }

  tx = qph_tx_create(&tx_cfg);
  rx = qph_rx_create(&rx_cfg);
  chan = qph_channel_create(&ch_cfg);
  qph_rx_trace(rx, QPH_TRACE_BLK | QPH_TRACE_POINT | (fixed ? 0 : QPH_TRACE_SYM));
  qph_fifo_init(&sent, sizeof(int));
  qph_fifo_init(&level1, sizeof(int));

  /* Send idle blocks only, so any other decoded block is an undetected error */
  while (blocks < opt->min_blocks ||
         (res->codewords < opt->max_codewords && res->failed < opt->target_failures)) {
    int n;
    for (n = 0; n < block_len; n++) {
      qph_tx_sym_t info;
      qph_rx_cw_t cw;
      qph_rx_blk_t blk;
      qph_rx_sym_t sym;
      qph_rx_point_t point;
      double dac = qph_tx_pull(tx, &info);

      if (info.pos.kind == QPH_SB_DATA) {
        qph_fifo_push(&level1, &info.enc_sym);
        if (!fixed) qph_fifo_push(&sent, &info.enc_sym);
      }
      qph_channel_push(chan, dac);
      qph_rx_push(rx, qph_channel_pull(chan, 0, QPH_PGA_UNITY));
      while (qph_rx_pull_cw(rx, &cw)) {
        res->codewords++;
        res->failed += cw.fail;
      }

      /* Count hard-decision errors of level 1 against the symbols sent */
      while (qph_rx_pull_point(rx, &point)) {
        int first, second, pair0, pair1, diff;
        qph_fifo_pop(&level1, &first);
        qph_fifo_pop(&level1, &second);
        pair0 = qph_l1_slice_fixed(32 * first);
        pair1 = qph_l1_slice_fixed(32 * second);
        diff = point.hard ^ ((pair0 >> 1) | (pair0 & 1) << 1 | (pair1 >> 1) << 2 | (pair1 & 1) << 3);
        for (; diff; diff >>= 1) res->hard_errors += diff & 1;
        res->hard_bits += 4;
      }
      while (qph_rx_pull_blk(rx, &blk)) {
        if (blk.error)
          res->marked++;
        else if (!qph_blk65_is_idle(&blk.blk))
          res->undetected++;
      }
      while (qph_rx_pull_sym(rx, &sym)) {
        int v;
        if (sym.kind != QPH_SB_DATA) continue;
        qph_fifo_pop(&sent, &v);
        res->noise_energy += pow(qph_mod32(sym.q_float - v), 2);
        res->noise_count++;
      }
    }
    blocks++;
  }

  qph_fifo_free(&sent);
  qph_fifo_free(&level1);
  qph_tx_free(tx);
  qph_rx_free(rx);
  qph_channel_free(chan);
  return 0;
}

/* Invert Q(x) = erfc(x / sqrt(2)) / 2 by bisection */
static double q_inverse(double p) {
  double low = 0.0, high = 10.0;
  int i;
  for (i = 0; i < 60; i++) {
    double mid = 0.5 * (low + high);
    if (0.5 * erfc(mid / sqrt(2.0)) > p)
      low = mid;
    else
      high = mid;
  }
  return 0.5 * (low + high);
}

static double rate(const result_t *res) { return res->codewords ? (double)res->failed / res->codewords : 0.0; }

/* Interpolate the SNR at a failure rate of 1e-3 */
static double crossing(const options_t *opt, const result_t *res) {
  int i;
  for (i = 0; i + 1 < opt->points; i++) {
    double a = rate(&res[i]), b = rate(&res[i + 1]);
    if (a >= 1e-3 && b < 1e-3) {
      double la = log10(a), lb;
      if (!res[i + 1].failed) return NAN;
      lb = log10(b);
      return opt->snr[i] + (opt->snr[i + 1] - opt->snr[i]) * (la + 3.0) / (la - lb);
    }
  }
  return NAN;
}

/* Acquisition and timing loop closed on the channel */
#define ACQ_RING 4096
#define ACQ_MAX_BLOCKS 64
#define ACQ_BAD_PILOT 6

typedef struct {
  int64_t count;
  double sum;
  double sq;
  double worst;
  double freq_sum;
  int block_timing;
  int lock;
  int gear;
  int misses;
  int errors;
} block_stats_t;

typedef struct {
  int detect_block;
  int lock_block;
  int timing_lock_block;
  int timing_unlocks;
  int misses;
  int losses;
  int start_gain;
  int final_gain;
  double final_gain_float;
  int coarse_freq;
  double coarse_freq_float;
  double freq_mean;
  double error_mean;
  double error_rms;
  int64_t measured;
  double reference;
  double static_offset;
  int64_t block_timing_cycle;
  int64_t timing_lock_cycle;
  double error_max;
  int event_block;
  int last_block;
  block_stats_t blocks[ACQ_MAX_BLOCKS];
} acq_result_t;

/* Loop registers from a list of name=value */
static void set_timing(qph_timing_config_t *cfg, const char *list) {
  static const char *names[] = {"kp0", "ki0", "kp1", "ki1", "kp2", "ki2", "len0", "len1", "dd_kp", "dd_ki",
                                "lock_thresh", "unlock_thresh", "lock_count", "unlock_count", "ted_offset",
                                "pilot_s1", "pilot_clip", "s1_kp", "s1_ki", "dd_mean", "dd_track", "dd_bias",
                                "pilot_in_data", "phase_load_enable", "phase_offset", "dd_limit"};
  int *fields[] = {&cfg->gear_kp[0], &cfg->gear_ki[0], &cfg->gear_kp[1], &cfg->gear_ki[1], &cfg->gear_kp[2],
                   &cfg->gear_ki[2], &cfg->gear_length[0], &cfg->gear_length[1], &cfg->dd_kp, &cfg->dd_ki,
                   &cfg->lock_thresh, &cfg->unlock_thresh, &cfg->lock_count, &cfg->unlock_count, &cfg->ted_offset,
                   &cfg->pilot_s1, &cfg->pilot_clip, &cfg->s1_kp, &cfg->s1_ki, &cfg->dd_mean, &cfg->dd_track,
                   &cfg->dd_bias, &cfg->pilot_in_data, &cfg->phase_load_enable, &cfg->phase_offset, &cfg->dd_limit};
  char name[32];
  int value, used;
  size_t k;

  while (sscanf(list, " %31[a-z_0-9]=%d%n", name, &value, &used) == 2) {
    for (k = 0; k < sizeof(names) / sizeof(names[0]); k++)
      if (!strcmp(name, names[k])) break;
    if (k == sizeof(names) / sizeof(names[0])) {
      fprintf(stderr, "unknown loop register %s\n", name);
      exit(2);
    }
    *fields[k] = value;
    list += used;
    if (*list == ',') list++;
  }
}

static int tag_offset(int cw_per_sb, const qph_pos_t *tag) {
  int sb_len = QPH_SMALL_LEN + qph_data_sb_len(cw_per_sb);
  return tag->sb_index * sb_len + tag->sym + (tag->kind == QPH_SB_DATA ? QPH_SMALL_LEN : 0);
}

/* Level of symbol i of the bad pilot, 0 outside the sequence */
static double skew_level(const uint8_t *s2, int i, int amp) {
  if (i < 0 || i >= QPH_PILOT_LEN) return 0.0;
  return qph_pam2_level(s2[QPH_PILOT_LEN * ACQ_BAD_PILOT + i], amp);
}

static void acq_run(const options_t *opt, int profile, double ppm, double phase, int start_gain, int first_pos,
                    uint64_t seed, int fixed, acq_result_t *res) {
  double h[64];
  int len = qph_channel_symbol_taps(profile, h, 64);
  int block_len = qph_block_len(opt->cw_per_sb);
  int main_lag = 0;
  double target;
  qph_coef_t coef;
  qph_tx_config_t tx_cfg;
  qph_channel_config_t ch_cfg;
  qph_timing_config_t tim_cfg;
  qph_tx_t *tx;
  qph_channel_t *chan;
  qph_acq_t *acq;
  qph_timing_t *tim;
  qph_acq_in_t acq_in;
  qph_timing_in_t tim_in;
  qph_timing_out_t tim_out;
  static int tx_pos[ACQ_RING];
  static int64_t tx_block[ACQ_RING];
  static double instant_at[ACQ_RING];
  uint64_t rng[4];
  uint8_t s2[QPH_S2_BITS];
  int64_t pushed = 0, cycle, cycles, tx_now = 0;
  int freq_word = 0, gain_word = start_gain;
  int prev_valid = 0, prev_locked = 0, prev_lock = 0, k;
  double error_sum = 0.0, error_sq = 0.0, freq_sum = 0.0;

  memset(res, 0, sizeof(*res));
  res->detect_block = res->lock_block = res->timing_lock_block = res->event_block = -1;
  res->start_gain = start_gain;
  res->block_timing_cycle = res->timing_lock_cycle = -1;
  for (k = 1; k < len; k++)
    if (h[k] > h[main_lag]) main_lag = k;
  qph_rng_seed(rng, seed ^ 0x5bd1e995u);
  qph_s2_bits(s2);

  /* Transmitter, channel and the two receive units */
  qph_coef_design(h, len, 25.0, &coef);
  qph_tx_default_config(&tx_cfg, opt->cw_per_sb, 1);
  tx = qph_tx_create(&tx_cfg);
  memset(&ch_cfg, 0, sizeof(ch_cfg));
  ch_cfg.profile = profile;
  ch_cfg.fixed = 1;
  ch_cfg.adc_gain = coef.adc_gain;
  ch_cfg.noise_sigma = qph_channel_noise_sigma(coef.ffe_adc, QPH_NUM_TAPS, coef.adc_gain, 25.0);
  ch_cfg.seed = seed;
  ch_cfg.start_phase = phase;
  ch_cfg.ppm = ppm;
  chan = qph_channel_create(&ch_cfg);
  acq = qph_acq_create(opt->cw_per_sb, fixed);
  qph_timing_default_config(&tim_cfg);
  qph_timing_size_config(&tim_cfg, opt->cw_per_sb);
  tim_cfg.main_lag = main_lag;

  /* Use S1 errors and settle at the detector zero unless the reset values are asked for */
  if (!opt->loop_reset) {
    tim_cfg.pilot_s1 = 1;
    tim_cfg.ted_offset = 0;
  }
  if (opt->tim_set) set_timing(&tim_cfg, opt->tim_set);
  target = qph_timing_reference(profile, tim_cfg.ted_offset) - main_lag;
  res->reference = target;
  res->static_offset = target + main_lag - qph_timing_pulse_max(profile);
  tim = qph_timing_create(&tim_cfg, fixed);

  /* Start the stream at a random place in a block */
  for (k = 0; k < first_pos; k++) qph_tx_pull(tx, NULL);

  memset(&acq_in, 0, sizeof(acq_in));
  acq_in.thresh = 64;
  acq_in.main_lag = main_lag;
  acq_in.miss_limit = 3;
  acq_in.agc_enable = 1;
  acq_in.gain = start_gain;
  acq_in.agc_target = 64;
  memset(&tim_in, 0, sizeof(tim_in));
  cycles = (int64_t)opt->acq_blocks * block_len;
  for (cycle = 0; cycle < cycles; cycle++) {
    qph_acq_out_t out;
    double instant = qph_channel_instant(chan);
    int64_t n = cycle - QPH_ACQ_LAT;

    /* Feed the channel up to the sampling instant */
    while ((double)pushed <= instant + 1.0) {
      qph_tx_sym_t info;
      double dac = qph_tx_pull(tx, &info);
      int active = info.pos.sym - QPH_GUARD_LEN;
      int pilot = info.pos.kind == QPH_SB_S2 && info.pos.small_index == ACQ_BAD_PILOT && active >= 0 &&
                  active < QPH_PILOT_LEN;

      /* Partner sends S1 only, or one bad S2 pilot in the chosen block */
      if (opt->run == RUN_S1_ONLY && info.pos.kind != QPH_SB_S1) dac = 0.0;
      if (info.block == res->event_block && pilot && opt->run == RUN_BAD_INVERT) dac = -dac;
      if (info.block == res->event_block && pilot && opt->run == RUN_BAD_NOISE)
        dac = qph_gauss(rng) * tx_cfg.pilot_amp;

      /* A skewed pilot passes the detector's tests and reads near +1.9 main cursors */
      if (info.block == res->event_block && pilot && opt->run == RUN_BAD_SKEW)
        dac = qph_pam2_level(s2[QPH_PILOT_LEN * ACQ_BAD_PILOT + active], tx_cfg.pilot_amp) +
              1.1 * (skew_level(s2, active + 1, tx_cfg.pilot_amp) - skew_level(s2, active - 1, tx_cfg.pilot_amp));
      if (info.block == res->event_block && info.index == 0 && opt->run == RUN_STEP)
        qph_channel_set_ppm(chan, ppm + opt->step_ppm);
      tx_now = info.block;
      tx_pos[pushed % ACQ_RING] = info.index;
      tx_block[pushed % ACQ_RING] = info.block;
      qph_channel_push(chan, dac);
      pushed++;
    }
    instant_at[cycle % ACQ_RING] = instant;
    acq_in.reset = cycle < 4;
    acq_in.adc = (int)qph_channel_pull(chan, freq_word, gain_word);
    qph_acq_cycle(acq, &acq_in, &out);

    /* Timing loop on the tagged samples */
    tim_in.smp_valid = out.smp_valid;
    tim_in.smp = out.smp;
    tim_in.smp_tag = out.smp_tag;
    tim_in.locked = out.locked;
    tim_in.coarse_valid = out.coarse_valid;
    tim_in.coarse_freq = out.coarse_freq;
    tim_in.coarse_phase = out.coarse_phase;
    if (acq_in.reset) qph_timing_reset(tim);
    qph_timing_cycle(tim, &tim_in, &tim_out);
    freq_word = fixed ? tim_out.freq_word : (int)qph_sat(llround(tim_out.freq_float), QPH_FREQ_W);
    gain_word = out.pga_gain;

    /* Events in the transmit block of the sample that leaves */
    if (n >= 0) {
      int64_t nearest = (int64_t)floor(instant_at[n % ACQ_RING] - target + 0.5);
      int64_t block = nearest >= 0 && nearest < pushed ? tx_block[nearest % ACQ_RING] : -1;
      block_stats_t *stats = block >= 0 && block < ACQ_MAX_BLOCKS ? &res->blocks[block] : NULL;
      if (out.smp_valid && !prev_valid && res->detect_block < 0) res->detect_block = (int)block;
      if (out.locked && !prev_locked && res->lock_block < 0) {
        res->lock_block = (int)block;
        res->block_timing_cycle = cycle;
      }
      if (tim_out.lock && !prev_lock && res->timing_lock_block < 0) {
        res->timing_lock_block = (int)block;
        res->timing_lock_cycle = cycle;
      }

      /* Place the bad pilot or the clock step two blocks after the first lock */
      if (res->event_block < 0 && opt->run != RUN_PLAIN && opt->run != RUN_S1_ONLY &&
          res->timing_lock_cycle >= 0)
        res->event_block = (int)tx_now + 2;
      if (!tim_out.lock && prev_lock) res->timing_unlocks++;
      if (out.s1_miss) res->misses++;
      if (out.s1_lost) res->losses++;
      if (out.coarse_valid) {
        res->coarse_freq = out.coarse_freq;
        res->coarse_freq_float = out.coarse_freq_float;
      }
      if (stats) {
        stats->block_timing = out.locked;
        stats->lock = tim_out.lock;
        stats->gear = tim_out.gear;
        stats->misses += out.s1_miss;
        stats->errors += tim_out.ted_valid;
        if (block > res->last_block) res->last_block = (int)block;
      }

      /* Sampling instant against the timing reference */
      if (out.smp_valid && out.locked && block >= 0) {
        int offset = tag_offset(opt->cw_per_sb, &out.smp_tag) - tx_pos[nearest % ACQ_RING];
        double error;
        if (offset > block_len / 2) offset -= block_len;
        if (offset < -block_len / 2) offset += block_len;
        error = instant_at[n % ACQ_RING] - (double)(nearest + offset) - target;
        if (stats) {
          stats->count++;
          stats->sum += error;
          stats->sq += error * error;
          stats->freq_sum += fixed ? tim_out.freq_word : tim_out.freq_float;
          if (fabs(error) > stats->worst) stats->worst = fabs(error);
        }
        if (res->timing_lock_cycle >= 0 && fabs(error) > res->error_max) res->error_max = fabs(error);
        if (cycle >= cycles / 2 && tim_out.lock) {
          error_sum += error;
          error_sq += error * error;
          freq_sum += fixed ? tim_out.freq_word : tim_out.freq_float;
          res->measured++;
        }
      }
      prev_valid = out.smp_valid;
      prev_locked = out.locked;
      prev_lock = tim_out.lock;
    }
    res->final_gain = out.pga_gain;
    res->final_gain_float = out.gain_float;
  }
  if (res->measured) {
    res->error_mean = error_sum / res->measured;
    res->error_rms = sqrt(error_sq / res->measured);
    res->freq_mean = freq_sum / res->measured;
  }
  qph_timing_free(tim);
  qph_acq_free(acq);
  qph_channel_free(chan);
  qph_tx_free(tx);
}

/* One row a block: block timing, lock, gear, frequency and sampling error */
static void print_blocks(const acq_result_t *r, double ppm) {
  int b;
  printf("    %5s %3s %4s %4s %4s %10s %9s %9s %9s\n", "block", "blk", "lock", "gear", "errs", "freq ppm", "mean",
         "rms", "max");
  for (b = 0; b <= r->last_block && b < ACQ_MAX_BLOCKS; b++) {
    const block_stats_t *s = &r->blocks[b];
    if (!s->count) {
      printf("    %5d %3d %4d %4d %4d %10s %9s %9s %9s%s\n", b, s->block_timing, s->lock, s->gear, s->errors, "-", "-",
             "-", "-", b == r->event_block ? "  <" : "");
      continue;
    }
    printf("    %5d %3d %4d %4d %4d %10.3f %+9.4f %9.4f %9.4f%s\n", b, s->block_timing, s->lock, s->gear, s->errors,
           (s->freq_sum / s->count - ppm * 1e-6 * 4294967296.0) / 4294.967296, s->sum / s->count,
           sqrt(s->sq / s->count), s->worst, b == r->event_block ? "  <" : "");
  }
}

/* Largest move of the block mean from the block before the event to the blocks after it */
static double event_move(const acq_result_t *r) {
  int b, before = r->event_block - 1;
  double worst = 0.0, base;
  if (before < 0 || before >= ACQ_MAX_BLOCKS || !r->blocks[before].count) return NAN;
  base = r->blocks[before].sum / r->blocks[before].count;
  for (b = r->event_block; b <= r->last_block && b < ACQ_MAX_BLOCKS; b++) {
    if (!r->blocks[b].count) continue;
    if (fabs(r->blocks[b].sum / r->blocks[b].count - base) > worst)
      worst = fabs(r->blocks[b].sum / r->blocks[b].count - base);
  }
  return worst;
}

/* Targets of one run in one mode, with the failures printed */
static int judge(const options_t *opt, const acq_result_t *r, const char *mode, double freq_ppm) {
  int block_len = qph_block_len(opt->cw_per_sb);
  int failures = 0;
  double lock_after = r->timing_lock_cycle < 0 || r->block_timing_cycle < 0
                          ? 99.0
                          : (double)(r->timing_lock_cycle - r->block_timing_cycle) / block_len;

  if (r->lock_block < 0 || r->losses) {
    printf("  FAIL: %s mode: block timing %s, %d losses\n", mode, r->lock_block < 0 ? "never found" : "lost",
           r->losses);
    failures++;
  }

  /* Partner in S1-only: block timing kept for 20 blocks, no lock expected */
  if (opt->run == RUN_S1_ONLY) {
    if (r->lock_block < 0 || r->last_block - r->lock_block < 20) {
      printf("  FAIL: %s mode: block timing held for %d blocks, 20 asked\n", mode,
             r->lock_block < 0 ? 0 : r->last_block - r->lock_block);
      failures++;
    }
    return failures;
  }
  if (lock_after > 2.0) {
    printf("  FAIL: %s mode: timing lock %.2f blocks after block timing\n", mode, lock_after);
    failures++;
  }
  if (r->timing_unlocks) {
    printf("  FAIL: %s mode: timing lock fell %d times\n", mode, r->timing_unlocks);
    failures++;
  }
  if (!(r->error_max <= 0.05)) {
    printf("  FAIL: %s mode: sample %.4f symbol from the reference after timing lock\n", mode, r->error_max);
    failures++;
  }
  if (r->measured < 100 || !(r->error_rms <= 0.02)) {
    printf("  FAIL: %s mode: rms timing error %.4f symbol in the second half\n", mode, r->error_rms);
    failures++;
  }
  if (opt->run != RUN_STEP && !(fabs(freq_ppm) < 1.0)) {
    printf("  FAIL: %s mode: frequency word %.3f ppm off\n", mode, freq_ppm);
    failures++;
  }
  if (opt->run != RUN_PLAIN && r->event_block < 0) {
    printf("  FAIL: %s mode: no lock before the event\n", mode);
    failures++;
  }
  return failures;
}

/* Both modes from the same start, each judged alone and against the other */
static int acq_main(const options_t *opt) {
  static const double default_ppms[2] = {100.0, -100.0};
  static const char *runs[] = {"plain", "partner sends S1 only", "S2 pilot 6 replaced by noise",
                               "S2 pilot 6 inverted", "S2 pilot 6 skewed", "clock step"};
  const double *ppms = opt->ppm_count ? opt->ppms : default_ppms;
  int ppm_count = opt->ppm_count ? opt->ppm_count : 2;
  int phases = opt->phases ? opt->phases : 1;
  uint64_t rng[4];
  int failures = 0;
  int p, i, ph, mode;
  double coarse_step = (double)qph_acq_freq_scale(opt->cw_per_sb) / 256.0;

  qph_rng_seed(rng, opt->seed);
  printf("acquisition and timing loop closed on the channel, %d codewords a data sub-block, %d blocks, 25 dB\n",
         opt->cw_per_sb, opt->acq_blocks);
  printf("%s, %s", opt->loop_reset ? "loop registers at reset, settling where the detector reads TED_OFFSET"
                                   : "S1 and S2 errors, settling at the detector zero",
         runs[opt->run]);
  if (opt->run == RUN_STEP) printf(" of %+.1f ppm", opt->step_ppm);
  if (opt->tim_set) printf(", loop registers %s", opt->tim_set);
  printf("\n%-8s %6s %6s %5s | %-5s %6s %5s %6s %6s %9s %9s %8s %8s %8s\n", "channel", "ppm", "phase", "gain",
         "mode", "detect", "lock", "t-lock", "gain", "coarse", "freq ppm", "mean", "rms", "max");
  for (p = 0; p < opt->profile_count; p++) {
    int profile = opt->profiles[p];
    for (i = 0; i < ppm_count; i++) {
      for (ph = 0; ph < phases; ph++) {
        acq_result_t res[2];
        double drawn = (double)(qph_rng_next(rng) >> 11) * ldexp(1.0, -53);
        double phase = opt->phases ? (double)ph / phases : drawn;
        int gain = 96 + (int)(qph_rng_next(rng) % 65);
        int first_pos = 200 + (int)(qph_rng_next(rng) % (uint64_t)(qph_block_len(opt->cw_per_sb) - 600));
        uint64_t seed = qph_rng_next(rng);
        double offset_word = (ppms[i] + (opt->run == RUN_STEP ? opt->step_ppm : 0.0)) * 1e-6 * 4294967296.0;

        for (mode = 1; mode >= 0; mode--) {
          acq_result_t *r = &res[mode];
          const char *name = mode ? "fixed" : "float";
          double freq_ppm;
          if (!mode && opt->fixed_only) break;
          acq_run(opt, profile, ppms[i], phase, gain, first_pos, seed, mode, r);
          freq_ppm = (r->freq_mean - offset_word) / 4294.967296;
          if (opt->run == RUN_S1_ONLY && r->last_block >= 0 && r->blocks[r->last_block].count)
            freq_ppm = (r->blocks[r->last_block].freq_sum / r->blocks[r->last_block].count - offset_word) /
                       4294.967296;
          printf("%-8s %6.0f %6.3f %5d | %-5s %6d %5d %6d %6.1f %9.1f %9.3f %8.4f %8.4f %8.4f\n",
                 qph_channel_name(profile), ppms[i], phase, gain, name, r->detect_block, r->lock_block,
                 r->timing_lock_block, r->final_gain_float, mode ? (double)r->coarse_freq : r->coarse_freq_float,
                 freq_ppm, r->error_mean, r->error_rms, r->error_max);
          printf("  reference %+.4f symbol from the main cursor lag, static offset %+.4f from the pulse maximum\n",
                 r->reference, r->static_offset);
          if (opt->run != RUN_PLAIN && opt->run != RUN_S1_ONLY)
            printf("  event in block %d, block mean moved by up to %.4f symbol after it\n", r->event_block,
                   event_move(r));
          if (opt->verbose || mode) print_blocks(r, ppms[i] + (opt->run == RUN_STEP ? opt->step_ppm : 0.0));
          fflush(stdout);
          failures += judge(opt, r, name, freq_ppm);
        }
        if (opt->fixed_only || opt->run == RUN_S1_ONLY) continue;

        /* Fixed against float */
        if (res[0].lock_block != res[1].lock_block || abs(res[0].timing_lock_block - res[1].timing_lock_block) > 1) {
          printf("  FAIL: the modes lock in different blocks\n");
          failures++;
        }
        if (fabs(res[0].final_gain_float - res[1].final_gain) > 2.0) {
          printf("  FAIL: gain words more than 2 steps apart\n");
          failures++;
        }
        /* Truncating both phases to 1/32 sample moves D by less than 2 */
        if (fabs(res[0].coarse_freq_float - res[1].coarse_freq) > 2.0 * coarse_step + 1.0) {
          printf("  FAIL: coarse estimates more than two phase steps apart\n");
          failures++;
        }
        if (fabs(res[0].freq_mean - res[1].freq_mean) > 0.05 * 4294.967296) {
          printf("  FAIL: mean frequency words more than 0.05 ppm apart\n");
          failures++;
        }
        if (fabs(res[0].error_rms - res[1].error_rms) > 0.005 || fabs(res[0].error_mean - res[1].error_mean) > 0.01) {
          printf("  FAIL: timing errors of the modes differ by more than 0.005 symbol rms or 0.01 mean\n");
          failures++;
        }
      }
    }
  }
  printf("\n%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}

int main(int argc, char **argv) {
  options_t opt;
  result_t results[2][MAX_POINTS];
  int failures = 0;
  int p, i, mode;

  if (argc > 1 && !strcmp(argv[1], "--link")) return qph_link_main(argc - 1, argv + 1);
  if (parse(argc, argv, &opt)) {
    usage();
    return 2;
  }
  if (opt.acq) return acq_main(&opt);
  printf("codeword failure rate against SNR, %d codewords a data sub-block, %s run, %s sets\n", opt.cw_per_sb,
         opt.full ? "full" : "short", opt.adapt ? "adapted" : "designed");
  printf("SNR is the THP output power over N0 at the slicer of the float model (noise variance N0/2)\n");

  for (p = 0; p < opt.profile_count; p++) {
    int profile = opt.profiles[p];
    double at[2];

    printf("\nchannel %s\n", qph_channel_name(profile));
    printf("%7s %9s %20s %20s %11s %11s %8s %8s\n", "SNR dB", "meas. dB", "float fail/codewords",
           "fixed fail/codewords", "float L1 BER", "fixed L1 BER", "loss dB", "undetect");
    for (i = 0; i < opt.points; i++) {
      double measured, loss, ber[2];
      for (mode = 0; mode < 2; mode++) {
        result_t *res = &results[mode][i];
        if (run(&opt, profile, opt.snr[i], mode, res)) {
          printf("  FAIL: %s training did not converge\n", mode ? "fixed" : "float");
          failures++;
        }
        ber[mode] = (double)res->hard_errors / (double)res->hard_bits;
      }
      /* Express the fixed-point level-1 error rate as an SNR loss, taking BER = Q(1 / sigma) */
      measured = 10.0 * log10(QPH_SIGNAL_POWER /
                              (2.0 * results[0][i].noise_energy / (double)results[0][i].noise_count));
      loss = 20.0 * log10(q_inverse(ber[0]) / q_inverse(ber[1]));
      printf("%7.2f %9.2f %9lld/%-10lld %9lld/%-10lld %11.3e %11.3e %8.2f %8lld\n", opt.snr[i], measured,
             (long long)results[0][i].failed, (long long)results[0][i].codewords, (long long)results[1][i].failed,
             (long long)results[1][i].codewords, ber[0], ber[1], loss,
             (long long)(results[0][i].undetected + results[1][i].undetected));
      fflush(stdout);

      /* Check what holds for any run length */
      if (results[0][i].undetected || results[1][i].undetected) {
        printf("  FAIL: undetected block errors\n");
        failures++;
      }
      /* Only designed sets meet the SNR convention at the slicer; trained sets carry their own loss */
      if (!opt.adapt && fabs(measured - opt.snr[i]) > 0.3) {
        printf("  FAIL: measured slicer SNR is off the target\n");
        failures++;
      }
      if (!(loss <= 0.5)) {
        printf("  FAIL: fixed-point level-1 errors more than 0.5 dB worse than float\n");
        failures++;
      }
      if (opt.snr[i] >= 25.0 && (results[0][i].failed || results[1][i].failed)) {
        printf("  FAIL: codeword failures at the reference operating point\n");
        failures++;
      }
    }

    if (!opt.full) continue;
    for (mode = 0; mode < 2; mode++) at[mode] = crossing(&opt, results[mode]);
    if (!isnan(at[0]) && !isnan(at[1])) {
      printf("failure rate 1e-3 at %.2f dB (float) and %.2f dB (fixed), gap %.2f dB\n", at[0], at[1], at[1] - at[0]);
      if (at[1] - at[0] > 0.5) {
        printf("  FAIL: fixed point more than 0.5 dB behind float\n");
        failures++;
      }
    } else {
      printf("  FAIL: the SNR range does not bracket a failure rate of 1e-3\n");
      failures++;
    }
  }

  printf("\n%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
