/* Closed-loop link run */

#include <math.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../channel/qph_channel.h"
#include "qph_model.h"

#define RING 8192
#define TAG_RING 64

/* The model's equalizer returns an output 17 cycles after its sample and qph_eq 21, so the decision-directed
   detector gets it 4 cycles later to keep the loop delay of the RTL. */
#define EQ_EXTRA_LAT 4
#define MEASURE_STRIDE 16
#define MAX_BLOCKS 160
#define SHOW_BEFORE 3
#define MAX_SETTINGS 48
#define SNR_DB 25.01
#define PPM_WORD 4294.967296

/* Decision-directed path around a fallback: held from a failed codeword, held in the whole fallback, on, off in the
   fallback, or off from a failed codeword */
#define FALLBACK_DD_HOLD 0
#define FALLBACK_DD_ON 1
#define FALLBACK_DD_CLEAR 2
#define FALLBACK_DD_WHOLE 3
#define FALLBACK_DD_RESTART 4

typedef struct {
  const char *name;
  int *field;
} setting_t;

typedef struct {
  int profiles[2];
  int profile_count;
  int blocks;
  uint64_t seed;
  int freeze;
  int dd_off;
  int dd_off_from;
  int dd_with_mode;
  int bias_at_data;
  int bias_set;
  int agc_hold;
  int quiet;
  int response;
  double step_ppm;
  int step_block;
  int main_lag;
  int track_shift;
  int change_profile;
  int change_block;
  int fallback_fails;
  int fallback_dd;
  int hold_fails;
  qph_timing_config_t tim;
  const char *sets[MAX_SETTINGS];
  int set_count;
  const char *label;
} link_options_t;

typedef struct {
  int64_t phase_n;
  double phase_sum, phase_sq, phase_peak;
  int ted_n;
  double ted_sum;
  int dd_n;
  double dd_sum;
  double dd_offset_sum;
  int64_t freq_n;
  double freq_sum;
  int cw, cw_fail;
  int hdr_good, hdr_bad;
  int64_t err_n;
  double err_sq;
  int taps[3];
  double corr[5];
  double power;
  int64_t sym_n, sym_err;
  int gain;
  int lock;
  int lock_falls;
  int dd_enable;
  int eq_mode;
  int dd_hold;
  int offset;
} block_stat_t;

typedef struct {
  qph_eq_out_t out;
  qph_pos_t tag;
  int64_t due;
} eq_out_rec_t;

typedef struct {
  const char *name;
  int profile;
  double ppm;
  qph_tx_t *tx;
  qph_channel_t *chan;
  qph_acq_t *acq;
  qph_timing_t *tim;
  qph_eq_adapt_t *eq;
  qph_timing_config_t tim_cfg;
  qph_eq_adapt_cfg_t eq_cfg;
  int main_lag;
  double target;

  /* Transmitter of the sending end */
  int64_t pushed;
  int tx_pos[RING];
  int64_t tx_block[RING];
  double tx_x[RING];
  int tx_v[RING];
  int tx_taps[QPH_NUM_TAPS];
  int tx_hist[QPH_NUM_TAPS];
  double instant_at[RING];
  int send_state;
  int tx_sends;
  int64_t tx_data_from;
  int64_t tx_last_block;

  /* Receive loop words */
  int freq_word;
  int gain_word;
  int held_gain;
  int agc_enable;
  int prev_lock;
  int lock_before;

  /* Equalizer positions and control */
  qph_pos_t eq_tag[TAG_RING];
  int eq_start[TAG_RING];
  int64_t eq_pushed;
  int eq_mode;
  int eq_restart;
  int eq_freeze;
  int64_t decide_block;
  int report_due;
  qph_eq_state_t report;
  int want_data;
  int offer_set;
  int switch_now;
  qph_fifo_t eq_delay;

  /* Header receiver on the equalizer output */
  uint8_t line[QPH_HDR_CW_BITS];
  uint8_t msg[QPH_HDR_MSG_BITS];
  int hdr_fail;
  int hdr_seen;
  int partner_good;
  int partner_ever;
  qph_hdr_fields_t partner;
  int64_t rx_switch_block;

  /* Codewords on the equalizer output */
  qph_lfsr_t sscr;
  int q[QPH_CW_SYMS];
  int cw_run;
  int cw_fail_run;
  int hold_event;
  int good_event;

  /* Blocks and events */
  int64_t acq_block;
  int64_t out_block;
  int64_t data_block;
  int64_t dd_block;
  int64_t timing_block;
  int64_t lock_block;
  int64_t step_at;
  int64_t change_at;
  int64_t fallback_start;
  int64_t fallback_offer;
  int64_t fallback_switch;
  int64_t fallback_done;
  int fallbacks;
  int lock_falls;
  int s1_lost;
  block_stat_t stats[MAX_BLOCKS];
} direction_t;

typedef struct {
  const char *name;
  int state;
  direction_t *rx;
  direction_t *tx;
  int report_clear;
  int offer_taps[QPH_NUM_TAPS];
  int loaded;
  int loaded_set;
  int fallback;
  int dd_hold;
  int64_t quality_block;
  int64_t state_block[4];
} end_t;

typedef struct {
  double worst_mean;
  double worst_rms;
  double worst_peak;
  double walk;
  int failed;
  int codewords;
  int first_fail;
  int hdr_bad;
  int lock_falls;
  double freq_worst;
  double spread;
  double fallback_mean;
  double fallback_rms;
} summary_t;

static void usage(void) {
  printf("usage: qph_cli --link [--profile 15m|50m]... [--blocks N] [--seed N] [--freeze] [--dd-off]\n"
         "                      [--dd-off-from N] [--dd-with-state] [--bias-at-data N]\n"
         "                      [--agc-hold] [--step-ppm X] [--step-block N] [--main-lag N]\n"
         "                      [--change-profile 15m|50m --change-block N] [--fallback-fails N]\n"
         "                      [--fallback-dd hold|whole|on|clear|restart] [--hold-fails N]\n"
         "                      [--set NAME=VALUE]... [--label TEXT] [--quiet]\n");
}

