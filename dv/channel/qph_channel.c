/* Fiber channel, noise and sampling */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "qph_channel.h"
#include "qph_channels.h"

#define HISTORY 1024
#define SIGNAL_POWER (256.0 / 3.0)

struct qph_channel {
  qph_channel_config_t cfg;
  const double *pulse;
  int taps;
  double dac[HISTORY];
  int64_t pushed;
  int64_t instant;
  double fraction;
  uint64_t rng[4];
  int gain_word;
  double gain;
  int mute;
  qph_channel_stats_t stats;
  int64_t burst_first;
  int burst_length;
  double burst_shift;
  double burst_sigma;
  double burst_echo;
  uint64_t burst_rng[4];
  int burst_hits;
};

static uint64_t splitmix(uint64_t *x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void qph_rng_seed(uint64_t state[4], uint64_t seed) {
  int i;
  for (i = 0; i < 4; i++) state[i] = splitmix(&seed);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t qph_rng_next(uint64_t s[4]) {
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double uniform(uint64_t s[4]) { return ((qph_rng_next(s) >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

/* Draw a normal sample by Box-Muller, dropping the spare so that every call takes two draws */
double qph_gauss(uint64_t s[4]) {
  double u1 = uniform(s);
  double u2 = uniform(s);
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

int qph_channel_profile(const char *name) {
  int i;
  for (i = 0; i < QPH_CHANNEL_PROFILES; i++)
    if (!strcmp(name, qph_channel_names[i])) return i;
  return -1;
}

const char *qph_channel_name(int profile) {
  if (profile < 0 || profile >= QPH_CHANNEL_PROFILES) return "";
  return qph_channel_names[profile];
}

int qph_channel_symbol_taps(int profile, double *taps, int max) {
  int count, k;
  if (profile < 0 || profile >= QPH_CHANNEL_PROFILES) return 0;
  count = qph_channel_taps[profile];
  if (count > max) count = max;
  for (k = 0; k < count; k++) taps[k] = qph_channel_pulses[profile][k * QPH_CHANNEL_OVERSAMPLE];
  return count;
}

double qph_channel_pulse(int profile, double t) {
  const double *table = qph_channel_pulses[profile];
  double position = t * QPH_CHANNEL_OVERSAMPLE;
  double base = floor(position);
  double frac = position - base;
  int index = (int)base;
  int last = qph_channel_taps[profile] * QPH_CHANNEL_OVERSAMPLE;

  if (index < 0 || index >= last) return 0.0;
  if (frac == 0.0) return table[index];
  return table[index] * (1.0 - frac) + table[index + 1] * frac;
}

double qph_channel_noise_sigma(const double *ffe, int count, double adc_gain, double snr_db) {
  double energy = 0.0;
  double slicer;
  int i;

  for (i = 0; i < count; i++) energy += ffe[i] * ffe[i];
  slicer = SIGNAL_POWER / (2.0 * pow(10.0, snr_db / 10.0));
  return sqrt(slicer / energy) / adc_gain;
}

qph_channel_t *qph_channel_create(const qph_channel_config_t *cfg) {
  qph_channel_t *chan;

  if (cfg->profile < 0 || cfg->profile >= QPH_CHANNEL_PROFILES) return NULL;
  chan = (qph_channel_t *)calloc(1, sizeof(qph_channel_t));
  if (!chan) abort();
  chan->cfg = *cfg;
  chan->pulse = qph_channel_pulses[cfg->profile];
  chan->taps = qph_channel_taps[cfg->profile];
  chan->instant = (int64_t)floor(cfg->start_phase);
  chan->fraction = cfg->start_phase - floor(cfg->start_phase);
  qph_rng_seed(chan->rng, cfg->seed);
  chan->gain_word = QPH_PGA_UNITY;
  chan->gain = cfg->adc_gain;
  qph_rng_seed(chan->burst_rng, cfg->seed ^ 0xB0B5ull);
  return chan;
}

void qph_channel_free(qph_channel_t *chan) { free(chan); }

void qph_channel_push(qph_channel_t *chan, double dac) {
  chan->dac[chan->pushed & (HISTORY - 1)] = chan->mute ? 0.0 : dac;
  chan->pushed++;
  chan->stats.pushed++;
}

double qph_channel_instant(const qph_channel_t *chan) { return (double)chan->instant + chan->fraction; }

void qph_channel_stats(const qph_channel_t *chan, qph_channel_stats_t *stats) { *stats = chan->stats; }

/* The DAC words already in the fiber take the new pulse at once, which is a
   step of the channel response between two receive samples */
int qph_channel_set_profile(qph_channel_t *chan, int profile) {
  if (profile < 0 || profile >= QPH_CHANNEL_PROFILES) return -1;
  chan->cfg.profile = profile;
  chan->pulse = qph_channel_pulses[profile];
  chan->taps = qph_channel_taps[profile];
  return 0;
}

void qph_channel_set_gain(qph_channel_t *chan, double adc_gain) {
  chan->cfg.adc_gain = adc_gain;
  chan->gain = adc_gain * pow(10.0, (chan->gain_word - QPH_PGA_UNITY) * 0.25 / 20.0);
}

void qph_channel_set_noise(qph_channel_t *chan, double noise_sigma) { chan->cfg.noise_sigma = noise_sigma; }

/* A muted line carries zeros from the next DAC word on, and the words already
   in the fiber still arrive */
void qph_channel_mute(qph_channel_t *chan, int mute) { chan->mute = mute != 0; }

void qph_channel_set_ppm(qph_channel_t *chan, double ppm) { chan->cfg.ppm = ppm; }

/* A positive shift moves the sampling instant later in the transmitted stream */
void qph_channel_shift(qph_channel_t *chan, double symbols) {
  double whole;
  chan->fraction += symbols;
  whole = floor(chan->fraction);
  chan->instant += (int64_t)whole;
  chan->fraction -= whole;
}

/* Samples whose instant falls in [first, first + length) of the DAC stream are
   taken shift symbols off the instant, take echo times the signal one symbol
   later minus echo times the signal one symbol earlier, and carry Gaussian
   noise of sigma ADC codes on top of the line noise. A length of 0 ends the
   burst. */
void qph_channel_burst(qph_channel_t *chan, int64_t first, int length, double shift, double echo, double sigma) {
  chan->burst_first = first;
  chan->burst_length = length;
  chan->burst_shift = shift;
  chan->burst_echo = echo;
  chan->burst_sigma = sigma;
  chan->burst_hits = 0;
}

int qph_channel_burst_hits(const qph_channel_t *chan) { return chan->burst_hits; }

/* DAC word of the line at an index among the last HISTORY pushed, else 0 with *known cleared */
double qph_channel_word(const qph_channel_t *chan, int64_t index, int *known) {
  *known = index >= 0 && index < chan->pushed && index > chan->pushed - HISTORY;
  return *known ? chan->dac[index & (HISTORY - 1)] : 0.0;
}

/* Sum the pulse over the DAC words before an instant */
static double line_signal(const qph_channel_t *chan, int64_t at, double fraction) {
  double signal = 0.0;
  int k;
  for (k = 0; k < chan->taps && k < HISTORY; k++) {
    int64_t index = at - k;
    double weight;
    if (index < 0) break;
    if (index >= chan->pushed || index <= chan->pushed - HISTORY) continue;
    weight = fraction == 0.0 ? chan->pulse[k * QPH_CHANNEL_OVERSAMPLE]
                             : qph_channel_pulse(chan->cfg.profile, k + fraction);
    signal += weight * chan->dac[index & (HISTORY - 1)];
  }
  return signal;
}

double qph_channel_pull(qph_channel_t *chan, int freq_word, int gain_word) {
  double signal;
  double sample, step;
  int64_t at = chan->instant;
  double fraction = chan->fraction;
  int burst = chan->burst_length > 0 && at >= chan->burst_first && at < chan->burst_first + chan->burst_length;

  /* Move a sample inside the burst */
  if (burst) {
    double moved = fraction + chan->burst_shift;
    double whole = floor(moved);
    at += (int64_t)whole;
    fraction = moved - whole;
    chan->burst_hits++;
  }

  if (at + (burst && chan->burst_echo != 0.0) >= chan->pushed) chan->stats.late++;
  signal = line_signal(chan, at, fraction);
  if (burst && chan->burst_echo != 0.0)
    signal += chan->burst_echo * (line_signal(chan, at + 1, fraction) - line_signal(chan, at - 1, fraction));
  if (chan->cfg.noise_sigma > 0.0) signal += chan->cfg.noise_sigma * qph_gauss(chan->rng);

  /* Apply PGA and ADC */
  if (gain_word != chan->gain_word) {
    chan->gain_word = gain_word;
    chan->gain = chan->cfg.adc_gain * pow(10.0, (gain_word - QPH_PGA_UNITY) * 0.25 / 20.0);
  }
  sample = signal * chan->gain;
  if (burst && chan->burst_sigma > 0.0) sample += chan->burst_sigma * qph_gauss(chan->burst_rng);
  if (chan->cfg.fixed) {
    sample = floor(sample + 0.5);
    if (sample > 255.0 || sample < -256.0) chan->stats.clipped++;
    if (sample > 255.0) sample = 255.0;
    if (sample < -256.0) sample = -256.0;
  }

  /* Advance one receive clock in transmit periods */
  step = (1.0 + chan->cfg.ppm * 1e-6) / (1.0 + freq_word * ldexp(1.0, -32));
  chan->instant++;
  chan->fraction += step - 1.0;
  {
    double whole = floor(chan->fraction);
    chan->instant += (int64_t)whole;
    chan->fraction -= whole;
  }
  chan->stats.pulled++;
  return sample;
}
