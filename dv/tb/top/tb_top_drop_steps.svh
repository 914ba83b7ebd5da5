// SNR drop steps, included in the steps class of tb_top

    // Lower the SNR into one end until every codeword fails, a few client
    // cycles after a frame starts at its receive port. The frames are long
    // enough that the rest of this one is still on the line.
    static task automatic start_drop(int inst, bit both_ways);
      realtime lead_time = 60_000.0 * TX_PERIOD_PS;

      #((event_at * block_time) + ($urandom % 1000) * TX_PERIOD_PS);
      for (int d = 0; d < 2; d++) if (both_ways || d == 1 - inst) scoreboard[d].open_window($realtime - lead_time);
      wait (!port_open[inst]);
      wait (port_open[inst]);
      frame_end_time[inst] = -1.0;
      end_armed[inst] = 1'b1;
      repeat (8) @(posedge clk_client[inst]);

      // Allow the first codeword sent wholly after the drop to reach the port, as for a muted line
      event_time = $realtime;
      drop_limit = 10_000_000.0 + 2.0 * (988.0 * cw_per_sb + 3.0 * 160.0) * TX_PERIOD_PS;
      drop_quiet_from[inst] = event_time + drop_limit;
      drop_busy[inst] = 0;
      drop_watch[inst] = 1'b1;
      qph_chan_set_noise(chan[1-inst], qph_chan_noise_sigma(profile, drop_snr));
      $display("[tb] %0t: line into %s drops to %0.2f dB", $realtime, inst_name(inst), drop_snr);
    endtask

    // Restore the SNR, then judge the end of the cut frame and the port while every codeword failed
    static task automatic end_drop(int inst);
      drop_watch[inst] = 1'b0;
      end_armed[inst] = 1'b0;
      qph_chan_set_noise(chan[1-inst], qph_chan_noise_sigma(profile, snr_db));
      $display("[tb] %0t: line into %s back at %s after %0.2f blocks", $realtime, inst_name(inst),
               snr_db >= 200.0 ? "no noise" : $sformatf("%0.2f dB", snr_db), ($realtime - event_time) / block_time);
      judge_drop_port(inst, "while every codeword failed");
    endtask

    // Judge the end of the cut frame and what the port delivered while it was watched
    static task automatic judge_drop_port(int inst, string during);
      realtime taken;
      if (frame_end_time[inst] < 0.0) begin
        fail($sformatf("the frame open at %s did not end %s", inst_name(inst), during));
      end else begin
        taken = frame_end_time[inst] - event_time;
        $display("[tb] RESULT %s: open frame ended %0.3f us after the drop (limit %0.3f us), marked %0d",
                 inst_name(inst), taken / 1.0e6, drop_limit / 1.0e6, end_marked[inst]);
        if (taken > drop_limit)
          fail($sformatf("the open frame ended %0.3f us after the drop, the limit is %0.3f us", taken / 1.0e6,
                         drop_limit / 1.0e6));
        if (!end_marked[inst]) fail($sformatf("the frame cut at %s ended without %s", inst_name(inst), END_MARK));
      end
      $display("[tb] RESULT %s: %0d client cycles with a byte or an error on the port %s%s", inst_name(inst),
               drop_busy[inst], during, drop_busy[inst] == 0 ? "" : $sformatf(", the first at %0t", drop_busy_first[inst]));
      if (drop_busy[inst] != 0)
        fail($sformatf("receive port of %s delivered in %0d client cycles %s", inst_name(inst), drop_busy[inst], during));
    endtask

    // Compare the codewords failed over the drop with those sent, which must all fail
    static task automatic check_drop_failures(int inst, longint failed_before, realtime duration);
      longint after;
      real expected = duration / block_time * 28.0 * cw_per_sb;
      read_counter(inst, EXT_CW_FAIL_LO, after);
      $display("[tb] RESULT %s: %0d codewords failed in %0.2f blocks of the drop, %0.1f were sent", inst_name(inst),
               after - failed_before, duration / block_time, expected);
      if (real'(after - failed_before) < expected - 4.0 || real'(after - failed_before) > expected + 4.0)
        fail($sformatf("%s counted %0d failed codewords over the drop, about %0.0f expected", inst_name(inst),
                       after - failed_before, expected));
    endtask

    // Drop the SNR with Data forced for less than a block. No block then fails
    // in every codeword, so the link must stay up.
    static task automatic snr_drop_under_traffic();
      int inst = event_inst;
      longint failed_before;
      logic [15:0] status;
      realtime restored;

      read_counter(inst, EXT_CW_FAIL_LO, failed_before);
      ext_read(inst, EXT_LINK_STATUS, status);
      start_drop(inst, 1'b0);
      #(drop_blocks * block_time);
      end_drop(inst);
      restored = $realtime;

      // Let the failed codewords leave the decoder, then read what they left behind
      #(block_time / 4);
      scoreboard[1-inst].close_window($realtime);
      $display("[tb] %0t: loss window closes", $realtime);
      check_drop_failures(inst, failed_before, restored - event_time);
      ext_read(inst, EXT_LINK_STATUS, status);
      $display("[tb] %s LINK_STATUS 0x%04h after the drop", inst_name(inst), status);
      if (!status[3]) fail($sformatf("link of %s went down while every codeword failed for %0.2f blocks", inst_name(inst),
                                     drop_blocks));
    endtask

    // Hold the drop with the startup machine running until the receiving end
    // relinks, which must be on the run of blocks in which every codeword fails
    static task automatic scenario_snr_drop();
      int inst = event_inst;
      int relinks;
      int cause = 0;
      int other;
      int other_cause;
      bit relinked = 1'b0;
      bit up;
      realtime limit;

      start_both(up);
      if (!up) finish_scenario(1'b0);
      start_traffic();
      start_drop(inst, 1'b1);
      limit = $realtime + drop_blocks * block_time;
      while (!relinked && $realtime < limit) begin
        read_relinks(inst, relinks, cause);
        relinked = relinks != relink_base[inst];
        if (!relinked) #(block_time / 16);
      end
      read_relinks(1 - inst, other, other_cause);
      $display("[startup] RESULT %s: %s %0.2f blocks after the drop, LINK_MONITOR.CAUSE %0d; %s %0d relinks (cause %0d)",
               inst_name(inst), relinked ? "relinked" : "no relink", ($realtime - event_time) / block_time, cause,
               inst_name(1 - inst), other - relink_base[1-inst], other_cause);
      if (!relinked) fail($sformatf("%s did not relink within %0.1f blocks of failed codewords", inst_name(inst),
                                    drop_blocks));
      else if (cause != 6)
        fail($sformatf("%s relinked with cause %0d while every codeword failed, cause 6 expected", inst_name(inst),
                       cause));
      end_drop(inst);

      // Wait for both ends, then check the frames after the windows
      wait_both_up(up, relink_limit);
      print_acquisition();
      if (!up) begin
        fail($sformatf("link not back on both ends within %0.1f blocks of the drop", relink_limit));
      end else begin
        $display("[startup] %0t: link back %0.2f blocks after the drop", $realtime, ($realtime - event_time) / block_time);
        for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
      end
      #(block_time);
      take_relink_base();
      for (int i = 0; i < 2; i++) link_drops[i] = 0;
      #(traffic_blocks * block_time);
      for (int i = 0; i < 2; i++) begin
        expect_no_relink(i, "after the link returned");
        if (link_drops[i] != 0) fail($sformatf("link of %s went down %0d times", inst_name(i), link_drops[i]));
      end
      stop_traffic();
      for (int d = 0; d < 2; d++)
        if (scoreboard[d].intact_after_windows < min_after)
          fail($sformatf("%s: only %0d intact frames after the drop", scoreboard[d].name,
                         scoreboard[d].intact_after_windows));
      fork
        read_counters(0);
        read_counters(1);
      join
      check_stats();
      finish_scenario(1'b1);
    endtask
