/* THP reference for the unit testbench */

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NUM_TAPS 16
#define TAP_FRAC 11
#define X_BITS 9
#define X_FRAC 4
#define SCALE_FRAC 8
#define SCR_LEN 11
#define SCR_TAP 9
#define SCR_SEED 0x5A5

static int64_t active_taps[NUM_TAPS];
static int64_t next_taps[NUM_TAPS];
static int64_t history[NUM_TAPS + 1];
static int scr_reg[SCR_LEN];

/* Floor of value / 2^shift for either sign */
static int64_t floor_shift(int64_t value, int shift) {
  int64_t unit = (int64_t)1 << shift;
  if (value >= 0) {
    return value / unit;
  }
  return -((-value + unit - 1) / unit);
}

/* Two's-complement value of the low bits */
static int64_t wrap_bits(int64_t value, int bits) {
  int64_t modulus = (int64_t)1 << bits;
  int64_t low = value % modulus;
  if (low < 0) {
    low += modulus;
  }
  return low >= modulus / 2 ? low - modulus : low;
}

/* Load the seed, most significant bit in r[0] */
static void scrambler_restart(void) {
  int i;
  for (i = 0; i < SCR_LEN; i++) {
    scr_reg[i] = (SCR_SEED >> (SCR_LEN - 1 - i)) & 1;
  }
}

/* Emit r[0], shift up and feed back r[a-1] ^ r[L-1] */
static int scrambler_step(void) {
  int out = scr_reg[0];
  int feedback = scr_reg[SCR_TAP - 1] ^ scr_reg[SCR_LEN - 1];
  int i;
  for (i = SCR_LEN - 1; i > 0; i--) {
    scr_reg[i] = scr_reg[i - 1];
  }
  scr_reg[0] = feedback;
  return out;
}

static void clear_history(void) {
  int i;
  for (i = 0; i <= NUM_TAPS; i++) {
    history[i] = 0;
  }
}

void thp_ref_reset(void) {
  int i;
  for (i = 0; i < NUM_TAPS; i++) {
    active_taps[i] = 0;
    next_taps[i] = 0;
  }
  clear_history();
  scrambler_restart();
}

void thp_ref_set_next_tap(int index, int value) {
  if (index >= 0 && index < NUM_TAPS) {
    next_taps[index] = value;
  }
}

int thp_ref_active_tap(int index) {
  return (index >= 0 && index < NUM_TAPS) ? (int)active_taps[index] : 0;
}

/* One data symbol: returns the DAC word and the unscaled output */
int thp_ref_step(int sym, int blk_first, int sb_first, int tap_switch, int scale, int *x_out) {
  int64_t sum = 0;
  int64_t feedback;
  int64_t v;
  int64_t x;
  int64_t dac;
  int64_t dac_max = ((int64_t)1 << (X_BITS - 1)) - 1;
  int i;

  if (blk_first) {
    scrambler_restart();
    if (tap_switch) {
      for (i = 0; i < NUM_TAPS; i++) {
        active_taps[i] = next_taps[i];
      }
    }
  }
  if (sb_first) {
    clear_history();
  }

  v = scrambler_step() ? -sym : sym;

  /* history[i] is X[n-i] */
  for (i = 1; i <= NUM_TAPS; i++) {
    sum += active_taps[i - 1] * history[i];
  }
  feedback = floor_shift(sum + ((int64_t)1 << (TAP_FRAC - 1)), TAP_FRAC);
  x = wrap_bits(v * ((int64_t)1 << X_FRAC) - feedback, X_BITS);

  for (i = NUM_TAPS; i > 1; i--) {
    history[i] = history[i - 1];
  }
  history[1] = x;

  dac = floor_shift(x * scale + ((int64_t)1 << (SCALE_FRAC - 1)), SCALE_FRAC);
  if (dac > dac_max) {
    dac = dac_max;
  }
  if (dac < -dac_max - 1) {
    dac = -dac_max - 1;
  }
  *x_out = (int)x;
  return (int)dac;
}

#ifdef __cplusplus
}
#endif
