// Acquisition and timing definitions

package qph_acq_pkg;

  import qph_pkg::*;

  // Correlator and power
  localparam int unsigned CORR_W = ADC_W + $clog2(PILOT_LEN) + 1;
  localparam int unsigned SQUARE_W = 2 * ADC_W - 1;
  localparam int unsigned ENERGY_W = SQUARE_W + $clog2(PILOT_LEN);
  localparam int unsigned THRESH_W = 8;

  // Position within a block
  localparam int unsigned POS_W = 18;
  localparam int unsigned LAG_W = 4;
  localparam int unsigned MISS_W = 4;

  // Coarse phase in 1/32 symbol, within [-1/2, 1/2]
  localparam int unsigned PHASE_F = 5;
  localparam int unsigned PHASE_W = PHASE_F + 1;

  // AGC target, rms of the S1 samples in ADC codes
  localparam int unsigned TARGET_W = 8;

  // Timing error in 1/4096 of the main cursor, within (-2, 2)
  localparam int unsigned TED_F = 12;
  localparam int unsigned TED_W = TED_F + 2;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned COUNT_W = 8;

  // Pilot correlation window: pilot symbol i meets sample 16 + i + lag
  localparam int unsigned PILOT_FIRST = GUARD_LEN;
  localparam int unsigned S1_LAST_SYM = GUARD_LEN + PILOT_LEN - 1;

  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [THRESH_W-1:0] thresh_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [LAG_W-1:0] lag_t;
  typedef logic [MISS_W-1:0] miss_limit_t;
  typedef logic signed [PHASE_W-1:0] phase_t;
  typedef logic [TARGET_W-1:0] agc_target_t;
  typedef logic signed [TED_W-1:0] ted_t;
  typedef logic [TED_W-2:0] ted_mag_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef logic [S1_LFSR_LEN-1:0] lfsr25_t;
  typedef lfsr25_t [NUM_S2-1:0] s2_starts_t;

  // Step a 25-bit generator that holds r[0] in the top bit
  function automatic lfsr25_t lfsr25_step(lfsr25_t state, int unsigned tap);
    return {state[S1_LFSR_LEN-tap] ^ state[0], state[S1_LFSR_LEN-1:1]};
  endfunction

  // S1 levels, bit i set for a -1 at active symbol i
  function automatic logic [PILOT_LEN-1:0] s1_bits();
    logic [PILOT_LEN-1:0] bits;
    lfsr25_t state;
    state = S1_LFSR_SEED;
    for (int i = 0; i < PILOT_LEN; i++) begin
      bits[i] = state[S1_LFSR_LEN-1];
      state   = lfsr25_step(state, S1_LFSR_TAP);
    end
    return bits;
  endfunction

  // Aperiodic autocorrelation of the S1 levels
  function automatic int s1_acf(int unsigned lag);
    logic [PILOT_LEN-1:0] bits;
    int sum;
    bits = s1_bits();
    sum  = 0;
    for (int unsigned i = 0; i + lag < PILOT_LEN; i++) begin
      sum += bits[i] == bits[i+lag] ? 1 : -1;
    end
    return sum;
  endfunction

  // S2 generator state at the first active symbol of each S2k
  function automatic s2_starts_t s2_starts();
    s2_starts_t starts;
    lfsr25_t state;
    state = S2_LFSR_SEED;
    for (int k = 0; k < NUM_S2; k++) begin
      starts[k] = state;
      for (int i = 0; i < PILOT_LEN; i++) begin
        state = lfsr25_step(state, S2_LFSR_TAP);
      end
    end
    return starts;
  endfunction

endpackage
