// Gain control on the S1 power

`include "qph_assert.svh"

module qph_acq_agc
  import qph_pkg::*;
  import qph_acq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        enable_i,
    input  gain_t       gain_i,
    input  agc_target_t target_i,
    input  logic        update_i,
    input  energy_t     energy_i,
    output gain_t       gain_o
);

  // Logarithms in 1/16 octave of power
  localparam int unsigned MANT_W = 4;
  localparam int unsigned EXP_W = $clog2(ENERGY_W);
  localparam int unsigned LOG_W = EXP_W + MANT_W;
  localparam int unsigned DIFF_W = LOG_W + 1;
  localparam int unsigned STEP_W = DIFF_W + 2;
  localparam int unsigned CLAMPED_W = 6;
  localparam int unsigned GAIN_SUM_W = GAIN_W + 2;

  // Largest change per S1 (6 dB), and the band left alone (0.25 dB)
  localparam int MAX_STEP = 24;
  localparam int DEAD_BAND = 1;

  typedef logic [LOG_W-1:0] log_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [CLAMPED_W-1:0] clamped_t;
  typedef logic signed [GAIN_SUM_W-1:0] gain_sum_t;

  energy_t target_power_q;
  log_t level_log_q;
  log_t target_log_q;
  logic measured_q;
  diff_t diff;
  step_t step_raw;
  clamped_t step_q;
  logic step_valid_q;
  gain_sum_t gain_sum;
  logic running_q;
  gain_t gain_q;

  // Piecewise-linear base-2 logarithm from the leading one
  function automatic log_t log2_approx(energy_t value);
    logic [ EXP_W-1:0] msb;
    logic [MANT_W-1:0] mant;
    msb  = '0;
    mant = '0;
    for (int i = 0; i < ENERGY_W; i++) begin
      if (value[i]) msb = EXP_W'(i);
    end
    for (int b = 0; b < MANT_W; b++) begin
      if (32'(msb) > b) mant[MANT_W-1-b] = value[32'(msb)-1-b];
    end
    return {msb, mant};
  endfunction

  // Square the target and scale it to a 128-sample sum
  always_ff @(posedge clk_i) begin
    target_power_q <= (ENERGY_W'(target_i) * ENERGY_W'(target_i)) << $clog2(PILOT_LEN);
  end

  // Measure both levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measured_q <= 1'b0;
    end else begin
      measured_q <= update_i && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_i) begin
      level_log_q  <= log2_approx(energy_i);
      target_log_q <= log2_approx(target_power_q);
    end
  end

  // Convert 1/16 octave of power to 0.25 dB gain steps, times 3/4
  assign diff = DIFF_W'(target_log_q) - DIFF_W'(level_log_q);
  assign step_raw = (STEP_W'(diff) + (STEP_W'(diff) <<< 1)) >>> 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_q       <= '0;
    end else begin
      step_valid_q <= measured_q;
      if (step_raw > STEP_W'(MAX_STEP)) step_q <= CLAMPED_W'(MAX_STEP);
      else if (step_raw < -STEP_W'(MAX_STEP)) step_q <= -CLAMPED_W'(MAX_STEP);
      else if (step_raw <= STEP_W'(DEAD_BAND) && step_raw >= -STEP_W'(DEAD_BAND)) step_q <= '0;
      else step_q <= clamped_t'(step_raw);
    end
  end

  // Apply the step, or follow the register until the loop is on
  assign gain_sum = GAIN_SUM_W'(gain_q) + GAIN_SUM_W'(step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= enable_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= gain_t'(1 << (GAIN_W - 1));
    end else if (!enable_i || !running_q) begin
      gain_q <= gain_i;
    end else if (step_valid_q) begin
      if (gain_sum < 0) gain_q <= '0;
      else if (gain_sum > GAIN_SUM_W'(2 ** GAIN_W - 1)) gain_q <= '1;
      else gain_q <= gain_t'(gain_sum);
    end
  end

  assign gain_o = gain_q;

  `QPH_ASSERT_KNOWN(a_gain_known, clk_i, rst_ni, gain_q)
  `QPH_ASSERT(a_gain_follows_register, clk_i, rst_ni, ($past(enable_i) && $past(running_q)
              ) || !$past(rst_ni) || gain_q == $past(gain_i))

endmodule