/* Register fields that --set reaches */
static int find_setting(link_options_t *opt, const char *name, int **field) {
  setting_t table[] = {
      {"gear_kp0", &opt->tim.gear_kp[0]},   {"gear_kp1", &opt->tim.gear_kp[1]},
      {"gear_kp2", &opt->tim.gear_kp[2]},   {"gear_ki0", &opt->tim.gear_ki[0]},
      {"gear_ki1", &opt->tim.gear_ki[1]},   {"gear_ki2", &opt->tim.gear_ki[2]},
      {"gear_length0", &opt->tim.gear_length[0]}, {"gear_length1", &opt->tim.gear_length[1]},
      {"dd_kp", &opt->tim.dd_kp},           {"dd_ki", &opt->tim.dd_ki},
      {"dd_length", &opt->tim.dd_length},   {"dd_shift", &opt->tim.dd_shift},
      {"pilot_in_data", &opt->tim.pilot_in_data}, {"pilot_s1", &opt->tim.pilot_s1},
      {"ted_offset", &opt->tim.ted_offset}, {"lock_count", &opt->tim.lock_count},
      {"lock_thresh", &opt->tim.lock_thresh}, {"unlock_thresh", &opt->tim.unlock_thresh},
      {"unlock_count", &opt->tim.unlock_count}, {"track_shift", &opt->track_shift},
      {"pilot_clip", &opt->tim.pilot_clip}, {"s1_kp", &opt->tim.s1_kp},
      {"s1_ki", &opt->tim.s1_ki},           {"dd_mean", &opt->tim.dd_mean},
      {"dd_track", &opt->tim.dd_track},     {"dd_bias", &opt->tim.dd_bias},
      {"dd_limit", &opt->tim.dd_limit},
  };
  size_t i;

  for (i = 0; i < sizeof(table) / sizeof(table[0]); i++)
    if (!strcmp(table[i].name, name)) {
      *field = table[i].field;
      return 0;
    }
  return -1;
}

static int parse(int argc, char **argv, link_options_t *opt) {
  int i;

  memset(opt, 0, sizeof(*opt));
  opt->blocks = 40;
  opt->seed = 1;
  opt->main_lag = 2;
  opt->step_block = -1;
  opt->dd_off_from = -1;
  opt->dd_with_mode = 1;
  opt->change_profile = -1;
  opt->change_block = -1;
  opt->fallback_fails = 8;
  opt->fallback_dd = FALLBACK_DD_HOLD;
  opt->hold_fails = 3;
  qph_timing_default_config(&opt->tim);
  opt->track_shift = -1;
  for (i = 1; i < argc; i++) {
    const char *arg = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!strcmp(arg, "--freeze")) {
      opt->freeze = 1;
    } else if (!strcmp(arg, "--dd-off")) {
      opt->dd_off = 1;
    } else if (!strcmp(arg, "--dd-with-mode")) {
      opt->dd_with_mode = 1;
    } else if (!strcmp(arg, "--dd-with-state")) {
      opt->dd_with_mode = 0;
    } else if (!strcmp(arg, "--bias-at-data") && value) {
      opt->bias_at_data = atoi(value);
      opt->bias_set = 1;
      i++;
    } else if (!strcmp(arg, "--dd-off-from") && value) {
      opt->dd_off_from = atoi(value);
      i++;
    } else if (!strcmp(arg, "--agc-hold")) {
      opt->agc_hold = 1;
    } else if (!strcmp(arg, "--response")) {
      opt->response = 1;
    } else if (!strcmp(arg, "--quiet")) {
      opt->quiet = 1;
    } else if (!strcmp(arg, "--profile") && value) {
      int profile = qph_channel_profile(value);
      if (profile < 0 || opt->profile_count == 2) return -1;
      opt->profiles[opt->profile_count++] = profile;
      i++;
    } else if (!strcmp(arg, "--blocks") && value) {
      opt->blocks = atoi(value);
      i++;
    } else if (!strcmp(arg, "--seed") && value) {
      opt->seed = strtoull(value, NULL, 0);
      i++;
    } else if (!strcmp(arg, "--step-ppm") && value) {
      opt->step_ppm = atof(value);
      i++;
    } else if (!strcmp(arg, "--step-block") && value) {
      opt->step_block = atoi(value);
      i++;
    } else if (!strcmp(arg, "--change-profile") && value) {
      opt->change_profile = qph_channel_profile(value);
      if (opt->change_profile < 0) return -1;
      i++;
    } else if (!strcmp(arg, "--change-block") && value) {
      opt->change_block = atoi(value);
      i++;
    } else if (!strcmp(arg, "--hold-fails") && value) {
      opt->hold_fails = atoi(value);
      i++;
    } else if (!strcmp(arg, "--fallback-fails") && value) {
      opt->fallback_fails = atoi(value);
      i++;
    } else if (!strcmp(arg, "--fallback-dd") && value) {
      if (!strcmp(value, "hold"))
        opt->fallback_dd = FALLBACK_DD_HOLD;
      else if (!strcmp(value, "on"))
        opt->fallback_dd = FALLBACK_DD_ON;
      else if (!strcmp(value, "clear"))
        opt->fallback_dd = FALLBACK_DD_CLEAR;
      else if (!strcmp(value, "whole"))
        opt->fallback_dd = FALLBACK_DD_WHOLE;
      else if (!strcmp(value, "restart"))
        opt->fallback_dd = FALLBACK_DD_RESTART;
      else
        return -1;
      i++;
    } else if (!strcmp(arg, "--main-lag") && value) {
      opt->main_lag = atoi(value);
      i++;
    } else if (!strcmp(arg, "--label") && value) {
      opt->label = value;
      i++;
    } else if (!strcmp(arg, "--set") && value && opt->set_count < MAX_SETTINGS) {
      opt->sets[opt->set_count++] = value;
      i++;
    } else {
      return -1;
    }
  }
  if (!opt->profile_count) {
    opt->profile_count = 2;
    opt->profiles[0] = QPH_PROFILE_15M;
    opt->profiles[1] = QPH_PROFILE_50M;
  }
  if (opt->blocks < 1 || opt->blocks > MAX_BLOCKS - 40) return -1;
  opt->tim.main_lag = opt->main_lag;

  /* Apply the register settings in the order given */
  for (i = 0; i < opt->set_count; i++) {
    char name[64];
    const char *eq = strchr(opt->sets[i], '=');
    int *field;
    size_t len = eq ? (size_t)(eq - opt->sets[i]) : 0;
    if (!eq || len >= sizeof(name)) return -1;
    memcpy(name, opt->sets[i], len);
    name[len] = 0;
    if (find_setting(opt, name, &field)) {
      fprintf(stderr, "qph_cli --link: unknown setting %s\n", name);
      return -1;
    }
    *field = atoi(eq + 1);
  }
  return 0;
}

static block_stat_t *stat_at(direction_t *dir, int64_t block) {
  if (block < 0 || block >= MAX_BLOCKS) return NULL;
  return &dir->stats[block];
}

