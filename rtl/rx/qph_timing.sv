// Timing recovery loop

`include "qph_assert.svh"

module qph_timing
  import qph_pkg::*;
  import qph_acq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         smp_valid_i,
    input  adc_word_t                    smp_i,
    input  rx_tag_t                      smp_tag_i,
    input  logic                         ffe_valid_i,
    input  ffe_out_t                     ffe_i,
    input  rx_tag_t                      ffe_tag_i,
    input  logic                         dd_enable_i,
    input  logic                         dd_hold_i,
    input  logic                         locked_i,
    input  logic                         coarse_freq_valid_i,
    input  freq_word_t                   coarse_freq_i,
    input  phase_t                       coarse_phase_i,
    input  logic                         loop_hold_i,
    input  freq_word_t                   freq_hold_i,
    input  lag_t                         main_lag_i,
    input  timing_cfg_t                  cfg_i,
    output freq_word_t                   freq_word_o,
    output logic                         lock_o,
    output logic                         lock_lost_o,
    output logic        [TIM_GEAR_W-1:0] gear_o,
    output logic                         ted_valid_o,
    output ted_t                         ted_o,
    output logic                         dd_valid_o,
    output ted_t                         dd_o,
    output ted_t                         dd_offset_o
);

  // Integrator with 8 fractional bits below the frequency word
  localparam int unsigned INT_F = 8;
  localparam int unsigned INTEG_W = FREQ_W + INT_F;
  localparam int unsigned WIDE_W = INTEG_W + 3;

  // A timing error of one main cursor is worth 2^24 steps before the shift
  localparam int unsigned GAIN_SHIFT = FREQ_W - TED_F + INT_F;

  // Phase pulse: 1/32 symbol over 2^length cycles is 2^(27 - length) steps
  localparam int unsigned PULSE_SHIFT = 32 - PHASE_F;
  localparam int unsigned MIN_LOAD_LENGTH = 10;
  localparam int unsigned PULSE_W = 2 ** TIM_LOAD_LENGTH_W + 1;
  localparam int unsigned LOAD_PHASE_W = PHASE_W + 2;
  localparam int unsigned DELTA_W = FREQ_W + 2;

  // Lock filter: average of about four updates, two fractional bits
  localparam int unsigned FILTER_SHIFT = 2;
  localparam int unsigned AVG_W = TED_W - 1 + FILTER_SHIFT;

  typedef logic signed [INTEG_W-1:0] integ_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [AVG_W-1:0] avg_t;
  typedef logic signed [AVG_W:0] avg_diff_t;
  typedef logic [TIM_GEAR_W-1:0] gear_t;
  typedef logic [TIM_LENGTH_W-1:0] gear_count_t;
  typedef logic [TIM_COUNT_W-1:0] lock_count_t;
  typedef logic [PULSE_W-1:0] pulse_t;
  typedef logic signed [LOAD_PHASE_W-1:0] load_phase_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [TED_W:0] shifted_t;

  localparam wide_t INTEG_MAX = wide_t'({1'b0, {(INTEG_W - 1) {1'b1}}});
  localparam wide_t INTEG_MIN = -INTEG_MAX - 1;
  localparam wide_t FREQ_MAX = wide_t'({1'b0, {(FREQ_W - 1) {1'b1}}});
  localparam wide_t FREQ_MIN = -FREQ_MAX - 1;
  localparam gear_t LAST_GEAR = gear_t'(TIM_GEARS - 1);
  localparam shifted_t ERROR_MAX = shifted_t'(2 ** (TED_W - 1) - 1);

  // Decision-directed mean and offset: 4 fractional bits below the error unit
  localparam int unsigned MEAN_F = 4;
  localparam int unsigned MEAN_W = TED_W + MEAN_F;
  localparam int unsigned MEAN_SUM_W = MEAN_W + 2;

  typedef logic signed [MEAN_W-1:0] mean_t;
  typedef logic signed [MEAN_SUM_W-1:0] mean_sum_t;


  // Detectors
  logic pilot_valid;
  ted_t pilot;
  logic pilot_s2;
  logic pilot_used;
  logic pilot_hold;
  logic s2_seen_q;
  shifted_t shifted;
  shifted_t clip_limit;
  ted_t pilot_error;
  logic dd_valid;
  ted_t dd;
  logic dd_active;

  // Decision-directed error, mean and offset
  shifted_t dd_biased_sum;
  ted_t dd_biased;
  shifted_t dd_corrected_sum;
  ted_t dd_error;
  ted_t offset_whole;
  mean_t mean_q;
  logic mean_primed_q;
  mean_t mean_scaled;
  mean_sum_t mean_step;
  mean_t mean_next;
  mean_t offset_q;
  mean_t pilot_scaled;
  mean_sum_t offset_limit;
  mean_sum_t offset_sum;
  mean_t offset_next;

  // Loop state
  logic closed;
  logic closed_q;
  logic closing;
  freq_word_t coarse_q;
  logic coarse_fresh_q;
  freq_word_t seed;
  freq_word_t seeded;

  // Error selection
  logic usable;
  logic pilot_take;
  logic hold_take;
  logic first_take;
  logic dd_ready;
  ted_t dd_ready_value;
  logic dd_wait_q;
  ted_t dd_wait_value_q;
  logic held;
  logic held_q;
  logic zero_take;
  logic take;
  ted_t take_value;
  loop_gain_t gain;

  // Gears
  gear_t first_gear;
  gear_t gear_now;
  gear_count_t gear_count_now;
  gear_count_t gear_count_next;
  gear_t gear_q;
  gear_count_t gear_count_q;
  logic gear_done;

  // Loop filter
  wide_t scaled;
  logic term_valid_q;
  wide_t prop_q;
  wide_t integ_step_q;
  logic integ_valid_q;
  wide_t prop_held_q;
  integ_t integ_q;
  wide_t integ_sum;
  wide_t freq_sum;
  freq_word_t freq_q;

  // Phase pulse
  logic load;
  logic [TIM_LOAD_LENGTH_W-1:0] load_length;
  load_phase_t load_phase;
  pulse_t pulse_q;
  delta_t delta_q;
  wide_t pulse_sum;
  freq_word_t freq_out;

  // Lock detector
  ted_mag_t magnitude;
  logic [TIM_THRESH_W:0] magnitude_limit;
  ted_mag_t magnitude_used;
  logic gear_last;
  avg_t avg_q;
  avg_diff_t avg_diff;
  logic primed_q;
  logic check_q;
  lock_count_t below_q;
  lock_count_t above_q;
  logic lock_q;
  logic lock_seen_q;
  logic lost_q;
  ted_mag_t avg_whole;

  function automatic integ_t saturate_integ(wide_t value);
    if (value > INTEG_MAX) return integ_t'(INTEG_MAX);
    if (value < INTEG_MIN) return integ_t'(INTEG_MIN);
    return integ_t'(value);
  endfunction

  function automatic freq_word_t saturate_freq(wide_t value);
    if (value > FREQ_MAX) return freq_word_t'(FREQ_MAX);
    if (value < FREQ_MIN) return freq_word_t'(FREQ_MIN);
    return freq_word_t'(value);
  endfunction

  function automatic ted_t saturate_error(shifted_t value);
    if (value > ERROR_MAX) return ted_t'(ERROR_MAX);
    if (value < -ERROR_MAX) return ted_t'(-ERROR_MAX);
    return ted_t'(value);
  endfunction

  // Saturating count of consecutive errors
  function automatic lock_count_t count_up(lock_count_t value);
    return value == '1 ? value : value + 1'b1;
  endfunction

  // A count register of 0 acts as 1
  function automatic logic count_reached(lock_count_t value, lock_count_t limit);
    return {1'b0, value} + 1'b1 >= {1'b0, limit};
  endfunction

  qph_timing_ted u_ted (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .smp_valid_i(smp_valid_i),
      .smp_i      (smp_i),
      .smp_tag_i  (smp_tag_i),
      .lag_i      (main_lag_i),
      .ted_valid_o(pilot_valid),
      .ted_o      (pilot),
      .ted_s2_o   (pilot_s2)
  );

  // Use S1 errors with the gear gains only when enabled. One S1 a block is 14
  // times as far apart as the S2 pilots, so gains set for S2 make an S1-only
  // loop unstable at full size.
  assign pilot_used = pilot_valid && (pilot_s2 || cfg_i.pilot_s1);

  // Hold block timing on S1 errors with their own gains while no S2 error has
  // arrived since the last S1 or the closing, which is while the partner
  // sends S1 only
  assign pilot_hold = pilot_valid && !pilot_s2 && !cfg_i.pilot_s1 && !s2_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_seen_q <= 1'b0;
    end else if (closing) begin
      s2_seen_q <= 1'b0;
    end else if (pilot_valid) begin
      s2_seen_q <= pilot_s2;
    end
  end

  // Settle where the pilot-aided error equals TED_OFFSET, and limit an error in
  // use to the detector's linear range. A limit of 0 acts as 8191. A hold error
  // keeps the full range, because it is the only error of a block and the
  // phase may have moved far since the closing.
  assign shifted = shifted_t'(pilot) - shifted_t'(cfg_i.ted_offset);
  assign clip_limit = pilot_hold || cfg_i.pilot_clip == '0 ? ERROR_MAX :
      shifted_t'({1'b0, cfg_i.pilot_clip});
  assign pilot_error = shifted > clip_limit ? ted_t'(clip_limit) :
      (shifted < -clip_limit ? ted_t'(-clip_limit) : ted_t'(shifted));

  // Stop the detector in a hold, so it restarts its sum on release
  assign dd_active = dd_enable_i && !dd_hold_i;

  qph_timing_dd u_dd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ffe_valid_i(ffe_valid_i),
      .ffe_i      (ffe_i),
      .ffe_tag_i  (ffe_tag_i),
      .enable_i   (dd_active),
      .length_i   (cfg_i.dd_length),
      .shift_i    (cfg_i.dd_shift),
      .dd_valid_o (dd_valid),
      .dd_o       (dd)
  );

  // Add the test bias to every decision-directed error
  assign dd_biased_sum = shifted_t'(dd) + shifted_t'(cfg_i.dd_bias);
  assign dd_biased = saturate_error(dd_biased_sum);

  // Correct it by the offset in Data
  assign offset_whole = ted_t'(offset_q >>> MEAN_F);
  assign dd_corrected_sum = shifted_t'(dd_biased) + shifted_t'(offset_whole);
  assign dd_error = dd_enable_i ? saturate_error(dd_corrected_sum) : dd_biased;

  // Average the decision-directed errors
  assign mean_scaled = mean_t'(dd_biased) <<< MEAN_F;
  assign mean_step = (mean_sum_t'(mean_scaled) - mean_sum_t'(mean_q)) >>> cfg_i.dd_mean;
  assign mean_next = mean_primed_q ? mean_t'(mean_sum_t'(mean_q) + mean_step) : mean_scaled;

  // Track the pilot error minus that mean at every pilot in use, from 0 and
  // within DD_LIMIT. A first offset taken from one pilot would carry that
  // pilot's noise, which exceeds the detector's linear range.
  assign pilot_scaled = mean_t'(pilot_error) <<< MEAN_F;
  assign offset_limit = mean_sum_t'({cfg_i.dd_limit, {MEAN_F{1'b0}}});
  assign offset_sum = mean_sum_t'(offset_q) +
      ((mean_sum_t'(pilot_scaled) - mean_sum_t'(mean_q) - mean_sum_t'(offset_q)) >>> cfg_i.dd_track);
  assign offset_next = offset_sum > offset_limit ? mean_t'(offset_limit) :
      (offset_sum < -offset_limit ? mean_t'(-offset_limit) : mean_t'(offset_sum));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_q        <= '0;
      mean_primed_q <= 1'b0;
      offset_q      <= '0;
    end else if (!dd_enable_i) begin
      mean_q        <= '0;
      mean_primed_q <= 1'b0;
      offset_q      <= '0;
    end else if (!dd_hold_i) begin
      if (dd_valid) begin
        mean_q        <= mean_next;
        mean_primed_q <= 1'b1;
      end
      if (pilot_used && mean_primed_q) offset_q <= offset_next;
    end
  end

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

  // Keep the latest coarse estimate until a closing uses it.
  // An estimate that arrives in the closing cycle is used by that closing, so
  // it must not stay fresh for a later one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_q       <= '0;
      coarse_fresh_q <= 1'b0;
    end else begin
      if (coarse_freq_valid_i) coarse_q <= coarse_freq_i;
      if (closing) coarse_fresh_q <= 1'b0;
      else if (coarse_freq_valid_i) coarse_fresh_q <= 1'b1;
    end
  end

  always_comb begin
    seed = '0;
    if (coarse_freq_valid_i) seed = coarse_freq_i;
    else if (coarse_fresh_q) seed = coarse_q;
  end

  assign seeded = saturate_freq(wide_t'(freq_q) + wide_t'(seed));

  // Take a pilot error first and hold a decision-directed one for a cycle.
  // Errors during the phase pulse are dropped, because they were measured
  // before the phase moved. In a hold the pilots steer with the gear gains and
  // a decision-directed error still in flight is dropped.
  assign usable = closed && !load && pulse_q == '0;

  assign pilot_take = usable && pilot_used && (!dd_enable_i || dd_hold_i || cfg_i.pilot_in_data);
  assign hold_take = usable && pilot_hold;
  assign first_take = pilot_take || hold_take;
  assign dd_ready = (dd_valid || dd_wait_q) && !dd_hold_i;
  assign dd_ready_value = dd_wait_q ? dd_wait_value_q : dd_error;

  // Take a zero error as a hold begins. The proportional step of the last
  // decision-directed error would otherwise stay in the loop word until the
  // next pilot, 60 times as long as it was meant to at full size.
  assign held = dd_enable_i && dd_hold_i;
  assign zero_take = usable && held && !held_q && !first_take;
  assign take = first_take || (usable && dd_ready) || zero_take;
  assign take_value = first_take ? pilot_error : (zero_take ? '0 : dd_ready_value);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dd_wait_q       <= 1'b0;
      dd_wait_value_q <= '0;
      held_q          <= 1'b0;
    end else begin
      held_q <= held;
      dd_wait_q <= first_take && dd_ready;
      if (first_take && dd_ready) dd_wait_value_q <= dd_ready_value;
    end
  end

  // Start in the first gear with a length, count the pilot errors taken
  always_comb begin
    first_gear = LAST_GEAR;
    if (cfg_i.gear_length[1] != '0) first_gear = gear_t'(1);
    if (cfg_i.gear_length[0] != '0) first_gear = gear_t'(0);
  end

  assign gear_now = closing ? first_gear : gear_q;
  assign gear_count_now = closing ? '0 : gear_count_q;
  assign gear_count_next = gear_count_now + 1'b1;
  assign gear_done = gear_now != LAST_GEAR && gear_count_next == cfg_i.gear_length[gear_now[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_q       <= '0;
      gear_count_q <= '0;
    end else if (!closed) begin
      gear_q       <= '0;
      gear_count_q <= '0;
    end else if (pilot_take && gear_done) begin
      gear_q       <= gear_now == '0 && cfg_i.gear_length[1] != '0 ? gear_t'(1) : LAST_GEAR;
      gear_count_q <= '0;
    end else if (pilot_take) begin
      gear_q       <= gear_now;
      gear_count_q <= gear_count_next;
    end else begin
      gear_q       <= gear_now;
      gear_count_q <= gear_count_now;
    end
  end

  // Scale the error by the gains of its source
  always_comb begin
    gain = cfg_i.dd_gain;
    if (pilot_take) gain = cfg_i.gear[gear_now];
    else if (hold_take) gain = cfg_i.s1_gain;
  end

  assign scaled = wide_t'(take_value) <<< GAIN_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q  <= 1'b0;
      integ_valid_q <= 1'b0;
      prop_q        <= '0;
      integ_step_q  <= '0;
      prop_held_q   <= '0;
    end else begin
      term_valid_q  <= take;
      integ_valid_q <= term_valid_q;
      if (take) begin
        prop_q       <= scaled >>> gain.kp;
        integ_step_q <= scaled >>> gain.ki;
      end
      if (term_valid_q) prop_held_q <= prop_q;
    end
  end

  // Integrate, then add the proportional path
  assign integ_sum = wide_t'(integ_q) + integ_step_q;
  assign freq_sum  = (wide_t'(integ_q) + prop_held_q) >>> INT_F;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      freq_q  <= '0;
    end else if (loop_hold_i) begin
      integ_q <= integ_t'(freq_hold_i) <<< INT_F;
      freq_q  <= freq_hold_i;
    end else if (closing) begin
      integ_q <= integ_t'(seeded) <<< INT_F;
      freq_q  <= seeded;
    end else begin
      if (term_valid_q) integ_q <= saturate_integ(integ_sum);
      if (integ_valid_q) freq_q <= saturate_freq(freq_sum);
    end
  end

  // Load the coarse phase as a frequency pulse after the closing
  assign load = closing && coarse_freq_valid_i && cfg_i.phase_load_enable;
  assign load_length = cfg_i.phase_load_length < TIM_LOAD_LENGTH_W'(MIN_LOAD_LENGTH) ?
      TIM_LOAD_LENGTH_W'(MIN_LOAD_LENGTH) : cfg_i.phase_load_length;
  assign load_phase = LOAD_PHASE_W'(coarse_phase_i) + LOAD_PHASE_W'(cfg_i.phase_offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_q <= '0;
      delta_q <= '0;
    end else if (!closed) begin
      pulse_q <= '0;
    end else if (load) begin
      pulse_q <= pulse_t'(1) << load_length;
      delta_q <= -(DELTA_W'(load_phase) <<< (PULSE_SHIFT - 32'(load_length)));
    end else if (pulse_q != '0) begin
      pulse_q <= pulse_q - 1'b1;
    end
  end

  assign pulse_sum = wide_t'(freq_q) + wide_t'(delta_q);
  assign freq_out = closed && pulse_q != '0 ? saturate_freq(pulse_sum) : freq_q;

  // Filter the pilot error magnitude for the lock detector, from the first
  // error after the loop closes. Every magnitude is limited to twice the
  // unlock level, so that one bad pilot cannot take the lock down.
  assign magnitude = pilot_error[TED_W-1] ? ted_mag_t'(-pilot_error) : ted_mag_t'(pilot_error);
  assign magnitude_limit = {cfg_i.unlock_thresh, 1'b0};
  assign magnitude_used = magnitude_limit < (TIM_THRESH_W + 1)'(magnitude) ?
      ted_mag_t'(magnitude_limit) : magnitude;
  assign avg_diff = avg_diff_t'({magnitude_used, {FILTER_SHIFT{1'b0}}}) - avg_diff_t'(avg_q);
  assign avg_whole = ted_mag_t'(avg_q >> FILTER_SHIFT);

  // Let the lock rise only once the pull-in gears are done
  assign gear_last = gear_q == LAST_GEAR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_q    <= '1;
      primed_q <= 1'b0;
      check_q  <= 1'b0;
      below_q  <= '0;
      above_q  <= '0;
      lock_q   <= 1'b0;
    end else if (!closed) begin
      avg_q    <= '1;
      primed_q <= 1'b0;
      check_q  <= 1'b0;
      below_q  <= '0;
      above_q  <= '0;
      lock_q   <= 1'b0;
    end else begin
      check_q <= pilot_used && usable;
      if (pilot_used && usable) begin
        primed_q <= 1'b1;
        if (!primed_q) avg_q <= {magnitude_used, {FILTER_SHIFT{1'b0}}};
        else avg_q <= avg_t'(avg_diff_t'(avg_q) + (avg_diff >>> FILTER_SHIFT));
      end
      if (check_q) begin
        if (avg_whole > cfg_i.unlock_thresh) begin
          below_q <= '0;
          above_q <= count_up(above_q);
          if (count_reached(above_q, cfg_i.unlock_count)) lock_q <= 1'b0;
        end else if (avg_whole < cfg_i.lock_thresh) begin
          above_q <= '0;
          below_q <= count_up(below_q);
          if (count_reached(below_q, cfg_i.lock_count) && gear_last) lock_q <= 1'b1;
        end else begin
          below_q <= '0;
          above_q <= '0;
        end
      end
    end
  end

  // Pulse once after every fall of the lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_seen_q <= 1'b0;
      lost_q      <= 1'b0;
    end else begin
      lock_seen_q <= lock_q;
      lost_q      <= lock_seen_q && !lock_q;
    end
  end

  assign freq_word_o = freq_out;
  assign lock_o      = lock_q;
  assign lock_lost_o = lost_q;
  assign gear_o      = gear_q;
  assign ted_valid_o = pilot_valid;
  assign ted_o       = pilot;
  assign dd_valid_o  = dd_valid;
  assign dd_o        = dd;
  assign dd_offset_o = offset_whole;

  `QPH_ASSERT_KNOWN(a_freq_known, clk_i, rst_ni, {freq_q, lock_q, lost_q, gear_q})
  `QPH_ASSERT(a_hold_word, clk_i, rst_ni, !($past(loop_hold_i) && $past(rst_ni)) || freq_q == $past
              (freq_hold_i))
  `QPH_ASSERT(a_lock_closed, clk_i, rst_ni, !lock_q || $past(closed))
  `QPH_ASSERT_NEVER(a_wait_overrun, clk_i, rst_ni, dd_wait_q && dd_valid)
  `QPH_ASSERT(a_lock_tracking, clk_i, rst_ni, !(lock_q && !$past(lock_q)) || $past(gear_last))
  `QPH_ASSERT(a_offset_cleared, clk_i, rst_ni, $past(dd_enable_i)
              || (mean_q == '0 && offset_q == '0 && !mean_primed_q))
  `QPH_ASSERT(a_offset_held, clk_i, rst_ni, dd_enable_i && dd_hold_i |=> $stable({mean_q, offset_q,
                                                                                  mean_primed_q}))
  `QPH_ASSERT_NEVER(a_hold_takes_no_dd, clk_i, rst_ni,
                    dd_hold_i && take && !first_take && !zero_take)
  `QPH_ASSERT(a_offset_range, clk_i, rst_ni, !$past(dd_enable_i && pilot_used && mean_primed_q)
              || (mean_sum_t'(offset_q) <= $past(offset_limit) && mean_sum_t'(offset_q) >= -$past
              (offset_limit)))
  `QPH_ASSERT_NEVER(
      a_pilot_clip, clk_i, rst_ni,
      pilot_used && (shifted_t'(pilot_error) > clip_limit || shifted_t'(pilot_error) < -clip_limit))
  `QPH_ASSERT_NEVER(a_hold_in_use, clk_i, rst_ni, pilot_hold && pilot_used)
  `QPH_ASSERT_NEVER(a_gear_range, clk_i, rst_ni, gear_q > LAST_GEAR)
  `QPH_ASSERT_NEVER(a_lost_with_lock, clk_i, rst_ni, lost_q && lock_q)

endmodule
