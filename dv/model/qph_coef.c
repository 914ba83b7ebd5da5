/* MMSE-DFE design for THP and FFE sets */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "qph_model.h"

#define UNKNOWNS (2 * QPH_NUM_TAPS)

static double tap(const double *h, int len, int k) { return (k >= 0 && k < len) ? h[k] : 0.0; }

/* Solve a x = b by Gaussian elimination, a row-major */
static int solve(double *a, double *b, int n) {
  int row, col, k;

  for (col = 0; col < n; col++) {
    int pivot = col;
    for (row = col + 1; row < n; row++)
      if (fabs(a[row * n + col]) > fabs(a[pivot * n + col])) pivot = row;
    if (fabs(a[pivot * n + col]) < 1e-300) return -1;
    if (pivot != col) {
      double t;
      for (k = 0; k < n; k++) {
        t = a[col * n + k];
        a[col * n + k] = a[pivot * n + k];
        a[pivot * n + k] = t;
      }
      t = b[col];
      b[col] = b[pivot];
      b[pivot] = t;
    }
    for (row = col + 1; row < n; row++) {
      double f = a[row * n + col] / a[col * n + col];
      if (f == 0.0) continue;
      for (k = col; k < n; k++) a[row * n + k] -= f * a[col * n + k];
      b[row] -= f * b[col];
    }
  }
  for (row = n - 1; row >= 0; row--) {
    double sum = b[row];
    for (k = row + 1; k < n; k++) sum -= a[row * n + k] * b[k];
    b[row] = sum / a[row * n + row];
  }
  return 0;
}

/* Solve FFE and feedback jointly for one decision delay, returning the MSE */
static double mmse_at(const double *h, int len, int delay, double noise, double *w) {
  double a[UNKNOWNS * UNKNOWNS];
  double ps = QPH_SIGNAL_POWER;
  int i, j, k;

  memset(a, 0, sizeof(a));
  for (i = 0; i < QPH_NUM_TAPS; i++) {
    for (j = 0; j < QPH_NUM_TAPS; j++) {
      double sum = 0.0;
      for (k = 0; k < len; k++) sum += h[k] * tap(h, len, k + i - j);
      a[i * UNKNOWNS + j] = ps * sum + (i == j ? noise : 0.0);
    }
    for (j = 0; j < QPH_NUM_TAPS; j++) {
      double cross = ps * tap(h, len, delay - i + j + 1);
      a[i * UNKNOWNS + QPH_NUM_TAPS + j] = cross;
      a[(QPH_NUM_TAPS + j) * UNKNOWNS + i] = cross;
    }
    w[i] = ps * tap(h, len, delay - i);
  }
  for (j = 0; j < QPH_NUM_TAPS; j++) {
    a[(QPH_NUM_TAPS + j) * UNKNOWNS + QPH_NUM_TAPS + j] = ps;
    w[QPH_NUM_TAPS + j] = 0.0;
  }

  {
    double rhs[UNKNOWNS];
    double mse = ps;
    memcpy(rhs, w, sizeof(rhs));
    if (solve(a, w, UNKNOWNS)) return HUGE_VAL;
    for (i = 0; i < UNKNOWNS; i++) mse -= rhs[i] * w[i];
    return mse;
  }
}

int qph_coef_design(const double *h, int len, double snr_db, qph_coef_t *coef) {
  double ps = QPH_SIGNAL_POWER;
  double target = ps / (2.0 * pow(10.0, snr_db / 10.0));
  double energy = 0.0, sum_abs = 0.0, noise;
  double combined[QPH_NUM_TAPS + 64];
  int iteration, delay, i, k;

  memset(coef, 0, sizeof(*coef));
  if (len < 1 || len > 64) return -1;
  for (k = 0; k < len; k++) {
    energy += h[k] * h[k];
    sum_abs += fabs(h[k]);
  }
  noise = target * energy;

  /* Iterate until the FFE output noise meets the slicer SNR */
  for (iteration = 0; iteration < 6; iteration++) {
    double best = HUGE_VAL;
    double w[UNKNOWNS];
    double main, gain;

    for (delay = 0; delay < QPH_NUM_TAPS; delay++) {
      double trial[UNKNOWNS];
      double mse = mmse_at(h, len, delay, noise, trial);
      if (mse < best) {
        best = mse;
        coef->delay = delay;
        memcpy(w, trial, sizeof(w));
      }
    }
    if (best == HUGE_VAL) return -1;
    coef->mse = best;

    /* Scale out the MMSE bias so that the main cursor is one */
    memset(combined, 0, sizeof(combined));
    for (i = 0; i < QPH_NUM_TAPS; i++)
      for (k = 0; k < len; k++) combined[i + k] += w[i] * h[k];
    main = combined[coef->delay];
    for (i = 0; i < QPH_NUM_TAPS; i++) coef->ffe[i] = w[i] / main;
    memset(combined, 0, sizeof(combined));
    for (i = 0; i < QPH_NUM_TAPS; i++)
      for (k = 0; k < len; k++) combined[i + k] += coef->ffe[i] * h[k];
    for (i = 0; i < QPH_NUM_TAPS; i++) coef->fb[i] = combined[coef->delay + 1 + i];

    gain = 0.0;
    for (i = 0; i < QPH_NUM_TAPS; i++) gain += coef->ffe[i] * coef->ffe[i];
    coef->noise_gain = gain;
    noise = target / gain;
  }

  coef->residual_isi = 0.0;
  for (i = 0; i < QPH_NUM_TAPS + len - 1; i++)
    if (i < coef->delay || i > coef->delay + QPH_NUM_TAPS) coef->residual_isi += ps * combined[i] * combined[i];

  /* Quantize the sets and scale the ADC so that no data symbol clips */
  coef->adc_gain = 1.0 / sum_abs;
  coef->saturated = 0;
  for (i = 0; i < QPH_NUM_TAPS; i++) {
    double scaled = coef->fb[i] * (1 << QPH_THP_TAP_F);
    coef->ffe_adc[i] = coef->ffe[i] / (16.0 * coef->adc_gain);
    coef->fb_fixed[i] = qph_quantize(coef->fb[i], QPH_THP_TAP_F, QPH_THP_TAP_W);
    coef->ffe_fixed[i] = qph_quantize(coef->ffe_adc[i], QPH_FFE_TAP_F, QPH_FFE_TAP_W);
    if (fabs(scaled) >= (1 << (QPH_THP_TAP_W - 1)) || fabs(coef->ffe_adc[i]) >= 4.0) coef->saturated = 1;
  }
  return coef->saturated ? 1 : 0;
}