static int tag_offset(const qph_pos_t *tag) {
  int sb_len = QPH_SMALL_LEN + qph_data_sb_len(QPH_CW_PER_SB_FULL);
  return tag->sb_index * sb_len + tag->sym + (tag->kind == QPH_SB_DATA ? QPH_SMALL_LEN : 0);
}

static void direction_init(direction_t *dir, const char *name, const link_options_t *opt, int profile, double ppm,
                           double phase, uint64_t seed) {
  double h[64];
  int len = qph_channel_symbol_taps(profile, h, 64);
  qph_coef_t coef;
  qph_tx_config_t tx_cfg;
  qph_channel_config_t ch_cfg;

  memset(dir, 0, sizeof(*dir));
  dir->name = name;
  dir->profile = profile;
  dir->ppm = ppm;
  dir->main_lag = opt->main_lag;
  dir->target = qph_timing_reference(profile, opt->tim.ted_offset) - opt->main_lag;

  /* The design sets only the ADC gain and the noise, the sets are trained */
  qph_coef_design(h, len, SNR_DB, &coef);
  qph_tx_default_config(&tx_cfg, QPH_CW_PER_SB_FULL, 1);
  tx_cfg.header.state = QPH_LS_S1_ONLY;
  tx_cfg.header.link_quality = 255;
  dir->tx = qph_tx_create(&tx_cfg);
  memset(&ch_cfg, 0, sizeof(ch_cfg));
  ch_cfg.profile = profile;
  ch_cfg.fixed = 1;
  ch_cfg.adc_gain = coef.adc_gain;
  ch_cfg.noise_sigma = qph_channel_noise_sigma(coef.ffe_adc, QPH_NUM_TAPS, coef.adc_gain, SNR_DB);
  ch_cfg.seed = seed;
  ch_cfg.start_phase = phase;
  ch_cfg.ppm = ppm;
  dir->chan = qph_channel_create(&ch_cfg);
  dir->acq = qph_acq_create(QPH_CW_PER_SB_FULL, 1);
  dir->tim_cfg = opt->tim;
  dir->tim = qph_timing_create(&dir->tim_cfg, 1);
  dir->eq = qph_eq_adapt_create(1, tx_cfg.pilot_amp, tx_cfg.hdr_amp);
  qph_eq_adapt_default_cfg(&dir->eq_cfg);
  if (opt->track_shift >= 0) dir->eq_cfg.track_shift = opt->track_shift;
  qph_fifo_init(&dir->eq_delay, sizeof(eq_out_rec_t));

  dir->tx_sends = QPH_LS_S1_ONLY;
  dir->tx_data_from = -1;
  dir->gain_word = QPH_PGA_UNITY;
  dir->held_gain = QPH_PGA_UNITY;
  dir->agc_enable = 1;
  dir->eq_mode = QPH_EQ_MODE_FIXED;
  dir->decide_block = -1;
  dir->rx_switch_block = -1;
  dir->offer_set = -1;
  dir->acq_block = -1;
  dir->out_block = -1;
  dir->data_block = -1;
  dir->dd_block = -1;
  dir->timing_block = -1;
  dir->lock_block = -1;
  dir->step_at = -1;
  dir->change_at = -1;
  dir->fallback_start = -1;
  dir->fallback_offer = -1;
  dir->fallback_switch = -1;
  dir->fallback_done = -1;
}

static void direction_free(direction_t *dir) {
  qph_fifo_free(&dir->eq_delay);
  qph_eq_adapt_free(dir->eq);
  qph_timing_free(dir->tim);
  qph_acq_free(dir->acq);
  qph_channel_free(dir->chan);
  qph_tx_free(dir->tx);
}

/* Expanded symbol of THP (an odd integer), from the precoder output and the live set */
static int expanded(direction_t *dir, const qph_tx_sym_t *info) {
  int64_t sum = 0;
  int i;

  if (info->pos.sym == 0) memset(dir->tx_hist, 0, sizeof(dir->tx_hist));
  for (i = 0; i < QPH_NUM_TAPS; i++) sum += (int64_t)dir->tx_taps[i] * dir->tx_hist[i];
  memmove(dir->tx_hist + 1, dir->tx_hist, (QPH_NUM_TAPS - 1) * sizeof(int));
  dir->tx_hist[0] = info->thp_x;
  return (int)((info->thp_x + qph_asr(sum + (1 << (QPH_THP_TAP_F - 1)), QPH_THP_TAP_F)) / 16);
}

/* Response at the FFE output against the precoder output, and decisions against the expanded symbols */
static void response_symbol(direction_t *dir, const qph_eq_out_t *out, const qph_pos_t *tag, block_stat_t *st) {
  int64_t n = out->position - QPH_ACQ_LAT;
  double at, z = out->y / 128.0;
  int64_t nearest, j;
  int offset, k, block_len = qph_block_len(QPH_CW_PER_SB_FULL);

  if (n < 0) return;
  at = dir->instant_at[n % RING];
  nearest = (int64_t)floor(at - dir->target + 0.5);
  if (nearest < 4 || nearest >= dir->pushed || nearest < dir->pushed - RING + 8) return;
  offset = tag_offset(tag) - dir->tx_pos[nearest % RING];
  if (offset > block_len / 2) offset -= block_len;
  if (offset < -block_len / 2) offset += block_len;
  j = nearest + offset;
  if (j < 4 || j >= dir->pushed || j < dir->pushed - RING + 8) return;
  for (k = 0; k < 5; k++) st->corr[k] += z * dir->tx_x[(j - k + 1) % RING];
  st->power += dir->tx_x[j % RING] * dir->tx_x[j % RING];
  st->sym_n++;
  st->sym_err += 2 * (int)qph_asr(out->y, 8) + 1 != dir->tx_v[j % RING];
}

/* Header message of the receiving end, decoded from the BPSK decisions of the feedback filter output */
static void header_symbol(direction_t *dir, const qph_eq_out_t *out, const qph_pos_t *tag) {
  int active = tag->sym - QPH_GUARD_LEN;
  block_stat_t *st;
  qph_bch_result_t res;
  qph_hdr_fields_t fields;
  int valid;

  if (active < 0 || active >= QPH_PILOT_LEN) return;
  dir->line[active] = out->y < 0;
  if (active != QPH_PILOT_LEN - 1) return;
  qph_hdr_decode_phs(tag->small_index, dir->line, dir->msg, &res);
  if (res.fail) dir->hdr_fail |= 1 << tag->small_index;
  dir->hdr_seen |= 1 << tag->small_index;
  if (tag->small_index != QPH_NUM_PHS - 1) return;

  valid = dir->hdr_seen == (1 << QPH_NUM_PHS) - 1 && !dir->hdr_fail && qph_crc16(dir->msg, QPH_HDR_MSG_BITS) == 0;
  qph_hdr_unpack(dir->msg, &fields);
  st = stat_at(dir, dir->out_block);
  if (valid) {
    dir->partner = fields;
    dir->partner_good = 1;
    dir->partner_ever = 1;
    if (st) st->hdr_good++;
    if (fields.countdown && fields.next_set == dir->offer_set)
      dir->rx_switch_block = dir->out_block + fields.countdown;
  } else {
    dir->partner_good = 0;
    if (st && dir->partner_ever) st->hdr_bad++;
  }
}

