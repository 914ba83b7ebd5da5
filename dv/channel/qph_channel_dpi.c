/* DPI layer of the channel model */

#include <stdlib.h>
#include <string.h>

#include "qph_channel.h"
#include "../model/qph_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CHANNELS 16
#define MAX_TAPS 64

/* Channels asked for this SNR or more add no noise */
#define NOISELESS_DB 200.0

static qph_channel_t *channels[MAX_CHANNELS];

static qph_channel_t *lookup(int handle) {
  if (handle <= 0 || handle >= MAX_CHANNELS) return NULL;
  return channels[handle];
}

static int design(int profile, double snr_db, qph_coef_t *coef) {
  double taps[MAX_TAPS];
  int count = qph_channel_symbol_taps(profile, taps, MAX_TAPS);
  if (!count) return -1;
  return qph_coef_design(taps, count, snr_db < NOISELESS_DB ? snr_db : 40.0, coef);
}

int qph_chan_create_raw(int profile, double adc_gain, double noise_sigma, int seed, double start_phase, double ppm) {
  qph_channel_config_t cfg;
  int slot;

  for (slot = 1; slot < MAX_CHANNELS && channels[slot]; slot++) {
  }
  if (slot == MAX_CHANNELS) return 0;
  memset(&cfg, 0, sizeof(cfg));
  cfg.profile = profile;
  cfg.fixed = 1;
  cfg.adc_gain = adc_gain;
  cfg.noise_sigma = noise_sigma;
  cfg.seed = (uint64_t)(uint32_t)seed;
  cfg.start_phase = start_phase;
  cfg.ppm = ppm;
  channels[slot] = qph_channel_create(&cfg);
  return channels[slot] ? slot : 0;
}

double qph_chan_noise_sigma(int profile, double snr_db) {
  qph_coef_t coef;
  if (snr_db >= NOISELESS_DB || design(profile, snr_db, &coef) < 0) return 0.0;
  return qph_channel_noise_sigma(coef.ffe_adc, QPH_NUM_TAPS, coef.adc_gain, snr_db);
}

int qph_chan_create(int profile, double snr_db, int seed, double start_phase, double ppm) {
  qph_coef_t coef;
  if (design(profile, snr_db, &coef) < 0) return 0;
  return qph_chan_create_raw(profile, coef.adc_gain, qph_chan_noise_sigma(profile, snr_db), seed, start_phase,
                             ppm);
}

void qph_chan_free(int handle) {
  qph_channel_t *chan = lookup(handle);
  if (!chan) return;
  qph_channel_free(chan);
  channels[handle] = NULL;
}

void qph_chan_push(int handle, int dac) {
  qph_channel_t *chan = lookup(handle);
  if (chan) qph_channel_push(chan, dac);
}

int qph_chan_pull(int handle, int freq_word, int gain_word) {
  qph_channel_t *chan = lookup(handle);
  return chan ? (int)qph_channel_pull(chan, freq_word, gain_word) : 0;
}

double qph_chan_instant(int handle) {
  qph_channel_t *chan = lookup(handle);
  return chan ? qph_channel_instant(chan) : 0.0;
}

void qph_chan_stats(int handle, int *stats) {
  qph_channel_t *chan = lookup(handle);
  qph_channel_stats_t st;
  if (!chan) return;
  qph_channel_stats(chan, &st);
  stats[0] = (int)st.pushed;
  stats[1] = (int)st.pulled;
  stats[2] = (int)st.late;
  stats[3] = (int)st.clipped;
}

int qph_chan_set_profile(int handle, int profile) {
  qph_channel_t *chan = lookup(handle);
  return chan ? qph_channel_set_profile(chan, profile) : -1;
}

void qph_chan_set_gain(int handle, double adc_gain) {
  qph_channel_t *chan = lookup(handle);
  if (chan) qph_channel_set_gain(chan, adc_gain);
}

void qph_chan_set_noise(int handle, double noise_sigma) {
  qph_channel_t *chan = lookup(handle);
  if (chan) qph_channel_set_noise(chan, noise_sigma);
}

/* Switch to a profile at an SNR, with the designed ADC gain and noise of that pair */
int qph_chan_change(int handle, int profile, double snr_db) {
  qph_channel_t *chan = lookup(handle);
  qph_coef_t coef;
  if (!chan || design(profile, snr_db, &coef) < 0) return -1;
  if (qph_channel_set_profile(chan, profile) < 0) return -1;
  qph_channel_set_gain(chan, coef.adc_gain);
  qph_channel_set_noise(chan, qph_chan_noise_sigma(profile, snr_db));
  return 0;
}

void qph_chan_mute(int handle, int mute) {
  qph_channel_t *chan = lookup(handle);
  if (chan) qph_channel_mute(chan, mute);
}

void qph_chan_set_ppm(int handle, double ppm) {
  qph_channel_t *chan = lookup(handle);
  if (chan) qph_channel_set_ppm(chan, ppm);
}

void qph_chan_shift(int handle, double symbols) {
  qph_channel_t *chan = lookup(handle);
  if (chan) qph_channel_shift(chan, symbols);
}

void qph_chan_burst(int handle, int first, int length, double shift, double echo, double sigma) {
  qph_channel_t *chan = lookup(handle);
  if (chan) qph_channel_burst(chan, first, length, shift, echo, sigma);
}

int qph_chan_burst_hits(int handle) {
  qph_channel_t *chan = lookup(handle);
  return chan ? qph_channel_burst_hits(chan) : 0;
}

/* DAC word at a line index still in the history, -1000 otherwise */
int qph_chan_word(int handle, int index) {
  qph_channel_t *chan = lookup(handle);
  int known = 0;
  double word = chan ? qph_channel_word(chan, index, &known) : 0.0;
  return known ? (int)word : -1000;
}

double qph_chan_pulse(int profile, double t) {
  if (!*qph_channel_name(profile)) return 0.0;
  return qph_channel_pulse(profile, t);
}

int qph_chan_taps(int profile, double *taps) { return qph_channel_symbol_taps(profile, taps, MAX_TAPS); }

int qph_chan_coef(int profile, double snr_db, int *delay, int *ffe, int *fb, double *adc_gain) {
  qph_coef_t coef;
  int status = design(profile, snr_db, &coef);
  if (status < 0) return status;
  *delay = coef.delay;
  memcpy(ffe, coef.ffe_fixed, sizeof(coef.ffe_fixed));
  memcpy(fb, coef.fb_fixed, sizeof(coef.fb_fixed));
  *adc_gain = coef.adc_gain;
  return status;
}

/* Sets for the channel sampled at a fractional phase, FFE scaled to the ADC gain of the channel */
int qph_chan_coef_at(int profile, double snr_db, double phase, int *delay, int *ffe, int *fb) {
  qph_coef_t nominal, coef;
  double taps[MAX_TAPS];
  int count = qph_channel_symbol_taps(profile, taps, MAX_TAPS - 1);
  int status, k;

  if (!count || design(profile, snr_db, &nominal) < 0) return -1;
  for (k = 0; k <= count; k++) taps[k] = qph_channel_pulse(profile, k + phase);
  status = qph_coef_design(taps, count + 1, snr_db < NOISELESS_DB ? snr_db : 40.0, &coef);
  if (status < 0) return status;
  *delay = coef.delay;
  for (k = 0; k < QPH_NUM_TAPS; k++) {
    ffe[k] = qph_quantize(coef.ffe[k] / (16.0 * nominal.adc_gain), QPH_FFE_TAP_F, QPH_FFE_TAP_W);
    fb[k] = coef.fb_fixed[k];
  }
  return status;
}

#ifdef __cplusplus
}
#endif
