// Startup, tracking and relink scenarios, included in tb_top

  // Scenario settings
  string scenario = "";
  real apart_blocks = 0.0;
  real acquire_limit = 16.0;
  int track_blocks = 4;
  real max_rms = 0.02;
  real event_at = 1.0;
  real silence_blocks = 6.0;
  real relink_limit = 24.0;
  int change_profile = -1;
  real change_snr = -1.0;
  bit align_cursor = 1'b1;
  bit main_lag_write;
  int quality_threshold = -1;
  real step_ppm = 0.0;
  bit step_relink;
  real step_settle = 2.0;
  real step_required = 20.0;
  real phase_hold = 0.005;
  bit hold_b_reset;
  bit mdio_thp_commits;
  bit fallback_clean;

  initial begin
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("apart_blocks=%f", apart_blocks));
    void'($value$plusargs("acquire_limit=%f", acquire_limit));
    void'($value$plusargs("track_blocks=%d", track_blocks));
    void'($value$plusargs("max_rms=%f", max_rms));
    void'($value$plusargs("event_at=%f", event_at));
    void'($value$plusargs("silence_blocks=%f", silence_blocks));
    void'($value$plusargs("relink_limit=%f", relink_limit));
    void'($value$plusargs("change_profile=%d", change_profile));
    void'($value$plusargs("change_snr=%f", change_snr));
    void'($value$plusargs("quality_threshold=%d", quality_threshold));
    void'($value$plusargs("step_ppm=%f", step_ppm));
    void'($value$plusargs("step_settle=%f", step_settle));
    void'($value$plusargs("step_required=%f", step_required));
    void'($value$plusargs("phase_hold=%f", phase_hold));
    step_relink = $test$plusargs("step_relink");
    if ($test$plusargs("no_align")) align_cursor = 1'b0;
    main_lag_write = $test$plusargs("main_lag_write");
    mdio_thp_commits = $test$plusargs("mdio_thp_commits");
    fallback_clean = $test$plusargs("fallback_clean");
    hold_b_reset = apart_blocks > 0.0;
  end

  //--------------------------------------------------------------------------
  // Link state of each end as its registers report it
  //--------------------------------------------------------------------------
  realtime release_time[2];
  realtime data_seen[2] = '{-1.0, -1.0};
  realtime up_seen[2] = '{-1.0, -1.0};
  realtime lock_seen[2] = '{-1.0, -1.0};
  realtime dd_seen[2] = '{-1.0, -1.0};
  realtime data_entry[2] = '{-1.0, -1.0};
  logic [15:0] link_status[2];
  int link_drops[2];
  int state_changes[2];
  bit watching;
  int watchers_running;

  for (genvar i = 0; i < 2; i++) begin : g_release
    always @(posedge rst_rx_n[i]) release_time[i] = $realtime;
  end

  function automatic real blocks_since(int inst, realtime at);
    return (at - release_time[inst]) / block_time;
  endfunction

  function automatic bit in_data_up(int inst);
    return link_status[inst][2:0] == 3'(LS_DATA) && link_status[inst][3];
  endfunction

  //--------------------------------------------------------------------------
  // Timing error against the channel model's sampling instant
  //--------------------------------------------------------------------------
  int chan_profile[2];
  real ted_zero[2];
  bit timing_window;
  real timing_sum[2];
  real timing_sq[2];
  longint timing_count[2];
  real locked_sq[2];
  longint locked_count[2];

  function automatic int table_lag(int profile_in_use);
    real taps[64];
    int count = qph_chan_taps(profile_in_use, taps);
    int lag = 0;
    for (int k = 0; k < count; k++) if (taps[k] > taps[lag]) lag = k;
    return lag;
  endfunction

  // TIM_TED_OFFSET of the receiver fed by channel c, the reset value until it is read
  int ted_word[2] = '{-1638, -1638};
  real anchor[2];

  // The reference is the delay of the model where the mean pilot-aided error
  // of the S2 pilots through the whole pulse reads TIM_TED_OFFSET
  function automatic void set_profile_of(int c, int profile_in_use);
    chan_profile[c] = profile_in_use;
    ted_zero[c] = qph_dpi_timing_reference(profile_in_use, ted_word[c]);
    anchor[c] = ted_zero[c];
  endfunction

  // Mean phase of each receiver in sixteenths of a block, from a fixed anchor
  localparam int PHASE_BINS = 16;
  real phase_sum[2][int];
  real phase_sq[2][int];
  int phase_count[2][int];
  int phase_gain[2][int];

  function automatic void phase_sample(int rx, real offset);
    int bin = int'($floor($realtime / (block_time / PHASE_BINS)));
    real error = offset - $floor(offset + 0.5);
    if (!phase_sum[rx].exists(bin)) begin
      phase_sum[rx][bin] = 0.0;
      phase_sq[rx][bin] = 0.0;
      phase_count[rx][bin] = 0;
    end
    phase_sum[rx][bin] += error;
    phase_sq[rx][bin] += error * error;
    phase_count[rx][bin]++;
    phase_gain[rx][bin] = int'(pga_gain[rx]);
  endfunction

  // Print the mean and rms timing error and the gain word of every sixteenth of a block
  function automatic void dump_phase();
    for (int rx = 0; rx < 2; rx++) begin
      real shift = ted_zero[1-rx] - anchor[1-rx];
      foreach (phase_sum[rx][bin]) begin
        real mean = phase_sum[rx][bin] / real'(phase_count[rx][bin]);
        real sq = phase_sq[rx][bin] / real'(phase_count[rx][bin]);
        $display("[phase] %s %0.4f blocks: mean %0.4f rms %0.4f symbol, gain word %0d", inst_name(rx),
                 blocks_since(0, real'(bin) * block_time / PHASE_BINS), mean - shift,
                 $sqrt(sq - 2.0 * shift * mean + shift * shift), phase_gain[rx][bin]);
      end
    end
  endfunction

  // Mean and rms timing error of a receiver over the whole bins between two
  // times, from the reference in use; NaN when none was sampled
  function automatic void block_timing(int rx, realtime from, realtime to, output real mean, output real rms);
    real sum = 0.0;
    real sq = 0.0;
    int count = 0;
    real shift = ted_zero[1-rx] - anchor[1-rx];
    int first = int'($ceil(from / (block_time / PHASE_BINS)));
    int last = int'($floor(to / (block_time / PHASE_BINS))) - 1;
    for (int bin = first; bin <= last; bin++) begin
      if (phase_sum[rx].exists(bin)) begin
        sum += phase_sum[rx][bin];
        sq += phase_sq[rx][bin];
        count += phase_count[rx][bin];
      end
    end
    mean = count > 0 ? sum / real'(count) - shift : $sqrt(-1.0);
    rms = count > 0 ? $sqrt(sq / real'(count) - 2.0 * shift * sum / real'(count) + shift * shift) : $sqrt(-1.0);
  endfunction

  // Mean over the whole bins between two times, NaN when none was sampled
  function automatic real mean_phase(int rx, realtime from, realtime to);
    real sum = 0.0;
    int count = 0;
    int first = int'($ceil(from / (block_time / PHASE_BINS)));
    int last = int'($floor(to / (block_time / PHASE_BINS))) - 1;
    for (int bin = first; bin <= last; bin++) begin
      if (phase_sum[rx].exists(bin)) begin
        sum += phase_sum[rx][bin];
        count += phase_count[rx][bin];
      end
    end
    return count > 0 ? sum / real'(count) : $sqrt(-1.0);
  endfunction

  // Frames lost, marked bad or cut so far in both directions
  function automatic int frames_hit();
    int total = 0;
    for (int d = 0; d < 2; d++) total += scoreboard[d].lost + scoreboard[d].lost_in_window + scoreboard[d].marked;
    return total;
  endfunction

  // Channel c feeds the receiver of the other end
  function automatic void timing_sample(int c, real instant);
    real offset = instant - ted_zero[c];
    real error = offset - $floor(offset + 0.5);
    int rx = 1 - c;
    phase_sample(rx, instant - anchor[c]);
    if (lock_seen[rx] >= 0.0) begin
      locked_sq[rx] += error * error;
      locked_count[rx]++;
    end
    if (timing_window) begin
      timing_sum[rx] += error;
      timing_sq[rx] += error * error;
      timing_count[rx]++;
    end
  endfunction

  for (genvar c = 0; c < 2; c++) begin : g_timing_probe
    int spacing = 0;
    always @(posedge clk_tx[c]) begin
      if (watching && chan[c] != 0) begin
        spacing++;
        if (spacing == 97) begin
          spacing = 0;
          timing_sample(c, qph_chan_instant(chan[c]));
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Start-up from reset
  //--------------------------------------------------------------------------

  //--------------------------------------------------------------------------
  // THP commits over MDIO while the machine runs
  //--------------------------------------------------------------------------
  int mdio_commits[2];
  int mdio_overtaken[2];

  //--------------------------------------------------------------------------
  // Traffic and final accounting
  //--------------------------------------------------------------------------

  int relink_base[2];

  //--------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------