/* Level-2 coordinates of one data symbol, and the codeword decoded at its last symbol */
static void data_symbol(direction_t *dir, const qph_eq_out_t *out, const qph_pos_t *tag, const link_options_t *opt) {
  int flip = qph_lfsr_next(&dir->sscr);
  block_stat_t *st = stat_at(dir, dir->out_block);

  if (dir->data_block < 0 || dir->out_block < dir->data_block) return;
  dir->q[tag->cw_sym] = qph_l2_coord_fixed(out->y, flip);
  dir->cw_run = tag->cw_sym == 0 ? 1 : (dir->cw_run ? dir->cw_run + 1 : 0);
  if (st) {
    int e = out->y - (256 * (int)qph_asr(out->y, 8) + 128);
    st->err_sq += (double)e * e;
    st->err_n++;
    response_symbol(dir, out, tag, st);
  }
  if (tag->cw_sym == QPH_CW_SYMS - 1 && dir->cw_run == QPH_CW_SYMS) {
    uint8_t payload[QPH_CW_PAYLOAD_BITS];
    static qph_cw_decode_t dec;
    qph_mlcc_decode_fixed(dir->q, payload, &dec);
    if (st) {
      st->cw++;
      st->cw_fail += dec.fail;
    }
    dir->cw_fail_run = dec.fail ? dir->cw_fail_run + 1 : 0;
    if (dir->cw_fail_run >= opt->hold_fails) dir->hold_event = 1;
    if (!dec.fail) dir->good_event = 1;
  }
}

static void eq_output(direction_t *dir, const qph_eq_out_t *out, const qph_pos_t *tag, const link_options_t *opt) {
  if (!out->valid) return;
  if (tag->kind == QPH_SB_S1 && tag->sym == 0) {
    dir->out_block++;
    qph_sscr_init(&dir->sscr);
    dir->hdr_fail = 0;
    dir->hdr_seen = 0;
    dir->cw_run = 0;
  }
  if (tag->kind == QPH_SB_PHS) header_symbol(dir, out, tag);
  if (tag->kind == QPH_SB_DATA) data_symbol(dir, out, tag, opt);
}

/* Equalizer mode at a block start decision, and the Data entry actions of the run */
static void block_decision(direction_t *dir, const link_options_t *opt) {
  dir->decide_block++;
  dir->report_due = 1;
  if (dir->eq_mode == QPH_EQ_MODE_FALLBACK && dir->rx_switch_block == dir->decide_block) {
    dir->switch_now = 1;
    dir->fallback_switch = dir->decide_block;
  }
  if (dir->eq_mode != QPH_EQ_MODE_TRAIN || !dir->want_data) return;
  if (dir->partner.tx_set != dir->offer_set && (dir->rx_switch_block < 0 || dir->decide_block < dir->rx_switch_block))
    return;
  dir->eq_mode = QPH_EQ_MODE_DATA;
  dir->data_block = dir->decide_block;
  if (opt->freeze) dir->eq_freeze = 1;
  if (opt->bias_set) {
    dir->tim_cfg.dd_bias = opt->bias_at_data;
    qph_timing_set_config(dir->tim, &dir->tim_cfg);
  }
  if (opt->agc_hold) {
    dir->held_gain = dir->gain_word;
    dir->agc_enable = 0;
  }
}

