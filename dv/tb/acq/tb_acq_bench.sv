// Acquisition and timing bench for one block size

module tb_acq_bench
  import qph_pkg::*;
  import qph_acq_pkg::*;
  import qph_channel_dpi::*;
  import tb_acq_pkg::*;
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

  // Acquisition ports
  logic        rst_n;
  adc_word_t   adc;
  logic        restart;
  thresh_t     thresh;
  lag_t        main_lag;
  miss_limit_t miss_limit;
  logic        agc_enable;
  gain_t       gain_reg;
  agc_target_t agc_target;
  logic        smp_valid;
  adc_word_t   smp;
  rx_tag_t     smp_tag;
  gain_t       pga_gain;
  logic        coarse_valid;
  freq_word_t  coarse_freq;
  logic        locked;
  logic        s1_hit;
  logic        s1_miss;
  logic        s1_lost;
  corr_t       peak_value;
  phase_t      coarse_phase;

  // Timing ports, fed by the acquisition or directly by the bench
  logic        direct_mode;
  logic        direct_valid;
  adc_word_t   direct_smp;
  rx_tag_t     direct_tag;
  logic        tim_valid;
  adc_word_t   tim_smp;
  rx_tag_t     tim_tag;
  logic        tim_locked;
  logic        loop_hold;
  freq_word_t  freq_hold;
  shift_t      kp_shift;
  shift_t      ki_shift;
  ted_mag_t    lock_thresh;
  ted_mag_t    unlock_thresh;
  count_t      lock_count;
  freq_word_t  freq_word;
  logic        lock;
  logic        ted_valid;
  ted_t        ted;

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
      .locked_i           (tim_locked),
      .coarse_freq_valid_i(coarse_valid),
      .coarse_freq_i      (coarse_freq),
      .loop_hold_i        (loop_hold),
      .freq_hold_i        (freq_hold),
      .main_lag_i         (main_lag),
      .kp_shift_i         (kp_shift),
      .ki_shift_i         (ki_shift),
      .lock_thresh_i      (lock_thresh),
      .unlock_thresh_i    (unlock_thresh),
      .lock_count_i       (lock_count),
      .freq_word_o        (freq_word),
      .lock_o             (lock),
      .ted_valid_o        (ted_valid),
      .ted_o              (ted)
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

  // Events, by transmit block
  longint      hit_blocks          [$                 ];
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
  longint      loop_checks;

  // Timing error against the sampling instant
  bit          measure_timing;
  real         timing_target;
  real         timing_sum;
  real         timing_sq;
  longint      timing_count;
  real         freq_sum;
  real         ted_abs_sum;
  longint      ted_abs_count;
  longint      timing_lock_blocks  [$                 ];
  longint      timing_unlock_blocks[$                 ];
  bit          prev_lock;
  longint      freq_count;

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
    return 16 * (2 * int'($urandom_range(15)) - 15);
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
    real low;
    real high;
    real mid;
    low  = real'(main_lag) - 0.5;
    high = real'(main_lag) + 0.9;
    for (int n = 0; n < 40; n++) begin
      mid = 0.5 * (low + high);
      if (pulse(mid - 1.0) - pulse(mid + 1.0) < 0.0) low = mid;
      else high = mid;
    end
    return 0.5 * (low + high);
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

    // Events in the block of the sample that leaves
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
    if (measure_timing && smp_valid && locked && lock && out_index % 97 == 0 && tx_known(
            index
        )) begin
      real instant;
      real error;
      longint nearest;
      int offset;
      instant = instant_hist[slot];
      nearest = longint'($rtoi($floor(instant - timing_target + 0.5)));
      if (tx_known(nearest) && tx_pos[int'(nearest%RING)] >= 0) begin
        offset = pos_of_tag(smp_tag) - tx_pos[int'(nearest%RING)];
        if (offset > BLOCK_LEN / 2) offset -= BLOCK_LEN;
        if (offset < -BLOCK_LEN / 2) offset += BLOCK_LEN;
        error = instant - real'(nearest + offset) - timing_target;
        timing_sum += error;
        timing_sq += error * error;
        timing_count++;
        freq_sum += real'(freq_word);
        freq_count++;
      end
    end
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

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
    observe();
    drive();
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

  // Loop reference, one step per clock edge
  function automatic void loop_reference();
    bit closed;
    bit closing;
    int seed_word;
    closed = tim_locked && !loop_hold;
    closing = closed && !model_closed;
    seed_word = coarse_valid ? int'(coarse_freq) : (model_fresh ? model_coarse : 0);
    if (loop_hold) begin
      model_integ = longint'(freq_hold) <<< INT_F;
      model_freq  = int'(freq_hold);
    end else if (closing) begin
      model_integ = sat_integ((longint'(model_freq) + seed_word) <<< INT_F);
      model_freq  = integ_to_freq((longint'(model_freq) + seed_word) <<< INT_F);
    end else if (closed && model_term_valid) begin
      model_integ = sat_integ(model_integ + model_step);
    end else if (closed && model_integ_valid) begin
      model_freq = integ_to_freq(model_integ + model_prop);
    end
    model_integ_valid = closed && model_term_valid;
    model_term_valid  = closed && ted_valid;
    if (ted_valid) begin
      model_prop = (longint'(ted) <<< 20) >>> kp_shift;
      model_step = (longint'(ted) <<< 20) >>> ki_shift;
    end
    if (coarse_valid) begin
      model_coarse = int'(coarse_freq);
      model_fresh  = 1'b1;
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
  endfunction

  always @(posedge clk) begin
    edges++;
    if (enable) begin
      if (!rst_n) begin
        ref_ted_q.delete();
        ref_edge_q.delete();
        hist_valid = '{default: 1'b0};
        hist_cont  = 1'b0;
        acc_clean  = 1'b0;
        loop_reset();
      end else begin
        // Compare the outputs of the last edge
        if (int'(freq_word) != model_freq) begin
          fail($sformatf("freq_word_o %0d, reference %0d", freq_word, model_freq));
          model_freq = int'(freq_word);
        end
        loop_checks++;
        if (ted_valid) begin
          if (ref_ted_q.size() == 0) begin
            fail($sformatf("ted_o %0d without a pilot in the reference", ted));
          end else begin
            int expected;
            longint delay;
            expected = ref_ted_q.pop_front();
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
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cases

  function automatic string blocks_text(longint blocks[$]);
    string text;
    text = "";
    foreach (blocks[i]) text = {text, $sformatf(" %0d", blocks[i])};
    return text;
  endfunction

  function automatic void expect_blocks(string what, longint got[$], longint want[$]);
    check(got == want, $sformatf(
          "%s in blocks%s, expected%s", what, blocks_text(got), blocks_text(want)));
  endfunction

  // First block whose S1 the search can see, and the cycle budget of a run
  function automatic int first_pos_pick();
    return 200 + int'($urandom_range(BLOCK_LEN - 600));
  endfunction

  function automatic longint block_start(longint blk, int first_pos);
    return blk * BLOCK_LEN - longint'(first_pos);
  endfunction

  task automatic test_acquire();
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
  function automatic void check_coarse_phase(real phase);
    real offset;
    real estimate;
    if (profile != PROFILE_IDEAL) return;
    offset   = real'(main_lag) - (real'(peak_lag) + phase);
    estimate = real'(coarse_phase) / 32.0;
    $display("  coarse phase %0.3f, pulse peak at %0.3f symbol from the sample", estimate, offset);
    check(estimate - offset < 0.125 && offset - estimate < 0.125, $sformatf(
          "coarse phase %0.3f, expected %0.3f", estimate, offset));
  endfunction

  task automatic test_loss();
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

  task automatic test_silent();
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

  task automatic test_restart();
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

  task automatic test_coarse();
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

  task automatic test_ted();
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

  task automatic test_hold();
    int first_pos;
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
    $display("  released at %0d cycles", cycle);
    loop_hold = 1'b0;
    run(2 * BLOCK_LEN);
    loop_hold = 1'b1;
    freq_hold = 0;
    run(10);
    check(freq_word == 0, "freq_word_o did not return to freq_hold_i");
  endtask

  // Move the sampling instant by rebuilding the channel at a shifted phase
  task automatic phase_step(real delta, real ppm);
    real instant;
    instant = qph_chan_instant(chan);
    qph_chan_free(chan);
    chan = qph_chan_create(profile, snr, int'(seed), instant + delta, ppm);
    check(chan != 0, "channel not created");
    for (longint j = 0; j < pushed; j++)
      qph_chan_push(chan, j < pushed - 128 ? 0 : tx_dac[int'(j%RING)]);
  endtask

  task automatic test_loop();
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
    lock_by = 6;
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
    timing_target = ted_zero() - real'(main_lag);
    first_pos = first_pos_pick();
    $display("loop: %0.1f ppm, gains 2^-%0d and 2^-%0d, %0d blocks", ppm, kp_shift, ki_shift,
             blocks);
    begin_run(urand(), ppm, first_pos);
    if (step_block > 0) begin
      run_to(block_start(step_block, first_pos) + 5 * SB_LEN);
      check(lock, "no timing lock before the phase step");
      $display("  phase step of %0.2f symbol in block %0d after timing lock in block%s", step,
               step_block, blocks_text(timing_lock_blocks));
      phase_step(step, ppm);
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
    if (step_block > 0) begin
      check(
          timing_unlock_blocks.size() > 0 && timing_unlock_blocks[0] >= step_block &&
            timing_unlock_blocks[0] <= step_block + 1,
          "no loss of timing lock after the step");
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
          "  sampling %0.4f symbol from the detector zero, rms %0.4f about the mean, %0.4f in all",
          mean_error, rms, $sqrt(timing_sq / real'(timing_count)));
      $display("  mean |ted_o| %0.4f", ted_abs_sum / real'(ted_abs_count));
      check((freq_mean - real'(ppm_word(ppm))) / 4294.967296 < tol_ppm && (real'(ppm_word(ppm
            )) - freq_mean) / 4294.967296 < tol_ppm, "frequency word off");
      check(rms < max_rms, $sformatf("rms timing error %0.4f", rms));
      check(mean_error < 0.1 && mean_error > -0.1, $sformatf("mean timing error %0.4f", mean_error
            ));
    end
  endtask

  task automatic test_agc();
    int  first_pos;
    real level;
    real target_db;
    int  blocks;
    int  gain_before;
    blocks = 6;
    first_pos = first_pos_pick();
    agc_enable = 1'b1;
    gain_reg = gain_t'(100);
    agc_target = agc_target_t'(80);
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
    agc_enable = 1'b0;
    run(3);
    check(pga_gain == gain_reg, "pga_gain_o does not follow gain_i with the AGC off");
  endtask

  // Mean square of the samples that carry the main cursor of S1 in a block
  function automatic real s1_power(longint blk);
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

  task automatic test_reset();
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
      kp_shift = CW_PER_SB == 1 ? 5'd5 : 5'd8;
      ki_shift = CW_PER_SB == 1 ? 5'd10 : 5'd13;
      lock_thresh = ted_mag_t'(TED_ONE / 10);
      unlock_thresh = ted_mag_t'(3 * TED_ONE / 10);
      lock_count = 8'd8;
      if ($value$plusargs("thresh=%d", value)) thresh = thresh_t'(value);
      if ($value$plusargs("miss_limit=%d", value)) miss_limit = miss_limit_t'(value);
      if ($value$plusargs("freq_hold=%d", value)) freq_hold = freq_word_t'(value);
      if ($value$plusargs("kp_shift=%d", value)) kp_shift = shift_t'(value);
      if ($value$plusargs("lock_thresh=%d", value)) lock_thresh = ted_mag_t'(value);
      if ($value$plusargs("unlock_thresh=%d", value)) unlock_thresh = ted_mag_t'(value);
      if ($value$plusargs("lock_count=%d", value)) lock_count = count_t'(value);
      if ($value$plusargs("ki_shift=%d", value)) ki_shift = shift_t'(value);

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
      cycle = 0;
      init_pilots();
      $display(
          "tb_acq: test %s, %s channel, SNR %0.1f dB, %0d codeword(s) per sub-block, main lag %0d",
          test_name, profile_name, snr, CW_PER_SB, main_lag);

      case (test_name)
        "acquire": test_acquire();
        "loss":    test_loss();
        "restart": test_restart();
        "silent":  test_silent();
        "coarse":  test_coarse();
        "ted":     test_ted();
        "hold":    test_hold();
        "loop":    test_loop();
        "agc":     test_agc();
        "reset":   test_reset();
        default:   fail($sformatf("unknown test %s", test_name));
      endcase

      if (chan != 0) qph_chan_free(chan);
      $display("checked %0d samples, %0d tags, %0d peaks, %0d detector outputs, %0d loop cycles",
               smp_checks, tag_checks, phase_checks, ted_checks, loop_checks);
      $display("ran %0d cycles", cycle);
      check(smp_checks > 0 && loop_checks > 0, "nothing checked");
      check(test_name == "silent" || test_name == "coarse" || ted_checks > 0,
            "no detector output checked");
      if (test_name != "coarse" && test_name != "loop" && test_name != "ted" &&
          test_name != "silent") begin
        check(tag_checks > 0 && phase_checks > 0, "no tag or peak checked");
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
