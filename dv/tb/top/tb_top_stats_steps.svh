// Client statistics steps, included in the steps class of tb_top

    // Sum the records that the statistic holds. A record near a client or
    // management reset may be counted in part or not at all, and one before the
    // last management reset is cleared. In each group of records around a cut
    // by line ready, one record may count as few as STAT_CUT_BYTES bytes.
    static task automatic stat_range(int inst, stat_frame_t records[$], int field, output longint low,
                              output longint high);
      longint group_cut[int];
      low  = 0;
      high = 0;
      foreach (records[k]) begin
        bit blurred = 1'b0;
        longint value_min;
        longint value_max;
        if (records[k].last < stat_cleared[inst]) continue;
        foreach (stat_blur_from[inst][w])
          if (records[k].last >= stat_blur_from[inst][w] && records[k].first <= stat_blur_to[inst][w]) blurred = 1'b1;
        if (reset_kind == "sw" && inst == reset_inst)
          foreach (scoreboard[0].window_from[w])
            if (records[k].last >= scoreboard[0].window_from[w] && records[k].first <= scoreboard[0].window_to[w])
              blurred = 1'b1;
        case (field)
          0: begin
            value_min = records[k].frames;
            value_max = records[k].frames;
          end
          1: begin
            value_min = records[k].bytes_min;
            value_max = records[k].bytes_max;
          end
          default: begin
            value_min = records[k].bad_min;
            value_max = records[k].bad_max;
          end
        endcase
        if (blurred) value_min = value_min < 0 ? value_min : 0;
        if (blurred && value_max < 0) value_max = 0;
        low += value_min;
        high += value_max;

        // Keep the largest shortfall of a possible cut in each group
        if (field == 1 && records[k].cut_group != 0) begin
          int group = records[k].cut_group;
          if (!group_cut.exists(group)) group_cut[group] = 0;
          if (value_min - STAT_CUT_BYTES > group_cut[group]) group_cut[group] = value_min - STAT_CUT_BYTES;
        end
      end
      foreach (group_cut[group]) low -= group_cut[group];
      if (low < 0) low = 0;
    endtask

    static task automatic stat_expect(int inst, string name, longint value, longint low, longint high);
      string text = low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high);
      if (value < low || value > high) fail($sformatf("%s %s is %0d, expected %s", inst_name(inst), name, value, text));
      else $display("[tb] %s %s = %0d (expected %s)", inst_name(inst), name, value, text);
    endtask

    // Take a snapshot at the end of a case and compare it with the testbench counts
    static task automatic check_stats_of(int inst);
      logic [15:0] words[$];
      logic [15:0] control;
      logic [15:0] control_after;
      longint stat[16];
      longint low;
      longint high;
      longint corrected_after;
      longint failed_after;
      stat_frame_t rx_all[$];
      qph_frame_scoreboard sent = scoreboard[inst];
      qph_frame_scoreboard received = scoreboard[1-inst];
      bit quiet = reset_kind == "none" && link_event == "none" && !drop_relink && !rx_drop && !rx_silence &&
          flush_plan == "";

      // Snapshot and read the bank in one burst
      ext_read(inst, EXT_STATS_CONTROL, control);
      ext_write(inst, EXT_STATS_CONTROL, 16'h0001);
      ext_read(inst, EXT_STATS_CONTROL, control_after);
      if (control_after[15:8] != control[15:8] + 8'd1)
        fail($sformatf("%s STATS_CONTROL.SEQ went from %0d to %0d on one snapshot", inst_name(inst), control[15:8],
                       control_after[15:8]));
      ext_read_burst(inst, EXT_STAT_TX_FRAMES_LO, 31, words);
      for (int k = 0; k < 15; k++) stat[k] = longint'({words[2*k+1], words[2*k]});
      stat[15] = longint'(words[30][7:0]);
      read_counter(inst, EXT_CW_CORRECTED_LO, corrected_after);
      read_counter(inst, EXT_CW_FAIL_LO, failed_after);

      // Transmit side against the port records
      stat_range(inst, stat_tx[inst], 0, low, high);
      stat_expect(inst, "STAT_TX_FRAMES", stat[0], low, high);
      stat_range(inst, stat_tx[inst], 1, low, high);
      stat_expect(inst, "STAT_TX_BYTES", stat[1], low, high);
      stat_range(inst, stat_tx[inst], 2, low, high);
      stat_expect(inst, "STAT_TX_BAD_FRAMES", stat[2], low, high);
      stat_expect(inst, "STAT_TX_DROPPED", stat[3], counters[inst]["FRAME_DROP"], counters[inst]["FRAME_DROP"]);
      if (reset_kind != "none" && reset_kind != "all" && inst == reset_inst) check_drop_count(inst, stat[3]);

      // Receive side, where a frame that the adapter did not deliver still counts
      rx_all = {stat_rx[inst], stat_pulse[inst][STAT_DROP], stat_pulse[inst][STAT_EMPTY]};
      foreach (stat_pulse[inst][STAT_CUT][k]) begin
        stat_frame_t cut = stat_pulse[inst][STAT_CUT][k];
        cut.frames = 0;
        rx_all.push_back(cut);
      end
      stat_range(inst, rx_all, 0, low, high);
      stat_expect(inst, "STAT_RX_FRAMES", stat[4], low, high);
      stat_range(inst, rx_all, 1, low, high);
      stat_expect(inst, "STAT_RX_BYTES", stat[5], low, high);
      stat_range(inst, rx_all, 2, low, high);
      stat_expect(inst, "STAT_RX_BAD_FRAMES", stat[6], low, high);

      // Adapter pulses, which stay 0 in variant A
      stat_range(inst, stat_pulse[inst][STAT_DROP], 0, low, high);
      stat_expect(inst, "STAT_RX_DROPPED", stat[7], low, high);
      stat_range(inst, stat_pulse[inst][STAT_DRY], 0, low, high);
      stat_expect(inst, "STAT_TX_PACKET_DRY", stat[8], low, high);
      stat_range(inst, stat_pulse[inst][STAT_CUT], 0, low, high);
      stat_expect(inst, "STAT_RX_PACKET_CUT", stat[9], low, high);
      stat_range(inst, stat_pulse[inst][STAT_EMPTY], 0, low, high);
      stat_expect(inst, "STAT_RX_FRAME_EMPTY", stat[10], low, high);

      // Decoder counts lie between the counter readings before and after the snapshot
      stat_expect(inst, "STAT_CW_CORRECTED", stat[11], counters[inst]["CW_CORRECTED"], corrected_after);
      stat_expect(inst, "STAT_CW_FAIL", stat[12], counters[inst]["CW_FAIL"], failed_after);
      if (profile == PROFILE_IDEAL && snr_db >= 200.0) stat_expect(inst, "STAT_CW_CORRECTED on the ideal line", stat[11], 0, 0);
      if (snr_db < 200.0 && stat[11] == 0) fail($sformatf("%s corrected no bit at %0.2f dB", inst_name(inst), snr_db));
      stat_expect(inst, "STAT_PRBS_ERRORS", stat[13], 0, 0);
      stat_expect(inst, "STAT_PRBS_BITS", stat[14], 0, 0);
      $display("[tb] %s STAT_LINK_QUALITY = %0d", inst_name(inst), stat[15]);

      // Without a reset the statistics equal the scoreboards' own counts
      if (quiet) begin
        longint bytes = 0;
        int marked_sent = 0;
        int paused = 0;
        int total = received.intact + received.marked + received.corrupted + received.duplicates + received.reordered;

        // A paused packet counts its preamble, the beats before the pause and the error byte
        foreach (sent.frames[k]) begin
          if (!sent.frames[k].started) continue;
          if (sent.frames[k].pause_bytes >= 0) begin
            bytes += PREAMBLE_LEN + sent.frames[k].pause_bytes + 1;
            paused++;
          end else begin
            bytes += sent.frames[k].bytes.size();
          end
          marked_sent += sent.frames[k].er_index >= 0 || sent.frames[k].pause_bytes >= 0;
        end
        stat_expect(inst, "STAT_TX_FRAMES against the scoreboard", stat[0], sent.started_count(), sent.started_count());
        stat_expect(inst, "STAT_TX_BYTES against the scoreboard", stat[1], bytes, bytes);
        stat_expect(inst, "STAT_TX_BAD_FRAMES against the scoreboard", stat[2], marked_sent, marked_sent);
        if (inst >= FIRST_STREAM) begin
          stat_expect(inst, "tx_packet_dry pulses against the paused packets", stat_pulse[inst][STAT_DRY].size(), paused,
                      paused);
          stat_expect(inst, "STAT_TX_PACKET_DRY against the paused packets", stat[8], paused, paused);
        end
        stat_expect(inst, "STAT_TX_DROPPED without a reset", stat[3], 0, 0);
        stat_expect(inst, "frames on the line", line[inst].line_frames, stat[0], stat[0]);
        stat_expect(inst, "STAT_RX_FRAMES against the scoreboard", stat[4] - stat[7] - stat[10], total, total);
        stat_expect(inst, "STAT_RX_BAD_FRAMES against the scoreboard", stat[6], received.marked, received.marked);
        if (received.marked > received.expected_marks && stat[12] == start_failures[inst][1] &&
            counters[inst]["EBUF_BAD_FRAME"] == 0)
          fail($sformatf("%s received %0d frames marked bad without a failed codeword or buffer fault", inst_name(inst),
                         received.marked - received.expected_marks));
      end
    endtask

    static task automatic check_stats();
      fork
        check_stats_of(0);
        check_stats_of(1);
      join
    endtask