/* One receive cycle of one direction */
static void direction_cycle(direction_t *dir, const link_options_t *opt, int64_t cycle, int dd_enable,
                            int dd_hold) {
  qph_acq_in_t acq_in;
  qph_acq_out_t aout;
  qph_timing_in_t tim_in;
  qph_timing_out_t tout;
  eq_out_rec_t rec;
  double instant = qph_channel_instant(dir->chan);
  int64_t n = cycle - QPH_ACQ_LAT;
  block_stat_t *st;
  int have_ffe = 0;

  /* Feed the channel up to the sampling instant, with what the sending end's state lets through */
  while ((double)dir->pushed <= instant + 1.0) {
    qph_tx_sym_t info;
    double dac = qph_tx_pull(dir->tx, &info);
    int kind = info.pos.kind;
    if (info.index == 0) dir->tx_sends = dir->send_state;
    if (dir->tx_sends == QPH_LS_S1_ONLY && kind != QPH_SB_S1) dac = 0.0;
    if (kind == QPH_SB_DATA && !(dir->tx_sends == QPH_LS_DATA && dir->tx_data_from >= 0 &&
                                 info.block >= dir->tx_data_from))
      dac = 0.0;
    dir->tx_x[dir->pushed % RING] = dac / 16.0;
    dir->tx_v[dir->pushed % RING] = kind == QPH_SB_DATA && dac != 0.0 ? expanded(dir, &info) : 0;
    dir->tx_pos[dir->pushed % RING] = info.index;
    dir->tx_block[dir->pushed % RING] = info.block;
    dir->tx_last_block = info.block;
    qph_channel_push(dir->chan, dac);
    dir->pushed++;
  }
  dir->instant_at[cycle % RING] = instant;

  /* Acquisition */
  memset(&acq_in, 0, sizeof(acq_in));
  acq_in.reset = cycle < 4;
  acq_in.adc = (int)qph_channel_pull(dir->chan, dir->freq_word, dir->gain_word);
  acq_in.thresh = 64;
  acq_in.main_lag = dir->main_lag;
  acq_in.miss_limit = 4;
  acq_in.agc_enable = dir->agc_enable;
  acq_in.gain = dir->held_gain;
  acq_in.agc_target = 64;
  qph_acq_cycle(dir->acq, &acq_in, &aout);
  if (aout.smp_valid && aout.blk_start) dir->acq_block++;
  if (aout.s1_lost) dir->s1_lost++;

  /* Equalizer: the sample in, the decision 15 positions later, outputs delayed to the eq_o latency */
  {
    int slot = (int)(dir->eq_pushed % TAG_RING);
    dir->eq_tag[slot] = aout.smp_tag;
    dir->eq_start[slot] = aout.smp_valid && aout.blk_start;
    qph_eq_adapt_sample(dir->eq, aout.smp_valid, aout.smp, &aout.smp_tag, dir->eq_start[slot]);
    dir->eq_pushed++;
  }
  if (dir->eq_pushed > QPH_EQ_DECIDE_AGE) {
    qph_eq_decide_t in;
    qph_eq_out_t out;
    int64_t p = qph_eq_adapt_decided(dir->eq);
    int restart = dir->eq_restart;
    if (dir->eq_start[p % TAG_RING]) block_decision(dir, opt);
    memset(&in, 0, sizeof(in));
    in.mode = dir->eq_mode;
    in.restart = restart;
    in.psw_next = dir->switch_now;
    dir->switch_now = 0;
    in.lag = dir->main_lag;
    in.cfg = dir->eq_cfg;
    in.cfg.freeze = dir->eq_freeze;
    dir->eq_restart = 0;
    qph_eq_adapt_decide(dir->eq, &in);
    if (restart || dir->report_due) {
      qph_eq_adapt_state(dir->eq, &dir->report);
      dir->report_due = 0;
    }
    while (qph_eq_adapt_pull(dir->eq, &out)) {
      rec.out = out;
      rec.tag = dir->eq_tag[out.position % TAG_RING];
      rec.due = cycle + EQ_EXTRA_LAT;
      qph_fifo_push(&dir->eq_delay, &rec);
    }
  }
  if (qph_fifo_count(&dir->eq_delay)) {
    eq_out_rec_t *head = (eq_out_rec_t *)(dir->eq_delay.data + dir->eq_delay.head * dir->eq_delay.rec);
    if (head->due <= cycle) {
      qph_fifo_pop(&dir->eq_delay, &rec);
      have_ffe = 1;
      eq_output(dir, &rec.out, &rec.tag, opt);
    }
  }

  /* Timing loop */
  memset(&tim_in, 0, sizeof(tim_in));
  tim_in.smp_valid = aout.smp_valid;
  tim_in.smp = aout.smp;
  tim_in.smp_tag = aout.smp_tag;
  if (have_ffe) {
    tim_in.ffe_valid = rec.out.valid;
    tim_in.ffe = rec.out.y;
    tim_in.ffe_float = rec.out.y_float;
    tim_in.ffe_tag = rec.tag;
  }
  tim_in.dd_enable = dd_enable;
  tim_in.dd_hold = dd_hold;
  tim_in.locked = aout.locked;
  tim_in.coarse_valid = aout.coarse_valid;
  tim_in.coarse_freq = aout.coarse_freq;
  tim_in.coarse_phase = aout.coarse_phase;
  if (acq_in.reset) qph_timing_reset(dir->tim);
  qph_timing_cycle(dir->tim, &tim_in, &tout);
  dir->freq_word = tout.freq_word;
  dir->gain_word = aout.pga_gain;

  /* Statistics of the receive block at the acquisition output */
  st = stat_at(dir, dir->acq_block);
  if (tout.lock && !dir->prev_lock && dir->lock_block < 0) dir->lock_block = dir->acq_block;
  if (!tout.lock && dir->prev_lock) {
    dir->lock_falls++;
    if (st) st->lock_falls++;
  }
  dir->lock_before = dir->prev_lock;
  dir->prev_lock = tout.lock;
  if (aout.locked && dir->timing_block < 0) dir->timing_block = dir->acq_block;
  if (dd_enable && dir->dd_block < 0) dir->dd_block = dir->acq_block;
  if (!st) return;
  st->gain = aout.pga_gain;
  st->lock = tout.lock;
  st->dd_enable = dd_enable;
  st->dd_hold = dd_hold;
  st->eq_mode = dir->eq_mode;
  st->freq_sum += tout.freq_word / PPM_WORD - dir->ppm;
  st->freq_n++;
  if (tout.ted_valid && aout.smp_tag.sb_index != 0) {
    st->ted_sum += tout.ted - dir->tim_cfg.ted_offset;
    st->ted_n++;
  }
  if (tout.dd_valid) {
    st->dd_sum += tout.dd;
    st->dd_offset_sum += tout.dd_offset;
    st->dd_n++;
  }

  /* Sampling instant against the timing reference */
  if (n >= 0 && aout.smp_valid && n % MEASURE_STRIDE == 0) {
    double at = dir->instant_at[n % RING];
    int64_t nearest = (int64_t)floor(at - dir->target + 0.5);
    if (nearest >= 0 && nearest < dir->pushed && nearest > dir->pushed - RING) {
      int block_len = qph_block_len(QPH_CW_PER_SB_FULL);
      int offset = tag_offset(&aout.smp_tag) - dir->tx_pos[nearest % RING];
      double error;
      if (offset > block_len / 2) offset -= block_len;
      if (offset < -block_len / 2) offset += block_len;
      error = at - (double)(nearest + offset) - dir->target;
      st->phase_sum += error;
      st->phase_sq += error * error;
      if (fabs(error) > st->phase_peak) st->phase_peak = fabs(error);
      st->phase_n++;
      if (offset) st->offset = offset;
    }
  }
}

/* Header fields of one end from the next block start */
static void end_header(end_t *end, direction_t *rx, direction_t *tx) {
  qph_hdr_fields_t fields;
  memset(&fields, 0, sizeof(fields));
  fields.state = end->state;
  fields.link_quality = 255;
  fields.fallback_req = end->fallback != 0;
  if (end->state >= QPH_LS_OFFER) {
    fields.offer_valid = 1;
    fields.offer_set = rx->offer_set;
    memcpy(fields.offer_taps, end->offer_taps, sizeof(fields.offer_taps));
  }
  qph_tx_set_header(tx->tx, &fields);
}

