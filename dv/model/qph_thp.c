/* Tomlinson-Harashima precoder */

#include <math.h>
#include <string.h>

#include "qph_model.h"

double qph_mod32(double x) { return x - 32.0 * floor((x + 16.0) / 32.0); }

int qph_thp_step_fixed(const int taps[QPH_NUM_TAPS], int hist[QPH_NUM_TAPS], int v) {
  int64_t sum = 0;
  int64_t feedback;
  int x, i;

  for (i = 0; i < QPH_NUM_TAPS; i++) sum += (int64_t)taps[i] * hist[i];
  feedback = qph_asr(sum + (1 << (QPH_THP_TAP_F - 1)), QPH_THP_TAP_F);
  x = qph_wrap(16 * (int64_t)v - feedback, QPH_DAC_W);

  memmove(hist + 1, hist, (QPH_NUM_TAPS - 1) * sizeof(int));
  hist[0] = x;
  return x;
}

double qph_thp_step_float(const double taps[QPH_NUM_TAPS], double hist[QPH_NUM_TAPS], int v) {
  double sum = 0.0;
  double x;
  int i;

  for (i = 0; i < QPH_NUM_TAPS; i++) sum += taps[i] * hist[i];
  x = qph_mod32((double)v - sum);

  memmove(hist + 1, hist, (QPH_NUM_TAPS - 1) * sizeof(double));
  hist[0] = x;
  return x;
}

void qph_thp_run_fixed(const int *v, int count, const int taps[QPH_NUM_TAPS], int *x) {
  int hist[QPH_NUM_TAPS];
  int n;

  memset(hist, 0, sizeof(hist));
  for (n = 0; n < count; n++) x[n] = qph_thp_step_fixed(taps, hist, v[n]);
}

void qph_thp_run_float(const int *v, int count, const double taps[QPH_NUM_TAPS], double *x) {
  double hist[QPH_NUM_TAPS];
  int n;

  memset(hist, 0, sizeof(hist));
  for (n = 0; n < count; n++) x[n] = qph_thp_step_float(taps, hist, v[n]);
}

int qph_data_scale(int x, int scale) {
  return qph_sat(qph_asr((int64_t)x * scale + (1 << (QPH_SCALE_F - 1)), QPH_SCALE_F), QPH_DAC_W);
}
