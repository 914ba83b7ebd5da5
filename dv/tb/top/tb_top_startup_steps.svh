// Startup scenario steps, included in the steps class of tb_top

    static task automatic watch_link(int inst);
      logic [15:0] value;
      logic [15:0] last = 16'hFFFF;
      logic [15:0] timing;
      logic [15:0] last_timing = 16'hFFFF;
      realtime read_start;
      watchers_running++;
      while (watching) begin
        ext_read(inst, EXT_TIM_STATUS, timing);
        if (timing != last_timing)
          $display("[startup] %0t: %s TIM_STATUS 0x%04h (lock %0d, gear %0d, decision-directed %0d), %0.2f blocks",
                   $realtime, inst_name(inst), timing, timing[0], timing[2:1], timing[3], blocks_since(inst, $realtime));
        last_timing = timing;
        if (timing[0] && lock_seen[inst] < 0.0) lock_seen[inst] = $realtime;
        if (timing[3] && dd_seen[inst] < 0.0) dd_seen[inst] = $realtime;
        read_start = $realtime;
        ext_read(inst, EXT_LINK_STATUS, value);
        link_status[inst] = value;
        note_status(inst, read_start, $realtime, value);
`ifdef QPH_VARIANT_B
        check_ready_at_read(inst, read_start, value);
`endif
        if (value != last) begin
          $display("[startup] %0t: %s LINK_STATUS 0x%04h (state %0d, link up %0d, LOCKED %0d, partner %0d), %0.2f blocks",
                   $realtime, inst_name(inst), value, value[2:0], value[3], value[4], value[10:8],
                   blocks_since(inst, $realtime));
          state_changes[inst]++;
          if (last != 16'hFFFF && last[3] && !value[3]) link_drops[inst]++;
        end
        if (value[2:0] == 3'(LS_DATA) && data_seen[inst] < 0.0) data_seen[inst] = $realtime;
        if (value[2:0] == 3'(LS_DATA) && (last == 16'hFFFF || last[2:0] != 3'(LS_DATA))) data_entry[inst] = $realtime;
        if (value[3] && up_seen[inst] < 0.0) up_seen[inst] = $realtime;
        last = value;
        #(block_time / 32);
      end
      watchers_running--;
    endtask

    static task automatic wait_both_up(output bit up, input real blocks_allowed);
      realtime limit = $realtime + blocks_allowed * block_time;
      up = 1'b0;
      while ($realtime < limit) begin
        if (in_data_up(0) && in_data_up(1)) begin
          up = 1'b1;
          return;
        end
        #(block_time / 64);
      end
    endtask

    static task automatic read_word(int inst, logic [15:0] addr, output int value);
      logic [15:0] word;
      ext_read(inst, addr, word);
      value = int'(word);
    endtask

    // Take the reference at the offset that the receiver uses
    static task automatic reference_in_use(int rx);
      int offset;
      int c = 1 - rx;
      read_word(rx, EXT_TIM_TED_OFFSET, offset);
      ted_word[c] = int'($signed(14'(offset)));
      ted_zero[c] = qph_dpi_timing_reference(chan_profile[c], ted_word[c]);
      if (ted_zero[c] != ted_zero[c]) fail($sformatf("no timing reference for %s", inst_name(rx)));
      $display("[startup] %s receiver: TIM_TED_OFFSET %0d, reference %0.4f symbol after the pulse start",
               inst_name(rx), ted_word[c], ted_zero[c]);
    endtask

    // Compare the mean phase over the last block before the decision-directed
    // detector is on with each of the 4 blocks after its offset is measured
    static task automatic check_phase_into_data();
      int control;
      for (int rx = 0; rx < 2; rx++) begin
        realtime entry = dd_seen[rx];
        realtime measured;
        real pairs;
        real ahead;
        int cal;
        if (entry < 0.0) begin
          fail($sformatf("decision-directed detector of %s never on, so its phase into Data is not measured",
                         inst_name(rx)));
          continue;
        end

        // Time the offset measurement from TIM_DD at the pairs that a block carries
        read_word(rx, EXT_TIM_DD, control);
        cal = (control >> 4) & 15;
        pairs = cal == 0 ? 0.0 : $pow(2.0, real'(cal)) * $pow(2.0, real'((control & 15) < 4 ? 4 : (control & 15)));
        measured = entry + pairs / (28.0 * (cw_per_sb * 988.0 - 1.0)) * block_time + block_time / 16.0;
        if ($realtime < measured + 4.0 * block_time) #(measured + 4.0 * block_time - $realtime);
        ahead = mean_phase(rx, entry - block_time, entry);
        if (ahead != ahead) begin
          fail($sformatf("no timing samples of %s before its decision-directed detector", inst_name(rx)));
          continue;
        end
        for (int b = 0; b < 4; b++) begin
          real later = mean_phase(rx, measured + b * block_time, measured + (b + 1) * block_time);
          if (later != later) begin
            fail($sformatf("no timing samples of %s in block %0d after the offset measurement", inst_name(rx), b + 1));
            continue;
          end
          $display("[startup] RESULT %s receiver: mean timing error %0.4f symbol over the block before the decision-directed detector, %0.4f over block %0d after its offset measurement, moved %0.4f",
                   inst_name(rx), ahead - (ted_zero[1-rx] - anchor[1-rx]), later - (ted_zero[1-rx] - anchor[1-rx]),
                   b + 1, later - ahead);
          if (later - ahead > phase_hold || ahead - later > phase_hold)
            fail($sformatf("mean phase of %s moved %0.4f symbol by block %0d after the offset measurement, the limit is %0.3f",
                           inst_name(rx), later - ahead, b + 1, phase_hold));
        end
      end
    endtask

    // Index of the largest live FFE tap
    static task automatic main_tap(int inst, output int index, output int value);
      logic [15:0] words[$];
      ext_read_burst(inst, EXT_EQ_LIVE_FFE_TAP, 16, words);
      index = 0;
      value = 0;
      for (int k = 0; k < 16; k++) begin
        int tap = int'($signed(words[k]));
        if ((tap < 0 ? -tap : tap) > (value < 0 ? -value : value)) begin
          index = k;
          value = tap;
        end
      end
    endtask

    // Measure over whole blocks after both ends are up
    static task automatic measure_tracking();
      int first_tap[2];
      int tap_index;
      int tap_value;
      int moves[2];

      for (int i = 0; i < 2; i++) begin
        reference_in_use(i);
        timing_sum[i] = 0.0;
        timing_sq[i] = 0.0;
        timing_count[i] = 0;
        main_tap(i, first_tap[i], tap_value);
        $display("[startup] %0t: %s FFE main tap at %0d (%0d)", $realtime, inst_name(i), first_tap[i], tap_value);
      end
      timing_window = 1'b1;
      for (int b = 0; b < track_blocks; b++) begin
        #(block_time);
        for (int i = 0; i < 2; i++) begin
          main_tap(i, tap_index, tap_value);
          if (tap_index != first_tap[i]) moves[i]++;
          $display("[startup] %0t: tracking block %0d, %s FFE main tap at %0d (%0d), rms so far %0.4f symbol",
                   $realtime, b + 1, inst_name(i), tap_index, tap_value,
                   timing_count[i] > 0 ? $sqrt(timing_sq[i] / real'(timing_count[i])) : 0.0);
        end
      end
      timing_window = 1'b0;

      for (int i = 0; i < 2; i++) begin
        real mean;
        real total;
        if (timing_count[i] < 100) begin
          fail($sformatf("only %0d timing samples of %s", timing_count[i], inst_name(i)));
          continue;
        end
        mean = timing_sum[i] / real'(timing_count[i]);
        total = $sqrt(timing_sq[i] / real'(timing_count[i]));
        $display("[startup] RESULT %s receiver: rms timing error %0.4f symbol over %0d blocks (%0d samples), mean %0.4f, rms about the mean %0.4f",
                 inst_name(i), total, track_blocks, timing_count[i], mean, $sqrt(total * total - mean * mean));
        $display("[startup] RESULT %s receiver: reference %0.4f symbol, pulse maximum %0.4f, static offset %0.4f symbol",
                 inst_name(i), ted_zero[1-i], qph_dpi_timing_pulse_max(chan_profile[1-i]),
                 ted_zero[1-i] - qph_dpi_timing_pulse_max(chan_profile[1-i]));
        if (locked_count[i] > 0)
          $display("[startup] %s receiver: rms timing error %0.4f symbol from its timing lock on (%0d samples)",
                   inst_name(i), $sqrt(locked_sq[i] / real'(locked_count[i])), locked_count[i]);
        if (total > max_rms) fail($sformatf("rms timing error of %s %0.4f symbol, the limit is %0.3f", inst_name(i),
                                            total, max_rms));
        if (moves[i] != 0) fail($sformatf("FFE main tap of %s left tap %0d in %0d of %0d blocks", inst_name(i),
                                          first_tap[i], moves[i], track_blocks));
      end
    endtask

    static task automatic configure_auto(int inst);
      logic [15:0] value;
      int in = 1 - inst;
      write_plusarg_regs(inst);
      if (main_lag_write) ext_write(inst, EXT_MAIN_LAG, 16'(cursor[in]));
      if (quality_threshold >= 0) ext_write(inst, EXT_QUALITY_THRESHOLD, 16'(quality_threshold));

      // Check the loop gains of this block size, which the acquisition guide gives:
      // two pull-in gears and the tracking gear
      for (int g = 0; g < 3; g++) begin
        logic [15:0] full_gains[3] = '{16'h0A07, 16'h0B08, 16'h0D09};
        logic [15:0] short_gains[3] = '{16'h0704, 16'h0805, 16'h0A06};
        logic [15:0] expected = cw_per_sb == 1 ? short_gains[g] : full_gains[g];
        ext_read(inst, EXT_TIM_GEAR0 + 16'(g), value);
        if (value != expected)
          fail($sformatf("%s TIM_GEAR%0d reads 0x%04h after reset, expected 0x%04h", inst_name(inst), g, value,
                         expected));
      end
      ext_read(inst, EXT_LINK_CTRL, value);
      if (!value[0]) begin
        $display("[startup] note: %s LINK_CTRL reads 0x%04h after reset, AUTO_START is set over MDIO", inst_name(inst),
                 value);
        ext_write(inst, EXT_LINK_CTRL, value | 16'h0001);
        ext_read(inst, EXT_LINK_CTRL, value);
        if (!value[0]) fail($sformatf("%s LINK_CTRL reads 0x%04h after AUTO_START was written", inst_name(inst), value));
      end
    endtask

    // The progress report reads both ends every block, so B's register access
    // is locked from the start of the scenario until its management reset ends.
    static task automatic release_b();
      #(release_time[0] + apart_blocks * block_time - $realtime);
      rst_mgmt_n[1] = 1'b1;
      #(4 * CLIENT_PERIOD_PS);
      ext_lock[1].put(1);
      #(3 * CLIENT_PERIOD_PS);
      rst_tx_n[1] = 1'b1;
      #(3 * CLIENT_PERIOD_PS);
      rst_rx_n[1] = 1'b1;
      #(3 * CLIENT_PERIOD_PS);
      rst_client_n[1] = 1'b1;
      #(20 * CLIENT_PERIOD_PS);
      configure_auto(1);
      $display("[startup] %0t: B released %0.2f blocks after A", $realtime, blocks_since(0, release_time[1]));
    endtask

    // Commit random THP shadows a few times a block. The machine owns THP while
    // AUTO_START is set, so every commit must read back refused, unless a load
    // of the machine came between the commit and the read and shows as the last
    // commit with a set that the partner has offered. A commit that went live
    // would show on the line as taps that were never offered.
    static task automatic commit_over_mdio(int inst);
      logic [15:0] words[$];
      logic [15:0] status;
      while (watching) begin
        #(block_time / 3 + real'($urandom % 1000) * block_time / 4000.0);
        if (!watching) break;
        words = {};
        for (int k = 0; k < 16; k++) words.push_back(16'($urandom) & 16'h3FFF);
        words.push_back(16'($urandom % 16));
        words.push_back(16'h0001);
        ext_write_burst(inst, EXT_THP_TAP, words);
        ext_read(inst, EXT_THP_COMMIT, status);
        mdio_commits[inst]++;
        if (!status[2]) begin
          // The line checker takes an offer from the header only when its block
          // has passed, so give it one block before judging the set
          if (!line[inst].thp_known[status[7:4]]) #(block_time);
          if (line[inst].thp_known[status[7:4]]) begin
            mdio_overtaken[inst]++;
            $display("[startup] %0t: %s THP_COMMIT 0x%04h, a load of set %0d came after the MDIO commit", $realtime,
                     inst_name(inst), status, status[7:4]);
          end else begin
            fail($sformatf("%s accepted a THP commit over MDIO with AUTO_START set (THP_COMMIT 0x%04h, link state %0d)",
                           inst_name(inst), status, link_status[inst][2:0]));
          end
        end
      end
    endtask

    static task automatic print_acquisition();
      for (int i = 0; i < 2; i++)
        $display("[startup] RESULT %s: blocks from reset to timing lock %s, to Data %s, to link up %s", inst_name(i),
                 lock_seen[i] < 0.0 ? "never" : $sformatf("%0.2f", blocks_since(i, lock_seen[i])),
                 data_seen[i] < 0.0 ? "never" : $sformatf("%0.2f", blocks_since(i, data_seen[i])),
                 up_seen[i] < 0.0 ? "never" : $sformatf("%0.2f", blocks_since(i, up_seen[i])));
    endtask

    // Bring both ends up from reset and check the acquisition limit
    static task automatic start_both(output bit up);
      realtime limit;
      if (hold_b_reset) ext_lock[1].get(1);
      watching = 1'b1;
      for (int d = 0; d < 2; d++) set_profile_of(d, profile);
      fork
        watch_link(0);
      join_none
      configure_auto(0);
      if (hold_b_reset) release_b();
      else configure_auto(1);
      fork
        watch_link(1);
      join_none
      if (mdio_thp_commits) begin
        $display("[startup] %0t: THP commits over MDIO on both ends from now on", $realtime);
        fork
          commit_over_mdio(0);
          commit_over_mdio(1);
        join_none
      end

      // Wait past the acquisition limit for the link, which follows Data by the
      // run of clean codewords, the partner's precoded data and the partner's
      // report of its receive path
      limit = release_time[1] + (acquire_limit + 6.0) * block_time;
      up = 1'b0;
      while ($realtime < limit && !up) begin
        up = in_data_up(0) && in_data_up(1);
        #(block_time / 64);
      end
      print_acquisition();

      // Count from the later release, because an end cannot finish before its partner starts
      for (int i = 0; i < 2; i++)
        if (data_seen[i] < 0.0 || (data_seen[i] - release_time[1]) / block_time > acquire_limit)
          fail($sformatf("%s not in Data within %0.1f blocks of the later reset", inst_name(i), acquire_limit));
      if (!up) fail("the link did not come up on both ends");
    endtask

    static task automatic start_traffic();
      take_relink_base();
      for (int d = 0; d < 2; d++) scoreboard[d].checking_from = $realtime;
      traffic_on = 1'b1;
      traffic_start = $realtime;
      $display("[startup] %0t: traffic starts", $realtime);
      fork
        if (directions & 1) run_traffic(0);
        if (directions & 2) run_traffic(1);
      join_none
    endtask

    static task automatic stop_traffic();
      traffic_on = 1'b0;
      traffic_stop = $realtime;
      $display("[startup] %0t: traffic stops, draining", $realtime);
      drain();
    endtask

    static task automatic read_relinks(int inst, output int count, output int cause);
      int monitor;
      read_word(inst, EXT_RELINK_COUNT, count);
      read_word(inst, EXT_LINK_MONITOR, monitor);
      cause = (monitor >> 8) & 7;
    endtask

    static task automatic finish_scenario(bit with_traffic);
      int total;
      int relinks;
      int cause;
      int fallbacks;
      watching = 1'b0;
      wait (watchers_running == 0);
      for (int i = 0; i < 2; i++) begin
        read_relinks(i, relinks, cause);
        read_word(i, EXT_FALLBACK_COUNT, fallbacks);
        $display("[startup] %s: %0d relinks (last cause %0d), %0d fallbacks, %0d link drops seen", inst_name(i), relinks,
                 cause, fallbacks, link_drops[i]);
        if (mdio_thp_commits) begin
          $display("[startup] RESULT %s: %0d THP commits over MDIO, %0d read back refused and %0d after a load",
                   inst_name(i), mdio_commits[i], mdio_commits[i] - mdio_overtaken[i], mdio_overtaken[i]);
          if (mdio_commits[i] < 10) fail($sformatf("only %0d THP commits over MDIO on %s", mdio_commits[i],
                                                   inst_name(i)));
        end
      end
      fork
        read_counters(0);
        read_counters(1);
      join
      if (with_traffic) begin
        for (int d = 0; d < 2; d++) begin
          if ((directions >> d) & 1) scoreboard[d].finish(min_frames);
          else scoreboard[d].finish(0);
          $display("[tb] offered load %s: %0d frames, %0.3f Gb/s of client bytes", scoreboard[d].name,
                   scoreboard[d].started_count(),
                   8.0 * (d == 0 ? u_gmii_tx_a.bytes_sent : u_gmii_tx_b.bytes_sent) / (traffic_stop - traffic_start) *
                       1000.0);
        end
      end
      if (mdio_clash != 0) fail($sformatf("station and PHY drove MDIO together in %0d cycles", mdio_clash));
      for (int c = 0; c < 2; c++) begin
        int stats[4];
        qph_chan_stats(chan[c], stats);
        if (stats[2] != 0) fail($sformatf("channel %0d sampled %0d times ahead of the DAC words", c, stats[2]));
      end
      report_all();
      if ($test$plusargs("phase_dump")) dump_phase();
      total = errors + u_mdio_a.errors + u_mdio_b.errors;
      for (int d = 0; d < 2; d++) total += scoreboard[d].errors + line[d].errors;
      $display("[startup] scenario %s: %0d tx cycles of A, %0d errors", scenario, cycles, total);
      if (total == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    endtask

    // Relinks counted since the base was taken, 0 for a run from reset
    static task automatic expect_no_relink(int inst, string during);
      int relinks;
      int cause;
      read_relinks(inst, relinks, cause);
      if (relinks != relink_base[inst])
        fail($sformatf("%s relinked %0d times %s (last cause %0d)", inst_name(inst), relinks - relink_base[inst], during,
                       cause));
    endtask

    static task automatic take_relink_base();
      int cause;
      for (int i = 0; i < 2; i++) read_relinks(i, relink_base[i], cause);
    endtask

    // From reset to Data, then tracking
    static task automatic scenario_acquire();
      bit up;
      start_both(up);
      if (up) measure_tracking();
      if (up) check_phase_into_data();
      for (int i = 0; i < 2; i++) expect_no_relink(i, "from reset to the end of tracking");
      finish_scenario(1'b0);
    endtask

    // Ends released apart never relink
    static task automatic scenario_apart();
      bit up;
      start_both(up);
      if (up) #(2 * block_time);
      for (int i = 0; i < 2; i++) begin
        expect_no_relink(i, "with the ends released apart");
        if (link_drops[i] != 0) fail($sformatf("link of %s went down %0d times", inst_name(i), link_drops[i]));
      end
      finish_scenario(1'b0);
    endtask

    // Every reset of B in mid-frame, with nothing written afterwards
    static task automatic scenario_partner_reset();
      bit up;
      realtime assert_time;
      realtime lead_time = 60_000.0 * TX_PERIOD_PS;
      start_both(up);
      if (!up) finish_scenario(1'b0);
      start_traffic();
      #(event_at * block_time);
      while (!tx_en[1]) @(posedge clk_client[1]);
      repeat (int'($urandom % 40)) @(posedge clk_client[1]);
      for (int d = 0; d < 2; d++) scoreboard[d].open_window($realtime - lead_time);
      line[1].allow_restart(1'b1, 1'b0);
      #(($urandom % 997) * 1.0);
      assert_time = $realtime;

      // Keep every register access off B while its management interface is in reset
      ext_lock[1].get(1);
      set_reset(1, "all", 1'b0);
      $display("[startup] %0t: every reset of B asserted", $realtime);
      #(reset_cycles * TX_PERIOD_PS);
      set_reset(1, "all", 1'b1);
      #(4 * CLIENT_PERIOD_PS);
      ext_lock[1].put(1);
      data_seen[1] = -1.0;
      up_seen[1] = -1.0;
      lock_seen[1] = -1.0;
      $display("[startup] %0t: every reset of B released after %0.0f ns", $realtime, ($realtime - assert_time) / 1000.0);

      // A notices the restart only after some blocks
      #(2 * block_time);
      wait_both_up(up, relink_limit);
      print_acquisition();
      if (!up) begin
        fail($sformatf("link not back on both ends within %0.1f blocks of the partner reset", relink_limit + 2.0));
      end else begin
        $display("[startup] %0t: link back %0.2f blocks after the reset of B", $realtime, blocks_since(1, $realtime));
        for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
      end
      line[1].allow_restart(1'b0, 1'b0);
      #(traffic_blocks * block_time);
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // Silence on the line from B to A, then the line back
    static task automatic scenario_silence();
      bit up;
      int relinks;
      int cause;
      start_both(up);
      if (!up) finish_scenario(1'b0);
      start_traffic();
      #(event_at * block_time);
      for (int d = 0; d < 2; d++) scoreboard[d].open_window($realtime - block_time);
      qph_chan_mute(chan[1], 1);
      $display("[startup] %0t: line from B to A silent", $realtime);
      #(silence_blocks * block_time);
      read_relinks(0, relinks, cause);
      $display("[startup] %0t: A after %0.1f silent blocks: LINK_STATUS 0x%04h, %0d relinks (last cause %0d)", $realtime,
               silence_blocks, link_status[0], relinks, cause);
      if (relinks == relink_base[0]) fail("A did not relink while its partner's line was silent");
      if (link_status[0][3]) fail("link of A still up at the end of the silence");
      qph_chan_mute(chan[1], 0);
      $display("[startup] %0t: line from B to A back", $realtime);
      for (int i = 0; i < 2; i++) begin
        release_time[i] = $realtime;
        data_seen[i] = -1.0;
        up_seen[i] = -1.0;
        lock_seen[i] = -1.0;
      end
      #(block_time / 4);
      wait_both_up(up, relink_limit);
      print_acquisition();
      if (!up) begin
        fail($sformatf("link not back on both ends within %0.1f blocks of the line's return", relink_limit));
      end else begin
        $display("[startup] %0t: link back %0.2f blocks after the line returned", $realtime, blocks_since(0, $realtime));
        for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
      end
      #(traffic_blocks * block_time);
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // Channel or noise change under traffic, which fallback must absorb. With
    // +fallback_clean the old sets still decode after the change, so every frame
    // must arrive intact. Otherwise frames may be lost or marked bad from the
    // change until the fallback has completed on both ends, and on neither side
    // of that window.
    static task automatic scenario_fallback();
      bit up;
      int fallbacks[2];
      int start_count[2];
      int sets_before[2];
      int sets_after[2];
      realtime change_time;
      realtime limit;
      realtime lead_time = 10_000.0 * TX_PERIOD_PS;
      bit done;
      start_both(up);
      if (!up) finish_scenario(1'b0);
      for (int i = 0; i < 2; i++) begin
        read_word(i, EXT_FALLBACK_COUNT, start_count[i]);
        read_word(i, EXT_TX_STATUS, sets_before[i]);
      end
      start_traffic();
      #(event_at * block_time);

      // Both directions share the fiber, so both channels change
      change_time = $realtime;
      // Open the window a long frame and the transmit latency ahead, because a
      // frame still on the line at the change is lost with the codewords after it
      if (!fallback_clean) for (int d = 0; d < 2; d++) scoreboard[d].open_window(change_time - lead_time);
      for (int c = 0; c < 2; c++) begin
        int new_profile = change_profile >= 0 ? change_profile : chan_profile[c];
        real new_snr = change_snr > 0.0 ? change_snr : snr_db;
        int old_cursor = cursor[c];
        real gain = coef_gain[c];
        if (qph_chan_change(chan[c], new_profile, new_snr) != 0) fail("channel change refused");

        // Keep the gain error of the receiver's front end, which the change does
        // not touch, and the gain itself when only the noise changes
        if (new_profile != chan_profile[c]) begin
          int delay;
          int ffe[16];
          int fb[16];
          if (qph_chan_coef(new_profile, new_snr, delay, ffe, fb, gain) < 0) fail("no design for the new channel");
        end
        qph_chan_set_gain(chan[c], gain * $pow(10.0, pga_error_db[c] / 20.0));
        set_profile_of(c, new_profile);
        cursor[c] = table_lag(new_profile);

        // Keep the main cursor where it arrives, so that the change is one of the
        // response and not of the fiber delay, which a link meets only at startup
        if (align_cursor && cursor[c] != old_cursor) qph_chan_shift(chan[c], real'(cursor[c] - old_cursor));
      end
      $display("[startup] %0t: channels change to profile %0d at %s", $realtime, chan_profile[0],
               change_snr > 0.0 ? $sformatf("%0.2f dB", change_snr) : "the same SNR");

      // Wait for a completed fallback on each end
      limit = $realtime + relink_limit * block_time;
      done = 1'b0;
      while (!done && $realtime < limit) begin
        #(block_time / 4);
        done = 1'b1;
        for (int i = 0; i < 2; i++) begin
          read_word(i, EXT_FALLBACK_COUNT, fallbacks[i]);
          if (fallbacks[i] == start_count[i]) done = 1'b0;
        end
      end
      $display("[startup] %0t: fallbacks completed %0.2f blocks after the change", $realtime,
               ($realtime - change_time) / block_time);
      for (int i = 0; i < 2; i++) begin
        read_word(i, EXT_TX_STATUS, sets_after[i]);
        $display("[startup] RESULT %s: %0d fallbacks completed, THP set %0d before and %0d after", inst_name(i),
                 fallbacks[i] - start_count[i], sets_before[i] & 15, sets_after[i] & 15);
        if (fallbacks[i] == start_count[i])
          fail($sformatf("no fallback of %s completed within %0.1f blocks of the change", inst_name(i), relink_limit));
      end

      // Frames in flight at the switch still count to the window
      #(block_time / 4);
      if (!fallback_clean) for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime);
      #(traffic_blocks * block_time);
      for (int i = 0; i < 2; i++) begin
        expect_no_relink(i, "across the change");
        if (link_drops[i] != 0) fail($sformatf("link of %s went down %0d times", inst_name(i), link_drops[i]));
      end
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // THP sets replaced through the exchange on a channel that does not change
    static task automatic scenario_exchange();
      bit up;
      int start_count[2];
      int end_count[2];
      start_both(up);
      if (!up) finish_scenario(1'b0);
      for (int i = 0; i < 2; i++) read_word(i, EXT_FALLBACK_COUNT, start_count[i]);
      start_traffic();
      #(traffic_blocks * block_time);
      for (int i = 0; i < 2; i++) begin
        read_word(i, EXT_FALLBACK_COUNT, end_count[i]);
        $display("[startup] RESULT %s: %0d fallbacks under traffic, THP sets %p compared on its line", inst_name(i),
                 end_count[i] - start_count[i], line[i].set_blocks);
        if (end_count[i] == start_count[i]) fail($sformatf("no THP change of %s through the exchange", inst_name(i)));
        expect_no_relink(i, "under traffic");
        if (link_drops[i] != 0) fail($sformatf("link of %s went down %0d times", inst_name(i), link_drops[i]));
      end
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // Full-rate traffic once the link is up on its own
    static task automatic scenario_throughput();
      bit up;
      start_both(up);
      if (!up) finish_scenario(1'b0);
      start_traffic();
      #(traffic_blocks * block_time);
      for (int i = 0; i < 2; i++) begin
        expect_no_relink(i, "under traffic");
        if (link_drops[i] != 0) fail($sformatf("link of %s went down %0d times", inst_name(i), link_drops[i]));
      end
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // Step the transmit clock of B, and both channels with it
    static task automatic step_clock_b(real to_ppm);
      tx_half[1] = TX_PERIOD_PS / (1.0 + to_ppm * 1.0e-6) / 2.0;
      qph_chan_set_ppm(chan[0], ((1.0 + tx_ppm[0] * 1.0e-6) / (1.0 + to_ppm * 1.0e-6) - 1.0) * 1.0e6);
      qph_chan_set_ppm(chan[1], ((1.0 + to_ppm * 1.0e-6) / (1.0 + tx_ppm[0] * 1.0e-6) - 1.0) * 1.0e6);
      $display("[startup] %0t: tx clock of B steps from %0.1f to %0.1f ppm", $realtime, tx_ppm[1], to_ppm);
      tx_ppm[1] = to_ppm;
    endtask

    // Transmit clock of B steps under traffic with every loop closed. A
    // tracked step loses no frame and takes no link down. With +step_relink
    // the step may take the link down, both ends must then be back in Data
    // within the relink limit, and no frame may be corrupted or duplicated.
    static task automatic scenario_ppm_step();
      bit up;
      bit back;
      realtime step_time;
      start_both(up);
      if (!up) finish_scenario(1'b0);
      start_traffic();
      #(event_at * block_time);
      while (!tx_en[1] || !tx_en[0]) @(posedge clk_client[1]);
      step_time = $realtime;
      // Frames still in flight at the step may be cut, so the window opens 20,000 cycles early
      if (step_relink) for (int d = 0; d < 2; d++) scoreboard[d].open_window(step_time - 20_000.0 * TX_PERIOD_PS);
      step_clock_b(step_ppm);
      if (step_relink) begin
        realtime entry;

        // A relink can follow the step by several blocks, so judge at the limit
        #(relink_limit * block_time);
        back = link_status[0][2:0] == 3'(LS_DATA) && link_status[1][2:0] == 3'(LS_DATA);
        entry = data_entry[0] > data_entry[1] ? data_entry[0] : data_entry[1];
        for (int i = 0; i < 2; i++) begin
          int relinks;
          int cause;
          read_relinks(i, relinks, cause);
          $display("[startup] RESULT %s: %0d relinks after the clock step (last cause %0d), %0d link drops", inst_name(i),
                   relinks - relink_base[i], cause, link_drops[i]);
        end
        if (!back) begin
          fail($sformatf("both ends not in Data %0.1f blocks after the clock step", relink_limit));
        end else begin
          $display("[startup] RESULT both ends in Data since %0.2f blocks after the clock step",
                   entry > step_time ? (entry - step_time) / block_time : 0.0);
          wait_both_up(up, relink_limit);
          if (!up) fail("the link did not come back up on both ends after the clock step");
          for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
          #(block_time);
          take_relink_base();
          for (int i = 0; i < 2; i++) link_drops[i] = 0;
        end
      end
      #(traffic_blocks * block_time);
      for (int i = 0; i < 2; i++) begin
        expect_no_relink(i, step_relink ? "after the link returned" : "across the clock step");
        if (link_drops[i] != 0) fail($sformatf("link of %s went down %0d times", inst_name(i), link_drops[i]));
      end
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // Steps of the transmit clock of B of growing size, alternating in sign
    // within +/-100 ppm, each followed by a settling time under traffic. The
    // largest step before the first one that loses or marks a frame, takes a
    // link down or relinks is the step that the loop tracks.
    static task automatic scenario_ppm_sweep();
      bit up;
      real tracked = 0.0;
      real first_miss = -1.0;
      int size = 0;
      start_both(up);
      if (!up) finish_scenario(1'b0);
      start_traffic();
      #(event_at * block_time);
      for (int d = 0; d < 2; d++) scoreboard[d].open_window($realtime);
      while (size < 200) begin
        real target;
        int hit_before;
        int relinks_before[2];
        int drops_before[2];
        int cause;
        bit clean = 1'b1;
        size = size < 180 ? size + 20 : (size < 190 ? 190 : 200);
        target = tx_ppm[1] < 0.0 ? tx_ppm[1] + real'(size) : tx_ppm[1] - real'(size);
        if (target > 100.0) target = 100.0;
        if (target < -100.0) target = -100.0;
        hit_before = frames_hit();
        for (int i = 0; i < 2; i++) begin
          read_relinks(i, relinks_before[i], cause);
          drops_before[i] = link_drops[i];
        end
        while (!tx_en[1] || !tx_en[0]) @(posedge clk_client[1]);
        step_clock_b(target);
        #(step_settle * block_time);
        for (int i = 0; i < 2; i++) begin
          int relinks;
          read_relinks(i, relinks, cause);
          if (relinks != relinks_before[i] || link_drops[i] != drops_before[i]) clean = 1'b0;
        end
        if (frames_hit() != hit_before) clean = 1'b0;
        $display("[startup] RESULT step of %0d ppm to %0.1f ppm: %s, %0d frames lost or marked", size, target,
                 clean ? "tracked" : "not tracked", frames_hit() - hit_before);
        if (clean && first_miss < 0.0) tracked = real'(size);
        if (!clean && first_miss < 0.0) first_miss = real'(size);

        // Wait for the link after a step that took it down
        if (!clean) begin
          wait_both_up(up, relink_limit);
          if (!up) begin
            fail($sformatf("link not back within %0.1f blocks of the step of %0d ppm", relink_limit, size));
            break;
          end
          #(block_time);
        end
      end
      for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime);
      $display("[startup] RESULT largest step tracked without a lost frame: %0.0f ppm%s", tracked,
               first_miss < 0.0 ? ", every step up to 200 ppm tracked" :
                                  $sformatf(", first step not tracked %0.0f ppm", first_miss));
      if (tracked < step_required)
        fail($sformatf("largest tracked step %0.0f ppm, the specification asks for %0.0f ppm", tracked, step_required));
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    // Fallback of A whose offer B never reads. A's headers drop to an amplitude
    // of one symbol from the start of the fallback until it ends, so B fails
    // every header of A and the offer step times out. The offer is taken back,
    // B loads nothing, and every frame arrives intact.
    static task automatic scenario_abandon();
      bit up;
      int start_count[2];
      int sets_before[2];
      int sets_after[2];
      int count;
      logic [15:0] monitor;
      logic [15:0] adapt;
      bit offered;
      realtime limit;
      start_both(up);
      if (!up) finish_scenario(1'b0);

      // B keeps its sets and rides out a long run of header failures
      ext_write(1, EXT_LINK_CTRL, 16'h0001);
      ext_write(1, EXT_RELINK, 16'h00F4);
      ext_write(0, EXT_OFFER_TIMEOUT, 16'd2);
      for (int i = 0; i < 2; i++) begin
        read_word(i, EXT_FALLBACK_COUNT, start_count[i]);
        read_word(i, EXT_TX_STATUS, sets_before[i]);
      end
      start_traffic();

      // Start a fallback of A at the next block with a corrected bit
      ext_write(0, EXT_QUALITY_THRESHOLD, 16'd255);
      limit = $realtime + 4.0 * block_time;
      monitor = '0;
      while (!monitor[11] && $realtime < limit) ext_read(0, EXT_LINK_MONITOR, monitor);
      if (!monitor[11]) begin
        fail("no fallback of A started within 4 blocks");
        finish_scenario(1'b1);
      end
      line[0].hdr_sign_only = 1'b1;
      ext_write(0, EXT_HDR_AMP, 16'd16);
      ext_write(0, EXT_QUALITY_THRESHOLD, 16'd0);
      $display("[startup] %0t: fallback of A started, its headers at one symbol", $realtime);

      // Wait for the end of the fallback, noting whether A offered a new set
      offered = 1'b0;
      limit = $realtime + 20.0 * block_time;
      while (monitor[11] && $realtime < limit) begin
        ext_read(0, EXT_EQ_ADAPT_STATUS, adapt);
        if (adapt[1:0] == 2'd3 && adapt[5]) offered = 1'b1;
        ext_read(0, EXT_LINK_MONITOR, monitor);
      end
      ext_write(0, EXT_HDR_AMP, 16'h0090);
      $display("[startup] %0t: fallback of A ended, offer seen %0d, headers back at full amplitude", $realtime, offered);
      if (monitor[11]) fail("the fallback of A did not end within 20 blocks");
      if (!offered) fail("the fallback of A ended before its offer step");
      read_word(0, EXT_FALLBACK_COUNT, count);
      if (count != start_count[0]) fail($sformatf("A completed %0d fallbacks, none expected", count - start_count[0]));

      // Wait out the hold after the abandoned offer, at least four blocks in
      // Fallback mode, then A runs its live sets in Data mode and B loads
      // nothing from A's headers
      #(3 * block_time);
      line[0].hdr_sign_only = 1'b0;
      limit = $realtime + 8.0 * block_time;
      ext_read(0, EXT_EQ_ADAPT_STATUS, adapt);
      while (adapt[1:0] != 2'd2 && $realtime < limit) ext_read(0, EXT_EQ_ADAPT_STATUS, adapt);
      if (adapt[1:0] != 2'd2)
        fail($sformatf("equalizer of A in mode %0d 11 blocks after the abandoned fallback, Data expected", adapt[1:0]));
      $display("[startup] %0t: equalizer of A in Data mode after the hold", $realtime);
      for (int i = 0; i < 2; i++) begin
        read_word(i, EXT_TX_STATUS, sets_after[i]);
        $display("[startup] RESULT %s: THP set %0d before and %0d after, status 0x%03h", inst_name(i), sets_before[i] & 15,
                 sets_after[i] & 15, sets_after[i]);
        if ((sets_after[i] & 15) != (sets_before[i] & 15) || sets_after[i][8])
          fail($sformatf("THP of %s changed or counts down after the abandoned fallback", inst_name(i)));
      end
      #(traffic_blocks * block_time);
      for (int i = 0; i < 2; i++) begin
        expect_no_relink(i, "across the abandoned fallback");
        if (link_drops[i] != 0) fail($sformatf("link of %s went down %0d times", inst_name(i), link_drops[i]));
      end
      stop_traffic();
      finish_scenario(1'b1);
    endtask

    static task automatic run_startup_scenario();
      $display("[startup] %0t: scenario %s, channel profile %0d, %s, tx B %0.1f ppm from A", $realtime, scenario, profile,
               snr_db >= 200.0 ? "no noise" : $sformatf("%0.2f dB", snr_db), tx_ppm[1] - tx_ppm[0]);
      case (scenario)
        "track", "dd_bias", "bad_pilot", "apart_up": run_timing_scenario();
        "acquire": scenario_acquire();
        "apart": scenario_apart();
        "partner_reset": scenario_partner_reset();
        "silence": scenario_silence();
        "fallback": scenario_fallback();
        "exchange": scenario_exchange();
        "throughput": scenario_throughput();
        "ppm_step": scenario_ppm_step();
        "ppm_sweep": scenario_ppm_sweep();
        "abandon": scenario_abandon();
        "rx_power_up": scenario_rx_power_up();
        default: begin
          fail($sformatf("unknown scenario %s", scenario));
          finish_scenario(1'b0);
        end
      endcase
    endtask