/* Fallback of one end: retrain on failed codewords, offer, and complete at the partner's switch */
static void end_fallback(end_t *end, direction_t *rx, direction_t *tx, const link_options_t *opt) {
  const qph_eq_state_t *report = &rx->report;

  /* Hold the decision-directed path from a run of failed codewords while a fallback can follow, to a good codeword
     outside a fallback */
  if (end->state == QPH_LS_DATA && rx->eq_mode != QPH_EQ_MODE_TRAIN && opt->fallback_fails > 0 && rx->hold_event)
    end->dd_hold = 1;
  else if (end->fallback == 0 && rx->good_event)
    end->dd_hold = 0;
  rx->hold_event = 0;
  rx->good_event = 0;

  switch (end->fallback) {
    case 0:
      if (rx->out_block > end->quality_block) {
        block_stat_t *st = stat_at(rx, rx->out_block - 1);
        end->quality_block = rx->out_block;
        if (end->state == QPH_LS_DATA && rx->eq_mode == QPH_EQ_MODE_DATA && opt->fallback_fails > 0 && st &&
            st->cw_fail >= opt->fallback_fails) {
          end->fallback = 1;
          end->report_clear = 0;
          rx->eq_mode = QPH_EQ_MODE_FALLBACK;
          rx->eq_restart = 1;
          rx->fallback_start = rx->out_block;
          rx->fallbacks++;
          end_header(end, rx, tx);
        }
      }
      break;
    case 1:
      if (!report->converged) end->report_clear = 1;
      if (end->report_clear && report->converged && report->offer_valid && rx->partner_good) {
        memcpy(end->offer_taps, report->offer_taps, sizeof(end->offer_taps));
        rx->offer_set = (rx->partner.tx_set + 1) & 15;
        end->fallback = 2;
        rx->fallback_offer = rx->out_block;
        end_header(end, rx, tx);
      }
      break;
    default:
      if (rx->partner_good && rx->partner.tx_set == rx->offer_set) {
        end->fallback = 0;
        rx->eq_mode = QPH_EQ_MODE_DATA;
        rx->fallback_done = rx->out_block;
        end->quality_block = rx->out_block;
        end->dd_hold = 0;
        end_header(end, rx, tx);
      }
      break;
  }
}

/* Link controller of one end, after both directions have taken the cycle */
static void end_cycle(end_t *end, direction_t *rx, direction_t *tx, const link_options_t *opt) {
  int lock = rx->prev_lock && rx->lock_before;
  const qph_eq_state_t *report = &rx->report;
  int state = end->state;

  switch (end->state) {
    case QPH_LS_S1_ONLY:
      if (rx->timing_block >= 0) {
        end->state = QPH_LS_TRAIN;
        rx->eq_mode = QPH_EQ_MODE_TRAIN;
        rx->eq_restart = 1;
        end->report_clear = 0;
      }
      break;
    case QPH_LS_TRAIN:
      if (rx->prev_lock && !rx->lock_before) {
        rx->eq_restart = 1;
        end->report_clear = 0;
        break;
      }
      if (!report->converged) end->report_clear = 1;
      if (end->report_clear && report->converged && report->offer_valid && lock && rx->partner_good) {
        memcpy(end->offer_taps, report->offer_taps, sizeof(end->offer_taps));
        rx->offer_set = (rx->partner.tx_set + 1) & 15;
        end->state = QPH_LS_OFFER;
      }
      break;
    case QPH_LS_OFFER:
    case QPH_LS_DATA:
      if (rx->partner_good && rx->partner.offer_valid && rx->partner.state >= QPH_LS_OFFER &&
          (!end->loaded || rx->partner.offer_set != end->loaded_set)) {
        int countdown = 4;
        qph_tx_announce(tx->tx, rx->partner.offer_set, rx->partner.offer_taps, NULL, countdown);
        memcpy(tx->tx_taps, rx->partner.offer_taps, sizeof(tx->tx_taps));
        if (tx->tx_data_from < 0) tx->tx_data_from = tx->tx_last_block + 1 + countdown;
        end->loaded = 1;
        end->loaded_set = rx->partner.offer_set;
        end->state = QPH_LS_DATA;
        rx->want_data = 1;
      }
      break;
  }

  /* Header fields from the next block start */
  if (end->state != state) {
    end_header(end, rx, tx);
    end->state_block[end->state] = rx->acq_block;
  }
  end_fallback(end, rx, tx, opt);
}

static double snr_of(const block_stat_t *st) {
  double var;
  if (!st->err_n) return NAN;
  var = st->err_sq / st->err_n / 16384.0;
  return 10.0 * log10(QPH_SIGNAL_POWER / (2.0 * var + 1e-30));
}

static void print_direction(const direction_t *dir, const link_options_t *opt, summary_t *sum) {
  int64_t from = dir->data_block - SHOW_BEFORE, to = dir->data_block + opt->blocks, b;
  double first_mean = NAN, low = INFINITY, high = -INFINITY;

  memset(sum, 0, sizeof(*sum));
  sum->first_fail = -1;
  sum->walk = NAN;
  if (dir->data_block < 0) {
    printf("%s: the equalizer never reached data mode\n", dir->name);
    sum->worst_mean = sum->worst_rms = NAN;
    return;
  }
  if (!opt->quiet) {
    printf("%s, partner clock %+.0f ppm, data mode from receive block %lld, dd_enable from block %lld\n", dir->name,
           dir->ppm, (long long)dir->data_block, (long long)dir->dd_block);
    printf("%4s %2s %2s %8s %7s %7s %7s %7s %7s %7s %7s %7s %8s %7s %4s %6s %4s %3s", "blk", "eq", "dd", "phase",
           "rms", "peak", "pilot", "dd err", "dd off", "a5", "a6", "a7", "freq ppm", "cw fail", "hdr", "snr dB", "gain",
           "lck");
    if (opt->response) printf(" %7s %7s %7s %7s %7s %8s", "g(-1)", "g(0)", "g(1)", "g(2)", "g(3)", "sym err");
    printf("\n");
  }
  for (b = from < 0 ? 0 : from; b < to && b < MAX_BLOCKS; b++) {
    const block_stat_t *st = &dir->stats[b];
    double mean = st->phase_n ? st->phase_sum / st->phase_n : NAN;
    double rms = st->phase_n ? sqrt(st->phase_sq / st->phase_n) : NAN;
    double freq = st->freq_n ? st->freq_sum / st->freq_n : NAN;
    if (!opt->quiet)
      printf("%4lld %2s %2s %8.4f %7.4f %7.4f %7.0f %7.1f %7.1f %7.4f %7.4f %7.4f %8.3f %3d/%-3d %4d %6.2f %4d %3d",
             (long long)(b - dir->data_block),
             st->eq_mode == QPH_EQ_MODE_DATA ? "D" : st->eq_mode == QPH_EQ_MODE_FALLBACK ? "F" : "T",
             st->dd_enable ? (st->dd_hold ? "h" : "1") : "0", mean,
             rms, st->phase_peak, st->ted_n ? st->ted_sum / st->ted_n : NAN, st->dd_n ? st->dd_sum / st->dd_n : NAN,
             st->dd_n ? st->dd_offset_sum / st->dd_n : NAN,
             st->taps[0] / 8192.0, st->taps[1] / 8192.0, st->taps[2] / 8192.0, freq, st->cw_fail, st->cw,
             st->hdr_bad, snr_of(st), st->gain, st->lock);
    if (!opt->quiet && opt->response) {
      int k;
      for (k = 0; k < 5; k++) printf(" %7.3f", st->power > 0.0 ? st->corr[k] / st->power : NAN);
      printf(" %8.2e", st->sym_n ? (double)st->sym_err / st->sym_n : NAN);
    }
    if (!opt->quiet) printf("\n");
    if (b < dir->data_block) continue;
    if (isnan(first_mean)) first_mean = mean;
    if (fabs(mean) > sum->worst_mean || isnan(mean)) sum->worst_mean = isnan(mean) ? INFINITY : fabs(mean);
    if (rms > sum->worst_rms || isnan(rms)) sum->worst_rms = isnan(rms) ? INFINITY : rms;
    if (st->phase_peak > sum->worst_peak) sum->worst_peak = st->phase_peak;
    if (fabs(freq) > sum->freq_worst) sum->freq_worst = fabs(freq);
    sum->walk = mean - first_mean;
    if (b >= dir->data_block + 2) {
      low = isnan(mean) ? -INFINITY : fmin(low, mean);
      high = isnan(mean) ? INFINITY : fmax(high, mean);
      sum->spread = high - low;
    }
    sum->failed += st->cw_fail;
    sum->codewords += st->cw;
    if (st->cw_fail && sum->first_fail < 0) sum->first_fail = (int)(b - dir->data_block);
    sum->hdr_bad += st->hdr_bad;
    sum->lock_falls += st->lock_falls;
  }
}

