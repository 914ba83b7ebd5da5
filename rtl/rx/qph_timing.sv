// Timing recovery loop

`include "qph_assert.svh"

module qph_timing
  import qph_pkg::*;
  import qph_acq_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       smp_valid_i,
    input  adc_word_t  smp_i,
    input  rx_tag_t    smp_tag_i,
    input  logic       locked_i,
    input  logic       coarse_freq_valid_i,
    input  freq_word_t coarse_freq_i,
    input  logic       loop_hold_i,
    input  freq_word_t freq_hold_i,
    input  lag_t       main_lag_i,
    input  shift_t     kp_shift_i,
    input  shift_t     ki_shift_i,
    input  ted_mag_t   lock_thresh_i,
    input  ted_mag_t   unlock_thresh_i,
    input  count_t     lock_count_i,
    output freq_word_t freq_word_o,
    output logic       lock_o,
    output logic       ted_valid_o,
    output ted_t       ted_o
);

  // Integrator with 8 fractional bits below the frequency word
  localparam int unsigned INT_F = 8;
  localparam int unsigned INTEG_W = FREQ_W + INT_F;
  localparam int unsigned WIDE_W = INTEG_W + 2;

  // A timing error of one main cursor is worth 2^24 steps before the shift
  localparam int unsigned GAIN_SHIFT = FREQ_W - TED_F + INT_F;

  // Lock filter: average of about four updates, two fractional bits
  localparam int unsigned FILTER_SHIFT = 2;
  localparam int unsigned AVG_W = TED_W - 1 + FILTER_SHIFT;

  typedef logic signed [INTEG_W-1:0] integ_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [AVG_W-1:0] avg_t;
  typedef logic signed [AVG_W:0] avg_diff_t;

  localparam wide_t INTEG_MAX = wide_t'({1'b0, {(INTEG_W - 1) {1'b1}}});
  localparam wide_t INTEG_MIN = -INTEG_MAX - 1;

  logic ted_valid;
  ted_t ted;
  logic closed;
  logic closed_q;
  logic closing;
  freq_word_t coarse_q;
  logic coarse_fresh_q;
  freq_word_t seed;

  wide_t scaled;
  logic term_valid_q;
  wide_t prop_q;
  wide_t integ_step_q;
  logic integ_valid_q;
  integ_t integ_q;
  wide_t integ_sum;
  wide_t seeded;
  wide_t freq_sum;
  freq_word_t freq_q;

  ted_mag_t magnitude;
  avg_t avg_q;
  avg_diff_t avg_diff;
  logic primed_q;
  logic check_q;
  count_t count_q;
  logic lock_q;
  ted_mag_t avg_whole;

  function automatic integ_t saturate_integ(wide_t value);
    if (value > INTEG_MAX) return integ_t'(INTEG_MAX);
    if (value < INTEG_MIN) return integ_t'(INTEG_MIN);
    return integ_t'(value);
  endfunction

  function automatic freq_word_t integ_to_freq(wide_t value);
    return freq_word_t'(saturate_integ(value) >>> INT_F);
  endfunction

  qph_timing_ted u_ted (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .smp_valid_i(smp_valid_i),
      .smp_i      (smp_i),
      .smp_tag_i  (smp_tag_i),
      .lag_i      (main_lag_i),
      .ted_valid_o(ted_valid),
      .ted_o      (ted)
  );

  // Close the loop when block timing is confirmed and the hold is off
  assign closed  = locked_i && !loop_hold_i;
  assign closing = closed && !closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= 1'b0;
    end else begin
      closed_q <= closed;
    end
  end

  // Keep the latest coarse estimate until the loop closes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_q       <= '0;
      coarse_fresh_q <= 1'b0;
    end else if (coarse_freq_valid_i) begin
      coarse_q       <= coarse_freq_i;
      coarse_fresh_q <= 1'b1;
    end else if (closing) begin
      coarse_fresh_q <= 1'b0;
    end
  end

  always_comb begin
    seed = '0;
    if (coarse_freq_valid_i) seed = coarse_freq_i;
    else if (coarse_fresh_q) seed = coarse_q;
  end

  // Scale the error by the two gains
  assign scaled = wide_t'(ted) <<< GAIN_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q  <= 1'b0;
      integ_valid_q <= 1'b0;
      prop_q        <= '0;
      integ_step_q  <= '0;
    end else begin
      term_valid_q  <= closed && ted_valid;
      integ_valid_q <= closed && term_valid_q;
      if (ted_valid) begin
        prop_q       <= scaled >>> kp_shift_i;
        integ_step_q <= scaled >>> ki_shift_i;
      end
    end
  end

  // Integrate, then add the proportional path
  assign integ_sum = wide_t'(integ_q) + integ_step_q;
  assign seeded = (wide_t'(freq_q) + wide_t'(seed)) <<< INT_F;
  assign freq_sum = wide_t'(integ_q) + prop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      freq_q  <= '0;
    end else if (loop_hold_i) begin
      integ_q <= integ_t'(freq_hold_i) <<< INT_F;
      freq_q  <= freq_hold_i;
    end else if (closing) begin
      integ_q <= saturate_integ(seeded);
      freq_q  <= integ_to_freq(seeded);
    end else if (closed && term_valid_q) begin
      integ_q <= saturate_integ(integ_sum);
    end else if (closed && integ_valid_q) begin
      freq_q <= integ_to_freq(freq_sum);
    end
  end

  // Filter the error magnitude for the lock detector, from the first error
  // after the loop closes
  assign magnitude = ted[TED_W-1] ? ted_mag_t'(-ted) : ted_mag_t'(ted);
  assign avg_diff  = avg_diff_t'({magnitude, {FILTER_SHIFT{1'b0}}}) - avg_diff_t'(avg_q);
  assign avg_whole = ted_mag_t'(avg_q >> FILTER_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_q    <= '1;
      primed_q <= 1'b0;
      check_q  <= 1'b0;
      count_q  <= '0;
      lock_q   <= 1'b0;
    end else if (!closed) begin
      avg_q    <= '1;
      primed_q <= 1'b0;
      check_q  <= 1'b0;
      count_q  <= '0;
      lock_q   <= 1'b0;
    end else begin
      check_q <= ted_valid;
      if (ted_valid) begin
        primed_q <= 1'b1;
        if (!primed_q) avg_q <= {magnitude, {FILTER_SHIFT{1'b0}}};
        else avg_q <= avg_t'(avg_diff_t'(avg_q) + (avg_diff >>> FILTER_SHIFT));
      end
      if (check_q) begin
        if (avg_whole > unlock_thresh_i) begin
          count_q <= '0;
          lock_q  <= 1'b0;
        end else if (avg_whole < lock_thresh_i) begin
          if (count_q != '1) count_q <= count_q + 1'b1;
          if (32'(count_q) + 1 >= 32'(lock_count_i)) lock_q <= 1'b1;
        end else begin
          count_q <= '0;
        end
      end
    end
  end

  assign freq_word_o = freq_q;
  assign lock_o      = lock_q;
  assign ted_valid_o = ted_valid;
  assign ted_o       = ted;

  `QPH_ASSERT_KNOWN(freq_known_a, clk_i, rst_ni, {freq_q, lock_q})
  `QPH_ASSERT(hold_word_a, clk_i, rst_ni, !($past(loop_hold_i) && $past(rst_ni)) || freq_q == $past
              (freq_hold_i))
  `QPH_ASSERT(lock_closed_a, clk_i, rst_ni, !lock_q || $past(closed))

endmodule
