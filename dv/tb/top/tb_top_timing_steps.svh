// Timing tracking steps, included in the steps class of tb_top

    // Measure the timing error of both receivers over the next block
    static task automatic measure_block(int index, string label);
      for (int rx = 0; rx < 2; rx++) begin
        timing_sum[rx] = 0.0;
        timing_sq[rx] = 0.0;
        timing_count[rx] = 0;
      end
      timing_window = 1'b1;
      #(block_time);
      timing_window = 1'b0;
      for (int rx = 0; rx < 2; rx++) begin
        real count = real'(timing_count[rx]);
        block_mean[rx].push_back(count > 0.0 ? timing_sum[rx] / count : 0.0);
        block_rms[rx].push_back(count > 0.0 ? $sqrt(timing_sq[rx] / count) : 0.0);
        track_sq[rx] += timing_sq[rx];
        track_count[rx] += timing_count[rx];
        if (timing_count[rx] < 100) fail($sformatf("only %0d timing samples of %s in %s block %0d", timing_count[rx],
                                                   inst_name(rx), label, index));
      end
      $display("[timing] %0t: %s block %0d, timing error A mean %0.4f rms %0.4f, B mean %0.4f rms %0.4f symbol",
               $realtime, label, index, block_mean[0][$], block_rms[0][$], block_mean[1][$], block_rms[1][$]);
    endtask

    // Check the block means and the rms over every block measured
    static task automatic check_blocks(int rx, string label);
      real total;
      real worst = 0.0;
      if (block_mean[rx].size() == 0 || track_count[rx] == 0) begin
        fail($sformatf("no timing error of %s measured %s", inst_name(rx), label));
        return;
      end
      foreach (block_mean[rx][b]) begin
        real size = block_mean[rx][b] < 0.0 ? -block_mean[rx][b] : block_mean[rx][b];
        if (size > worst) worst = size;
        if (size > mean_limit)
          fail($sformatf("mean timing error of %s %0.4f symbol in block %0d %s, the limit is %0.3f", inst_name(rx),
                         block_mean[rx][b], b + 1, label, mean_limit));
      end
      total = $sqrt(track_sq[rx] / real'(track_count[rx]));
      $display("[timing] RESULT %s receiver: rms timing error %0.4f symbol over %0d blocks %s, largest block mean %0.4f",
               inst_name(rx), total, block_mean[rx].size(), label, worst);
      if (total > max_rms)
        fail($sformatf("rms timing error of %s %0.4f symbol over the blocks %s, the limit is %0.3f", inst_name(rx), total,
                       label, max_rms));
    endtask

    static task automatic clear_blocks();
      for (int rx = 0; rx < 2; rx++) begin
        block_mean[rx] = {};
        block_rms[rx] = {};
        track_sq[rx] = 0.0;
        track_count[rx] = 0;
      end
    endtask

    // Measure whole blocks under traffic, ending early once a link drops or,
    // with stop_at_limit, once a block mean is past stop_mean
    static task automatic measure_blocks(int count, string label, bit stop_at_limit = 1'b0);
      for (int b = 0; b < count; b++) begin
        bit past = 1'b0;
        measure_block(b + 1, label);
        for (int rx = 0; rx < 2; rx++)
          if (block_mean[rx][$] > stop_mean || block_mean[rx][$] < -stop_mean) past = 1'b1;
        if (link_drops[0] != 0 || link_drops[1] != 0) begin
          fail($sformatf("link went down in block %0d %s, the remaining %0d blocks are not measured", b + 1, label,
                         count - b - 1));
          break;
        end
        if (stop_at_limit && past && b + 1 < count) begin
          $display("[timing] %0t: a block mean is past %0.3f symbol, the remaining %0d blocks are not measured",
                   $realtime, stop_mean, count - b - 1);
          break;
        end
      end
    endtask

    static task automatic expect_steady_link(string during);
      for (int i = 0; i < 2; i++) begin
        expect_no_relink(i, during);
        if (link_drops[i] != 0) fail($sformatf("link of %s went down %0d times %s", inst_name(i), link_drops[i], during));
      end
    endtask

    // Tracking with every loop closed from link up
    static task automatic scenario_track();
      bit up;
      start_both(up);
      if (!up) finish_scenario(1'b0);
      for (int i = 0; i < 2; i++) reference_in_use(i);
      start_traffic();
      clear_blocks();
      measure_blocks(track_blocks, "from link up", 1'b1);
      for (int rx = 0; rx < 2; rx++) check_blocks(rx, "from link up");
      expect_steady_link("under traffic");
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // Write the detector bias at the Data entry of one end, then measure from the write
    static task automatic bias_at_data_entry();
      logic [15:0] value;
      int offset;
      while (link_status[bias_inst][2:0] != 3'(LS_DATA)) #(block_time / 64);
      ext_write(bias_inst, EXT_TIM_DD_BIAS, 16'(dd_bias) & 16'h3FFF);
      for (int i = 0; i < 2; i++) begin
        int cause;
        read_relinks(i, bias_relinks[i], cause);
      end
      bias_time = $realtime;
      $display("[timing] %0t: %s in Data %0.2f blocks after its reset, TIM_DD_BIAS written with %0d", $realtime,
               inst_name(bias_inst), blocks_since(bias_inst, data_seen[bias_inst]), dd_bias);
      ext_read(bias_inst, EXT_TIM_DD_BIAS, value);
      if (value[13:0] != 14'(dd_bias))
        fail($sformatf("%s TIM_DD_BIAS reads 0x%04h after a write of %0d", inst_name(bias_inst), value, dd_bias));
      read_word(bias_inst, EXT_TIM_DD_OFFSET, offset);
      $display("[timing] %s TIM_DD_OFFSET %0d at the write", inst_name(bias_inst), int'($signed(14'(offset))));
      for (int i = 0; i < 2; i++) reference_in_use(i);
      clear_blocks();
      measure_blocks(bias_blocks, "after the bias");
      read_word(bias_inst, EXT_TIM_DD_OFFSET, offset);
      $display("[timing] %s TIM_DD_OFFSET %0d after %0d blocks", inst_name(bias_inst), int'($signed(14'(offset))),
               bias_blocks);
    endtask

    // Detector bias switched on at Data entry, which the loop must not follow
    static task automatic scenario_dd_bias();
      bit up;
      real walk;
      bit measured = 1'b0;
      fork
        begin
          bias_at_data_entry();
          measured = 1'b1;
        end
      join_none
      start_both(up);
      if (!up) finish_scenario(1'b0);
      start_traffic();
      wait (bias_time >= 0.0);
      relink_base = bias_relinks;
      wait (measured);
      if ($realtime < traffic_start + traffic_blocks * block_time) #(traffic_start + traffic_blocks * block_time - $realtime);
      check_blocks(bias_inst, "after the bias");
      if (block_mean[bias_inst].size() == bias_blocks) begin
        walk = block_mean[bias_inst][$] - block_mean[bias_inst][0];
        $display("[timing] RESULT %s receiver: mean timing error moved %0.4f symbol from block 1 to block %0d after the bias",
                 inst_name(bias_inst), walk, bias_blocks);
        if (walk > phase_hold || -walk > phase_hold)
          fail($sformatf("mean phase of %s moved %0.4f symbol over %0d blocks after the bias, the limit is %0.3f",
                         inst_name(bias_inst), walk, bias_blocks, phase_hold));
      end
      expect_steady_link("after the bias");
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // Poll the timing lock of one receiver. A lock that falls needs LOCK_COUNT
    // pilot errors to rise again, which at full size is several times the
    // largest gap between two reads. The pause lets the link watcher take the
    // register access between reads.
    static task automatic watch_lock(int rx);
      logic [15:0] status;
      bit was_locked = 1'b1;
      realtime last = $realtime;
      while (lock_watch) begin
        ext_read(rx, EXT_TIM_STATUS, status);
        lock_reads[rx]++;
        if ($realtime - last > lock_gap[rx]) lock_gap[rx] = $realtime - last;
        last = $realtime;
        if (was_locked && !status[0]) begin
          timing_lock_drops[rx]++;
          $display("[timing] %0t: timing lock of %s falls", $realtime, inst_name(rx));
        end
        was_locked = status[0];
        #(block_time / 256);
      end
    endtask

    // Check the line words under the burst against S2 and its guards, once
    // the last guard word is pushed and the whole span is still in the history
    static task automatic check_burst_words(int c, int start);
      int stats[4];
      int differ = 0;
      do begin
        @(negedge clk_tx[c]);
        qph_chan_stats(chan[c], stats);
      end while (stats[0] < start + PILOT + GUARD);
      for (int i = -GUARD; i < PILOT + GUARD; i++) begin
        int word = qph_chan_word(chan[c], start + i);
        int expected = (i < 0 || i >= PILOT) ? 0 : line[c].pilot_level(line[c].s2[PILOT*burst_pilot+i]);
        if (word != expected) differ++;
      end
      burst_words_checked = 1'b1;
      $display("[timing] %0t: line words %0d to %0d under the burst: S2 %0d and its guards, %0d words differ", $realtime,
               start, start + PILOT - 1, burst_pilot, differ);
      if (differ != 0) fail($sformatf("the burst is not on S2 %0d of the line of %s alone (%0d words differ)",
                                      burst_pilot, inst_name(c), differ));
    endtask

    // Hit the active symbols of S2 burst_pilot in the next block of a line
    static task automatic place_burst(int c);
      int stats[4];
      int block_first;
      int first;
      @(negedge clk_tx[c]);
      if (!line[c].locked) fail($sformatf("no block schedule on the line of %s for the burst", inst_name(c)));
      qph_chan_stats(chan[c], stats);
      block_first = stats[0] - line[c].fill + line[c].block_length;
      first = block_first + line[c].base_of[2*burst_pilot+2] + GUARD + cursor[c];
      qph_chan_burst(chan[c], first, PILOT, burst_shift, burst_echo, burst_sigma);
      fork
        check_burst_words(c, first - cursor[c]);
      join_none
      $display("[timing] %0t: burst on S2 %0d of block %0d of %s, samples %0d to %0d of the line, shift %0.2f symbol, echo %0.2f, noise %0.1f ADC codes",
               $realtime, burst_pilot, line[c].block_seq + 1, inst_name(c), first, first + PILOT - 1, burst_shift,
               burst_echo, burst_sigma);
    endtask

    // One bad S2 pilot in Data under traffic
    static task automatic scenario_bad_pilot();
      bit up;
      int hits;
      int rx = 1 - burst_line;
      start_both(up);
      if (!up) finish_scenario(1'b0);
      for (int i = 0; i < 2; i++) reference_in_use(i);
      start_traffic();
      #(event_at * block_time);
      lock_watch = 1'b1;
      fork
        watch_lock(rx);
      join_none
      place_burst(burst_line);
      clear_blocks();
      measure_blocks(int'(traffic_blocks), "from the burst");
      lock_watch = 1'b0;
      #(block_time / 64);

      hits = qph_chan_burst_hits(chan[burst_line]);
      $display("[timing] RESULT %s receiver: %0d samples hit by the burst, %0d timing lock reads at most %0.0f tx cycles apart, %0d lock drops",
               inst_name(rx), hits, lock_reads[rx], lock_gap[rx] / (2.0 * tx_half[0]), timing_lock_drops[rx]);
      if (hits < PILOT - 1 || hits > PILOT + 1) fail($sformatf("burst hit %0d samples, one pilot expected", hits));
      if (!burst_words_checked) fail("the line words under the burst were never checked");
      if (lock_reads[rx] < 2 * int'(traffic_blocks))
        fail($sformatf("only %0d reads of the timing lock of %s", lock_reads[rx], inst_name(rx)));
      if (timing_lock_drops[rx] != 0)
        fail($sformatf("timing lock of %s fell %0d times after the bad pilot", inst_name(rx), timing_lock_drops[rx]));
      if (burst_phase_check) check_blocks(rx, "from the burst");
      expect_steady_link("across the bad pilot");
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // Ends released apart at full size, with the link up within the bound
    static task automatic scenario_apart_up();
      bit up;
      start_both(up);
      for (int i = 0; i < 2; i++)
        if (up_seen[i] < 0.0 || (up_seen[i] - release_time[1]) / block_time > acquire_limit)
          fail($sformatf("link of %s not up within %0.1f blocks of the later reset", inst_name(i), acquire_limit));
      if (up) #(2 * block_time);
      expect_steady_link("with the ends released apart");
      finish_scenario(1'b0);
    endtask

    static task automatic run_timing_scenario();
      case (scenario)
        "track": scenario_track();
        "dd_bias": scenario_dd_bias();
        "bad_pilot": scenario_bad_pilot();
        default: scenario_apart_up();
      endcase
    endtask