static void print_ends(const end_t ends[2]) {
  int e;
  for (e = 0; e < 2; e++) {
    const direction_t *rx = ends[e].rx;
    printf("end %s: block timing in block %lld, timing lock %lld, Offer %lld, Data %lld, equalizer data mode %lld",
           ends[e].name, (long long)rx->timing_block, (long long)rx->lock_block,
           (long long)ends[e].state_block[QPH_LS_OFFER], (long long)ends[e].state_block[QPH_LS_DATA],
           (long long)rx->data_block);
    printf(", timing lock falls %d, S1 lost %d, offer b1 %.3f b2 %.3f\n", rx->lock_falls, rx->s1_lost,
           ends[e].offer_taps[0] / 2048.0, ends[e].offer_taps[1] / 2048.0);
  }
}

/* Fallback events of one direction, and the phase from the change to two blocks after the fallback */
static void print_fallback(const direction_t *dir) {
  int64_t last = dir->fallback_done >= 0 ? dir->fallback_done + 2 : MAX_BLOCKS - 1, b;
  double worst_mean = 0.0, worst_rms = 0.0;

  for (b = dir->change_at; b >= 0 && b <= last && b < MAX_BLOCKS; b++) {
    const block_stat_t *st = &dir->stats[b];
    double mean, rms;
    if (!st->phase_n) continue;
    mean = st->phase_sum / st->phase_n;
    rms = sqrt(st->phase_sq / st->phase_n);
    if (fabs(mean) > fabs(worst_mean)) worst_mean = mean;
    if (rms > worst_rms) worst_rms = rms;
  }
  printf("%s: %d fallbacks, receive blocks from data mode: change %lld, start %lld, offer %lld, switch %lld, "
         "complete %lld\n",
         dir->name, dir->fallbacks, (long long)(dir->change_at - dir->data_block),
         (long long)(dir->fallback_start - dir->data_block), (long long)(dir->fallback_offer - dir->data_block),
         (long long)(dir->fallback_switch - dir->data_block), (long long)(dir->fallback_done - dir->data_block));
  printf("%s: from the change to two blocks after the fallback, largest block mean %.4f, largest block rms %.4f\n",
         dir->name, worst_mean, worst_rms);
}

/* Main cursor of a channel in symbols */
static int channel_cursor(int profile) {
  double h[64];
  int len = qph_channel_symbol_taps(profile, h, 64), k, best = 0;
  for (k = 1; k < len; k++)
    if (fabs(h[k]) > fabs(h[best])) best = k;
  return best;
}

/* Channel change with the gain and noise of the new channel's design */
static void change_channel(direction_t *dir, const link_options_t *opt) {
  double h[64];
  int len = qph_channel_symbol_taps(opt->change_profile, h, 64);
  int shift = channel_cursor(opt->change_profile) - channel_cursor(dir->profile);
  qph_coef_t coef;

  qph_coef_design(h, len, SNR_DB, &coef);
  qph_channel_set_profile(dir->chan, opt->change_profile);
  qph_channel_set_gain(dir->chan, coef.adc_gain);
  qph_channel_set_noise(dir->chan, qph_channel_noise_sigma(coef.ffe_adc, QPH_NUM_TAPS, coef.adc_gain, SNR_DB));
  qph_channel_shift(dir->chan, (double)shift);
  dir->profile = opt->change_profile;
  dir->target = qph_timing_reference(dir->profile, opt->tim.ted_offset) - opt->main_lag;
  dir->change_at = dir->acq_block;
}

