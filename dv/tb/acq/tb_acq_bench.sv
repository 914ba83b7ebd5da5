// Acquisition and timing bench for one block size

module tb_acq_bench
  import qph_pkg::*;
  import qph_acq_pkg::*;
  import qph_channel_dpi::*;
  import tb_acq_pkg::*;
  import qph_model_dpi::*;
#(
    parameter int unsigned CW_PER_SB = 1
) (
    input logic clk,
    input logic enable
);

  import "DPI-C" function real qph_channel_pulse(
    input int  profile,
    input real t
  );

  localparam int BLOCK_LEN = int'(block_len(CW_PER_SB));
  localparam int SB_LEN = int'(SMALL_LEN) + int'(CW_PER_SB) * int'(CW_SYMS);
  localparam int RING = 2048;
  localparam int LEAD = 64;
  localparam int ACF_SPAN = int'(PILOT_LEN) - 1;

  // First sample after reset whose five correlation windows hold no older sample
  localparam int FIRST_PEAK = int'(PILOT_LEN) + 1;

  // Acquisition ports
  logic              rst_n;
  adc_word_t         adc;
  logic              restart;
  thresh_t           thresh;
  lag_t              main_lag;
  miss_limit_t       miss_limit;
  logic              agc_enable;
  gain_t             gain_reg;
  agc_target_t       agc_target;
  logic              smp_valid;
  adc_word_t         smp;
  rx_tag_t           smp_tag;
  gain_t             pga_gain;
  logic              coarse_valid;
  freq_word_t        coarse_freq;
  logic              locked;
  logic              s1_hit;
  logic              s1_miss;
  logic              s1_lost;
  corr_t             peak_value;
  phase_t            coarse_phase;

  // Timing ports, fed by the acquisition or directly by the bench
  logic              direct_mode;
  logic              direct_valid;
  adc_word_t         direct_smp;
  rx_tag_t           direct_tag;
  logic              tim_valid;
  adc_word_t         tim_smp;
  rx_tag_t           tim_tag;
  logic              tim_locked;
  logic              loop_hold;
  freq_word_t        freq_hold;
  timing_cfg_t       cfg;
  logic              dd_enable;
  logic              dd_hold;
  logic              ffe_valid;
  ffe_out_t          ffe_z;
  rx_tag_t           ffe_tag;
  freq_word_t        freq_word;
  logic              lock;
  logic              lock_lost;
  logic        [1:0] gear;
  logic              ted_valid;
  ted_t              ted;
  logic              dd_valid;
  ted_t              dd_value;
  ted_t              dd_offset;

  qph_acq #(
      .CW_PER_SB(CW_PER_SB)
  ) u_acq (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .adc_i              (adc),
      .restart_i          (restart),
      .thresh_i           (thresh),
      .main_lag_i         (main_lag),
      .s1_miss_limit_i    (miss_limit),
      .agc_enable_i       (agc_enable),
      .gain_i             (gain_reg),
      .agc_target_i       (agc_target),
      .smp_valid_o        (smp_valid),
      .smp_o              (smp),
      .smp_tag_o          (smp_tag),
      .pga_gain_o         (pga_gain),
      .coarse_freq_valid_o(coarse_valid),
      .coarse_freq_o      (coarse_freq),
      .locked_o           (locked),
      .s1_hit_o           (s1_hit),
      .s1_miss_o          (s1_miss),
      .s1_lost_o          (s1_lost),
      .peak_o             (peak_value),
      .coarse_phase_o     (coarse_phase)
  );

  assign tim_valid  = direct_mode ? direct_valid : smp_valid;
  assign tim_smp    = direct_mode ? direct_smp : smp;
  assign tim_tag    = direct_mode ? direct_tag : smp_tag;
  assign tim_locked = direct_mode ? 1'b0 : locked;

  qph_timing u_timing (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .smp_valid_i        (tim_valid),
      .smp_i              (tim_smp),
      .smp_tag_i          (tim_tag),
      .ffe_valid_i        (ffe_valid),
      .ffe_i              (ffe_z),
      .ffe_tag_i          (ffe_tag),
      .dd_enable_i        (dd_enable),
      .dd_hold_i          (dd_hold),
      .locked_i           (tim_locked),
      .coarse_freq_valid_i(coarse_valid),
      .coarse_freq_i      (coarse_freq),
      .coarse_phase_i     (coarse_phase),
      .loop_hold_i        (loop_hold),
      .freq_hold_i        (freq_hold),
      .main_lag_i         (main_lag),
      .cfg_i              (cfg),
      .freq_word_o        (freq_word),
      .lock_o             (lock),
      .lock_lost_o        (lock_lost),
      .gear_o             (gear),
      .ted_valid_o        (ted_valid),
      .ted_o              (ted),
      .dd_valid_o         (dd_valid),
      .dd_o               (dd_value),
      .dd_offset_o        (dd_offset)
  );

  // Case settings
  string       test_name;
  string       mode;
  int          profile;
  real         snr;
  int unsigned seed;
  int          taps;

  // Pilot sequences and the S1 autocorrelation
  bit          s1_bits             [];
  bit          s2_bits             [];
  int          s1_acf              [-ACF_SPAN:ACF_SPAN];

  // Transmit schedule, generated ahead of the channel
  longint      gen_count;
  int          gen_pos;
  longint      gen_block;
  longint      slip_at;
  bit          slip_skip;
  longint      s1_off_first;
  longint      s1_off_last;
  int          tx_dac              [RING              ];
  int          tx_pos              [RING              ];
  longint      tx_blk              [RING              ];

  // Channel and sample history
  int          chan;
  longint      pushed;
  longint      driven;
  int          adc_hist            [RING              ];
  real         instant_hist        [RING              ];

  // Expected alignment: sample i carries tx symbol i - peak_lag + main_lag
  int          peak_lag;
  int          peak_alt;
  bit          peak_known;
  bit          check_tags;
  bit          tags_stale;
  bit          valid_seen;

  // EVENTS, by transmit block
  longint      hit_blocks          [$                 ];
  longint      hit_samples         [$                 ];
  longint      miss_blocks         [$                 ];
  longint      lost_blocks         [$                 ];
  longint      detect_blocks       [$                 ];
  longint      lock_blocks         [$                 ];
  int          coarse_values       [$                 ];
  longint      tag_checks;
  longint      phase_checks;
  longint      phase_due;
  int          phase_expected;
  longint      smp_checks;
  bit          prev_smp_valid;
  bit          prev_locked;

  // Timing reference
  int          ref_ted_q           [$                 ];
  bit          ref_s1_q            [$                 ];
  bit          ted_s1;
  longint      ref_edge_q          [$                 ];
  longint      edges;
  longint      hit_cycle;
  longint      ted_checks;
  real         ted_sum;
  int          ted_count;
  bit          hist_valid          [2                 ];
  rx_tag_t     hist_tag            [2                 ];
  int          hist_smp            [2                 ];
  bit          hist_cont;
  longint      acc_early;
  longint      acc_main;
  longint      acc_late;
  longint      acc_energy;
  bit          acc_clean;

  // Loop reference
  longint      model_integ;
  int          model_freq;
  bit          model_closed;
  int          model_coarse;
  bit          model_fresh;
  bit          model_term_valid;
  bit          model_integ_valid;
  longint      model_prop;
  longint      model_step;
  longint      model_prop_held;
  bit          model_wait;
  int          model_wait_value;
  bit          model_s2_seen;
  int          model_mean;
  bit          model_mean_primed;
  int          model_offset;
  int          model_gear;
  int          model_gear_count;
  int          model_pulse;
  longint      model_delta;
  int          model_avg;
  bit          model_primed;
  bit          model_check;
  int          model_below;
  int          model_above;
  bit          model_lock;
  bit          model_lock_seen;
  bit          model_lost;
  longint      loop_checks;
  longint      s1_dropped;
  longint      errors_clipped;
  longint      hold_taken;
  longint      offset_updates;
  bit          model_held;
  longint      lock_falls;
  longint      lost_pulses;
  int          gear_seen;
  bit          pulse_seen;

  // Precoder of the bench transmitter and FFE on the timing unit's input
  bit          thp_on;
  int          thp_taps            [16                ];
  int          thp_hist            [16                ];
  int          ffe_taps            [16                ];
  int          ffe_delay;
  bit          ffe_in_valid        [32                ];
  int          ffe_in_smp          [32                ];
  rx_tag_t     ffe_in_tag          [32                ];
  longint      ffe_in_count;

  // Decision-directed reference
  bit          dd_prev_valid;
  int          dd_prev_z;
  rx_tag_t     dd_prev_tag;
  longint      dd_sum;
  int          dd_pairs;
  int          ref_dd_q            [$                 ];
  longint      ref_dd_edge_q       [$                 ];
  longint      dd_checks;
  real         dd_err_sum;
  int          dd_err_count;

  // Timing error against the sampling instant
  bit          measure_timing;
  real         timing_target;
  real         timing_sum;
  real         timing_sq;
  longint      timing_count;
  real         freq_sum;
  real         ted_abs_sum;
  longint      ted_abs_count;
  real         block_sum;
  longint      block_count;
  bit          worst_watch;
  real         worst_from;
  real         worst_since;
  bit          hold_watch;
  int          hold_offset;
  longint      hold_edges;
  longint      hold_moves;
  longint      hold_errors;
  longint      timing_lock_blocks  [$                 ];
  longint      timing_unlock_blocks[$                 ];
  bit          prev_lock;
  longint      freq_count;
  bit          last_error_valid;
  real         last_error;
  longint      agc_due;
  int          agc_expected;
  longint      agc_checks;
  bit          agc_rule_check;

  // C model of the loop, fed the unit's own inputs
  bit          cmodel_on;
  int          cmodel;
  int          cmodel_cfg          [TIMING_CFG        ];
  longint      cmodel_checks;
  longint      cmodel_mismatches;
  longint      cmodel_ted_checks;
  longint      cmodel_dd_checks;
  longint      cmodel_both;
  int          cmodel_offset_due;
  int          cmodel_float;
  real         float_gap_sum;
  real         float_gap_max;
  longint      float_gap_count;

  // C model of the acquisition, fed the unit's own inputs
  bit          acqmodel_on;
  bit          acq_prev_valid;
  int          acqmodel;
  int          acqmodel_float;
  longint      acqmodel_cycles;
  longint      acqmodel_mismatches;
  longint      acqmodel_hits;
  longint      acqmodel_tags;
  longint      acqmodel_gain_steps;
  longint      acqmodel_coarse;
  int          acqmodel_gain_seen;
  real         acq_gain_gap_max;
  real         acq_phase_gap_max;
  real         acq_freq_gap_max;

  longint      cycle;
  longint      max_cycles;
  bit          verbose;
  int          errors;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors >= 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check(bit condition, string msg);
    if (!condition) fail(msg);
  endfunction

  function automatic real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real pulse(real t);
    return qph_channel_pulse(profile, t);
  endfunction

  // Build and check the pilot sequences
  function automatic void init_pilots();
    int unsigned first_word;
    spec_lfsr(int'(S1_LFSR_LEN), int'(S1_LFSR_TAP), int'(S1_LFSR_SEED), int'(PILOT_LEN), s1_bits);
    spec_lfsr(int'(S2_LFSR_LEN), int'(S2_LFSR_TAP), int'(S2_LFSR_SEED), int'(NUM_S2 * PILOT_LEN),
              s2_bits);
    first_word = 0;
    for (int i = 0; i < 32; i++) first_word = (first_word << 1) | int'(s1_bits[i]);
    check(first_word == S1_CHECK, $sformatf(
          "S1 starts %08x, specification gives %08x", first_word, S1_CHECK));
    for (int lag = -int'(PILOT_LEN) + 1; lag < int'(PILOT_LEN); lag++) begin
      s1_acf[lag] = 0;
      for (int i = 0; i < int'(PILOT_LEN); i++) begin
        if (i + lag >= 0 && i + lag < int'(PILOT_LEN)) begin
          s1_acf[lag] += (s1_bits[i] ? -1 : 1) * (s1_bits[i+lag] ? -1 : 1);
        end
      end
    end
  endfunction

  // DAC word at a block position
  function automatic int symbol_at(int pos, longint blk);
    int sb;
    int offset;
    int active;
    bit negative;
    sb = pos / SB_LEN;
    offset = pos % SB_LEN;
    if (offset < int'(SMALL_LEN)) begin
      if (offset < int'(GUARD_LEN) || offset >= int'(GUARD_LEN + PILOT_LEN)) return 0;
      active = offset - int'(GUARD_LEN);
      if (sb == 0) begin
        if (blk >= s1_off_first && blk <= s1_off_last) return 0;
        negative = s1_bits[active];
      end else if (mode == "s1only") begin
        return 0;
      end else if (sb % 2 == 1) begin
        negative = $urandom_range(1) != 0;
      end else begin
        active += (sb - 2) / 2 * int'(PILOT_LEN);
        negative = s2_bits[active];
      end
      return negative ? -PILOT_AMP : PILOT_AMP;
    end
    if (mode == "s1only") return 0;
    if (!thp_on) return 16 * (2 * int'($urandom_range(15)) - 15);
    if (offset == int'(SMALL_LEN)) thp_hist = '{default: 0};
    return precode(16 * (2 * int'($urandom_range(15)) - 15));
  endfunction

  // Precode a data symbol in 1/16 symbol, feeding back the wrapped output
  function automatic int precode(int value);
    longint feedback;
    int x;
    feedback = 0;
    for (int i = 0; i < 16; i++) feedback += longint'(thp_taps[i]) * thp_hist[i];
    x = value - int'((feedback + (64'sd1 <<< 10)) >>> 11);
    x = ((x + 256) % 512 + 512) % 512 - 256;
    for (int i = 15; i > 0; i--) thp_hist[i] = thp_hist[i-1];
    thp_hist[0] = x;
    return x;
  endfunction

  function automatic void generate_symbol();
    int slot;
    slot = int'(gen_count % RING);
    tx_blk[slot] = gen_block;
    if (gen_count == slip_at && !slip_skip) begin
      tx_dac[slot] = 0;
      tx_pos[slot] = -1;
    end else begin
      if (gen_count == slip_at) begin
        gen_pos++;
        if (gen_pos == BLOCK_LEN) begin
          gen_pos = 0;
          gen_block++;
        end
      end
      tx_dac[slot] = symbol_at(gen_pos, gen_block);
      tx_pos[slot] = gen_pos;
      gen_pos++;
      if (gen_pos == BLOCK_LEN) begin
        gen_pos = 0;
        gen_block++;
      end
    end
    gen_count++;
  endfunction

  // Transmit index of the symbol whose main cursor a sample carries
  function automatic longint tx_index_of(longint sample);
    return sample - longint'(peak_lag) + longint'(main_lag);
  endfunction

  function automatic bit tx_known(longint index);
    return index >= 0 && index < gen_count && index >= gen_count - RING;
  endfunction

  // Predict the correlation peak from the pulse and the S1 autocorrelation
  function automatic void predict_peak(real phase);
    real best;
    real second;
    int  best_lag;
    int  second_lag;
    int  low;
    int  high;
    low = $rtoi($floor(-phase)) - 2;
    high = low + taps + 4;
    best = -1.0e9;
    second = -1.0e9;
    best_lag = 0;
    second_lag = 0;
    for (int k = low; k <= high; k++) begin
      real value;
      value = 0.0;
      for (int d = low; d <= high; d++) begin
        if (k - d > -int'(PILOT_LEN) && k - d < int'(PILOT_LEN))
          value += pulse(d + phase) * s1_acf[k-d];
      end
      if (value > best) begin
        second = best;
        second_lag = best_lag;
        best = value;
        best_lag = k;
      end else if (value > second) begin
        second = value;
        second_lag = k;
      end
    end
    peak_lag   = best_lag;
    peak_alt   = (best - second < 0.1 * best) ? second_lag : best_lag;
    peak_known = peak_alt == peak_lag;
    $display("  phase %0.3f: peak expected at lag %0d%s", phase, best_lag,
             peak_known ? "" : $sformatf(" or %0d (within 10%%)", second_lag));
  endfunction

  // Phase where h(m - 1) equals h(m + 1) around the main cursor
  function automatic real ted_zero();
    return ted_point(0.0);
  endfunction

  // Phase where (h(m - 1) - h(m + 1)) / h(m) reads a level, pilot sidelobes
  // neglected
  function automatic real ted_point(real level);
    real low;
    real high;
    real mid;
    low  = real'(main_lag) - (level < 0.0 ? 1.0 : 0.5);
    high = real'(main_lag) + 0.9;
    for (int n = 0; n < 40; n++) begin
      mid = 0.5 * (low + high);
      if (pulse(mid - 1.0) - pulse(mid + 1.0) - level * pulse(mid) < 0.0) low = mid;
      else high = mid;
    end
    return 0.5 * (low + high);
  endfunction

  // ---------------------------------------------------------------------------
  // Pull-in and lock detector checks

  // Every loop register at its reset value, which the pull-in and lock bounds
  // of the specification assume
  function automatic void reset_settings();
    cfg = timing_cfg_reset(CW_PER_SB);
    override_cfg();
    $display("  loop registers at reset: gears %0d/%0d, %0d/%0d, %0d/%0d, lengths %0d and %0d, TED_OFFSET %0d",
             cfg.gear[0].kp, cfg.gear[0].ki, cfg.gear[1].kp, cfg.gear[1].ki, cfg.gear[2].kp, cfg.gear[2].ki,
             cfg.gear_length[0], cfg.gear_length[1], int'($signed(cfg.ted_offset)));
  endfunction

  // Delay of the model where the mean pilot-aided error of the S2 pilots
  // reads TED_OFFSET, as a pulse position
  function automatic real model_reference();
    real reference;
    reference = qph_dpi_timing_reference(profile, int'($signed(cfg.ted_offset)));
    check(reference == reference, "no timing reference from the model");
    return reference;
  endfunction

  // Timing error of every sample from the first rise of lock_o in a run on,
  // and the gear at every rise
  bit          after_lock_watch;
  bit          after_lock_seen;
  bit          after_lock_prev;
  real         after_lock_worst;
  longint      after_lock_samples;
  longint      after_lock_beyond;
  real         after_lock_bound;
  int          rise_gears          [$];

  function automatic void after_lock_clear();
    after_lock_seen = 1'b0;
    after_lock_prev = 1'b0;
    after_lock_worst = 0.0;
    after_lock_samples = 0;
    after_lock_beyond = 0;
    rise_gears.delete();
  endfunction

  function automatic void watch_after_lock();
    real size;
    if (!after_lock_watch) return;
    if (lock && !after_lock_prev) begin
      after_lock_seen = 1'b1;
      rise_gears.push_back(int'(gear));
    end
    after_lock_prev = lock;
    if (!after_lock_seen || !last_error_valid) return;
    size = last_error < 0.0 ? -last_error : last_error;
    after_lock_samples++;
    if (size > after_lock_worst) after_lock_worst = size;
    if (size > after_lock_bound) begin
      after_lock_beyond++;
      if (after_lock_beyond <= 5)
        $display("  sample %0d: timing error %0.4f symbol after timing lock", driven - ACQ_LAT, last_error);
    end
  endfunction

  // One bad pilot: the ADC words of one S2 window carry the pilot with
  // echoes of opposite sign one symbol on either side, so that the detector
  // reads near the largest error that it accepts (about 1.9 main cursors,
  // from the sidelobes of S2 at lag 2)
  localparam int BAD_LEVEL = 6144;
  longint      bad_first;
  int          bad_pilot;
  int          bad_sign;
  real         bad_gain;
  int          bad_large;
  longint      tagged_index;
  int          tagged_pos;

  // Keep the tag of the last tagged sample, which places the bad window
  function automatic void watch_bad_pilot();
    if (smp_valid) begin
      tagged_index = driven - ACQ_LAT;
      tagged_pos = pos_of_tag(smp_tag);
    end
    if (bad_first >= 0 && ted_valid && (int'(ted) >= BAD_LEVEL || int'(ted) <= -BAD_LEVEL)) bad_large++;
  endfunction

  // First sample of the next window of S2 bad_pilot, tagged 15 + m
  function automatic longint bad_window_start();
    int target;
    int ahead;
    target = (2 * bad_pilot + 2) * SB_LEN + int'(GUARD_LEN) - 1 + int'(main_lag);
    ahead = ((target - tagged_pos) % BLOCK_LEN + BLOCK_LEN) % BLOCK_LEN;
    return tagged_index + longint'(ahead);
  endfunction

  // Level of symbol i of the bad pilot, 0 outside the sequence
  function automatic real s2_level(int i);
    bit negative;
    int index;
    if (i < 0 || i >= int'(PILOT_LEN)) return 0.0;
    index = bad_pilot * int'(PILOT_LEN) + i;
    negative = s2_bits[index];
    if (negative) return -1.0;
    return 1.0;
  endfunction

  function automatic int bad_word(longint sample, int word);
    int i;
    real value;
    if (bad_first < 0 || sample < bad_first || sample > bad_first + int'(PILOT_LEN) + 1) return word;
    i = int'(sample - bad_first) - 1;
    value = s2_level(i) + real'(bad_sign) * 1.1 * (s2_level(i + 1) - s2_level(i - 1));
    return int'(value * bad_gain);
  endfunction

  // Start a fresh channel and transmit stream, then reset the units
  task automatic begin_run(real phase, real ppm, int first_pos, int reset_cycles = 4);
    if (chan != 0) qph_chan_free(chan);
    chan = qph_chan_create(profile, snr, int'(seed), phase, ppm);
    check(chan != 0, "channel not created");
    seed = seed * 1103515245 + 12345;
    gen_count = 0;
    gen_pos = first_pos;
    gen_block = 0;
    pushed = 0;
    driven = 0;
    tags_stale = 1'b0;
    valid_seen = 1'b0;
    hit_blocks.delete();
    hit_samples.delete();
    miss_blocks.delete();
    lost_blocks.delete();
    detect_blocks.delete();
    lock_blocks.delete();
    timing_lock_blocks.delete();
    timing_unlock_blocks.delete();
    coarse_values.delete();
    predict_peak(phase);
    rst_n = 1'b0;
    repeat (reset_cycles) tick();
    rst_n = 1'b1;
  endtask

  // Feed the channel, pull one sample and drive it
  function automatic void drive();
    real instant;
    int  sample;
    int  slot;
    instant = qph_chan_instant(chan);
    while (real'(pushed) <= instant + 1.0 || pushed <= driven) begin
      while (gen_count <= pushed + LEAD || gen_count <= driven + LEAD) generate_symbol();
      qph_chan_push(chan, tx_dac[pushed%RING]);
      pushed++;
    end
    sample = qph_chan_pull(chan, int'(freq_word), int'(pga_gain));
    sample = bad_word(driven, sample);
    slot = int'(driven % RING);
    adc_hist[slot] = sample;
    instant_hist[slot] = instant;
    adc = adc_word_t'(sample);
    if (direct_mode) begin
      direct_valid = tx_pos[slot] >= 0;
      direct_smp   = adc_word_t'(sample);
      direct_tag   = tag_at(tx_pos[slot] < 0 ? 0 : tx_pos[slot], int'(CW_PER_SB));
    end
    driven++;
  endfunction

  // Check the tagged samples and collect events
  function automatic void observe();
    longint out_index;
    longint index;
    int slot;
    rx_tag_t expected;
    out_index = driven - ACQ_LAT;
    if (out_index < 0) return;
    slot = int'(out_index % RING);
    if (int'(smp) != adc_hist[slot])
      fail($sformatf("smp_o %0d, sample %0d was %0d", smp, out_index, adc_hist[slot]));
    smp_checks++;
    if (!smp_valid) tags_stale = 1'b0;

    // Settle an ambiguous peak on the first tagged sample
    if (smp_valid && !valid_seen && check_tags) begin
      valid_seen = 1'b1;
      if (!peak_known) begin
        for (int pick = 0; pick < 2; pick++) begin
          int lag;
          lag   = pick == 0 ? peak_lag : peak_alt;
          index = out_index - lag + int'(main_lag);
          if (tx_known(
                  index
              ) && tx_pos[int'(index%RING)] >= 0 && tag_at(
                  tx_pos[int'(index%RING)], int'(CW_PER_SB)
              ) == smp_tag) begin
            peak_lag   = lag;
            peak_known = 1'b1;
            $display("  peak found at lag %0d", lag);
            break;
          end
        end
        check(peak_known, $sformatf(
              "first tag (%s) matches neither expected peak", tag_text(smp_tag)));
      end
    end
    index = tx_index_of(out_index);

    if (smp_valid && check_tags && !tags_stale && peak_known) begin
      if (!tx_known(index)) begin
        fail($sformatf("tagged sample %0d has no transmit symbol", out_index));
      end else if (tx_pos[int'(index%RING)] >= 0) begin
        expected = tag_at(tx_pos[int'(index%RING)], int'(CW_PER_SB));
        if (smp_tag != expected) begin
          fail(
              $sformatf(
              "sample %0d tag (%s), expected (%s)", out_index, tag_text(smp_tag), tag_text(expected)
              ));
        end
        tag_checks++;
      end
    end

    // EVENTS in the block of the sample that leaves
    if (tx_known(index)) begin
      longint blk;
      blk = tx_blk[int'(index%RING)];
      if (smp_valid && !prev_smp_valid) detect_blocks.push_back(blk);
      if ((smp_valid && !prev_smp_valid) || s1_hit) check_peak(out_index);
      if (locked && !prev_locked) begin
        lock_blocks.push_back(blk);
        check(cycle - hit_cycle == LOCK_LAT, $sformatf(
              "locked_o %0d cycles after the confirming S1", cycle - hit_cycle));
      end
      if (lock && !prev_lock) timing_lock_blocks.push_back(blk);
      if (!lock && prev_lock) timing_unlock_blocks.push_back(blk);
      if (s1_hit) begin
        hit_blocks.push_back(blk);
        hit_samples.push_back(out_index);
        hit_cycle = cycle;
      end
      if (s1_miss) miss_blocks.push_back(blk);
      if (s1_lost) lost_blocks.push_back(blk);
      if ((s1_hit || s1_miss) && check_tags && !tags_stale) begin
        check(smp_tag.kind == SB_S1 && int'(smp_tag.sym) == int'(S1_LAST_SYM) + int'(main_lag),
              $sformatf("S1 check at tag (%s)", tag_text(smp_tag)));
      end
    end
    if (coarse_valid) coarse_values.push_back(int'(coarse_freq));
    if (phase_due == cycle) begin
      check(coarse_phase == phase_t'(phase_expected), $sformatf(
            "coarse_phase_o %0d, expected %0d", coarse_phase, phase_expected));
      phase_checks++;
    end
    prev_smp_valid = smp_valid;
    prev_locked = locked;
    prev_lock = lock;

    // Sampling instant of the main cursor against the loop's target
    if (smp_valid && tx_known(index)) last_error_valid = timing_error(slot, last_error);
    else last_error_valid = 1'b0;
    if (measure_timing && locked && lock && out_index % 97 == 0 && last_error_valid) begin
      timing_sum += last_error;
      timing_sq += last_error * last_error;
      timing_count++;
      freq_sum += real'(freq_word);
      freq_count++;
    end

    // Phase of every 97th sample for the block means and the worst deviation
    if (locked && out_index % 97 == 0 && last_error_valid) begin
      block_sum += last_error;
      block_count++;
      if (worst_watch) begin
        real gap;
        gap = last_error + timing_target - worst_from;
        if (gap < 0.0) gap = -gap;
        if (gap > worst_since) worst_since = gap;
      end
    end

    watch_after_lock();
    watch_bad_pilot();

    // AGC step of the specification, due two cycles after the S1 hit
    if (agc_due == cycle) begin
      check(int'(pga_gain) == agc_expected, $sformatf(
            "pga_gain_o %0d, AGC reference %0d", pga_gain, agc_expected));
      agc_checks++;
    end
    if (s1_hit && agc_enable && agc_rule_check) begin
      agc_expected = agc_reference(int'(pga_gain), window_energy(out_index));
      agc_due = cycle + 2;
    end
  endfunction

  // Sampling instant of the tagged sample against the loop's target
  function automatic bit timing_error(int slot, output real error);
    real instant;
    longint nearest;
    int offset;
    instant = instant_hist[slot];
    nearest = longint'($rtoi($floor(instant - timing_target + 0.5)));
    error   = 0.0;
    if (!tx_known(nearest) || tx_pos[int'(nearest%RING)] < 0) return 1'b0;
    offset = pos_of_tag(smp_tag) - tx_pos[int'(nearest%RING)];
    if (offset > BLOCK_LEN / 2) offset -= BLOCK_LEN;
    if (offset < -BLOCK_LEN / 2) offset += BLOCK_LEN;
    error = instant - real'(nearest + offset) - timing_target;
    return 1'b1;
  endfunction

  // Energy of the 128 samples that end at a sample
  function automatic longint window_energy(longint last);
    longint sum;
    sum = 0;
    for (int i = 0; i < int'(PILOT_LEN); i++) begin
      int sample;
      sample = adc_hist[int'((last-int'(PILOT_LEN)+1+i)%RING)];
      sum += sample * sample;
    end
    return sum;
  endfunction

  // Piecewise-linear logarithm in 1/16 octave
  function automatic int log16(longint value);
    int k;
    if (value <= 0) return 0;
    k = 0;
    while ((value >> (k + 1)) != 0) k++;
    return 16 * k + int'((value * 16) >> k) - 16;
  endfunction

  function automatic int agc_reference(int gain_word, longint energy);
    int delta;
    int step;
    longint target;
    target = 128 * longint'(agc_target) * longint'(agc_target);
    delta = log16(target) - log16(energy);
    step = (3 * delta) >>> 2;
    if (step >= -1 && step <= 1) step = 0;
    if (step > 24) step = 24;
    if (step < -24) step = -24;
    gain_word += step;
    if (gain_word < 0) gain_word = 0;
    if (gain_word > 255) gain_word = 255;
    return gain_word;
  endfunction

  // Correlation with S1 of the 128 samples that end at a sample
  function automatic int correlation(longint last);
    int sum;
    sum = 0;
    for (int i = 0; i < int'(PILOT_LEN); i++) begin
      sum += (s1_bits[i] ? -1 : 1) * adc_hist[int'((last-int'(PILOT_LEN)+1+i)%RING)];
    end
    return sum;
  endfunction

  // Peak value now, and the coarse phase of the same peak PHASE_LAT cycles later
  function automatic void check_peak(longint index);
    int peak;
    int early;
    int late;
    int sidelobe;
    int neighbour;
    int quotient;
    peak  = correlation(index);
    early = correlation(index - 1);
    late  = correlation(index + 1);
    check(int'(peak_value) == peak, $sformatf("peak_o %0d, correlation %0d", peak_value, peak));
    sidelobe = (peak * s1_acf[1]) >>> 7;
    early -= sidelobe;
    late -= sidelobe;
    neighbour = late > early ? late : early;
    if (neighbour < 0) neighbour = 0;
    if (neighbour > peak) neighbour = peak;
    quotient = (32 * neighbour) / (peak + neighbour);
    phase_expected = late > early ? quotient : -quotient;
    phase_due = cycle + PHASE_LAT;
  endfunction

  function automatic int pos_of_tag(rx_tag_t tag);
    int pos;
    pos = int'(tag.sb_index) * SB_LEN + int'(tag.sym);
    if (tag.kind == SB_DATA) pos += int'(SMALL_LEN);
    return pos;
  endfunction

  // Check and drive every sample in a process of its own, so that the case
  // tasks, which wait for it in tick, do not carry the per-sample code inline
  bit   running = 1'b0;
  event ticked;

  always @(negedge clk) begin
    if (running) begin
      cycle++;
      if (cycle > max_cycles) begin
        $display("ERROR: watchdog expired after %0d cycles", cycle);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end
      observe();
      drive();
      ->ticked;
    end
  end

  task automatic tick();
    @(ticked);
  endtask

  task automatic run(longint cycles);
    repeat (cycles) tick();
  endtask

  // Run until a transmit sample index has been driven
  task automatic run_to(longint index);
    while (driven < index) tick();
  endtask

  // Timing detector reference on the stream the timing unit sees
  function automatic void ted_reference(bit valid, int sample, rx_tag_t tag);
    int first;
    int last;
    int sym;
    int sign;
    int index;
    bit cont;
    bit present;
    first = int'(PILOT_FIRST) + 1 + int'(main_lag);
    last = int'(S1_LAST_SYM) + 1 + int'(main_lag);
    sym = int'(tag.sym);
    cont = valid && hist_valid[0] && sym == int'(hist_tag[0].sym) + 1 &&
        tag.kind == hist_tag[0].kind &&
        tag.small_index == hist_tag[0].small_index;
    if (valid && (tag.kind == SB_S1 || tag.kind == SB_S2) && sym >= first && sym <= last) begin
      index = sym - first;
      if (tag.kind == SB_S1) begin
        sign = s1_bits[index] ? -1 : 1;
      end else begin
        index += int'(tag.small_index) * int'(PILOT_LEN);
        sign = s2_bits[index] ? -1 : 1;
      end
      if (sym == first) begin
        acc_clean  = cont && hist_cont;
        acc_late   = 0;
        acc_main   = 0;
        acc_early  = 0;
        acc_energy = 0;
      end else begin
        acc_clean = acc_clean && cont;
      end
      acc_late += sign * sample;
      acc_main += sign * hist_smp[0];
      acc_early += sign * hist_smp[1];
      acc_energy += hist_smp[0] * hist_smp[0];
      present = acc_main * acc_main * 4 >= acc_energy * int'(PILOT_LEN);
      if (sym == last && acc_clean && acc_main > 0 && present) begin
        longint error;
        longint quotient;
        error = acc_early - acc_late;
        quotient = ((error < 0 ? -error : error) * TED_ONE) / acc_main;
        if (quotient > TED_MAX) quotient = TED_MAX;
        ref_ted_q.push_back(error < 0 ? -int'(quotient) : int'(quotient));
        ref_s1_q.push_back(tag.kind == SB_S1);
        ref_edge_q.push_back(edges);
      end
    end
    hist_cont = cont;
    hist_valid[1] = hist_valid[0];
    hist_tag[1] = hist_tag[0];
    hist_smp[1] = hist_smp[0];
    hist_valid[0] = valid;
    hist_tag[0] = tag;
    hist_smp[0] = sample;
  endfunction

  // FFE of the specification on the stream that the timing unit sees, one
  // output per edge for the sample taken 15 edges earlier
  function automatic void ffe_step(bit valid, int sample, rx_tag_t tag);
    int slot;
    longint n;
    longint acc;
    int z;
    slot = int'(ffe_in_count % 32);
    ffe_in_valid[slot] = valid;
    ffe_in_smp[slot] = valid ? sample : 0;
    ffe_in_tag[slot] = tag;
    ffe_in_count++;
    n = ffe_in_count - 16;
    if (n < 0) return;
    acc = 0;
    for (int i = 0; i < 16; i++) begin
      longint k;
      k = n + longint'(ffe_delay) - i;
      if (k >= 0) acc += longint'(ffe_taps[i]) * ffe_in_smp[int'(k%32)];
    end
    z = int'((acc + 32) >>> 6);
    if (z > 8191) z = 8191;
    if (z < -8192) z = -8192;
    ffe_valid <= ffe_in_valid[int'(n%32)];
    ffe_z <= ffe_out_t'(z);
    ffe_tag <= ffe_in_tag[int'(n%32)];
  endfunction

  // Decision-directed detector of the specification on the FFE stream
  function automatic void dd_reference(bit valid, int z, rx_tag_t tag, bit enable);
    bit pair;
    int length;
    pair = enable && valid && dd_prev_valid && tag.kind == SB_DATA &&
        dd_prev_tag.kind == SB_DATA && tag.sb_index == dd_prev_tag.sb_index &&
        int'(tag.sym) == int'(dd_prev_tag.sym) + 1;
    length = int'(cfg.dd_length) < 4 ? 4 : int'(cfg.dd_length);
    if (!enable) begin
      dd_sum   = 0;
      dd_pairs = 0;
    end else if (pair) begin
      int decision;
      int prev_decision;
      decision = 2 * (z >>> 8) + 1;
      prev_decision = 2 * (dd_prev_z >>> 8) + 1;
      dd_sum += longint'(dd_prev_z) * decision - longint'(z) * prev_decision;
      dd_pairs++;
      if (dd_pairs == (1 << length)) begin
        longint value;
        value = dd_sum >>> cfg.dd_shift;
        if (value > TED_MAX) value = TED_MAX;
        if (value < -TED_MAX) value = -TED_MAX;
        ref_dd_q.push_back(int'(value));
        ref_dd_edge_q.push_back(edges);
        dd_sum   = 0;
        dd_pairs = 0;
      end
    end
    dd_prev_valid = valid;
    dd_prev_z = z;
    dd_prev_tag = tag;
  endfunction

  function automatic int sat_freq(longint value);
    if (value > FREQ_LIMIT) return int'(FREQ_LIMIT);
    if (value < -FREQ_LIMIT - 1) return int'(-FREQ_LIMIT - 1);
    return int'(value);
  endfunction

  // Frequency word expected in this cycle
  function automatic int loop_output();
    bit closed;
    closed = tim_locked && !loop_hold;
    if (closed && model_pulse != 0) return sat_freq(longint'(model_freq) + model_delta);
    return model_freq;
  endfunction

  // Loop, gears, phase pulse and lock detector of the specification, one
  // step per clock edge
  function automatic void loop_reference();
    bit closed;
    bit closing;
    bit pilot_take;
    bit dd_ready;
    bit take;
    int dd_ready_value;
    int take_value;
    int seed_word;
    int first_gear;
    int gear_now;
    int gear_count_now;
    int kp;
    int ki;
    int integ_before;
    bit lock_before;
    int avg_before;
    bit loading;
    bit usable;
    bit pilot_used;
    bit pilot_hold;
    bit hold_take;
    bit first_take;
    bit zero_take;
    int pilot_error;
    int limit;
    int dd_biased;
    int dd_error;
    int gear_held;
    closed = tim_locked && !loop_hold;
    closing = closed && !model_closed;
    seed_word = coarse_valid ? int'(coarse_freq) : (model_fresh ? model_coarse : 0);
    gear_held = model_gear;

    // Pilot error in use, S1 only when enabled, measured from the offset and
    // limited. An S1 error with no S2 error since the last S1 or the closing
    // holds the loop with the S1 gains and the full error range.
    pilot_used = ted_valid && (!ted_s1 || cfg.pilot_s1);
    pilot_hold = ted_valid && ted_s1 && !cfg.pilot_s1 && !model_s2_seen;
    limit = cfg.pilot_clip == 0 || pilot_hold ? TED_MAX : int'(cfg.pilot_clip);
    pilot_error = int'(ted) - int'($signed(cfg.ted_offset));
    if (pilot_error > limit) pilot_error = limit;
    if (pilot_error < -limit) pilot_error = -limit;
    if (closed && ted_valid && ted_s1 && !cfg.pilot_s1 && !pilot_hold) s1_dropped++;
    if (closed && (pilot_used || pilot_hold) && pilot_error != int'(ted) - int'($signed(cfg.ted_offset)))
      errors_clipped++;
    if (closing) model_s2_seen = 1'b0;
    else if (ted_valid) model_s2_seen = !ted_s1;

    // Decision-directed error with the test bias, corrected by the offset in Data
    dd_biased = int'(dd_value) + int'($signed(cfg.dd_bias));
    if (dd_biased > TED_MAX) dd_biased = TED_MAX;
    if (dd_biased < -TED_MAX) dd_biased = -TED_MAX;
    dd_error = dd_biased;
    if (dd_enable) begin
      dd_error = dd_biased + (model_offset >>> 4);
      if (dd_error > TED_MAX) dd_error = TED_MAX;
      if (dd_error < -TED_MAX) dd_error = -TED_MAX;
    end

    // Offset from the mean at the start of the cycle, then the mean
    if (!dd_enable) begin
      model_mean = 0;
      model_mean_primed = 1'b0;
      model_offset = 0;
    end else if (!dd_hold) begin
      if (pilot_used && model_mean_primed) begin
        int next;
        next = model_offset + ((16 * pilot_error - model_mean - model_offset) >>> cfg.dd_track);
        if (next > 16 * int'(cfg.dd_limit)) next = 16 * int'(cfg.dd_limit);
        if (next < -16 * int'(cfg.dd_limit)) next = -16 * int'(cfg.dd_limit);
        if (verbose)
          $display("  cycle %0d: offset %0d from pilot error %0d, mean %0d and offset %0d", cycle, next,
                   pilot_error, model_mean, model_offset);
        model_offset = next;
        offset_updates++;
      end
      if (dd_valid) begin
        if (model_mean_primed) model_mean += (16 * dd_biased - model_mean) >>> cfg.dd_mean;
        else model_mean = 16 * dd_biased;
        model_mean_primed = 1'b1;
      end
    end

    // Error taken in this cycle, none from the closing with a phase load to
    // the end of the pulse
    loading = closing && coarse_valid && cfg.phase_load_enable;
    usable = closed && !loading && model_pulse == 0;
    pilot_take = usable && pilot_used && (!dd_enable || dd_hold || cfg.pilot_in_data);
    hold_take = usable && pilot_hold;
    first_take = pilot_take || hold_take;
    if (hold_take) hold_taken++;
    dd_ready = (dd_valid || model_wait) && !dd_hold;
    dd_ready_value = model_wait ? model_wait_value : dd_error;
    // A hold begins with a zero error, which ends the last proportional step
    zero_take = usable && dd_enable && dd_hold && !model_held && !first_take;
    model_held = dd_enable && dd_hold;
    take = first_take || (usable && dd_ready) || zero_take;
    take_value = first_take ? pilot_error : (zero_take ? 0 : dd_ready_value);
    model_wait = first_take && dd_ready;
    if (model_wait) model_wait_value = dd_ready_value;

    // Gear of the error
    first_gear = cfg.gear_length[0] != 0 ? 0 : (cfg.gear_length[1] != 0 ? 1 : 2);
    gear_now = closing ? first_gear : model_gear;
    gear_count_now = closing ? 0 : model_gear_count;
    if (pilot_take) begin
      kp = int'(cfg.gear[gear_now].kp);
      ki = int'(cfg.gear[gear_now].ki);
    end else if (hold_take) begin
      kp = int'(cfg.s1_gain.kp);
      ki = int'(cfg.s1_gain.ki);
    end else begin
      kp = int'(cfg.dd_gain.kp);
      ki = int'(cfg.dd_gain.ki);
    end

    // Integrator and loop word
    integ_before = int'(model_integ);
    if (loop_hold) begin
      model_integ = longint'(freq_hold) <<< INT_F;
      model_freq  = int'(freq_hold);
    end else if (closing) begin
      model_freq  = sat_freq(longint'(model_freq) + seed_word);
      model_integ = longint'(model_freq) <<< INT_F;
    end else begin
      if (model_term_valid) model_integ = sat_integ(model_integ + model_step);
      if (model_integ_valid)
        model_freq = sat_freq((longint'(integ_before) + model_prop_held) >>> INT_F);
    end
    if (model_term_valid) model_prop_held = model_prop;
    model_integ_valid = model_term_valid;
    model_term_valid  = take;
    if (take) begin
      model_prop = (longint'(take_value) <<< 20) >>> kp;
      model_step = (longint'(take_value) <<< 20) >>> ki;
    end

    // Gear count
    if (!closed) begin
      model_gear = 0;
      model_gear_count = 0;
    end else if (pilot_take) begin
      int count;
      count = (gear_count_now + 1) % 256;
      if (gear_now != 2 && count == int'(cfg.gear_length[gear_now])) begin
        model_gear = (gear_now == 0 && cfg.gear_length[1] != 0) ? 1 : 2;
        model_gear_count = 0;
      end else begin
        model_gear = gear_now;
        model_gear_count = count;
      end
    end else begin
      model_gear = gear_now;
      model_gear_count = gear_count_now;
    end

    // Phase pulse
    if (!closed) begin
      model_pulse = 0;
    end else if (loading) begin
      int length;
      int phase;
      length = int'(cfg.phase_load_length) < 10 ? 10 : int'(cfg.phase_load_length);
      phase = int'(coarse_phase) + int'($signed(cfg.phase_offset));
      model_pulse = 1 << length;
      model_delta = -(longint'(phase) <<< (27 - length));
    end else if (model_pulse != 0) begin
      model_pulse--;
    end

    // Lock detector on the pilot errors
    lock_before = model_lock;
    avg_before = model_avg;
    model_lost = model_lock_seen && !model_lock;
    model_lock_seen = model_lock;
    if (!closed) begin
      model_avg    = (1 << 15) - 1;
      model_primed = 1'b0;
      model_check  = 1'b0;
      model_below  = 0;
      model_above  = 0;
      model_lock   = 1'b0;
    end else begin
      if (model_check) begin
        int level;
        level = avg_before >> 2;
        if (level > int'(cfg.unlock_thresh)) begin
          if (model_above + 1 >= int'(cfg.unlock_count)) model_lock = 1'b0;
          model_below = 0;
          model_above = model_above == 255 ? 255 : model_above + 1;
        end else if (level < int'(cfg.lock_thresh)) begin
          if (model_below + 1 >= int'(cfg.lock_count) && gear_held == 2) model_lock = 1'b1;
          model_above = 0;
          model_below = model_below == 255 ? 255 : model_below + 1;
        end else begin
          model_below = 0;
          model_above = 0;
        end
      end
      model_check = pilot_used && usable;
      if (pilot_used && usable) begin
        int magnitude;
        magnitude = pilot_error < 0 ? -pilot_error : pilot_error;
        if (magnitude > 2 * int'(cfg.unlock_thresh)) magnitude = 2 * int'(cfg.unlock_thresh);
        if (!model_primed) model_avg = 4 * magnitude;
        else model_avg = model_avg + ((4 * magnitude - model_avg) >>> 2);
        model_primed = 1'b1;
      end
    end
    if (lock_before && !model_lock) lock_falls++;

    // Keep an estimate for a later closing only if this closing did not use it
    if (coarse_valid) begin
      model_coarse = int'(coarse_freq);
      model_fresh  = !closing;
    end else if (closing) begin
      model_fresh = 1'b0;
    end
    model_closed = closed;
  endfunction

  function automatic void loop_reset();
    model_integ = 0;
    model_freq = 0;
    model_closed = 1'b0;
    model_coarse = 0;
    model_fresh = 1'b0;
    model_term_valid = 1'b0;
    model_integ_valid = 1'b0;
    model_prop = 0;
    model_step = 0;
    model_prop_held = 0;
    model_wait = 1'b0;
    model_wait_value = 0;
    model_held = 1'b0;
    model_s2_seen = 1'b0;
    model_mean = 0;
    model_mean_primed = 1'b0;
    model_offset = 0;
    model_gear = 0;
    model_gear_count = 0;
    model_pulse = 0;
    model_delta = 0;
    model_avg = (1 << 15) - 1;
    model_primed = 1'b0;
    model_check = 1'b0;
    model_below = 0;
    model_above = 0;
    model_lock = 1'b0;
    model_lock_seen = 1'b0;
    model_lost = 1'b0;
  endfunction

  // Loop registers in the order of the model's settings
  function automatic void cmodel_settings(ref int settings[TIMING_CFG]);
    for (int g = 0; g < 3; g++) begin
      settings[g]   = int'(cfg.gear[g].kp);
      settings[3+g] = int'(cfg.gear[g].ki);
    end
    settings[6]  = int'(cfg.gear_length[0]);
    settings[7]  = int'(cfg.gear_length[1]);
    settings[8]  = int'(cfg.dd_gain.kp);
    settings[9]  = int'(cfg.dd_gain.ki);
    settings[10] = int'(cfg.dd_length);
    settings[11] = int'(cfg.dd_shift);
    settings[12] = int'(cfg.pilot_in_data);
    settings[13] = int'(cfg.lock_thresh);
    settings[14] = int'(cfg.unlock_thresh);
    settings[15] = int'(cfg.lock_count);
    settings[16] = int'(cfg.unlock_count);
    settings[17] = int'(cfg.phase_load_enable);
    settings[18] = int'(cfg.phase_load_length);
    settings[19] = int'($signed(cfg.phase_offset));
    settings[20] = int'(main_lag);
    settings[21] = int'(cfg.pilot_s1);
    settings[22] = int'($signed(cfg.ted_offset));
    settings[23] = int'(cfg.pilot_clip);
    settings[24] = int'(cfg.s1_gain.kp);
    settings[25] = int'(cfg.s1_gain.ki);
    settings[26] = int'(cfg.dd_mean);
    settings[27] = int'(cfg.dd_track);
    settings[28] = int'($signed(cfg.dd_bias));
    settings[29] = int'(cfg.dd_limit);
  endfunction

  function automatic void cmodel_mismatch(string msg);
    cmodel_mismatches++;
    if (cmodel_mismatches <= 10) fail($sformatf("C model: %s", msg));
  endfunction

  // Step the C model on this cycle's inputs and compare its outputs
  function automatic void cmodel_compare();
    int inputs[TIMING_IN];
    int outputs[TIMING_OUT];
    int settings[TIMING_CFG];
    real freq_float;
    cmodel_settings(settings);
    if (settings != cmodel_cfg) begin
      cmodel_cfg = settings;
      qph_dpi_timing_config(cmodel, cmodel_cfg);
      qph_dpi_timing_config(cmodel_float, cmodel_cfg);
    end
    inputs[0]  = int'(tim_valid);
    inputs[1]  = int'(tim_smp);
    inputs[2]  = int'(tim_tag.kind);
    inputs[3]  = int'(tim_tag.sb_index);
    inputs[4]  = int'(tim_tag.small_index);
    inputs[5]  = int'(tim_tag.sym);
    inputs[6]  = int'(ffe_valid);
    inputs[7]  = int'(ffe_z);
    inputs[8]  = int'(ffe_tag.kind);
    inputs[9]  = int'(ffe_tag.sb_index);
    inputs[10] = int'(ffe_tag.small_index);
    inputs[11] = int'(ffe_tag.sym);
    inputs[12] = int'(dd_enable);
    inputs[13] = int'(tim_locked);
    inputs[14] = int'(coarse_valid);
    inputs[15] = int'(coarse_freq);
    inputs[16] = int'(coarse_phase);
    inputs[17] = int'(loop_hold);
    inputs[18] = int'(freq_hold);
    inputs[19] = int'(dd_hold);
    void'(qph_dpi_timing_cycle(cmodel, inputs, outputs, freq_float));
    cmodel_checks++;

    // Track the floating-point loop on the same inputs
    begin
      int float_outputs[TIMING_OUT];
      real gap;
      void'(qph_dpi_timing_cycle(cmodel_float, inputs, float_outputs, freq_float));
      gap = freq_float - real'(outputs[0]);
      if (gap < 0.0) gap = -gap;
      if (tim_locked && !loop_hold) begin
        float_gap_sum += gap;
        float_gap_count++;
        if (gap > float_gap_max) float_gap_max = gap;
      end
    end
    if (int'(freq_word) != outputs[0])
      cmodel_mismatch($sformatf("freq_word_o %0d, model %0d", freq_word, outputs[0]));
    if (int'(lock) != outputs[1] || int'(lock_lost) != outputs[2])
      cmodel_mismatch($sformatf("lock_o %0d lock_lost_o %0d, model %0d %0d", lock, lock_lost,
                                outputs[1], outputs[2]));
    if (int'(gear) != outputs[3])
      cmodel_mismatch($sformatf("gear_o %0d, model %0d", gear, outputs[3]));
    if (int'(ted_valid) != outputs[4] || (ted_valid && int'(ted) != outputs[5]))
      cmodel_mismatch($sformatf("ted_valid_o %0d ted_o %0d, model %0d %0d", ted_valid, ted,
                                outputs[4], outputs[5]));
    if (int'(dd_valid) != outputs[6] || (dd_valid && int'(dd_value) != outputs[7]))
      cmodel_mismatch($sformatf("dd_valid_o %0d dd_o %0d, model %0d %0d", dd_valid, dd_value,
                                outputs[6], outputs[7]));
    // The model gives the offset after the cycle, which the unit shows a cycle later
    if (int'(dd_offset) != cmodel_offset_due)
      cmodel_mismatch($sformatf("dd_offset_o %0d, model %0d", dd_offset, cmodel_offset_due));
    cmodel_offset_due = outputs[8];
    if (ted_valid) cmodel_ted_checks++;
    if (dd_valid) cmodel_dd_checks++;
    if (ted_valid && dd_valid && tim_locked && !loop_hold) cmodel_both++;
  endfunction

  function automatic void acqmodel_mismatch(string msg);
    acqmodel_mismatches++;
    if (acqmodel_mismatches == 1) $display("C acquisition model: first difference at cycle %0d", cycle);
    if (acqmodel_mismatches <= 10) fail($sformatf("C acquisition model: %s", msg));
  endfunction

  function automatic string acq_tag_text(int out[ACQ_OUT]);
    return $sformatf("start %0d kind %0d sb %0d small %0d sym %0d cw %0d cw_sym %0d", out[2], out[3],
                     out[4], out[5], out[6], out[7], out[8]);
  endfunction

  // Step the C acquisition model on this cycle's inputs and compare its outputs
  function automatic void acqmodel_compare();
    int inputs[ACQ_IN];
    int outputs[ACQ_OUT];
    int float_outputs[ACQ_OUT];
    real fixed_real[ACQ_FLOAT];
    real float_real[ACQ_FLOAT];
    real gap;
    rx_tag_t tag;
    inputs[0] = int'(!rst_n);
    inputs[1] = int'(adc);
    inputs[2] = int'(restart);
    inputs[3] = int'(thresh);
    inputs[4] = int'(main_lag);
    inputs[5] = int'(miss_limit);
    inputs[6] = int'(agc_enable);
    inputs[7] = int'(gain_reg);
    inputs[8] = int'(agc_target);
    void'(qph_dpi_acq_cycle(acqmodel, inputs, outputs, fixed_real));
    void'(qph_dpi_acq_cycle(acqmodel_float, inputs, float_outputs, float_real));
    acqmodel_cycles++;

    // Skip the outputs of the first edge, which come before the reset has acted
    if (acqmodel_cycles == 1) return;

    // Compare the sample path once the model has seen every sample it delays
    if (acqmodel_cycles > ACQ_LAT && int'(smp) != outputs[1])
      acqmodel_mismatch($sformatf("smp_o %0d, model %0d", smp, outputs[1]));
    if (int'(smp_valid) != outputs[0])
      acqmodel_mismatch($sformatf("smp_valid_o %0d, model %0d", smp_valid, outputs[0]));
    tag = '0;
    tag.blk_start = outputs[2] != 0;
    tag.kind = sb_kind_e'(outputs[3]);
    tag.sb_index = 5'(outputs[4]);
    tag.small_index = 4'(outputs[5]);
    tag.sym = 13'(outputs[6]);
    tag.cw = 3'(outputs[7]);
    tag.cw_sym = 10'(outputs[8]);
    if (smp_valid && outputs[0] != 0) begin
      if (smp_tag != tag)
        acqmodel_mismatch($sformatf("smp_tag_o (%s), model (%s)", tag_text(smp_tag),
                                    acq_tag_text(outputs)));
      acqmodel_tags++;
    end

    // Events of the block timing
    if (int'(s1_hit) != outputs[13] || int'(s1_miss) != outputs[14] || int'(s1_lost) != outputs[15])
      acqmodel_mismatch($sformatf("s1_hit_o %0d s1_miss_o %0d s1_lost_o %0d, model %0d %0d %0d", s1_hit,
                                  s1_miss, s1_lost, outputs[13], outputs[14], outputs[15]));
    if (int'(locked) != outputs[12])
      acqmodel_mismatch($sformatf("locked_o %0d, model %0d", locked, outputs[12]));
    if (int'(coarse_valid) != outputs[10])
      acqmodel_mismatch($sformatf("coarse_freq_valid_o %0d, model %0d", coarse_valid, outputs[10]));
    if (coarse_valid && outputs[10] != 0) begin
      if (int'(coarse_freq) != outputs[11])
        acqmodel_mismatch($sformatf("coarse_freq_o %0d, model %0d", coarse_freq, outputs[11]));
      gap = fixed_real[2] - float_real[2];
      if (gap < 0.0) gap = -gap;
      if (gap > acq_freq_gap_max) acq_freq_gap_max = gap;
      acqmodel_coarse++;
    end
    if ((s1_hit || (smp_valid && !acq_prev_valid)) && int'(peak_value) != outputs[16])
      acqmodel_mismatch($sformatf("peak_o %0d, model %0d", peak_value, outputs[16]));
    if (s1_hit) acqmodel_hits++;
    acq_prev_valid = smp_valid;

    // Registers compared in every cycle
    if (int'(coarse_phase) != outputs[17])
      acqmodel_mismatch($sformatf("coarse_phase_o %0d, model %0d", coarse_phase, outputs[17]));
    gap = fixed_real[1] - float_real[1];
    if (gap < 0.0) gap = -gap;
    if (gap > acq_phase_gap_max) acq_phase_gap_max = gap;
    if (int'(pga_gain) != outputs[9])
      acqmodel_mismatch($sformatf("pga_gain_o %0d, model %0d", pga_gain, outputs[9]));
    if (rst_n && int'(pga_gain) != acqmodel_gain_seen) acqmodel_gain_steps++;
    acqmodel_gain_seen = int'(pga_gain);
    gap = fixed_real[0] - float_real[0];
    if (gap < 0.0) gap = -gap;
    if (gap > acq_gain_gap_max) acq_gain_gap_max = gap;
  endfunction

  always @(posedge clk) begin
    edges++;
    if (enable) begin
      if (acqmodel_on) acqmodel_compare();
      if (!rst_n) begin
        ref_ted_q.delete();
        ref_s1_q.delete();
        ref_edge_q.delete();
        ref_dd_q.delete();
        ref_dd_edge_q.delete();
        hist_valid = '{default: 1'b0};
        hist_cont = 1'b0;
        acc_clean = 1'b0;
        ffe_in_valid = '{default: 1'b0};
        ffe_in_smp = '{default: 0};
        ffe_in_count = 0;
        ffe_valid <= 1'b0;
        dd_prev_valid = 1'b0;
        dd_sum = 0;
        dd_pairs = 0;
        loop_reset();
        if (cmodel_on) begin
          cmodel_settings(cmodel_cfg);
          qph_dpi_timing_config(cmodel, cmodel_cfg);
          qph_dpi_timing_reset(cmodel);
          qph_dpi_timing_config(cmodel_float, cmodel_cfg);
          qph_dpi_timing_reset(cmodel_float);
          cmodel_offset_due = 0;
        end
      end else begin
        if (cmodel_on) cmodel_compare();
        // Compare the outputs of the last edge
        if (int'(freq_word) != loop_output()) begin
          fail($sformatf("freq_word_o %0d, reference %0d", freq_word, loop_output()));
          model_freq  = int'(freq_word);
          model_pulse = 0;
        end
        if (lock != model_lock || lock_lost != model_lost || int'(gear) != model_gear) begin
          fail($sformatf(
               "lock_o %0d lock_lost_o %0d gear_o %0d, reference %0d %0d %0d",
               lock,
               lock_lost,
               gear,
               model_lock,
               model_lost,
               model_gear
               ));
          model_lock = lock;
        end
        if (int'(dd_offset) != (model_offset >>> 4)) begin
          fail($sformatf("dd_offset_o %0d, reference %0d", dd_offset, model_offset >>> 4));
          model_offset = 16 * int'(dd_offset);
        end

        // Count what moves while the decision-directed path is held. A few
        // errors already in the detector's pipeline may still leave it.
        if (hold_watch) begin
          hold_edges++;
          if (int'(dd_offset) != hold_offset) hold_moves++;
          if (dd_valid && hold_edges > 8) hold_errors++;
        end
        if (lock_lost) lost_pulses++;
        if (int'(gear) > gear_seen) gear_seen = int'(gear);
        if (model_pulse != 0) pulse_seen = 1'b1;
        loop_checks++;
        if (dd_valid) begin
          if (ref_dd_q.size() == 0) begin
            fail($sformatf("dd_o %0d without pairs in the reference", dd_value));
          end else begin
            int expected;
            longint delay;
            expected = ref_dd_q.pop_front();
            delay = edges - ref_dd_edge_q.pop_front();
            if (delay != DD_LAT) begin
              fail($sformatf(
                   "dd_valid_o %0d cycles after the last pair sample, not %0d", delay, DD_LAT));
            end
            if (int'(dd_value) != expected)
              fail($sformatf("dd_o %0d, reference %0d", dd_value, expected));
            dd_checks++;
            dd_err_sum += real'(dd_value) / TED_ONE;
            dd_err_count++;
          end
        end
        ted_s1 = 1'b0;
        if (ted_valid) begin
          if (ref_ted_q.size() == 0) begin
            fail($sformatf("ted_o %0d without a pilot in the reference", ted));
          end else begin
            int expected;
            longint delay;
            expected = ref_ted_q.pop_front();
            ted_s1 = ref_s1_q.pop_front();
            delay = edges - ref_edge_q.pop_front();
            if (delay != TED_LAT) begin
              fail($sformatf(
                   "ted_valid_o %0d cycles after the last pilot sample, not %0d", delay, TED_LAT));
            end
            if (int'(ted) != expected) fail($sformatf("ted_o %0d, reference %0d", ted, expected));
            ted_checks++;
            ted_sum += real'(ted) / TED_ONE;
            ted_count++;
            if (verbose)
              $display(
                  "  cycle %0d: ted_o %0d freq_word_o %0d lock_o %0d", cycle, ted, freq_word, lock
              );
            if (measure_timing) begin
              ted_abs_sum += real'(ted < 0 ? -ted : ted) / TED_ONE;
              ted_abs_count++;
            end
          end
        end
        check(!(lock && !model_closed), "lock_o while the loop is open");
        loop_reference();
        ted_reference(tim_valid, int'(tim_smp), tim_tag);
        dd_reference(ffe_valid, int'(ffe_z), ffe_tag, dd_enable && !dd_hold);
        ffe_step(tim_valid, int'(tim_smp), tim_tag);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cases

  // Case steps are class methods, which the simulator keeps out of line, so
  // each one compiles as a function of its own
  class acq_cases;

    static function automatic string blocks_text(longint blocks[$]);
      string text;
      text = "";
      foreach (blocks[i]) text = {text, $sformatf(" %0d", blocks[i])};
      return text;
    endfunction

    static function automatic void expect_blocks(string what, longint got[$], longint want[$]);
      check(got == want, $sformatf(
            "%s in blocks%s, expected%s", what, blocks_text(got), blocks_text(want)));
    endfunction

    // First block whose S1 the search can see, and the cycle budget of a run
    static function automatic int first_pos_pick();
      return 200 + int'($urandom_range(BLOCK_LEN - 600));
    endfunction

    static function automatic longint block_start(longint blk, int first_pos);
      return blk * BLOCK_LEN - longint'(first_pos);
    endfunction

    static task automatic test_acquire();
      int phases;
      int blocks;
      phases = 8;
      blocks = 4;
      void'($value$plusargs("phases=%d", phases));
      void'($value$plusargs("blocks=%d", blocks));
      for (int n = 0; n < phases; n++) begin
        real phase;
        int first_pos;
        longint expected_hits[$];
        phase = (real'(n) + 0.1 + 0.8 * urand()) / real'(phases);
        first_pos = first_pos_pick();
        $display("acquire: run %0d of %0d, phase %0.3f, stream starts at block position %0d", n + 1,
                 phases, phase, first_pos);
        begin_run(phase, 0.0, first_pos);
        run_to(block_start(blocks + 1, first_pos) + 400);
        expected_hits.delete();
        for (int b = 2; b <= blocks + 1; b++) expected_hits.push_back(b);
        expect_blocks("detection", detect_blocks, '{1});
        expect_blocks("lock", lock_blocks, '{2});
        expect_blocks("S1 hits", hit_blocks, expected_hits);
        expect_blocks("S1 misses", miss_blocks, '{});
        expect_blocks("loss of lock", lost_blocks, '{});
        check(coarse_values.size() == 1, $sformatf("%0d coarse estimates", coarse_values.size()));
        if (coarse_values.size() > 0) begin
          check(
              coarse_values[0] >= -int'((64'sd1 <<< 32) / BLOCK_LEN) &&
                coarse_values[0] <= int'((64'sd1 <<< 32) / BLOCK_LEN),
              $sformatf("coarse_freq_o %0d at zero offset", coarse_values[0]));
        end
        check(locked && smp_valid, "not locked at the end of the run");
        check_coarse_phase(phase);
        $display(
            "  detected in block %0d, locked in block %0d, %0d hits, phase %0d/32, coarse freq %0d",
            detect_blocks.size() ? detect_blocks[0] : -1, lock_blocks.size() ? lock_blocks[0] : -1,
            hit_blocks.size(), coarse_phase, coarse_values.size() ? coarse_values[0] : 0);
      end
    endtask

    // Two-neighbour phase estimate against the pulse peak, ideal channel only
    static function automatic void check_coarse_phase(real phase);
      real offset;
      real estimate;
      if (profile != PROFILE_IDEAL) return;
      offset   = real'(main_lag) - (real'(peak_lag) + phase);
      estimate = real'(coarse_phase) / 32.0;
      $display("  coarse phase %0.3f, pulse peak at %0.3f symbol from the sample", estimate, offset);
      check(estimate - offset < 0.125 && offset - estimate < 0.125, $sformatf(
            "coarse phase %0.3f, expected %0.3f", estimate, offset));
    endfunction

    static task automatic test_loss();
      string event_kind;
      int remove_blocks;
      int limit;
      int resume;
      int last;
      longint expected_hits[$];
      longint expected_misses[$];
      longint expected_lost[$];
      longint expected_detect[$];
      longint expected_lock[$];
      int first_pos;
      event_kind = "remove";
      void'($value$plusargs("event=%s", event_kind));
      limit = int'(miss_limit) == 0 ? 1 : int'(miss_limit);
      remove_blocks = limit;
      void'($value$plusargs("remove_blocks=%d", remove_blocks));
      first_pos = first_pos_pick();
      expected_detect.push_back(1);
      expected_lock.push_back(2);
      for (int b = 2; b <= 3; b++) expected_hits.push_back(b);
      if (event_kind == "late" || event_kind == "early") begin
        // One symbol added or dropped in the data of block 4 moves every later S1
        slip_at   = block_start(4, first_pos) + 3 * SB_LEN + 100;
        slip_skip = event_kind == "early";
        expected_hits.push_back(4);
        for (int b = 5; b < 5 + limit; b++) expected_misses.push_back(b);
        expected_lost.push_back(4 + limit);
        resume = event_kind == "late" ? 4 + limit : 5 + limit;
        $display("loss: every S1 from block 5 one sample %s, miss limit %0d", event_kind, limit);
      end else begin
        s1_off_first = 4;
        s1_off_last  = 4 + remove_blocks - 1;
        for (int b = 4; b < 4 + remove_blocks && b < 4 + limit; b++) expected_misses.push_back(b);
        if (remove_blocks >= limit) begin
          expected_lost.push_back(3 + limit);
          resume = 4 + remove_blocks;
        end else begin
          resume = -1;
          for (int b = 4 + remove_blocks; b <= 6 + remove_blocks; b++) expected_hits.push_back(b);
        end
        $display("loss: S1 removed in blocks 4 to %0d, miss limit %0d", s1_off_last, limit);
      end
      last = resume >= 0 ? resume + 3 : 6 + remove_blocks;
      if (resume >= 0) begin
        expected_detect.push_back(resume);
        expected_lock.push_back(resume + 1);
        for (int b = resume + 1; b <= last; b++) expected_hits.push_back(b);
      end
      begin_run(urand(), 0.0, first_pos);
      run_to(block_start(4, first_pos) + 3 * SB_LEN);
      if (slip_at >= 0) tags_stale = 1'b1;
      run_to(block_start(last, first_pos) + 400);
      expect_blocks("detection", detect_blocks, expected_detect);
      expect_blocks("lock", lock_blocks, expected_lock);
      expect_blocks("S1 hits", hit_blocks, expected_hits);
      expect_blocks("S1 misses", miss_blocks, expected_misses);
      expect_blocks("loss of lock", lost_blocks, expected_lost);
      check(locked, "not locked at the end of the run");
      $display("  misses in blocks%s, loss in blocks%s, detections in blocks%s, locks in blocks%s",
               blocks_text(miss_blocks), blocks_text(lost_blocks), blocks_text(detect_blocks),
               blocks_text(lock_blocks));
    endtask

    static task automatic test_silent();
      int first_pos;
      first_pos = first_pos_pick();
      s1_off_first = 0;
      s1_off_last = 1000;
      $display("silent: no S1 in the stream, %s elsewhere",
               mode == "s1only" ? "zeros" : "pilots and data");
      begin_run(urand(), 0.0, first_pos);
      run_to(block_start(5, first_pos));
      expect_blocks("detection", detect_blocks, '{});
      check(!smp_valid && !locked, "block timing without S1");
    endtask

    static task automatic test_restart();
      int first_pos;
      first_pos = first_pos_pick();
      $display("restart: search restarted in the data of block 3");
      begin_run(urand(), 0.0, first_pos);
      run_to(block_start(3, first_pos) + 2 * SB_LEN);
      check(locked, "not locked before the restart");
      restart = 1'b1;
      tick();
      restart = 1'b0;
      tick();
      check(!locked && !smp_valid, "restart_i left the block timing in place");
      run_to(block_start(7, first_pos) + 400);
      expect_blocks("detection", detect_blocks, '{1, 4});
      expect_blocks("lock", lock_blocks, '{2, 5});
      expect_blocks("S1 hits", hit_blocks, '{2, 3, 5, 6, 7});
      expect_blocks("loss of lock", lost_blocks, '{});
      check(locked, "not locked at the end of the run");
    endtask

    static task automatic test_coarse();
      real ppm;
      int  expected;
      int  tolerance;
      int  worst;
      int  first_pos;
      ppm = 100.0;
      void'($value$plusargs("ppm=%f", ppm));
      expected   = ppm_word(ppm) - int'(freq_hold);
      tolerance  = int'((64'd1 << 32) / BLOCK_LEN);
      check_tags = 1'b0;
      first_pos  = first_pos_pick();
      $display("coarse: %0.1f ppm, loop held at %0d, expected coarse_freq_o %0d within %0d", ppm,
               freq_hold, expected, tolerance);
      begin_run(urand(), ppm, first_pos);
      run_to(block_start(5, first_pos) + 400);
      check(coarse_values.size() >= 1, "no coarse estimate");
      worst = 0;
      foreach (coarse_values[i]) begin
        int error;
        error = coarse_values[i] - expected;
        if ((error < 0 ? -error : error) > (worst < 0 ? -worst : worst)) worst = error;
        $display("  estimate %0d: %0d, error %0d (%0.3f ppm, %0.3f sample a block)", i,
                 coarse_values[i], error, real'(error) / 4294.967296,
                 real'(error) / real'(tolerance));
        check(error <= tolerance && error >= -tolerance, $sformatf(
              "coarse estimate %0d off by %0d", coarse_values[i], error));
      end
      $display("  %0d estimates, worst error %0d (%0.3f ppm)", coarse_values.size(), worst,
               real'(worst) / 4294.967296);
    endtask

    static task automatic test_ted();
      real offsets[5] = '{-0.3, -0.1, 0.0, 0.1, 0.3};
      real means  [5];
      real zero;
      zero = ted_zero();
      direct_mode = 1'b1;
      check_tags = 1'b0;
      $display("ted: detector zero of this channel at %0.3f symbol from the sample of lag %0d",
               zero - real'(main_lag), main_lag);
      for (int n = 0; n < 5; n++) begin
        ted_sum   = 0.0;
        ted_count = 0;
        begin_run(zero - real'(main_lag) + offsets[n], 0.0, first_pos_pick());
        run(3 * BLOCK_LEN);
        means[n] = ted_count > 0 ? ted_sum / real'(ted_count) : 0.0;
        $display("  offset %0.2f symbol: %0d updates, mean timing error %0.4f", offsets[n],
                 ted_count, means[n]);
        check(ted_count >= 2 * int'(NUM_S2 + 1), $sformatf("only %0d detector updates", ted_count));
      end
      for (int n = 0; n < 5; n++) begin
        if (offsets[n] < 0.0)
          check(means[n] < 0.0, $sformatf("error %0.4f at %0.2f is not negative", means[n], offsets[n]
                ));
        if (offsets[n] > 0.0)
          check(means[n] > 0.0, $sformatf("error %0.4f at %0.2f is not positive", means[n], offsets[n]
                ));
        if (n > 0) check(means[n] > means[n-1], "error does not rise with the offset");
      end
      check(means[2] < 0.25 * means[3] && -means[2] < 0.25 * -means[1], $sformatf(
            "error %0.4f at the optimum is not near zero", means[2]));
    endtask

    static task automatic test_hold();
      int first_pos;
      int releases;
      first_pos = first_pos_pick();
      loop_hold = 1'b1;
      $display("hold: frequency word follows freq_hold_i while the loop is held");
      begin_run(urand(), 0.0, first_pos);
      while (driven < block_start(
          4, first_pos
      )) begin
        freq_hold = freq_word_t'($urandom_range(4000) - 2000);
        run(1000 + $urandom_range(3000));
        check(freq_word == freq_hold, $sformatf(
              "freq_word_o %0d with the loop held at %0d", freq_word, freq_hold));
      end
      check(locked, "not locked with the loop held");
      releases = 1;
      void'($value$plusargs("releases=%d", releases));

      // Release the loop, then hold it again, with a new held word between releases
      for (int n = 0; n < releases; n++) begin
        $display("  released at %0d cycles", cycle);
        loop_hold = 1'b0;
        run(2 * BLOCK_LEN);
        loop_hold = 1'b1;
        freq_hold = n + 1 < releases ? freq_word_t'($urandom_range(4000) - 2000) : '0;
        run(10);
        check(freq_word == freq_hold, $sformatf(
              "freq_word_o %0d did not return to freq_hold_i %0d", freq_word, freq_hold));
        run(n + 1 < releases ? 1000 : 0);
      end
    endtask

    // Move the sampling instant by rebuilding the channel at a shifted phase
    static task automatic phase_step(real delta, real ppm);
      real instant;
      instant = qph_chan_instant(chan);
      qph_chan_free(chan);
      chan = qph_chan_create(profile, snr, int'(seed), instant + delta, ppm);
      check(chan != 0, "channel not created");
      for (longint j = 0; j < pushed; j++)
        qph_chan_push(chan, j < pushed - 128 ? 0 : tx_dac[int'(j%RING)]);
    endtask

    static task automatic test_loop();
      real ppm;
      real tol_ppm;
      real max_rms;
      real step;
      real mean_error;
      real rms;
      real freq_mean;
      int  blocks;
      int  step_block;
      int  measure_from;
      int  lock_by;
      int  first_pos;
      int  gear_want;
      int  rehold_block;
      lock_by = 6;
      rehold_block = 0;
      void'($value$plusargs("rehold_block=%d", rehold_block));
      void'($value$plusargs("lock_by=%d", lock_by));
      ppm = 100.0;
      tol_ppm = 1.0;
      max_rms = 0.05;
      blocks = 20;
      step = 0.0;
      step_block = 0;
      void'($value$plusargs("ppm=%f", ppm));
      void'($value$plusargs("tol_ppm=%f", tol_ppm));
      void'($value$plusargs("max_rms=%f", max_rms));
      void'($value$plusargs("blocks=%d", blocks));
      void'($value$plusargs("step=%f", step));
      void'($value$plusargs("step_block=%d", step_block));
      measure_from = step_block > 0 ? step_block + (blocks - step_block) / 2 : blocks / 2;
      check_tags = 1'b0;
      loop_hold = 1'b0;
      timing_target = ted_point(real'($signed(cfg.ted_offset)) / TED_ONE) - real'(main_lag);
      first_pos = first_pos_pick();
      $display("loop: %0.1f ppm, gains 2^-%0d and 2^-%0d, %0d blocks", ppm, cfg.gear[0].kp,
               cfg.gear[0].ki, blocks);
      $display("  S1 errors %0s, settling at a pilot error of %0d, %0.3f symbol from the zero",
               cfg.pilot_s1 ? "used" : "unused", int'($signed(cfg.ted_offset)),
               timing_target + real'(main_lag) - ted_zero());
      begin_run(urand(), ppm, first_pos);
      if (step_block > 0) begin
        run_to(block_start(step_block, first_pos) + 5 * SB_LEN);
        check(lock, "no timing lock before the phase step");
        $display("  phase step of %0.2f symbol in block %0d after timing lock in block%s", step,
                 step_block, blocks_text(timing_lock_blocks));
        phase_step(step, ppm);
      end
      if (rehold_block > 0) begin
        run_to(block_start(rehold_block, first_pos) + 3 * SB_LEN);
        check(lock, "no timing lock before the loop is held");
        $display("  loop held at its own word for 16 cycles in block %0d", rehold_block);
        freq_hold = freq_word;
        loop_hold = 1'b1;
        run(16);
        loop_hold = 1'b0;
      end
      run_to(block_start(measure_from, first_pos));
      measure_timing = 1'b1;
      run_to(block_start(blocks, first_pos));
      measure_timing = 1'b0;
      $display("  block timing locked in block%s, lost in block%s", blocks_text(lock_blocks),
               blocks_text(lost_blocks));
      $display("  timing lock in block%s, unlock in block%s", blocks_text(timing_lock_blocks),
               blocks_text(timing_unlock_blocks));
      check(locked && lock, $sformatf("locked_o %0d lock_o %0d at the end", locked, lock));
      check(timing_lock_blocks.size() > 0 && timing_lock_blocks[0] <= lock_by, $sformatf(
            "timing lock later than block %0d", lock_by));
      $display("  highest gear %0d, %0d lock falls, %0d lock_lost_o pulses", gear_seen, lock_falls,
               lost_pulses);
      check(lost_pulses == lock_falls, "lock_lost_o pulses differ from the falls of lock_o");
      if ($value$plusargs("gear_reach=%d", gear_want))
        check(gear_seen == gear_want, $sformatf("highest gear %0d, expected %0d", gear_seen, gear_want
              ));
      if (step_block > 0) begin
        check(
            timing_unlock_blocks.size() > 0 && timing_unlock_blocks[0] >= step_block &&
              timing_unlock_blocks[0] <= step_block + 1,
            "no loss of timing lock after the step");
      end else if (rehold_block > 0) begin
        expect_blocks("timing unlock", timing_unlock_blocks, '{rehold_block});
      end else begin
        check(timing_unlock_blocks.size() == 0, "timing lock lost");
      end
      check(timing_count > 100, "too few timing measurements");
      if (timing_count > 0) begin
        mean_error = timing_sum / real'(timing_count);
        rms = $sqrt(timing_sq / real'(timing_count) - mean_error * mean_error);
        freq_mean = freq_sum / real'(freq_count);
        $display("  frequency word %0.1f, offset %0d (%0.3f ppm off)", freq_mean, ppm_word(ppm),
                 (freq_mean - real'(ppm_word(ppm))) / 4294.967296);
        $display(
            "  sampling %0.4f symbol from the settling point, rms %0.4f about the mean, %0.4f in all",
            mean_error, rms, $sqrt(timing_sq / real'(timing_count)));
        $display("  mean |ted_o| %0.4f", ted_abs_sum / real'(ted_abs_count));
        check((freq_mean - real'(ppm_word(ppm))) / 4294.967296 < tol_ppm && (real'(ppm_word(ppm
              )) - freq_mean) / 4294.967296 < tol_ppm, "frequency word off");
        check(rms < max_rms, $sformatf("rms timing error %0.4f", rms));
        check(mean_error < 0.1 && mean_error > -0.1, $sformatf("mean timing error %0.4f", mean_error
              ));
      end
    endtask

    // Precode the data and load the FFE for the channel sampled at a phase
    static function automatic void load_sets(real phase);
      int delay;
      int ffe[16];
      int fb[16];
      int status;
      status = qph_chan_coef_at(profile, snr, phase, delay, ffe, fb);
      check(status >= 0, "no equalizer design for the channel");
      ffe_delay = delay;
      foreach (ffe[i]) ffe_taps[i] = ffe[i];
      foreach (fb[i]) thp_taps[i] = fb[i];
      thp_hist = '{default: 0};
      thp_on = 1'b1;
      $display("  sets for phase %0.3f: FFE delay %0d, b1 %0.3f, b2 %0.3f%s", phase, delay,
               real'(fb[0]) / 2048.0, real'(fb[1]) / 2048.0, status > 0 ? ", saturated" : "");
    endfunction

    // Decision-directed error against a fixed sampling offset from the pilot
    // detector zero, where the FFE was designed
    static task automatic test_dd();
      real offsets[5];
      real means[5];
      real pilot_means[5];
      real zero;
      real step;
      step = 0.01;
      void'($value$plusargs("dd_step=%f", step));
      foreach (offsets[n]) offsets[n] = real'(n - 2) * step;
      zero = ted_zero() - real'(main_lag);
      direct_mode = 1'b1;
      check_tags = 1'b0;
      dd_enable = 1'b1;
      $display("dd: detector zero at %0.3f symbol, FFE and THP designed there", zero);
      load_sets(zero);
      for (int n = 0; n < 5; n++) begin
        dd_err_sum = 0.0;
        dd_err_count = 0;
        ted_sum = 0.0;
        ted_count = 0;
        begin_run(zero + offsets[n], 0.0, first_pos_pick());
        run(2 * BLOCK_LEN);
        means[n] = dd_err_count > 0 ? dd_err_sum / real'(dd_err_count) : 0.0;
        pilot_means[n] = ted_count > 0 ? ted_sum / real'(ted_count) : 0.0;
        $display("  offset %0.2f symbol: %0d decision-directed errors, mean %0.4f (pilot-aided %0.4f)",
                 offsets[n], dd_err_count, means[n], pilot_means[n]);
        check(dd_err_count >= 20, $sformatf("only %0d decision-directed errors", dd_err_count));
      end
      for (int n = 0; n < 5; n++) begin
        if (offsets[n] < 0.0)
          check(means[n] < 0.0, $sformatf("error %0.4f at %0.2f is not negative", means[n], offsets[n]
                ));
        if (offsets[n] > 0.0)
          check(means[n] > 0.0, $sformatf("error %0.4f at %0.2f is not positive", means[n], offsets[n]
                ));
        if (n > 0) check(means[n] > means[n-1], "error does not rise with the offset");
      end
      // Blind to b1: near zero where the FFE was designed, whatever the post-cursors
      check(means[2] < 0.2 * means[3] && -means[2] < 0.2 * -means[1], $sformatf(
            "error %0.4f at the design phase is not near zero", means[2]));
    endtask

    // Loop in Data with the decision-directed detector, after a pilot-aided
    // pull-in. An event in Data (+data_event) is a detector bias switched on
    // at Data entry, a bad pilot, a clock step or a hold of the
    // decision-directed path for +hold_blocks blocks, and the block means of
    // the phase from then on are held against the block before it.
    static task automatic test_dd_loop();
      real ppm;
      real max_rms;
      real mean_error;
      real rms;
      real total;
      real freq_mean;
      int  blocks;
      int  data_block;
      int  measure_from;
      int  first_pos;
      int  reset_regs;
      string data_event;
      int  event_block;
      int  bias;
      real step_ppm;
      real phase_bound;
      real track_bound;
      real before_phase;
      real worst_block;
      real block_phase;
      int  bad_seen;
      int  hold_blocks;
      bit  bias_at_data;
      int  release_offset;
      longint updates_before;
      ppm = 100.0;
      max_rms = 0.02;
      blocks = 10;
      data_block = 3;
      reset_regs = 0;
      data_event = "";
      bias = 82;
      step_ppm = 20.0;
      phase_bound = 0.005;
      track_bound = 0.02;
      void'($value$plusargs("ppm=%f", ppm));
      void'($value$plusargs("max_rms=%f", max_rms));
      void'($value$plusargs("blocks=%d", blocks));
      void'($value$plusargs("data_block=%d", data_block));
      void'($value$plusargs("reset_regs=%d", reset_regs));
      void'($value$plusargs("data_event=%s", data_event));
      void'($value$plusargs("dd_bias=%d", bias));
      void'($value$plusargs("step_ppm=%f", step_ppm));
      void'($value$plusargs("bad_pilot=%d", bad_pilot));
      void'($value$plusargs("phase_bound=%f", phase_bound));
      void'($value$plusargs("track_bound=%f", track_bound));
      event_block = data_event == "bias" ? data_block : data_block + 2;
      void'($value$plusargs("event_block=%d", event_block));
      hold_blocks = 2;
      void'($value$plusargs("hold_blocks=%d", hold_blocks));
      bias_at_data = data_event == "bias" || $test$plusargs("bias_at_data");
      release_offset = 0;
      updates_before = 0;
      hold_watch = 1'b0;
      measure_from = data_block + 2;
      check_tags = 1'b0;
      loop_hold = 1'b0;
      if (reset_regs != 0) begin
        reset_settings();
        timing_target = model_reference() - real'(main_lag);
      end else begin
        timing_target = ted_zero() - real'(main_lag);
      end
      first_pos = first_pos_pick();
      $display("dd_loop: %0.1f ppm, Data from block %0d, decision-directed gains 2^-%0d and 2^-%0d,",
               ppm, data_block, cfg.dd_gain.kp, cfg.dd_gain.ki);
      $display("  2^%0d pairs an error, shift %0d, pilot errors %0s in Data, mean 2^-%0d, offset 2^-%0d, pilot limit %0d",
               cfg.dd_length, cfg.dd_shift, cfg.pilot_in_data ? "steer" : "do not steer", cfg.dd_mean,
               cfg.dd_track, cfg.pilot_clip);
      if (data_event != "")
        $display("  event %s in block %0d, block means within %0.3f symbol of the block before", data_event,
                 event_block, data_event == "ppm_step" ? track_bound : phase_bound);
      check(data_event == "" || data_event == "bias" || data_event == "bad_pilot" || data_event == "ppm_step" ||
                data_event == "hold", $sformatf("unknown event %s", data_event));
      if (data_event == "hold")
        check(hold_blocks >= 1 && event_block + hold_blocks < blocks - 1, "hold does not end before the last block");
      load_sets(timing_target);
      bad_first = -1;
      bad_large = 0;
      bad_seen = 0;
      worst_watch = 1'b0;
      worst_block = 0.0;
      before_phase = 0.0;
      begin_run(urand(), ppm, first_pos);
      for (int b = 1; b < blocks; b++) begin
        // Keep the phase of the block before the event
        if (data_event != "" && b == event_block) begin
          check(block_count > 0, "no phase measured before the event");
          before_phase = block_count > 0 ? block_sum / real'(block_count) + timing_target : 0.0;
        end

        // Train the FFE and the partner's THP set at the phase where the
        // pilot-aided loop sat during the block before Data
        if (b == data_block) begin
          check(lock, "no timing lock before Data");
          check(timing_count > 0, "no timing measurement before Data");
          if (timing_count > 0) timing_target += timing_sum / real'(timing_count);
          load_sets(timing_target);
          dd_enable = 1'b1;
          if (bias_at_data) begin
            cfg.dd_bias = TIM_TED_W'(bias);
            $display("  decision-directed bias of %0d switched on with Data", bias);
          end
        end

        // Apply the event at the start of its block
        if (data_event != "" && b == event_block) begin
          if (data_event == "bad_pilot") begin
            check(lock, "no timing lock before the bad pilot");
            bad_gain = real'(acc_main) / real'(PILOT_LEN);
            if (bad_gain > 200.0 / 3.2) bad_gain = 200.0 / 3.2;
            bad_sign = 1;
            bad_first = bad_window_start();
          end
          if (data_event == "ppm_step") begin
            qph_chan_set_ppm(chan, ppm + step_ppm);
            $display("  clock step from %0.1f to %0.1f ppm", ppm, ppm + step_ppm);
            ppm += step_ppm;
          end
          if (data_event == "hold") begin
            dd_hold = 1'b1;
            hold_offset = int'(dd_offset);
            hold_edges = 0;
            hold_moves = 0;
            hold_errors = 0;
            hold_watch = 1'b1;
            updates_before = offset_updates;
            $display("  decision-directed path held for %0d blocks at offset %0d", hold_blocks, hold_offset);
          end
          worst_from = before_phase;
          worst_since = 0.0;
          worst_watch = 1'b1;
        end
        // Release the hold and resume from the held offset
        if (data_event == "hold" && b == event_block + hold_blocks) begin
          hold_watch = 1'b0;
          dd_hold = 1'b0;
          release_offset = int'(dd_offset);
          updates_before = offset_updates;
          $display("  hold released at offset %0d: %0d cycles held, %0d with the offset moved, %0d errors left the detector",
                   release_offset, hold_edges, hold_moves, hold_errors);
          check(hold_moves == 0, $sformatf("offset moved in %0d cycles of the hold", hold_moves));
          check(hold_errors == 0, $sformatf("%0d decision-directed errors in the hold", hold_errors));
          check(release_offset == hold_offset, $sformatf("offset %0d at the release, %0d held", release_offset,
                                                         hold_offset));
        end
        if (b == data_block - 1 || b == measure_from) begin
          timing_sum = 0.0;
          timing_sq = 0.0;
          timing_count = 0;
          freq_sum = 0.0;
          freq_count = 0;
        end
        measure_timing = b == data_block - 1 || b >= measure_from;
        dd_err_sum = 0.0;
        dd_err_count = 0;
        block_sum = 0.0;
        block_count = 0;
        run_to(block_start(b + 1, first_pos));
        block_phase = block_count > 0 ? block_sum / real'(block_count) + timing_target : 0.0;
        $display(
            "  block %0d: sampling %0.4f symbol from the design phase (block mean %0.4f), %0.3f ppm off, lock %0d%s",
            b, last_error, block_phase - timing_target,
            (real'(model_integ >>> INT_F) - real'(ppm_word(ppm))) / 4294.967296, lock,
            dd_enable ? $sformatf(", Data, %0d errors of mean %0.4f, offset %0d", dd_err_count,
                                  dd_err_count > 0 ? dd_err_sum / real'(dd_err_count) : 0.0,
                                  dd_offset) : "");
        if (bad_first >= 0 && driven > bad_first + int'(PILOT_LEN) + ACQ_LAT + 64) begin
          bad_first = -1;
          bad_seen++;
        end
        if (data_event != "" && data_event != "ppm_step" && b >= event_block) begin
          real gap;
          gap = block_phase - before_phase;
          if (gap < 0.0) gap = -gap;
          if (gap > worst_block) worst_block = gap;
          check(gap <= phase_bound, $sformatf("block %0d: mean phase %0.5f symbol from the block before the event",
                                              b, block_phase - before_phase));
        end
      end
      measure_timing = 1'b0;
      worst_watch = 1'b0;
      if (data_event != "") begin
        $display("  event: block means at most %0.4f symbol and samples at most %0.4f symbol from the block before",
                 worst_block, worst_since);
        check(event_block < blocks - 1, "event too late to be measured");
      end
      if (data_event == "bad_pilot") begin
        $display("  %0d bad pilot read beyond %0d, %0d pilot errors limited", bad_large, BAD_LEVEL, errors_clipped);
        check(bad_seen == 1 && bad_large == 1, $sformatf("%0d of 1 bad pilot read beyond %0d", bad_large, BAD_LEVEL));
        check(errors_clipped > 0, "no pilot error limited");
      end
      if (data_event == "ppm_step")
        check(worst_since <= track_bound, $sformatf("phase %0.4f symbol from the block before the step",
                                                    worst_since));
      if (data_event == "bias") check(offset_updates > 0, "no offset update");
      if (data_event == "hold") begin
        check(hold_offset != 0, "offset 0 when the hold began, so the hand-over is not exercised");
        check(offset_updates > updates_before, "no offset update after the release");
      end
      $display("  timing lock in block%s, unlock in block%s, %0d decision-directed errors checked",
               blocks_text(timing_lock_blocks), blocks_text(timing_unlock_blocks), dd_checks);
      check(locked && lock, $sformatf("locked_o %0d lock_o %0d at the end", locked, lock));
      check(timing_unlock_blocks.size() == 0, "timing lock lost");
      check(dd_checks > 100, "too few decision-directed errors");
      check(timing_count > 100, "too few timing measurements");
      if (timing_count > 0) begin
        mean_error = timing_sum / real'(timing_count);
        rms = $sqrt(timing_sq / real'(timing_count) - mean_error * mean_error);
        total = $sqrt(timing_sq / real'(timing_count));
        freq_mean = freq_sum / real'(freq_count);
        $display("  frequency word %0.1f, offset %0d (%0.3f ppm off)", freq_mean, ppm_word(ppm),
                 (freq_mean - real'(ppm_word(ppm))) / 4294.967296);
        $display("  measured over blocks %0d to %0d: sampling %0.4f symbol from the design phase,",
                 measure_from, blocks - 1, mean_error);
        $display("  rms %0.4f about the mean, rms timing error %0.4f symbol", rms, total);
        check((freq_mean - real'(ppm_word(ppm))) / 4294.967296 < 1.0 &&
                  (real'(ppm_word(ppm)) - freq_mean) / 4294.967296 < 1.0, "frequency word off");
        check(total <= max_rms, $sformatf("rms timing error %0.4f above %0.3f", total, max_rms));
      end
    endtask

    // Phase pulse at the loop closing, measured before the loop takes an error
    static task automatic test_phase_load();
      int runs;
      real worst;
      runs = 4;
      void'($value$plusargs("runs=%d", runs));
      check_tags = 1'b0;
      loop_hold = 1'b0;
      timing_target = ted_zero() - real'(main_lag);
      worst = 0.0;
      $display("phase_load: offset %0d/32, pulse of 2^%0d cycles, %0d runs",
               int'($signed(cfg.phase_offset)), cfg.phase_load_length, runs);
      for (int n = 0; n < runs; n++) begin
        real phase;
        int first_pos;
        real error_before;
        real error_after;
        real moved;
        real miss;
        longint start;
        phase = (real'(n) + urand()) / real'(runs);
        first_pos = first_pos_pick();
        begin_run(phase, 0.0, first_pos);
        pulse_seen = 1'b0;
        while (!locked) tick();
        tick();
        error_before = last_error;
        start = cycle;
        moved = real'(int'(coarse_phase) + int'($signed(cfg.phase_offset))) / 32.0;
        while (model_pulse != 0) tick();
        run(64);
        error_after = last_error;

        // Remove the drift of the seeded frequency word over the same cycles
        moved -= real'(model_freq) * real'(cycle - start) / 4294967296.0;
        miss = error_after - error_before - moved;
        miss -= $floor(miss + 0.5);
        $display(
            "  start phase %0.3f: coarse phase %0d/32, error %0.3f before and %0.3f after a move of %0.3f",
            phase, coarse_phase, error_before, error_after, moved);
        check(pulse_seen, "no phase pulse");
        check(last_error_valid, "no timing measurement after the pulse");
        check(miss < 0.02 && miss > -0.02, $sformatf(
              "sampling instant moved %0.3f symbol from the phase load", miss));
        if ((error_after < 0 ? -error_after : error_after) > worst)
          worst = error_after < 0 ? -error_after : error_after;
      end
      $display("  worst error after the pulse %0.3f symbol (not a target)", worst);
    endtask

    static task automatic test_agc();
      int  first_pos;
      real level;
      real target_db;
      int  blocks;
      int  gain_before;
      int  value;
      blocks = 6;
      first_pos = first_pos_pick();
      agc_enable = 1'b1;
      gain_reg = gain_t'(100);
      agc_target = agc_target_t'(80);
      if ($value$plusargs("gain=%d", value)) gain_reg = gain_t'(value);
      if ($value$plusargs("agc_target=%d", value)) agc_target = agc_target_t'(value);
      $display("agc: start at gain word %0d, target rms %0d", gain_reg, agc_target);
      begin_run(urand(), 0.0, first_pos);
      tick();
      check(pga_gain == gain_reg, $sformatf(
            "pga_gain_o %0d after reset, gain_i %0d", pga_gain, gain_reg));
      for (int b = 1; b <= blocks; b++) begin
        run_to(block_start(b, first_pos) + int'(S1_LAST_SYM) + 40);
        level = s1_power(b);
        $display("  block %0d: gain word %0d, S1 rms %0.1f", b, pga_gain, $sqrt(level));
        if (b == blocks - 1) gain_before = int'(pga_gain);
      end
      target_db = 10.0 * $log10(level / (real'(agc_target) * real'(agc_target)));
      $display("  S1 level %0.2f dB from the target", target_db);
      check(target_db < 1.0 && target_db > -1.0, $sformatf(
            "S1 level %0.2f dB from the target", target_db));
      check(int'(pga_gain) - gain_before <= 1 && gain_before - int'(pga_gain) <= 1,
            "gain still moving");
      $display("  %0d gain steps checked against the AGC rule", agc_checks);
      check(agc_checks >= blocks - 1, "too few AGC steps checked");
      agc_enable = 1'b0;
      run(3);
      check(pga_gain == gain_reg, "pga_gain_o does not follow gain_i with the AGC off");
    endtask

    // Mean square of the samples that carry the main cursor of S1 in a block
    static function automatic real s1_power(longint blk);
      real sum;
      sum = 0.0;
      for (longint i = driven - RING + 1; i < driven; i++) begin
        longint index;
        index = tx_index_of(i);
        if (i >= 0 && tx_known(
                index
            ) && tx_blk[int'(index%RING)] == blk &&
                tx_pos[int'(index%RING)] >= int'(GUARD_LEN) + int'(main_lag) &&
                tx_pos[int'(index%RING)] < int'(GUARD_LEN + PILOT_LEN) + int'(main_lag)) begin
          sum += real'(adc_hist[int'(i%RING)]) ** 2;
        end
      end
      return sum / real'(PILOT_LEN);
    endfunction

    static task automatic test_reset();
      int first_pos;
      longint reset_at;
      int reset_len;
      first_pos = first_pos_pick();
      reset_len = 3;
      void'($value$plusargs("reset_len=%d", reset_len));
      $display("reset: reset for %0d cycles in the data of block 3", reset_len);
      begin_run(urand(), 0.0, first_pos);
      run_to(block_start(3, first_pos) + 5 * SB_LEN + 17);
      check(locked, "not locked before the reset");
      rst_n = 1'b0;
      repeat (reset_len) begin
        tick();
        check(
            !smp_valid && !locked && !lock && !s1_hit && !s1_miss && !s1_lost && !coarse_valid &&
                !ted_valid,
            "outputs active in reset");
      end
      rst_n = 1'b1;
      reset_at = driven;
      check(ted == 0 && dd_value == 0, "detector outputs not 0 after reset");
      tick();
      $display("  sample %0d driven in the first cycle after reset", reset_at);
      run_to(reset_at + ACQ_LAT + 2);
      check(smp_checks > 0, "no sample checked");
      run_to(block_start(6, first_pos) + 400);
      expect_blocks("detection", detect_blocks, '{1, 4});
      expect_blocks("lock", lock_blocks, '{2, 5});
      expect_blocks("S1 hits", hit_blocks, '{2, 3, 5, 6});
      check(locked, "not locked at the end of the run");
    endtask

    // S1 missing in the block after the first detection, so the confirm window
    // passes empty and the search starts again
    static task automatic test_confirm_miss();
      int first_pos;
      first_pos = first_pos_pick();
      s1_off_first = 2;
      s1_off_last = 2;
      $display("confirm_miss: S1 removed in block 2, the block that should confirm");
      begin_run(urand(), 0.0, first_pos);
      run_to(block_start(6, first_pos) + 400);
      expect_blocks("detection", detect_blocks, '{1, 3});
      expect_blocks("lock", lock_blocks, '{4});
      expect_blocks("S1 hits", hit_blocks, '{4, 5, 6});
      expect_blocks("S1 misses", miss_blocks, '{});
      check(locked, "not locked at the end of the run");
    endtask

    // Reset released so that the S1 peak is the k-th sample after it, across
    // the point where detection starts
    static task automatic test_reset_edge();
      int first_pos;
      int reset_len;
      int low;
      int high;
      longint peak_sample;
      first_pos = first_pos_pick();
      reset_len = 3;
      low = 124;
      high = 136;
      void'($value$plusargs("edge_low=%d", low));
      void'($value$plusargs("edge_high=%d", high));
      check_tags = 1'b0;
      $display("reset_edge: S1 peak at sample %0d to %0d after the reset", low, high);
      begin_run(urand(), 0.0, first_pos);
      while (!smp_valid) tick();
      peak_sample = driven - 1 - ACQ_LAT;
      for (int k = low; k <= high; k++) begin
        longint target;
        longint detected;
        target = peak_sample + 2 * BLOCK_LEN;
        peak_sample = target;

        // The sample driven before the release is the first one the unit takes
        run_to(target - k + 1 - reset_len);
        rst_n = 1'b0;
        repeat (reset_len) tick();
        rst_n = 1'b1;
        detected = -1;
        while (driven < target + BLOCK_LEN + 400) begin
          tick();
          if (smp_valid && detected < 0) detected = driven - 1 - ACQ_LAT;
        end
        $display("  peak %0d samples after the reset: %s", k,
                 detected == target ? "found in the same block" :
                 detected == target + BLOCK_LEN ? "found one block later" :
                 $sformatf("found at sample %0d", detected - target));
        check(detected == (k >= FIRST_PEAK ? target : target + BLOCK_LEN), $sformatf(
              "S1 peak %0d samples after the reset, detection starts at %0d", k, FIRST_PEAK));
      end
    endtask

    // AGC on, with agc_enable_i low for one cycle at offsets -3 to +3 from the
    // S1 hit of successive blocks; the gain word is checked by the C model only
    static task automatic test_agc_hold();
      int first_pos;
      int low;
      int high;
      longint peak_sample;
      first_pos = first_pos_pick();
      low = -3;
      high = 3;
      agc_enable = 1'b1;
      agc_rule_check = 1'b0;
      gain_reg = gain_t'(100);
      agc_target = agc_target_t'(80);
      $display("agc_hold: AGC from gain word %0d, target %0d, one cycle of hold near each S1 hit",
               gain_reg, agc_target);
      begin_run(urand(), 0.0, first_pos);
      while (!locked) tick();
      peak_sample = -1;
      while (peak_sample < 0) begin
        tick();
        if (s1_hit) peak_sample = driven - 1 - ACQ_LAT;
      end
      for (int offset = low; offset <= high; offset++) begin
        int gain_before;
        peak_sample += BLOCK_LEN;

        // Alternate the target by 6 dB so that every hit asks for a full step
        agc_target = agc_target_t'(offset % 2 == 0 ? 80 : 40);

        // Inputs set after the tick that shows s1_hit_o belong to its cycle
        run_to(peak_sample + ACQ_LAT + 1 + offset);
        gain_before = int'(pga_gain);
        agc_enable = 1'b0;
        tick();
        agc_enable = 1'b1;
        run(6);
        $display("  hold at offset %0d from the S1 hit, target %0d: gain word %0d before, %0d after",
                 offset, agc_target, gain_before, pga_gain);
        check(s1_hit_cycle_seen(peak_sample), "S1 hit not where expected");
      end
      run(BLOCK_LEN);
    endtask

    static function automatic bit s1_hit_cycle_seen(longint sample);
      foreach (hit_samples[i]) if (hit_samples[i] == sample) return 1'b1;
      return 1'b0;
    endfunction

    static function automatic string gears_text();
      string text;
      text = "";
      foreach (rise_gears[i]) text = {text, $sformatf(" %0d", rise_gears[i])};
      return text;
    endfunction

    // One pull-in from a start phase: timing lock within a number of blocks
    // of block timing, block timing kept, and every sample from the rise of
    // timing lock on within the bound. Gives the blocks from block timing to
    // timing lock, or -1.
    static task automatic pull_in_run(real phase, real ppm, int lock_within, int after_blocks, output int late);
      int     first_pos;
      longint block_timing;
      longint timing_block;
      longint unlocks;
      first_pos = first_pos_pick();
      after_lock_clear();
      begin_run(phase, ppm, first_pos);
      after_lock_watch = 1'b1;
      run_to(block_start(3, first_pos));
      block_timing = lock_blocks.size() > 0 ? lock_blocks[0] : 2;
      run_to(block_start(block_timing + lock_within + 1 + after_blocks, first_pos));
      after_lock_watch = 1'b0;
      timing_block = timing_lock_blocks.size() > 0 ? timing_lock_blocks[0] : -1;
      unlocks = 0;
      foreach (timing_unlock_blocks[i])
        if (timing_block >= 0 && timing_unlock_blocks[i] >= timing_block) unlocks++;
      late = timing_block >= 0 ? int'(timing_block - block_timing) : -1;
      $display("  phase %0.3f: block timing in block %0d, timing lock in block %0d (gear%s at the rise), worst error %0.4f symbol over %0d samples after lock",
               phase, block_timing, timing_block, gears_text(), after_lock_worst, after_lock_samples);
      check(lock_blocks.size() == 1 && lost_blocks.size() == 0 && locked, $sformatf(
            "phase %0.3f: block timing in block%s, lost in block%s", phase, blocks_text(lock_blocks),
            blocks_text(lost_blocks)));
      check(timing_block >= 0 && timing_block <= block_timing + lock_within, $sformatf(
            "phase %0.3f: timing lock in block %0d, block timing in block %0d", phase, timing_block,
            block_timing));
      check(unlocks == 0 && lock, $sformatf("phase %0.3f: timing lock lost after it rose", phase));
      check(after_lock_samples > 1000, $sformatf("phase %0.3f: %0d samples after timing lock", phase,
                                                  after_lock_samples));
      check(after_lock_beyond == 0, $sformatf(
            "phase %0.3f: %0d samples more than %0.3f symbol from the reference after timing lock, worst %0.4f",
            phase, after_lock_beyond, after_lock_bound, after_lock_worst));
      if (miss_blocks.size() > 0) $display("  phase %0.3f: S1 missed in block%s", phase, blocks_text(miss_blocks));
    endtask

    // Evenly spread start phases at one clock offset
    static task automatic test_sweep();
      int  phases;
      int  lock_within;
      real ppm;
      int  latest;
      phases = 32;
      lock_within = 2;
      ppm = 0.0;
      after_lock_bound = 0.05;
      void'($value$plusargs("phases=%d", phases));
      void'($value$plusargs("ppm=%f", ppm));
      reset_settings();
      check_tags = 1'b0;
      loop_hold = 1'b0;
      timing_target = model_reference() - real'(main_lag);
      latest = 0;
      $display("sweep: %0d start phases at %0.1f ppm, reference %0.4f symbol after the pulse start", phases, ppm,
               timing_target + real'(main_lag));
      for (int n = 0; n < phases; n++) begin
        int late;
        pull_in_run((real'(n) + urand()) / real'(phases), ppm, lock_within, 1, late);
        if (late > latest) latest = late;
      end
      $display("sweep: timing lock at most %0d blocks after block timing", latest);
    endtask

    // Lock must not rise while the loop is still pulling in. Start half a
    // symbol from the reference, where the pull-in is longest, and require
    // gear 2 at every rise and every later sample within the bound.
    static task automatic test_lock_pullin();
      int  runs;
      real ppm;
      runs = 6;
      ppm = 0.0;
      after_lock_bound = 0.05;
      void'($value$plusargs("runs=%d", runs));
      void'($value$plusargs("ppm=%f", ppm));
      reset_settings();
      check_tags = 1'b0;
      loop_hold = 1'b0;
      timing_target = model_reference() - real'(main_lag);
      $display("lock_pullin: %0d runs starting about half a symbol from the reference", runs);
      for (int n = 0; n < runs; n++) begin
        int  late;
        real phase;
        phase = timing_target + 0.5 + 0.04 * (real'(n) / real'(runs) - 0.5);
        phase -= $floor(phase);
        pull_in_run(phase, ppm, 2, 2, late);
        foreach (rise_gears[i]) check(rise_gears[i] == 2, $sformatf("timing lock rose in gear %0d", rise_gears[i]));
      end
    endtask

    // One bad pilot in each of two blocks after lock, reading near +8191 and
    // -8191, must not take the lock down
    static task automatic test_lock_bad_pilot();
      int blocks;
      int first_pos;
      int events[2];
      real ppm;
      blocks = 12;
      bad_pilot = 5;
      ppm = 0.0;
      events = '{6, 9};
      void'($value$plusargs("blocks=%d", blocks));
      void'($value$plusargs("bad_pilot=%d", bad_pilot));
      void'($value$plusargs("ppm=%f", ppm));
      reset_settings();
      check_tags = 1'b0;
      loop_hold = 1'b0;
      timing_target = model_reference() - real'(main_lag);
      first_pos = first_pos_pick();
      bad_first = -1;
      bad_large = 0;
      $display("lock_bad_pilot: S2%0d replaced in blocks %0d and %0d", bad_pilot, events[0], events[1]);
      begin_run(urand(), ppm, first_pos);
      for (int e = 0; e < 2; e++) begin
        run_to(block_start(events[e], first_pos));
        check(lock, $sformatf("no timing lock before block %0d", events[e]));

        // Scale the window to the main cursor of the last good pilot, inside the ADC range
        bad_gain = real'(acc_main) / real'(PILOT_LEN);
        if (bad_gain > 200.0 / 3.2) bad_gain = 200.0 / 3.2;
        bad_sign = e == 0 ? 1 : -1;
        bad_first = bad_window_start();
        run_to(block_start(events[e] + 1, first_pos));
        check(driven > bad_first + int'(PILOT_LEN) + ACQ_LAT + 64, "bad window not passed within its block");
        bad_first = -1;
      end
      run_to(block_start(blocks, first_pos));
      $display("  timing lock in block%s, unlock in block%s, %0d bad pilots read beyond %0d",
               blocks_text(timing_lock_blocks), blocks_text(timing_unlock_blocks), bad_large, BAD_LEVEL);
      check(bad_large == 2, $sformatf("%0d of the 2 bad pilots read beyond %0d", bad_large, BAD_LEVEL));
      check(timing_lock_blocks.size() == 1 && timing_unlock_blocks.size() == 0, $sformatf(
            "timing lock in block%s, unlock in block%s", blocks_text(timing_lock_blocks),
            blocks_text(timing_unlock_blocks)));
      check(lost_pulses == 0, $sformatf("%0d lock_lost_o pulses", lost_pulses));
      check(lock && locked, "lock low at the end");
      check(lost_blocks.size() == 0, "block timing lost");
    endtask

    // Partner in S1-only with the registers at reset: S1 errors hold the loop
    // with their own gains, and block timing must hold
    static task automatic test_s1_hold();
      int  blocks;
      int  first_pos;
      int  check_misses;
      real ppm;
      blocks = 20;
      ppm = 100.0;
      check_misses = 1;
      void'($value$plusargs("blocks=%d", blocks));
      void'($value$plusargs("check_misses=%d", check_misses));
      void'($value$plusargs("ppm=%f", ppm));
      reset_settings();
      check_tags = 1'b0;
      loop_hold = 1'b0;
      timing_target = model_reference() - real'(main_lag);
      first_pos = first_pos_pick();
      check(mode == "s1only" && !cfg.pilot_s1, "the hold needs +mode=s1only and PILOT_S1 clear");
      $display("s1_hold: partner in S1-only for %0d blocks at %0.1f ppm, S1 gains 2^-%0d and 2^-%0d", blocks, ppm,
               cfg.s1_gain.kp, cfg.s1_gain.ki);
      begin_run(urand(), ppm, first_pos);
      for (int b = 1; b < blocks; b++) begin
        block_sum = 0.0;
        block_count = 0;
        run_to(block_start(b + 1, first_pos));
        $display("  block %0d: locked_o %0d, %0d errors taken to hold, block mean %0.4f symbol from the reference", b,
                 locked, hold_taken, block_count > 0 ? block_sum / real'(block_count) : 0.0);
      end
      $display("  block timing in block%s, S1 missed in block%s, lost in block%s", blocks_text(lock_blocks),
               blocks_text(miss_blocks), blocks_text(lost_blocks));
      check(lock_blocks.size() == 1 && lost_blocks.size() == 0 && locked, "block timing not held");
      if (check_misses != 0) check(miss_blocks.size() == 0, "S1 missed");
      check(hold_taken >= blocks - 4, $sformatf("only %0d errors taken to hold in %0d blocks", hold_taken, blocks));
    endtask

  endclass

  // Loop registers: one gear unless a case asks for more
  function automatic void init_cfg();
    int value;
    cfg = timing_cfg_reset(CW_PER_SB);
    for (int g = 0; g < 3; g++) begin
      cfg.gear[g].kp = CW_PER_SB == 1 ? 5'd5 : 5'd8;
      cfg.gear[g].ki = CW_PER_SB == 1 ? 5'd10 : 5'd13;
    end
    cfg.lock_thresh = 13'(TED_ONE / 10);
    cfg.unlock_thresh = 13'(3 * TED_ONE / 10);
    cfg.lock_count = 8'd8;
    cfg.unlock_count = 8'd1;
    cfg.gear_length = '0;

    // Leave the phase load off, which the full-size reset turns on, unless a case asks for it
    cfg.phase_load_enable = 1'b0;
    cfg.phase_offset = 6'sd9;

    // Take S1 errors and settle at the detector zero, as the models of the loop do
    cfg.pilot_s1 = 1'b1;
    cfg.ted_offset = '0;
    if ($value$plusargs("kp_shift=%d", value))
      for (int g = 0; g < 3; g++) cfg.gear[g].kp = 5'(value);
    if ($value$plusargs("ki_shift=%d", value))
      for (int g = 0; g < 3; g++) cfg.gear[g].ki = 5'(value);
    for (int g = 0; g < 3; g++) begin
      if ($value$plusargs($sformatf("gear%0d_kp=%%d", g), value)) cfg.gear[g].kp = 5'(value);
      if ($value$plusargs($sformatf("gear%0d_ki=%%d", g), value)) cfg.gear[g].ki = 5'(value);
    end
    if ($value$plusargs("gear0_length=%d", value)) cfg.gear_length[0] = 8'(value);
    if ($value$plusargs("gear1_length=%d", value)) cfg.gear_length[1] = 8'(value);
    if ($value$plusargs("pilot_s1=%d", value)) cfg.pilot_s1 = value != 0;
    if ($value$plusargs("ted_offset=%d", value)) cfg.ted_offset = TIM_TED_W'(value);
    if ($value$plusargs("lock_thresh=%d", value)) cfg.lock_thresh = 13'(value);
    if ($value$plusargs("unlock_thresh=%d", value)) cfg.unlock_thresh = 13'(value);
    if ($value$plusargs("lock_count=%d", value)) cfg.lock_count = 8'(value);
    if ($value$plusargs("unlock_count=%d", value)) cfg.unlock_count = 8'(value);
    if ($value$plusargs("phase_load=%d", value)) cfg.phase_load_enable = value != 0;
    if ($value$plusargs("load_length=%d", value)) cfg.phase_load_length = 4'(value);
    if ($value$plusargs("phase_offset=%d", value)) cfg.phase_offset = 6'(value);
    override_cfg();
  endfunction

  // Settings of the changed loop, also on top of the reset values
  function automatic void override_cfg();
    int value;
    if ($value$plusargs("dd_kp=%d", value)) cfg.dd_gain.kp = 5'(value);
    if ($value$plusargs("dd_ki=%d", value)) cfg.dd_gain.ki = 5'(value);
    if ($value$plusargs("dd_length=%d", value)) cfg.dd_length = 4'(value);
    if ($value$plusargs("dd_shift=%d", value)) cfg.dd_shift = 5'(value);
    if ($value$plusargs("pilot_in_data=%d", value)) cfg.pilot_in_data = value != 0;
    if ($value$plusargs("pilot_clip=%d", value)) cfg.pilot_clip = TIM_CLIP_W'(value);
    if ($value$plusargs("s1_kp=%d", value)) cfg.s1_gain.kp = 5'(value);
    if ($value$plusargs("s1_ki=%d", value)) cfg.s1_gain.ki = 5'(value);
    if ($value$plusargs("dd_mean=%d", value)) cfg.dd_mean = TIM_FILTER_W'(value);
    if ($value$plusargs("dd_track=%d", value)) cfg.dd_track = TIM_FILTER_W'(value);
    if ($value$plusargs("dd_limit=%d", value)) cfg.dd_limit = TIM_CLIP_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    int value;
    real snr_arg;
    string profile_name;
    real taps_out[64];
    rst_n = 1'b0;
    adc = '0;
    restart = 1'b0;
    direct_mode = 1'b0;
    direct_valid = 1'b0;
    direct_smp = '0;
    direct_tag = '0;
    chan = 0;
    wait (enable === 1'b1 || enable === 1'b0);
    #1;
    if (enable) begin
      test_name = "acquire";
      profile_name = "15m";
      snr = 25.0;
      mode = "full";
      seed = 1;
      void'($value$plusargs("test=%s", test_name));
      void'($value$plusargs("profile=%s", profile_name));
      if ($value$plusargs("snr=%f", snr_arg)) snr = snr_arg;
      void'($value$plusargs("mode=%s", mode));
      if ($value$plusargs("seed=%d", value)) seed = value;
      profile = PROFILE_15M;
      if (profile_name == "ideal") profile = PROFILE_IDEAL;
      if (profile_name == "50m") profile = PROFILE_50M;
      if (snr >= NOISELESS_DB) snr = NOISELESS_DB;

      // Register defaults
      thresh = 8'd64;
      miss_limit = 4'd3;
      agc_enable = 1'b0;
      gain_reg = gain_t'(1 << (GAIN_W - 1));
      agc_target = 8'd64;
      loop_hold = 1'b1;
      freq_hold = '0;
      dd_enable = 1'b0;
      dd_hold = 1'b0;
      thp_on = 1'b0;
      ffe_valid = 1'b0;
      ffe_z = '0;
      ffe_tag = '0;
      init_cfg();
      if ($value$plusargs("thresh=%d", value)) thresh = thresh_t'(value);
      if ($value$plusargs("miss_limit=%d", value)) miss_limit = miss_limit_t'(value);
      if ($value$plusargs("freq_hold=%d", value)) freq_hold = freq_word_t'(value);
      if ($value$plusargs("agc=%d", value)) agc_enable = value != 0;
      if ($value$plusargs("gain_random=%d", value) && value != 0)
        gain_reg = gain_t'($urandom_range(160, 96));

      // The main cursor of the symbol-spaced channel
      taps = qph_chan_taps(profile, taps_out);
      main_lag = '0;
      for (int k = 1; k < taps; k++)
      if (taps_out[k] > taps_out[int'(main_lag)]) main_lag = lag_t'(k);
      if ($value$plusargs("main_lag=%d", value)) main_lag = lag_t'(value);

      verbose = 1'b0;
      if ($value$plusargs("verbose=%d", value)) verbose = value != 0;
      max_cycles = 64'd4_000_000;
      if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
      check_tags = 1'b1;
      slip_at = -1;
      slip_skip = 1'b0;
      s1_off_first = -1;
      s1_off_last = -2;
      errors = 0;
      agc_due = -1;
      agc_checks = 0;
      agc_rule_check = 1'b1;
      lock_falls = 0;
      lost_pulses = 0;
      s1_dropped = 0;
      errors_clipped = 0;
      gear_seen = 0;
      pulse_seen = 1'b0;
      dd_checks = 0;
      cycle = 0;
      bad_first = -1;
      after_lock_watch = 1'b0;
      init_pilots();
      cmodel_on = 1'b0;
      if ($value$plusargs("cmodel=%d", value)) cmodel_on = value != 0;
      cmodel_checks = 0;
      cmodel_mismatches = 0;
      cmodel_ted_checks = 0;
      cmodel_dd_checks = 0;
      cmodel_both = 0;
      cmodel_offset_due = 0;
      hold_taken = 0;
      offset_updates = 0;
      if (cmodel_on) begin
        cmodel_settings(cmodel_cfg);
        cmodel = qph_dpi_timing_create(1, cmodel_cfg);
        cmodel_float = qph_dpi_timing_create(0, cmodel_cfg);
        check(cmodel != 0 && cmodel_float != 0, "C model of the loop not created");
        float_gap_sum = 0.0;
        float_gap_max = 0.0;
        float_gap_count = 0;
        $display("tb_acq: loop outputs compared with the C model every cycle");
      end
      acqmodel_on = 1'b0;
      if ($value$plusargs("acqmodel=%d", value)) acqmodel_on = value != 0;
      acqmodel_cycles = 0;
      acqmodel_mismatches = 0;
      acqmodel_hits = 0;
      acqmodel_tags = 0;
      acqmodel_gain_steps = 0;
      acqmodel_coarse = 0;
      acqmodel_gain_seen = 1 << (GAIN_W - 1);
      acq_prev_valid = 1'b0;
      acq_gain_gap_max = 0.0;
      acq_phase_gap_max = 0.0;
      acq_freq_gap_max = 0.0;
      if (acqmodel_on) begin
        acqmodel = qph_dpi_acq_create(int'(CW_PER_SB), 1);
        acqmodel_float = qph_dpi_acq_create(int'(CW_PER_SB), 0);
        check(acqmodel != 0 && acqmodel_float != 0, "C acquisition model not created");
        $display("tb_acq: acquisition outputs compared with the C model every cycle");
      end
      $display(
          "tb_acq: test %s, %s channel, SNR %0.1f dB, %0d codeword(s) per sub-block, main lag %0d",
          test_name, profile_name, snr, CW_PER_SB, main_lag);
      $display("tb_acq: AGC %0s, start gain word %0d, target %0d", agc_enable ? "on" : "off",
               gain_reg, agc_target);

      running = 1'b1;
      case (test_name)
        "acquire": acq_cases::test_acquire();
        "loss":    acq_cases::test_loss();
        "restart": acq_cases::test_restart();
        "silent":  acq_cases::test_silent();
        "coarse":  acq_cases::test_coarse();
        "ted":     acq_cases::test_ted();
        "hold":    acq_cases::test_hold();
        "loop":    acq_cases::test_loop();
        "agc":     acq_cases::test_agc();
        "dd":      acq_cases::test_dd();
        "dd_loop": acq_cases::test_dd_loop();
        "phase_load": acq_cases::test_phase_load();
        "reset":   acq_cases::test_reset();
        "confirm_miss": acq_cases::test_confirm_miss();
        "reset_edge": acq_cases::test_reset_edge();
        "agc_hold": acq_cases::test_agc_hold();
        "sweep": acq_cases::test_sweep();
        "lock_pullin": acq_cases::test_lock_pullin();
        "lock_bad_pilot": acq_cases::test_lock_bad_pilot();
        "s1_hold": acq_cases::test_s1_hold();
        default:   fail($sformatf("unknown test %s", test_name));
      endcase

      if (chan != 0) qph_chan_free(chan);
      $display("checked %0d samples, %0d tags, %0d peaks, %0d detector outputs, %0d loop cycles",
               smp_checks, tag_checks, phase_checks, ted_checks, loop_checks);
      $display("closed loop: %0d S1 errors unused, %0d taken to hold, %0d pilot errors limited after the offset",
               s1_dropped, hold_taken, errors_clipped);
      $display("decision-directed offset: %0d updates", offset_updates);
      if (test_name == "loop" && !cfg.pilot_s1)
        check(s1_dropped > 0, "no S1 error reached the closed loop to be dropped");
      $display("ran %0d cycles", cycle);
      check(smp_checks > 0 && loop_checks > 0, "nothing checked");
      check(test_name == "silent" || test_name == "coarse" || ted_checks > 0,
            "no detector output checked");
      if (test_name != "coarse" && test_name != "loop" && test_name != "ted" &&
          test_name != "silent" && test_name != "dd" && test_name != "dd_loop" &&
          test_name != "phase_load" && test_name != "reset_edge" && test_name != "sweep" &&
          test_name != "lock_pullin" && test_name != "lock_bad_pilot" && test_name != "s1_hold") begin
        check(tag_checks > 0 && phase_checks > 0, "no tag or peak checked");
      end
      if (cmodel_on) begin
        $display("C model: %0d cycles, %0d pilot and %0d decision-directed errors, %0d mismatches",
                 cmodel_checks, cmodel_ted_checks, cmodel_dd_checks, cmodel_mismatches);
        $display("C model: %0d cycles with both errors on the closed loop", cmodel_both);
        if (float_gap_count > 0)
          $display("C model: floating-point loop word %0.1f from the fixed-point one on average, %0.1f at most",
                   float_gap_sum / real'(float_gap_count), float_gap_max);
        check(cmodel_checks > 0 && cmodel_ted_checks > 0, "C model compared nothing");
        check(cmodel_mismatches == 0, $sformatf("%0d cycles differ from the C model",
                                                cmodel_mismatches));
      end
      if (acqmodel_on) begin
        $display("C acquisition model: %0d cycles, %0d tags, %0d S1 hits, %0d gain changes, %0d coarse estimates, %0d mismatches",
                 acqmodel_cycles, acqmodel_tags, acqmodel_hits, acqmodel_gain_steps,
                 acqmodel_coarse, acqmodel_mismatches);
        $display("C acquisition model: floating point from fixed point at most %0.2f gain steps, %0.2f/32 phase, %0.1f frequency steps",
                 acq_gain_gap_max, acq_phase_gap_max, acq_freq_gap_max);
        check(acqmodel_cycles > 0 && acqmodel_tags > 0, "C acquisition model compared nothing");
        check(test_name == "silent" || acqmodel_hits > 0, "no S1 hit compared with the C model");
        check(acqmodel_mismatches == 0, $sformatf("%0d differences from the C acquisition model",
                                                  acqmodel_mismatches));
      end
      if (errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED");
        $fatal(1, "%0d errors", errors);
      end
    end
  end

endmodule
