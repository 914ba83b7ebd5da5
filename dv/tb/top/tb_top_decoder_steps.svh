// Decoder count and link-quality steps, included in the steps class of tb_top

    static function automatic int dec_quality(longint sum);
      return 255 - int'(sum / 16 > 255 ? 255 : sum / 16);
    endfunction

    // Corrected bits and failed codewords that a bank sampled between first
    // and last can hold, over the model's codewords. A codeword is in for
    // certain when its count window closes before first, and may be in when
    // the two windows meet.
    static function automatic void dec_counts(realtime first, realtime last, output longint low[2],
                                              output longint high[2], output int unsure);
      realtime period = dec_period();
      low = '{0, 0};
      high = '{0, 0};
      unsure = 0;
      foreach (dec_cws[k]) begin
        realtime early = dec_cws[k].last + COUNT_FIRST * period;
        realtime late = dec_cws[k].last + COUNT_LAST * period;
        longint bits = dec_cws[k].fail ? 0 : dec_cws[k].count;
        if (late < first) begin
          low[0] += bits;
          low[1] += dec_cws[k].fail;
        end else if (early > last) begin
          continue;
        end else begin
          unsure++;
        end
        high[0] += bits;
        high[1] += dec_cws[k].fail;
      end
    endfunction

    // Range of the sum E of the block that ends at block start j: codewords
    // released from the tag of block start j - 1 up to the cycle before the tag of j
    static function automatic void dec_block_sum(int j, output longint low, output longint high);
      realtime period = dec_period();
      realtime open_early = dec_block_start[j-1];
      realtime open_late = dec_block_start[j-1] + TAG_LAST * period;
      realtime close_early = dec_block_start[j];
      realtime close_late = dec_block_start[j] + TAG_LAST * period;
      low  = 0;
      high = 0;
      foreach (dec_cws[k]) begin
        realtime early = dec_cws[k].last + COUNT_FIRST * period;
        realtime late = dec_cws[k].last + COUNT_LAST * period;
        int weight = dec_cws[k].fail ? FAIL_WEIGHT : dec_cws[k].count;
        if (early >= open_late && late < close_early) begin
          low  += weight;
          high += weight;
        end else if (late >= open_early && early < close_late) begin
          high += weight;
        end
      end
    endfunction

    // Range of the link-quality figure sampled between first and last. The
    // figure is usable only when every block it may come from began after
    // valid_from, once the link was up.
    static function automatic bit dec_figure(realtime first, realtime last, realtime valid_from, output int low,
                                             output int high, output int block);
      realtime period = dec_period();
      int sure = -1;
      int maybe = -1;
      foreach (dec_block_start[j]) begin
        if (dec_block_start[j] + TAG_LAST * period < first) sure = j;
        if (dec_block_start[j] <= last) maybe = j;
      end
      low = 255;
      high = 0;
      block = sure;
      if (sure < 1 || maybe < sure) return 1'b0;
      for (int j = sure; j <= maybe; j++) begin
        longint sum_low;
        longint sum_high;
        if (dec_block_start[j-1] < valid_from) return 1'b0;
        dec_block_sum(j, sum_low, sum_high);
        if (dec_quality(sum_high) < low) low = dec_quality(sum_high);
        if (dec_quality(sum_low) > high) high = dec_quality(sum_low);
      end
      return 1'b1;
    endfunction

    // A bank sampled in this window would be exact: no codeword count and no
    // block start tag of the schedule ahead may fall into it
    static function automatic bit dec_clear(realtime first, realtime last);
      realtime period = dec_period();
      realtime base = dec_block_start[$];
      int per_block = int'(NUM_SUBBLOCKS) * cw_per_sb;
      int spacing = int'(SMALL_LEN + data_sb_len(cw_per_sb));
      first -= 16 * period;
      last  += 16 * period;
      for (int j = -1; j <= 2; j++) begin
        realtime start = base + j * block_cycles * period;
        if (start + TAG_LAST * period >= first && start <= last) return 1'b0;
        for (int k = 0; k < per_block; k++) begin
          int offset = (k / cw_per_sb) * spacing + int'(SMALL_LEN) + (k % cw_per_sb + 1) * int'(CW_SYMS) - 1;
          realtime sample = start + offset * period;
          if (sample + COUNT_LAST * period >= first && sample + COUNT_FIRST * period <= last) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Take a snapshot of B with the last MDC edge of the write placed where
    // the bank is exact, then read the decoder counts, the figure and LINK_MONITOR
    static task automatic dec_snapshot(output realtime window[4], output longint values[3], output int monitor);
      realtime period = dec_period();
      realtime tx_period_b = 2.0 * tx_half[1];
      realtime to_edge = 63.5 * mdc_ns * 1000.0;
      realtime target;
      realtime edge_time;
      logic [15:0] words[9];
      logic [15:0] value;

      ext_lock[1].get();
      c22_write(1, C22_IND_ADDR, EXT_STATS_CONTROL);
      target = $realtime + to_edge + 64 * period;
      while (!dec_clear(target - BANK_AGE, target + (WRITE_LAST + 1) * tx_period_b)) begin
        target += 8 * period;
        if (target > $realtime + block_time) begin
          fail("no place for an exact snapshot within a block");
          break;
        end
      end
      #(target - to_edge - $realtime);
      c22_write(1, C22_IND_DATA, 16'h0001);
      edge_time = tx_rise_at_mdc[1];
      window[0] = edge_time - BANK_AGE;
      window[1] = edge_time + (WRITE_LAST + 1) * tx_period_b;

      c22_write(1, C22_IND_ADDR, EXT_STAT_CW_CORRECTED_LO);
      for (int k = 0; k < 9; k++) c22_read(1, C22_IND_DATA_INC, words[k]);
      values[0] = longint'({words[1], words[0]});
      values[1] = longint'({words[3], words[2]});
      values[2] = longint'(words[8][7:0]);

      c22_write(1, C22_IND_ADDR, EXT_LINK_MONITOR);
      window[2] = $realtime - BANK_AGE;
      c22_read(1, C22_IND_DATA, value);
      window[3] = $realtime + (WRITE_LAST + 1) * tx_period_b;
      monitor = int'(value[7:0]);
      ext_lock[1].put();
      $display("[tb] %0t: snapshot of B with its last MDC edge at %0t: STAT_CW_CORRECTED %0d, STAT_CW_FAIL %0d, STAT_LINK_QUALITY %0d, LINK_MONITOR.QUALITY %0d",
               $realtime, edge_time, values[0], values[1], values[2], monitor);
    endtask

    static function automatic void dec_expect_figure(string name, int value, realtime first, realtime last,
                                                     realtime valid_from, inout int compared, inout int below);
      int low;
      int high;
      int block;
      if (!dec_figure(first, last, valid_from, low, high, block)) begin
        $display("[tb] %s = %0d not compared, its block may have begun before the link was up", name, value);
        return;
      end
      compared++;
      if (high < 255) below++;
      if (value < low || value > high)
        fail($sformatf("B %s is %0d, the model gives %s for the block ending at block start %0d", name, value,
                       low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high), block));
      else
        $display("[tb] B %s = %0d (model %s, block ending at block start %0d)", name, value,
                 low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high), block);
    endfunction

    // Corrected bits and failed codewords between snapshots of B and the
    // link-quality figure at each one, against the model on B's ADC words
    static task automatic check_decoder();
      realtime valid_from = $realtime;
      realtime window[4];
      realtime windows[$][4];
      longint values[3];
      longint taken[$][3];
      int monitors[$];
      int monitor;
      int compared = 0;
      int below = 0;
      int exact = 0;
      longint expected_bits = 0;
      longint expected_fails = 0;

      if (dec_model == 0) begin
        fail("decoder model of B not running when the link came up");
        decoder_busy = 1'b0;
        return;
      end
      for (int w = 0; w <= dec_windows; w++) begin
        if (w > 0 && valid_from + w * block_time > $realtime) #(valid_from + w * block_time - $realtime);
        dec_snapshot(window, values, monitor);
        windows.push_back(window);
        taken.push_back(values);
        monitors.push_back(monitor);
      end

      // Decoder counts between consecutive snapshots
      for (int w = 1; w <= dec_windows; w++) begin
        longint low_before[2];
        longint high_before[2];
        longint low_after[2];
        longint high_after[2];
        int unsure_before;
        int unsure_after;
        string names[2] = '{"STAT_CW_CORRECTED", "STAT_CW_FAIL"};
        dec_counts(windows[w-1][0], windows[w-1][1], low_before, high_before, unsure_before);
        dec_counts(windows[w][0], windows[w][1], low_after, high_after, unsure_after);
        if (unsure_before == 0 && unsure_after == 0) exact++;
        expected_bits += low_after[0] - low_before[0];
        expected_fails += low_after[1] - low_before[1];
        for (int i = 0; i < 2; i++) begin
          longint low = low_after[i] - high_before[i];
          longint high = high_after[i] - low_before[i];
          longint value = taken[w][i] - taken[w-1][i];
          string text = low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high);
          if (value < low || value > high)
            fail($sformatf("B %s rose by %0d between snapshots %0d and %0d, the model gives %s", names[i], value, w - 1,
                           w, text));
          else
            $display("[tb] B %s rose by %0d between snapshots %0d and %0d (model %s)", names[i], value, w - 1, w, text);
        end
      end

      // Link-quality figure in the bank and in LINK_MONITOR
      for (int w = 0; w <= dec_windows; w++) begin
        dec_expect_figure("STAT_LINK_QUALITY", int'(taken[w][2]), windows[w][0], windows[w][1], valid_from, compared,
                          below);
        dec_expect_figure("LINK_MONITOR.QUALITY", monitors[w], windows[w][2], windows[w][3], valid_from, compared,
                          below);
      end

      if (dec_cws.size() > 0)
        $display("[tb] model of B: %0d codewords, %0d block starts, last codeword %0d of block %0d with its last sample at %0t",
                 dec_cws.size(), dec_block_start.size(), dec_cws[$].number, dec_cws[$].block, dec_cws[$].last);
      $display("[tb] RESULT decoder of B: %0d windows (%0d exact), %0d bits corrected and %0d codewords failed by the model, %0d figures compared (%0d below 255)",
               dec_windows, exact, expected_bits, expected_fails, compared, below);
      if (expected_bits == 0) fail("the model corrected no bit between the snapshots, so the counts were not tested");
      if (dec_failures && expected_fails == 0) fail("the model failed no codeword between the snapshots");
      if (below == 0) fail("no link-quality figure below 255 was compared");
      decoder_busy = 1'b0;
    endtask