/* Both directions of one link on one channel */
static int run_link(const link_options_t *opt, int profile, summary_t sum[2]) {
  direction_t *dirs = (direction_t *)calloc(2, sizeof(direction_t));
  end_t ends[2];
  uint64_t rng[4];
  int block_len = qph_block_len(QPH_CW_PER_SB_FULL);
  int64_t cycle, limit = (int64_t)(opt->blocks + 40) * block_len;
  int stepped = 0;
  int changed = 0;
  int d, e;

  if (!dirs) abort();
  qph_rng_seed(rng, opt->seed * 7919 + (uint64_t)profile);
  for (d = 0; d < 2; d++) {
    double phase = (double)(qph_rng_next(rng) >> 11) * ldexp(1.0, -53);
    uint64_t seed = qph_rng_next(rng);
    direction_init(&dirs[d], d ? "B to A" : "A to B", opt, profile, d ? 100.0 : 0.0, phase, seed);
  }
  memset(ends, 0, sizeof(ends));
  ends[0].name = "A";
  ends[0].rx = &dirs[1];
  ends[0].tx = &dirs[0];
  ends[1].name = "B";
  ends[1].rx = &dirs[0];
  ends[1].tx = &dirs[1];
  for (e = 0; e < 2; e++) {
    for (d = 0; d < 4; d++) ends[e].state_block[d] = d ? -1 : 0;
    ends[e].quality_block = -1;
  }

  for (cycle = 0; cycle < limit; cycle++) {
    int done = 1;
    for (e = 0; e < 2; e++) ends[e].tx->send_state = ends[e].state;
    for (e = 0; e < 2; e++) {
      direction_t *rx = ends[e].rx;
      int late = opt->dd_off_from >= 0 && rx->data_block >= 0 && rx->acq_block >= rx->data_block + opt->dd_off_from;
      int fallback = rx->eq_mode == QPH_EQ_MODE_FALLBACK;
      int hold = opt->fallback_dd == FALLBACK_DD_WHOLE ? fallback
                                                       : opt->fallback_dd == FALLBACK_DD_HOLD && ends[e].dd_hold;
      int waiting = opt->dd_with_mode && rx->eq_mode == QPH_EQ_MODE_TRAIN;
      int cleared = (fallback && opt->fallback_dd == FALLBACK_DD_CLEAR) ||
                    (opt->fallback_dd == FALLBACK_DD_RESTART && ends[e].dd_hold);
      direction_cycle(rx, opt, cycle, ends[e].state == QPH_LS_DATA && !opt->dd_off && !late && !waiting && !cleared,
                      hold);
    }
    for (e = 0; e < 2; e++) end_cycle(&ends[e], ends[e].rx, ends[e].tx, opt);

    for (d = 0; d < 2; d++) {
      direction_t *dir = &dirs[d];
      block_stat_t *st = stat_at(dir, dir->acq_block);
      if (st && dir->report.live_delay) {
        int anchor = dir->report.live_delay - dir->main_lag, k;
        for (k = 0; k < 3; k++) st->taps[k] = dir->report.live_ffe[anchor - 1 + k];
      }
      if (dir->data_block < 0 || dir->acq_block <= dir->data_block + opt->blocks) done = 0;
      if (dir->acq_block >= MAX_BLOCKS - 1) done = 1;
    }

    /* Step both partner clocks, once both receivers are in data mode */
    if (!stepped && opt->step_ppm != 0.0 && opt->step_block >= 0 && dirs[0].data_block >= 0 &&
        dirs[1].data_block >= 0 && dirs[0].acq_block >= dirs[0].data_block + opt->step_block &&
        dirs[1].acq_block >= dirs[1].data_block + opt->step_block) {
      for (d = 0; d < 2; d++) {
        dirs[d].ppm += opt->step_ppm;
        qph_channel_set_ppm(dirs[d].chan, dirs[d].ppm);
        dirs[d].step_at = dirs[d].acq_block;
      }
      stepped = 1;
    }

    /* Change both channels, keeping the main cursor where it arrives */
    if (!changed && opt->change_profile >= 0 && opt->change_block >= 0 && dirs[0].data_block >= 0 &&
        dirs[1].data_block >= 0 && dirs[0].acq_block >= dirs[0].data_block + opt->change_block &&
        dirs[1].acq_block >= dirs[1].data_block + opt->change_block) {
      for (d = 0; d < 2; d++) change_channel(&dirs[d], opt);
      changed = 1;
    }
    if (done) break;
  }

  printf("\nchannel %s at %.2f dB, seed %llu%s%s\n", qph_channel_name(profile), SNR_DB,
         (unsigned long long)opt->seed, opt->label ? ", " : "", opt->label ? opt->label : "");
  print_ends(ends);
  if (stepped) printf("partner clocks stepped by %+.0f ppm in receive block %lld (A to B)\n", opt->step_ppm,
                      (long long)dirs[0].step_at);
  if (changed) {
    printf("channels changed to %s in receive block %lld (A to B)\n", qph_channel_name(opt->change_profile),
           (long long)dirs[0].change_at);
    for (d = 1; d >= 0; d--) print_fallback(&dirs[d]);
  }
  print_direction(&dirs[1], opt, &sum[1]);
  print_direction(&dirs[0], opt, &sum[0]);
  for (d = 0; d < 2; d++) direction_free(&dirs[d]);
  free(dirs);
  return 0;
}

int qph_link_main(int argc, char **argv) {
  link_options_t opt;
  summary_t sums[2][2];
  int p, d;

  if (parse(argc, argv, &opt)) {
    usage();
    return 2;
  }
  printf("closed-loop link, %d codewords a data sub-block, %d blocks from data mode, A at 0 ppm, B at +100 ppm\n",
         QPH_CW_PER_SB_FULL, opt.blocks);
  printf("FFE tracking %s in data mode, decision-directed path %s%s\n", opt.freeze ? "frozen" : "on",
         opt.dd_off ? "off" : opt.dd_with_mode ? "on in Data from data mode" : "on in Data",
         opt.agc_hold ? ", AGC held from data mode" : "");
  printf("DD_KP %d DD_KI %d DD_MEAN %d DD_TRACK %d DD_LIMIT %d PILOT_IN_DATA %d, DD_BIAS %d from data mode\n",
         opt.tim.dd_kp, opt.tim.dd_ki, opt.tim.dd_mean, opt.tim.dd_track, opt.tim.dd_limit, opt.tim.pilot_in_data,
         opt.bias_set ? opt.bias_at_data : opt.tim.dd_bias);
  if (opt.change_profile >= 0) {
    static const char *const modes[] = {"held from a run of failed codewords", "on", "off in the fallback",
                                        "held in the whole fallback", "off from a failed codeword"};
    printf("channels change to %s %d blocks after data mode, fallback on %d failed codewords, "
           "decision-directed path %s\n",
           qph_channel_name(opt.change_profile), opt.change_block, opt.fallback_fails, modes[opt.fallback_dd]);
  }
  for (p = 0; p < opt.profile_count; p++) run_link(&opt, opt.profiles[p], sums[p]);

  printf("\nsummary over the blocks from data mode (phase in symbols from the timing reference)\n");
  printf("%-6s %-7s %9s %9s %9s %9s %9s %9s %12s %6s %5s %5s\n", "channel", "dir", "max|mean|", "max rms",
         "max peak", "walk", "spread", "max ppm", "cw failed", "first", "hdr", "unlk");
  for (p = 0; p < opt.profile_count; p++)
    for (d = 1; d >= 0; d--) {
      const summary_t *s = &sums[p][d];
      printf("%-6s %-7s %9.4f %9.4f %9.4f %9.4f %9.4f %9.3f %5d/%-6d %6d %5d %5d\n",
             qph_channel_name(opt.profiles[p]), d ? "B to A" : "A to B", s->worst_mean, s->worst_rms, s->worst_peak,
             s->walk, s->spread, s->freq_worst, s->failed, s->codewords, s->first_fail, s->hdr_bad, s->lock_falls);
    }
  return 0;
}
