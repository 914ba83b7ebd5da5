// Client reset steps, included in the steps class of tb_top

    // Read the GMII source of A. The client reset plans run on variant A only,
    // whose source counts the bytes left in a frame and the idle cycles.
    static function automatic int port_remaining();
`ifndef QPH_VARIANT_B
      return u_gmii_tx_a.remaining();
`else
      return 0;
`endif
    endfunction

    static function automatic int port_idle_run();
`ifndef QPH_VARIANT_B
      return u_gmii_tx_a.idle_run;
`else
      return 0;
`endif
    endfunction

    // Name the part of A's block schedule at a position of its line
    static function automatic string schedule_part(int position);
      int sub;
      int offset;
      if (position < 0) return "unlocked";
      sub = position / line[0].period_length;
      offset = position % line[0].period_length;
      if (offset >= SMALL) return $sformatf("data sub-block %0d, symbol %0d", sub, offset - SMALL);
      if (sub == 0) return $sformatf("S1 sub-block, symbol %0d", offset);
      return $sformatf("%s sub-block %0d, symbol %0d", sub % 2 ? "header" : "S2", sub, offset);
    endfunction

    // Read the counters of A with its client port idle, which closes one accounting interval
    static task automatic flush_snapshot(flush_point point);
      logic [15:0] words[$];
      logic [15:0] control;
      bit generator_held = traffic_held[0];

      // Hold the port and let the open frame end
      traffic_held[0] = 1'b1;
      u_gmii_tx_a.hold = 1'b1;
      point.boundary = $realtime;
      while (u_gmii_tx_a.busy()) @(posedge clk_client[0]);
      repeat (64) @(posedge clk_client[0]);

      // Counters, then the statistic from a fresh snapshot
      ext_read_burst(0, EXT_FRAME_DROP_LO, 6, words);
      point.frame_drop = longint'({words[1], words[0]});
      point.client_cut = longint'({words[3], words[2]});
      point.tx_cut = longint'({words[5], words[4]});
      ext_write(0, EXT_STATS_CONTROL, 16'h0001);
      ext_read(0, EXT_STATS_CONTROL, control);
      ext_read_burst(0, EXT_STAT_TX_DROPPED_LO, 2, words);
      point.stat_dropped = longint'({words[1], words[0]});
      point.marked = scoreboard[0].marked;
      $display("[tb] %0t: A counters FRAME_DROP %0d CLIENT_FRAME_CUT %0d TX_FRAME_CUT %0d STAT_TX_DROPPED %0d, %0d marked frames at B",
               $realtime, point.frame_drop, point.client_cut, point.tx_cut, point.stat_dropped, point.marked);
      traffic_held[0] = generator_held;
      u_gmii_tx_a.hold = 1'b0;
    endtask

    // Client reset of A from now, moved off any frame end within two client
    // cycles before or seven after the fall, because the request cycle decides
    // whether such a frame counts as written whole
    static task automatic flush_reset(flush_point point, int hold_cycles, bit release_port);
      realtime period = 2.0 * client_half[0];
      realtime edges[4];
      int moved = 0;

      while (u_gmii_tx_a.busy() ? port_remaining() <= 7 : port_idle_run() < 3) begin
        #(period);
        moved++;
      end
      point.fall = $realtime;
      point.line_position = line[0].locked ? line[0].fill : -1;
      point.hold_cycles = hold_cycles;
      u_gmii_tx_a.hold = 1'b1;
      rst_client_n[0] = 1'b0;
      $display("[tb] %0t: client reset of A falls (%s) with A's line in the %s, held %0d client cycles%s", $realtime,
               point.where, schedule_part(point.line_position), hold_cycles,
               moved != 0 ? $sformatf(", moved by %0d cycles off a frame end", moved) : "");
      fork
        watch_client_port(0);
      join_none

      // Request in the second client cycle, datapath reset from the fourth
      for (int k = 0; k < 4; k++) begin
        @(posedge clk_client[0]);
        edges[k] = $realtime;
      end
      point.request = edges[1];
      point.flush = edges[3] + 6.0 * tx_half[0];
      repeat (hold_cycles - 4) @(posedge clk_client[0]);

      // Release between edges and keep the port idle for the first cycles after it
      #(period / 2.0);
      rst_client_n[0] = 1'b1;
      point.rise = $realtime;
      reset_end = $realtime;
      repeat (8) @(posedge clk_client[0]);
      if (release_port) u_gmii_tx_a.hold = 1'b0;
    endtask

    // Reset at a random time or at a random symbol of a pilot or header sub-block
    static task automatic random_flush_reset(flush_point point);
      int hold_cycles = rand_range(flush_hold_min, flush_hold_max);
      if ($urandom % 2) begin
        int target = (rand_range(-READER_LEAD, SMALL - 40) + line[0].period_length) % line[0].period_length;
        int waited = 0;
        point.where = "line pause";
        do begin
          @(posedge clk_tx[0]);
          #1;
          waited++;
        end while (!(line[0].locked && line[0].fill % line[0].period_length == target) &&
                   waited < 4 * line[0].period_length);
        #(($urandom % 3000) * 1.0);
      end else begin
        point.where = "random";
        #(($urandom % line[0].period_length) * 2.0 * tx_half[0] + ($urandom % 997) * 1.0);
      end
      flush_reset(point, hold_cycles, 1'b1);
    endtask

    // Frames of the reported case around a reset placed at an offset from a
    // pilot or header sub-block of A's line. Client cycles count from the one
    // in which rst_client_n falls: a frame of 154 bytes from -380 to -227, F of
    // 164 bytes from -219 to -56 and G of 128 bytes from -54 to +73.
    static task automatic held_reset(flush_point point, int index);
      realtime period = 2.0 * client_half[0];
      realtime tx_period = 2.0 * tx_half[0];
      int offset = flush_placed ? flush_offset + (index % flush_offsets) * flush_step : rand_range(-READER_LEAD, SMALL - 40);
      int lead = flush_lead_first + (index / flush_offsets) * flush_lead_step;
      int hold_cycles = rand_range(flush_hold_min, flush_hold_max);
      int lengths[3] = '{154, 164, 128};
      int gaps[3] = '{0, 7, 1};
      int starts[3] = '{-380, -219, -54};
      int ends[3] = '{-227, -56, 73};
      realtime edge_now;
      realtime edge0;
      realtime target;
      longint position;
      longint edge_count;

      // Let the generator stop and its last frame end
      point.where = $sformatf("at offset %0d after %0d lead-in cycles", offset, lead);
      point.offset = offset;
      point.lead = lead;
      traffic_held[0] = 1'b1;
      do begin
        @(posedge clk_client[0]);
        #1;
      end while (driver_pending(0) != 0);
      edge_now = $realtime - 1.0;

      // Fall at the offset from a pilot or header sub-block at least 1,800 client cycles ahead
      position = longint'((edge_now + 1800.0 * period - line[0].time0) / tx_period);
      position = (position / line[0].period_length + 1) * line[0].period_length + offset;
      target = line[0].time0 + real'(position) * tx_period + tx_period / 3.0;
      edge_count = longint'($floor((target - edge_now) / period));
      edge0 = edge_now + real'(edge_count) * period;

      // Idle, so the FIFO settles at its set point, then a lead-in of frames
      // with gaps of 1 to 7 bytes up to the first frame. The adapter deletes
      // no idle byte in such gaps, so the lead-in raises the fill by about
      // 0.12 bytes a client cycle at CW_PER_SB = 1.
      gaps[0] = int'(edge_count) + starts[0] + port_idle_run() - 1;
      if (lead > 0) begin
        int span = lead - 7;
        int gap = gaps[0] - lead;
        while (span > 230) begin
          int length = rand_range(54, 160);
          push_frame(0, scoreboard[0].add(length - PREAMBLE_LEN, with_fcs, gap));
          gap = rand_range(1, 7);
          span -= length + gap;
        end
        push_frame(0, scoreboard[0].add(span - PREAMBLE_LEN, with_fcs, gap));
        gaps[0] = 7;
      end
      for (int k = 0; k < 3; k++) begin
        point.placed[k] = scoreboard[0].add(lengths[k] - PREAMBLE_LEN, with_fcs, gaps[k]);
        push_frame(0, point.placed[k]);
      end
      $display("[tb] %0t: frames %0d, %0d and %0d placed after %0d idle cycles for a client reset at %0t, offset %0d from a pause of A's line",
               $realtime, point.placed[0].id, point.placed[1].id, point.placed[2].id, gaps[0], target, offset);

      #(target - $realtime);
      flush_reset(point, hold_cycles, 1'b0);

      // The frames came at the cycles of the report
      while (u_gmii_tx_a.busy()) @(posedge clk_client[0]);
      for (int k = 0; k < 3; k++) begin
        int first = int'($floor((point.placed[k].start_time - edge0) / period + 0.5));
        int last = int'($floor((point.placed[k].end_time - edge0) / period + 0.5));
        if (first != starts[k] || last != ends[k])
          fail($sformatf("frame %0d ran from cycle %0d to %0d, the case places it from %0d to %0d",
                         point.placed[k].id, first, last, starts[k], ends[k]));
      end
    endtask

    static task automatic flush_case();
      flush_point point;
      bit up;
`ifdef QPH_STREAM_B
      fail("the flush case drives a GMII port");
`else
      // The stated load overflows A's client FIFO now and then, so its frames
      // may be lost or marked anywhere, and the intervals below count each one
      scoreboard[0].open_window(0.0);
      point = new();
      point.where = "start";
      flush_snapshot(point);
      flush_points.push_back(point);
      for (int k = 0; k < flush_resets; k++) begin
        #(flush_traffic_blocks * block_time);
        point = new();
        case (flush_plan)
          "held": held_reset(point, k);
          "random": random_flush_reset(point);
          default: begin
            fail($sformatf("unknown flush plan %s", flush_plan));
            return;
          end
        endcase

        // Let the link return, then close the interval with the port idle
        wait_link_up(up, link_blocks);
        if (!up) fail($sformatf("link did not return within %0d blocks of client reset %0d", link_blocks, k + 1));
        #(block_time / 4);
        flush_snapshot(point);
        flush_points.push_back(point);
      end
      traffic_held[0] = 1'b0;
`endif
    endtask

    // Every frame that A's client port took must reach B intact or be
    // counted once, interval by interval. A frame cut by the flush within
    // TOLERATED_SPAN of its start block may also be counted by the writer. A
    // frame cut before its number reached the line is known only as a
    // fragment. One that starts on the line within 5 us of a fall is the
    // frame that the flush cut, and any other one is a cut at a full FIFO.
    static function automatic void check_flush();
      int last = flush_points.size();
      int tolerated_total = 0;
      int intervals_failed = 0;
      realtime period = 2.0 * client_half[0];
      realtime tx_period = 2.0 * tx_half[0];
      for (int i = 0; i <= last; i++) begin
        realtime from = i == 0 ? 0.0 : flush_points[i-1].boundary;
        realtime to = i < last ? flush_points[i].boundary : 1.0e30;
        flush_point reset = i < last && flush_points[i].fall >= 0.0 ? flush_points[i] : null;
        longint opening[4];
        longint closing[4];
        longint delta[4];
        int expected_drop = 0;
        int expected_cut = 0;
        int expected_tx = 0;
        int other_cuts = 0;
        int tolerated = 0;
        int fragments_flush = 0;
        int fragments_full = 0;
        int on_line_bad = 0;
        int intact = 0;
        int not_taken = 0;
        int writer_low;
        int writer_high;
        int extra_tx;
        int marked;
        string text = "";

        if (i == 0) opening = '{0, 0, 0, 0};
        else
          opening = '{flush_points[i-1].frame_drop, flush_points[i-1].client_cut, flush_points[i-1].tx_cut,
                      flush_points[i-1].stat_dropped};
        if (i < last)
          closing = '{flush_points[i].frame_drop, flush_points[i].client_cut, flush_points[i].tx_cut,
                      flush_points[i].stat_dropped};
        else
          closing = '{counters[0]["FRAME_DROP"], counters[0]["CLIENT_FRAME_CUT"], counters[0]["TX_FRAME_CUT"], opening[3]};
        for (int k = 0; k < 4; k++) delta[k] = closing[k] - opening[k];
        marked = (i < last ? flush_points[i].marked : scoreboard[0].marked) - (i == 0 ? 0 : flush_points[i-1].marked);

        // Fragments without a number
        foreach (line[0].fragment_at[k]) begin
          realtime at = line[0].fragment_at[k];
          if (at < from || at >= to) continue;
          if (reset != null && at >= reset.fall && at <= reset.fall + 5_000_000.0) fragments_flush++;
          else fragments_full++;
        end
        if (fragments_flush + fragments_full != 0)
          text = {text, $sformatf(" fragments:%0d-at-the-flush,%0d-elsewhere", fragments_flush, fragments_full)};

        // Sort the frames of the interval by what became of them
        foreach (scoreboard[0].frames[k]) begin
          qph_frame frame = scoreboard[0].frames[k];
          bit cut;
          if (!frame.started || frame.start_time < from || frame.start_time >= to) continue;
          cut = line[0].line_cut_of.exists(frame.id) && line[0].line_cut_of[frame.id];
          if (frame.delivered && !frame.marked && !cut) begin
            intact++;
          end else if (cut || frame.marked) begin
            on_line_bad++;
            // Intact on A's line, so B's receive path marked it and A counts nothing
            if (!cut) begin
              text = {text, $sformatf(" %0d:marked-at-B-only", frame.id)};
            end else if (reset != null && frame.start_time < reset.fall && line[0].line_end_of[frame.id] > reset.fall) begin
              real span = (line[0].line_end_of[frame.id] - line[0].line_start_of[frame.id]) / tx_period;
              bit window = span <= TOLERATED_SPAN;
              expected_tx++;
              tolerated += window;
              text = {text, $sformatf(" %0d:cut-by-the-flush(%0d bytes, last block %0.0f tx cycles after its start block%s)",
                                      frame.id, line[0].line_bytes_of[frame.id], span,
                                      window ? ", tolerated window" : "")};
            end else begin
              other_cuts++;
              text = {text, $sformatf(" %0d:cut-at-a-full-FIFO", frame.id)};
            end
          end else if (reset != null && frame.start_time >= reset.fall && frame.start_time <= reset.rise + 4.0 * period) begin
            not_taken++;
            text = {text, $sformatf(" %0d:started-in-reset", frame.id)};
          end else if (reset != null && frame.start_time < reset.fall && frame.end_time > reset.fall) begin
            expected_cut++;
            text = {text, $sformatf(" %0d:being-written", frame.id)};
          end else if (reset != null && frame.start_time < reset.fall && frame.end_time > reset.fall - 1_000_000.0) begin
            expected_drop++;
            text = {text, $sformatf(" %0d:whole-in-the-FIFO", frame.id)};
          end else begin
            expected_drop++;
            text = {text, $sformatf(" %0d:dropped-at-its-start", frame.id)};
          end
        end

        // A fragment's frame is among the lost ones. At the flush the
        // transmitter counts it and the writer may count it too, and a cut at a
        // full FIFO is counted by the writer as cut instead of dropped.
        expected_tx += fragments_flush;
        tolerated += fragments_flush;
        extra_tx = int'(delta[2]) - expected_tx;
        writer_low = expected_drop + expected_cut - fragments_flush + other_cuts - extra_tx;
        writer_high = writer_low + tolerated;
        $display("[tb] RESULT interval %0d%s: %0d intact,%s", i,
                 reset != null ? $sformatf(" (reset %s in the %s, held %0d)", reset.where,
                                           schedule_part(reset.line_position), reset.hold_cycles) : "",
                 intact, text == "" ? " nothing lost" : text);
        $display("[tb] RESULT interval %0d: FRAME_DROP +%0d, CLIENT_FRAME_CUT +%0d (writer %0d to %0d expected), TX_FRAME_CUT +%0d (%0d expected), STAT_TX_DROPPED +%0d, %0d marked at B for %0d cut on the line",
                 i, delta[0], delta[1], writer_low, writer_high, delta[2], expected_tx, delta[3], marked,
                 on_line_bad + fragments_flush + fragments_full);

        // The writer counts each lost frame once, a frame in the tolerated window at most twice
        if (extra_tx < 0 || extra_tx > other_cuts || delta[0] + delta[1] < writer_low ||
            delta[0] + delta[1] > writer_high || delta[1] < expected_cut - fragments_flush ||
            delta[0] > expected_drop - fragments_full + tolerated) begin
          intervals_failed++;
          fail($sformatf("interval %0d: FRAME_DROP +%0d, CLIENT_FRAME_CUT +%0d, TX_FRAME_CUT +%0d for %0d frames lost whole, %0d being written, %0d cut by the flush, %0d cut at a full FIFO, %0d fragments and %0d frames in the tolerated window",
                         i, delta[0], delta[1], delta[2], expected_drop, expected_cut, expected_tx - fragments_flush,
                         other_cuts, fragments_flush + fragments_full, tolerated));
        end else begin
          tolerated_total += int'(delta[0] + delta[1]) - writer_low;
        end
        if (delta[3] != delta[0] && i < last)
          fail($sformatf("interval %0d: STAT_TX_DROPPED +%0d and FRAME_DROP +%0d", i, delta[3], delta[0]));
        if (marked != on_line_bad + fragments_flush + fragments_full)
          fail($sformatf("interval %0d: %0d frames marked bad at B, %0d cut on the line", i, marked,
                         on_line_bad + fragments_flush + fragments_full));
        if (not_taken != 0) fail($sformatf("interval %0d: %0d frames started in the client reset", i, not_taken));
      end
      $display("[tb] RESULT A: %0d client resets, %0d intervals with a wrong count, %0d frames in the tolerated window counted twice",
               last - 1, intervals_failed, tolerated_total);
    endfunction

    // Each reset with its placed frames, counted exactly. A frame that never
    // reached A's line counts once in FRAME_DROP when it was written whole
    // before the fall and once in CLIENT_FRAME_CUT when it was still being
    // written. A full FIFO can cut a frame written whole, which the line does
    // not show, so such a frame may count in CLIENT_FRAME_CUT instead. A frame cut on the line counts in TX_FRAME_CUT, and the writer
    // counts it too only when the flush came within TOLERATED_SPAN of its start
    // block, which the line cannot settle to a single count.
    static function automatic void check_held();
      realtime tx_period = 2.0 * tx_half[0];
      int lost_uncounted = 0;
      int held_failed = 0;
      string lost_offsets = "";
      for (int i = 1; i < flush_points.size(); i++) begin
        flush_point previous = flush_points[i-1];
        flush_point reset = flush_points[i];
        longint drop = reset.frame_drop - previous.frame_drop;
        longint cut = reset.client_cut - previous.client_cut;
        longint tx_cut = reset.tx_cut - previous.tx_cut;
        longint stat = reset.stat_dropped - previous.stat_dropped;
        int drop_low = 0;
        int cut_low = 0;
        int either = 0;
        int drop_window = 0;
        int cut_window = 0;
        int tx_expected = 0;
        int others = 0;
        int fragments = 0;
        bit f_begun = 1'b0;
        bit bad = 1'b0;
        string text = "";

        // A frame cut before its number reached the line leaves a fragment
        foreach (line[0].fragment_at[k])
          if (line[0].fragment_at[k] >= reset.fall && line[0].fragment_at[k] <= reset.fall + 5_000_000.0) fragments++;

        // What became of the three frames, the first one not on the line being the fragment's
        for (int k = 0; k < 3; k++) begin
          qph_frame frame = reset.placed[k];
          string name = k == 0 ? "first" : k == 1 ? "F" : "G";
          bit on_line = line[0].line_cut_of.exists(frame.id);
          bit whole = frame.end_time < reset.fall;
          if (!on_line && fragments > 0) begin
            fragments--;
            tx_expected++;
            if (whole) drop_window++;
            else cut_window++;
            f_begun |= k == 1;
            text = {text, $sformatf(" %s:fragment-on-the-line", name)};
          end else if (on_line && !line[0].line_cut_of[frame.id]) begin
            text = {text, $sformatf(" %s:intact", name)};
            if (!frame.delivered || frame.marked) begin
              bad = 1'b1;
              text = {text, "-on-the-line-but-not-at-B"};
            end
          end else if (on_line) begin
            real span = (line[0].line_end_of[frame.id] - line[0].line_start_of[frame.id]) / tx_period;
            tx_expected++;
            f_begun |= k == 1;
            if (span <= TOLERATED_SPAN) begin
              if (whole) drop_window++;
              else cut_window++;
            end
            text = {text, $sformatf(" %s:cut-on-the-line(%0d bytes, %0.0f tx cycles)", name,
                                    line[0].line_bytes_of[frame.id], span)};
          end else begin
            if (whole) either++;
            else cut_low++;
            text = {text, $sformatf(" %s:not-on-the-line", name)};
            if (frame.delivered) begin
              bad = 1'b1;
              text = {text, "-but-at-B"};
            end
          end
        end

        // The light traffic before the frames must arrive intact
        foreach (scoreboard[0].frames[k]) begin
          qph_frame frame = scoreboard[0].frames[k];
          if (!frame.started || frame.start_time < previous.boundary || frame.start_time >= reset.boundary) continue;
          if (frame == reset.placed[0] || frame == reset.placed[1] || frame == reset.placed[2]) continue;
          if (!frame.delivered || frame.marked) others++;
        end

        $display("[tb] RESULT held %0d (offset %0d, lead-in %0d, fall in the %s, held %0d):%s", i, reset.offset,
                 reset.lead, schedule_part(reset.line_position), reset.hold_cycles, text);
        $display("[tb] RESULT held %0d: FRAME_DROP +%0d (%0d to %0d expected), STAT_TX_DROPPED +%0d, CLIENT_FRAME_CUT +%0d (%0d to %0d expected), %0d either, TX_FRAME_CUT +%0d (%0d expected)",
                 i, drop, drop_low, drop_low + either + drop_window, stat, cut, cut_low, cut_low + either + cut_window, either,
                 tx_cut, tx_expected);
        if (fragments != 0) begin
          bad = 1'b1;
          text = {text, $sformatf(" %0d-fragments-left", fragments)};
        end
        if (!f_begun && !reset.placed[1].delivered && drop + cut < either + cut_low) begin
          lost_uncounted++;
          lost_offsets = {lost_offsets, $sformatf(" %0d/%0d", reset.offset, reset.lead)};
        end
        if (bad || others != 0 || drop < drop_low || drop > drop_low + either + drop_window || stat != drop ||
            cut < cut_low || cut > cut_low + either + cut_window || drop + cut < drop_low + cut_low + either ||
            drop + cut > drop_low + cut_low + either + drop_window + cut_window || tx_cut != tx_expected) begin
          held_failed++;
          fail($sformatf("client reset %0d at offset %0d: FRAME_DROP +%0d, STAT_TX_DROPPED +%0d, CLIENT_FRAME_CUT +%0d, TX_FRAME_CUT +%0d for%s, %0d other frames lost",
                         i, reset.offset, drop, stat, cut, tx_cut, text, others));
        end
      end
      $display("[tb] RESULT held: %0d client resets, %0d with a wrong count, F lost with no count at %0d (offset/lead-in%s)",
               flush_points.size() - 1, held_failed, lost_uncounted, lost_offsets == "" ? " none" : lost_offsets);
    endfunction
