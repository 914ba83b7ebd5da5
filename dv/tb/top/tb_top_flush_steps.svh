// Client reset steps, included in the steps class of tb_top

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

    // The transmit reader runs about 180 tx cycles ahead of the DAC word, so
    // its pause starts that much before the pause that the line shows
    static function automatic bit in_pause(int position);
      int offset = position % line[0].period_length;
      return position >= 0 && (offset < SMALL || offset >= line[0].period_length - READER_LEAD);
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

      while (u_gmii_tx_a.busy() ? u_gmii_tx_a.remaining() <= 7 : u_gmii_tx_a.idle_run < 3) begin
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

    // Frames of the reported case around a reset that falls in A's line pause.
    // Client cycles count from the one in which rst_client_n falls: a frame of
    // 154 bytes from -380 to -227, F of 164 bytes from -219 to -56 and G of 128
    // bytes from -54 to +73.
    static task automatic held_reset(flush_point point);
      realtime period = 2.0 * client_half[0];
      realtime tx_period = 2.0 * tx_half[0];
      int offset = flush_offset > -READER_LEAD ? flush_offset : rand_range(-READER_LEAD, SMALL - 40);
      int hold_cycles = rand_range(flush_hold_min, flush_hold_max);
      int lengths[3] = '{154, 164, 128};
      int gaps[3];
      int starts[3] = '{-380, -219, -54};
      int ends[3] = '{-227, -56, 73};
      realtime edge_now;
      realtime target;
      longint position;
      longint edge_count;
      int idle;
      int rest;

      // Let the generator stop and its last frame end
      point.where = "placed";
      traffic_held[0] = 1'b1;
      do begin
        @(posedge clk_client[0]);
        #1;
      end while (driver_pending(0) != 0);
      edge_now = $realtime - 1.0;
      idle = u_gmii_tx_a.idle_run;

      // First symbol at the offset in a pause of A's line at least 1,800 client cycles ahead
      position = longint'((edge_now + 1800.0 * period - line[0].time0) / tx_period);
      position = (position / line[0].period_length + 1) * line[0].period_length + offset;
      target = line[0].time0 + real'(position) * tx_period + tx_period / 3.0;
      edge_count = longint'($floor((target - edge_now) / period));
      held_edge0 = edge_now + real'(edge_count) * period;

      // Mixed traffic up to the first frame, which follows a gap of 30 to 89 bytes
      gaps[0] = rand_range(30, 89);
      gaps[1] = 7;
      gaps[2] = 1;
      rest = int'(edge_count) + starts[0] + idle - gaps[0] - 1;
      while (rest > 257) begin
        int length = rand_range(len_min, len_max) + PREAMBLE_LEN;
        int gap = ($urandom % 3) == 0 ? rand_range(1, 7) : rand_range(30, 89);
        if (rest - length - gap < 84) continue;
        push_frame(0, scoreboard[0].add(length - PREAMBLE_LEN, with_fcs, gap));
        rest -= length + gap;
      end
      if (rest < 84) fail($sformatf("no traffic fits the %0d cycles before the placed frames", rest));
      begin
        int gap = rest - 168 > 30 ? rest - 168 : 30;
        push_frame(0, scoreboard[0].add(rest - gap - PREAMBLE_LEN, with_fcs, gap));
      end
      for (int k = 0; k < 3; k++) begin
        held_frames[k] = scoreboard[0].add(lengths[k] - PREAMBLE_LEN, with_fcs, gaps[k]);
        push_frame(0, held_frames[k]);
      end
      $display("[tb] %0t: frames %0d, %0d and %0d placed for a client reset at %0t, symbol %0d of A's block schedule",
               $realtime, held_frames[0].id, held_frames[1].id, held_frames[2].id, target,
               position % line[0].block_length);

      #(target - $realtime);
      flush_reset(point, hold_cycles, 1'b0);

      // The frames came at the cycles of the report
      for (int k = 0; k < 3; k++) begin
        int first = int'($floor((held_frames[k].start_time - held_edge0) / period + 0.5));
        int last = int'($floor((held_frames[k].end_time - held_edge0) / period + 0.5));
        $display("[tb] frame %0d of %0d bytes from client cycle %0d to %0d", held_frames[k].id,
                 held_frames[k].bytes.size(), first, last);
        if (first != starts[k] || last != ends[k])
          fail($sformatf("frame %0d ran from cycle %0d to %0d, the case places it from %0d to %0d",
                         held_frames[k].id, first, last, starts[k], ends[k]));
      end
      if (!in_pause(point.line_position))
        fail($sformatf("the client reset fell in the %s of A's line, not in or just ahead of a pilot or header sub-block",
                       schedule_part(point.line_position)));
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
      for (int k = 0; k < (flush_plan == "held" ? 1 : flush_resets); k++) begin
        #(flush_traffic_blocks * block_time);
        point = new();
        case (flush_plan)
          "held": held_reset(point);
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

    // The placed frames: the first arrives intact, F is lost whole and G cut by the writer
    static function automatic void check_held();
      flush_point reset = flush_points[1];
      flush_point first_point = flush_points[0];
      qph_frame first = held_frames[0];
      qph_frame frame_f = held_frames[1];
      qph_frame frame_g = held_frames[2];
      $display("[tb] RESULT held: first frame delivered %0d marked %0d, F delivered %0d on the line %0d, G delivered %0d on the line %0d",
               first.delivered, first.marked, frame_f.delivered, line[0].line_cut_of.exists(frame_f.id),
               frame_g.delivered, line[0].line_cut_of.exists(frame_g.id));
      if (line[0].line_end_of.exists(first.id))
        $display("[tb] RESULT held: last block of the first frame on A's line %0.0f tx cycles before the fall",
                 (reset.fall - line[0].line_end_of[first.id]) / (2.0 * tx_half[0]));
      $display("[tb] RESULT held: FRAME_DROP +%0d, STAT_TX_DROPPED +%0d, CLIENT_FRAME_CUT +%0d, TX_FRAME_CUT +%0d (expected 1, 1, 1, 0)",
               reset.frame_drop - first_point.frame_drop, reset.stat_dropped - first_point.stat_dropped,
               reset.client_cut - first_point.client_cut, reset.tx_cut - first_point.tx_cut);
      if (!first.delivered || first.marked) fail($sformatf("frame %0d before F did not reach B intact", first.id));
      if (frame_f.delivered || line[0].line_cut_of.exists(frame_f.id))
        fail($sformatf("F (frame %0d) reached the line, so the reset did not find its start unsent", frame_f.id));
      if (frame_g.delivered || line[0].line_cut_of.exists(frame_g.id))
        fail($sformatf("G (frame %0d) reached the line", frame_g.id));
      if (reset.frame_drop - first_point.frame_drop != 1 || reset.stat_dropped - first_point.stat_dropped != 1)
        fail($sformatf("FRAME_DROP +%0d and STAT_TX_DROPPED +%0d, F is lost whole and counts once in each",
                       reset.frame_drop - first_point.frame_drop, reset.stat_dropped - first_point.stat_dropped));
      if (reset.client_cut - first_point.client_cut != 1)
        fail($sformatf("CLIENT_FRAME_CUT +%0d, G counts once", reset.client_cut - first_point.client_cut));
      if (reset.tx_cut - first_point.tx_cut != 0)
        fail($sformatf("TX_FRAME_CUT +%0d, the transmitter had begun neither F nor G", reset.tx_cut - first_point.tx_cut));
    endfunction
