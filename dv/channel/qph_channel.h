/* Quince-PHY channel model */

#ifndef QPH_CHANNEL_H
#define QPH_CHANNEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define QPH_PROFILE_IDEAL 0
#define QPH_PROFILE_15M 1
#define QPH_PROFILE_50M 2
#define QPH_PGA_UNITY 128

typedef struct {
  int profile;
  int fixed;
  double adc_gain;
  double noise_sigma;
  uint64_t seed;
  double start_phase;
  double ppm;
} qph_channel_config_t;

typedef struct {
  int64_t pushed;
  int64_t pulled;
  int64_t late;
  int64_t clipped;
} qph_channel_stats_t;

typedef struct qph_channel qph_channel_t;

int qph_channel_profile(const char *name);
const char *qph_channel_name(int profile);
int qph_channel_symbol_taps(int profile, double *taps, int max);
double qph_channel_pulse(int profile, double t);
double qph_channel_noise_sigma(const double *ffe, int count, double adc_gain, double snr_db);

qph_channel_t *qph_channel_create(const qph_channel_config_t *cfg);
void qph_channel_free(qph_channel_t *chan);
void qph_channel_push(qph_channel_t *chan, double dac);
double qph_channel_pull(qph_channel_t *chan, int freq_word, int gain_word);
double qph_channel_instant(const qph_channel_t *chan);
void qph_channel_stats(const qph_channel_t *chan, qph_channel_stats_t *stats);
int qph_channel_set_profile(qph_channel_t *chan, int profile);
void qph_channel_set_gain(qph_channel_t *chan, double adc_gain);
void qph_channel_set_noise(qph_channel_t *chan, double noise_sigma);
void qph_channel_mute(qph_channel_t *chan, int mute);
void qph_channel_set_ppm(qph_channel_t *chan, double ppm);
void qph_channel_shift(qph_channel_t *chan, double symbols);
void qph_channel_burst(qph_channel_t *chan, int64_t first, int length, double shift, double echo, double sigma);
int qph_channel_burst_hits(const qph_channel_t *chan);
double qph_channel_word(const qph_channel_t *chan, int64_t index, int *known);

double qph_gauss(uint64_t state[4]);
void qph_rng_seed(uint64_t state[4], uint64_t seed);
uint64_t qph_rng_next(uint64_t state[4]);

#ifdef __cplusplus
}
#endif

#endif
