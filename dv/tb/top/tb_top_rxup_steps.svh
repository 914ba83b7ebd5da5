// Receive path and link-up steps, included in the steps class of tb_top

    // Read LINK_STATUS of one end every 1/32 block, skipping its management reset
    static task automatic watch_status(int inst);
      logic [15:0] value;
      realtime from;
      rx_watchers++;
      while (rx_watch) begin
        if (rst_mgmt_n[inst]) begin
          from = $realtime;
          ext_read(inst, EXT_LINK_STATUS, value);
          note_status(inst, from, $realtime, value);
        end
        #(block_time / 32);
      end
      rx_watchers--;
    endtask

    static task automatic start_status_watch();
      rx_watch = 1'b1;
      fork
        watch_status(0);
        watch_status(1);
      join_none
    endtask

    static task automatic stop_status_watch();
      rx_watch = 1'b0;
      wait (rx_watchers == 0);
    endtask

    // Write the relink limits of the partner, which then notices a moved schedule later
    static task automatic slow_partner(int inst);
      if (partner_relink < 0) return;
      ext_write(inst, EXT_RELINK, 16'(partner_relink));
      $display("[rx] %s RELINK written 0x%04h", inst_name(inst), partner_relink);
    endtask

    // Frames taken at the client port of one end and never received, against
    // the frames that the end counted as dropped or cut. Frames that started
    // within the free span may be lost without a count. A frame counted as
    // dropped must not arrive.
    static task automatic check_counted(int inst, realtime free_from, realtime free_to, string what);
      int lost = 0;
      int lost_free = 0;
      longint dropped = counters[inst]["FRAME_DROP"];
      longint cut = counters[inst]["CLIENT_FRAME_CUT"] + counters[inst]["TX_FRAME_CUT"];
      foreach (scoreboard[inst].frames[k]) begin
        qph_frame frame = scoreboard[inst].frames[k];
        if (!frame.accepted || frame.delivered) continue;
        if (frame.start_time >= free_from && frame.start_time <= free_to) lost_free++;
        else lost++;
      end
      $display("[rx] RESULT %s: %0d frames taken and never received, %0d more in the span allowed %s; FRAME_DROP %0d, CLIENT_FRAME_CUT + TX_FRAME_CUT %0d",
               inst_name(inst), lost, lost_free, what, dropped, cut);
      if (lost > dropped + cut)
        fail($sformatf("%s: %0d frames taken at the client port lost %s, %0d counted as dropped or cut",
                       inst_name(inst), lost, what, dropped + cut));
      if (dropped > lost + lost_free)
        fail($sformatf("%s counted %0d frames as dropped, only %0d never arrived", inst_name(inst), dropped,
                       lost + lost_free));
    endtask

    // States across a tx reset of one end: its LINK_UP falls and comes back
    // only after the partner's RX_UP has been read clear. After a tx reset
    // alone the own RX_UP stays set.
    static task automatic check_tx_reset_states(int inst, realtime last);
      int other = 1 - inst;
      int reads;
      int set;
      int rise;
      int partner_clear;
      realtime rise_at;

      rise = first_read(inst, tx_rise[inst], 3, 1'b1);
      rise_at = rise < 0 ? last : status_reads[inst][rise].from;
      count_reads(inst, tx_fall[inst], rise_at, 3, reads, set);
      $display("[rx] RESULT %s: LINK_UP clear in %0d reads from the tx reset until it read set at %0t", inst_name(inst),
               reads - set, rise_at);
      if (rise < 0) fail($sformatf("LINK_UP of %s never read set after its tx reset", inst_name(inst)));
      if (reads == set) fail($sformatf("LINK_UP of %s never read clear after its tx reset", inst_name(inst)));

      partner_clear = first_read(other, tx_fall[inst], rx_up_bit, 1'b0);
      if (partner_clear < 0 || status_reads[other][partner_clear].from > rise_at)
        fail($sformatf("RX_UP of %s not read clear between the tx reset of %s and the return of its link",
                       inst_name(other), inst_name(inst)));
      else
        $display("[rx] RESULT %s: RX_UP read clear at %0t, %0.2f blocks after the tx reset of %s", inst_name(other),
                 status_reads[other][partner_clear].to, (status_reads[other][partner_clear].to - tx_fall[inst]) /
                 block_time, inst_name(inst));

      // The own receive path stays up until the partner sends a block out of Data
      if (reset_kind == "tx") begin
        realtime left = line[other].left_data_after(tx_fall[inst]);
        if (left > last) left = last;
        count_reads(inst, tx_fall[inst], left - block_time / 8, rx_up_bit, reads, set);
        $display("[rx] RESULT %s: RX_UP set in %0d of %0d reads from its tx reset until %s left Data at %0t",
                 inst_name(inst), set, reads, inst_name(other), left);
        if (reads == 0) fail($sformatf("%s not read across its tx reset", inst_name(inst)));
        else if (set != reads)
          fail($sformatf("RX_UP of %s read clear in %0d of %0d reads across its own tx reset", inst_name(inst),
                         reads - set, reads));
      end
    endtask

    // A rx reset of one end, then a tx reset while its block timing is still
    // lost. The partner is made to keep its old block timing for long, so the
    // own end finds the partner's schedule well before the partner finds the
    // moved one.
    static task automatic rx_tx_reset_under_traffic();
      int inst = reset_inst;
      realtime lead_time = 60_000.0 * TX_PERIOD_PS;
      logic [15:0] status;
      bit up;

      slow_partner(1 - inst);
      #((reset_at * block_time) + ($urandom % 1000) * TX_PERIOD_PS);
      while (!tx_en[inst]) @(posedge clk_client[inst]);
      repeat (int'($urandom % 40)) @(posedge clk_client[inst]);
      for (int d = 0; d < 2; d++) scoreboard[d].open_window($realtime - lead_time);

      rst_rx_n[inst] = 1'b0;
      $display("[rx] %0t: rx reset of %s asserted", $realtime, inst_name(inst));
      #(reset_cycles * TX_PERIOD_PS);
      rst_rx_n[inst] = 1'b1;
      $display("[rx] %0t: rx reset of %s released", $realtime, inst_name(inst));
      #(tx_after * block_time);

      // The case needs the tx reset to land while block timing is lost
      ext_read(inst, EXT_LINK_STATUS, status);
      $display("[rx] %0t: %s LINK_STATUS 0x%04h before its tx reset", $realtime, inst_name(inst), status);
      if (status[4]) fail($sformatf("%s has block timing again before its tx reset (LINK_STATUS 0x%04h)", inst_name(inst),
                                    status));
      line[inst].allow_restart(1'b1, 1'b1);
      rst_tx_n[inst] = 1'b0;
      $display("[rx] %0t: tx reset of %s asserted", $realtime, inst_name(inst));
      #(reset_cycles * TX_PERIOD_PS);
      rst_tx_n[inst] = 1'b1;
      reset_end = $realtime;
      $display("[rx] %0t: tx reset of %s released", $realtime, inst_name(inst));

      #(settle_blocks * block_time);
      wait_link_up(up, link_blocks);
      if (!up) begin
        fail($sformatf("link did not return within %0d blocks after the rx and tx resets", link_blocks));
      end else begin
        for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
        $display("[rx] %0t: loss windows close at %0t", $realtime, $realtime + block_time);
      end
      line[inst].allow_restart(1'b0, 1'b0);
    endtask

    // With Data forced, lower the SNR into one end for longer than the
    // failed-block run, then restore it. The receive path goes down on the run
    // and comes back with a run of clean codewords.
    static task automatic rx_drop_under_traffic();
      int inst = event_inst;
      logic [15:0] value;
      realtime limit;
      bit back = 1'b0;
      bit up;

      start_drop(inst, 1'b1);
      drop_from = event_time;
      #(drop_blocks * block_time);
      qph_chan_set_noise(chan[1-inst], qph_chan_noise_sigma(profile, snr_db));
      drop_restored = $realtime;
      $display("[rx] %0t: line into %s back at %s after %0.2f blocks", $realtime, inst_name(inst),
               snr_db >= 200.0 ? "no noise" : $sformatf("%0.2f dB", snr_db), (drop_restored - drop_from) / block_time);

      // Keep the port quiet until the receive path reads up again
      limit = $realtime + link_blocks * block_time;
      while (!back && $realtime < limit) begin
        #(block_time / 64);
        back = first_read(inst, drop_restored, rx_up_bit, 1'b1) >= 0;
      end
      drop_watch[inst] = 1'b0;
      end_armed[inst] = 1'b0;
      judge_drop_port(inst, "until its receive path read up again");
      if (!back) fail($sformatf("RX_UP of %s not read set within %0d blocks of the SNR return", inst_name(inst),
                                link_blocks));
      else
        $display("[rx] RESULT %s: RX_UP read set again %0.2f blocks after the SNR returned", inst_name(inst),
                 (status_reads[inst][first_read(inst, drop_restored, rx_up_bit, 1'b1)].to - drop_restored) / block_time);

      wait_link_up(up, link_blocks);
      if (!up) begin
        fail($sformatf("link did not return within %0d blocks after the SNR returned", link_blocks));
      end else begin
        for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
        $display("[rx] %0t: loss windows close at %0t", $realtime, $realtime + block_time);
      end
      judge_drop_times(inst);
    endtask

    // Times of the drop against the failed-block run and the header report
    static task automatic judge_drop_times(int inst);
      int sender = 1 - inst;
      logic [15:0] value;
      int fail_blocks;
      int fall;
      int link_fall;
      int reads;
      int set;
      realtime fall_early;
      realtime fall_late;
      realtime link_early;
      realtime link_late;

      ext_read(inst, EXT_RELINK, value);
      fail_blocks = value[11:8] == 4'd0 ? 1 : int'(value[11:8]);

      // The receive path falls once FAIL_BLOCKS blocks have failed in every codeword
      fall = first_read(inst, drop_from, rx_up_bit, 1'b0);
      if (fall < 0 || status_reads[inst][fall].from > drop_restored) begin
        fail($sformatf("RX_UP of %s never read clear while every codeword failed", inst_name(inst)));
        drop_free_to = drop_restored;
        return;
      end
      fall_late = status_reads[inst][fall].to;
      fall_early = fall > 0 ? status_reads[inst][fall-1].from : drop_from;
      $display("[rx] RESULT %s: RX_UP fell between %0.2f and %0.2f blocks after the drop, RELINK.FAIL_BLOCKS %0d",
               inst_name(inst), (fall_early - drop_from) / block_time, (fall_late - drop_from) / block_time,
               fail_blocks);
      if (fall_late - drop_from < (fail_blocks - 0.25) * block_time)
        fail($sformatf("RX_UP of %s fell %0.2f blocks after the drop, before a run of %0d failed blocks",
                       inst_name(inst), (fall_late - drop_from) / block_time, fail_blocks));
      if (fall_early - drop_from > (fail_blocks + 1.25) * block_time)
        fail($sformatf("RX_UP of %s still set %0.2f blocks after the drop, the run is %0d blocks", inst_name(inst),
                       (fall_early - drop_from) / block_time, fail_blocks));

      // The sender learns it from the next header, within two blocks
      link_fall = first_read(sender, drop_from, 3, 1'b0);
      if (link_fall < 0 || status_reads[sender][link_fall].from > drop_restored) begin
        fail($sformatf("LINK_UP of %s never read clear while the receive path of %s was down", inst_name(sender),
                       inst_name(inst)));
        drop_free_to = drop_restored;
      end else begin
        link_late = status_reads[sender][link_fall].to;
        link_early = link_fall > 0 ? status_reads[sender][link_fall-1].from : drop_from;
        drop_free_to = link_late;
        $display("[rx] RESULT %s: LINK_UP fell between %0.2f and %0.2f blocks after RX_UP of %s was last read set",
                 inst_name(sender), (link_early - fall_late) / block_time, (link_late - fall_early) / block_time,
                 inst_name(inst));
        if (link_early - fall_late > 2.0 * block_time + 3.0 * TX_PERIOD_PS)
          fail($sformatf("LINK_UP of %s still set %0.2f blocks after RX_UP of %s read clear, two allowed",
                         inst_name(sender), (link_early - fall_late) / block_time, inst_name(inst)));
      end

      // The other direction keeps its receive path
      count_reads(sender, drop_from, drop_restored, rx_up_bit, reads, set);
      $display("[rx] RESULT %s: RX_UP set in %0d of %0d reads over the drop", inst_name(sender), set, reads);
      if (set != reads)
        fail($sformatf("RX_UP of %s read clear in %0d reads while only the line into %s dropped", inst_name(sender),
                       reads - set, inst_name(inst)));
    endtask

    // Frames of the partner of a reset end. A reset that takes the receive path
    // of the end down loses the partner's frames without a count until the
    // partner's link goes down, which must be within two blocks.
    static task automatic check_partner_of_reset(int inst);
      int other = 1 - inst;
      realtime lead_time = 60_000.0 * TX_PERIOD_PS;
      realtime loss_at = -1.0;
      int down;

      case (reset_kind)
        "rx", "rx_tx": loss_at = rx_fall[inst];
        "mgmt", "all": loss_at = mgmt_fall[inst];
        "sw": loss_at = tx_fall[inst];
        default: ;
      endcase
      if (loss_at < 0.0) begin
        check_counted(other, 1.0, 0.0, "without a count");
        return;
      end

      down = first_read(other, loss_at, 3, 1'b0);
      if (down < 0) begin
        fail($sformatf("LINK_UP of %s never read clear after the %s reset of %s", inst_name(other), reset_kind,
                       inst_name(inst)));
        check_counted(other, loss_at - lead_time, traffic_stop, "after the reset");
        return;
      end
      $display("[rx] RESULT %s: LINK_UP read clear %0.2f blocks after the %s reset of %s, last read set %0.2f blocks after it",
               inst_name(other), (status_reads[other][down].to - loss_at) / block_time, reset_kind, inst_name(inst),
               down > 0 ? (status_reads[other][down-1].from - loss_at) / block_time : -1.0);
      if (down > 0 && status_reads[other][down-1].from - loss_at > 2.0 * block_time)
        fail($sformatf("LINK_UP of %s still read set %0.2f blocks after the %s reset of %s, two allowed",
                       inst_name(other), (status_reads[other][down-1].from - loss_at) / block_time, reset_kind,
                       inst_name(inst)));
      check_counted(other, loss_at - lead_time, status_reads[other][down].to, "before its link was read down");
    endtask

    // Wait until the DAC of one end reaches a point of its block, given as a fraction of the block
    static task automatic wait_block_point(int inst, real fraction);
      int point = int'(fraction * block_cycles) % block_cycles;
      realtime limit = $realtime + 2.0 * block_time;
      do @(posedge clk_tx[inst]);
      while (!(line[inst].locked && line[inst].fill == point) && $realtime < limit);
    endtask

    // Times of a reset of the end under test for the return checks
    static task automatic mark_reset_event();
      wait (reset_end >= 0.0);
      event_from = reset_kind == "client" ? client_fall : rx_fall[reset_inst];
      event_to = reset_end;
    endtask

    // Wait for the first header of an end after the event that reports its
    // receive path up, then take the elastic-buffer count. The partner can
    // send a frame only once it has that header, so every frame that it marks
    // arrives after this read.
    static task automatic watch_return(int inst);
      realtime limit;
      wait (event_to >= 0.0);
      limit = event_to + link_blocks * block_time;
      while (first_report_up(inst) >= 1.0e30 && $realtime < limit) #(block_time / 64);
      return_report = first_report_up(inst);
      read_counter(inst, EXT_EBUF_BAD_FRAME_LO, ebuf_base);
      if (return_report < 1.0e30)
        $display("[rx] %0t: header of %s reporting rx_up left at %0t, %0.2f blocks after the event ended, EBUF_BAD_FRAME %0d",
                 $realtime, inst_name(inst), return_report, (return_report - event_to) / block_time, ebuf_base);
    endtask

    // The line into one end falls silent at a point of a block of the partner
    // (+silence_at, mid-block by default) and returns at a block start of the
    // partner about +silence_blocks later. Unless
    // +silence_keep is given, the partner's client sends no new frame while
    // the line is silent.
    static task automatic rx_silence_under_traffic();
      int inst = event_inst;
      int sender = 1 - inst;
      realtime lead_time = 60_000.0 * TX_PERIOD_PS;
      bit up;

      #(event_at * block_time);
      wait_block_point(sender, silence_at);
      for (int d = 0; d < 2; d++) scoreboard[d].open_window($realtime - lead_time);
      fork
        watch_return(inst);
      join_none
      traffic_held[sender] = !silence_keep;
      qph_chan_mute(chan[sender], 1);
      event_from = $realtime;
      $display("[rx] %0t: line from %s to %s silent at %0.2f of a block of %s, client of %s %s", $realtime,
               inst_name(sender), inst_name(inst), silence_at, inst_name(sender), inst_name(sender),
               silence_keep ? "keeps sending" : "holds its frames");

      // Give the line back at a block start of the sender
      #((silence_blocks - 1.0 + silence_at) * block_time);
      wait_block_point(sender, 0.0);
      qph_chan_mute(chan[sender], 0);
      traffic_held[sender] = 1'b0;
      event_to = $realtime;
      $display("[rx] %0t: line from %s to %s back at a block start after %0.2f blocks", $realtime, inst_name(sender),
               inst_name(inst), (event_to - event_from) / block_time);

      wait_link_up(up, link_blocks);
      if (!up) begin
        fail($sformatf("link did not return within %0d blocks after the silence", link_blocks));
      end else begin
        for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
        $display("[rx] %0t: loss windows close at %0t", $realtime, $realtime + block_time);
      end
    endtask

    // Every frame that the partner put on the line from the start of the
    // first block of this end after the event whose header reports its
    // receive path up must arrive intact, and no frame may be marked by the
    // elastic buffer from that header on
    static task automatic judge_return(int inst);
      int sender = 1 - inst;
      int sent = 0;
      int intact = 0;
      int marked = 0;
      int lost = 0;
      int reads;
      int set;
      longint ebuf_rise;

      count_reads(inst, event_from, traffic_stop, 5, reads, set);
      $display("[rx] RESULT %s: %0d LINK_STATUS reads from the event, %0d with RX_UP or LINK_UP set and PHASE_LOCKED clear",
               inst_name(inst), reads, up_without_phase[inst]);
      if (reads == 0) fail($sformatf("%s not read after the event", inst_name(inst)));

      if (return_report >= 1.0e30) begin
        fail($sformatf("no header of %s reported rx_up within %0d blocks after the event", inst_name(inst),
                       link_blocks));
        return;
      end
      foreach (scoreboard[sender].frames[k]) begin
        qph_frame frame = scoreboard[sender].frames[k];
        if (!frame.on_line || frame.line_time < return_report) continue;
        sent++;
        if (!frame.delivered) begin
          lost++;
          if (lost <= 3)
            fail($sformatf("frame %0d of %s (%0d bytes) sent on the line at %0t, %0.3f blocks after the header of %s reporting rx_up, never arrived",
                           k, inst_name(sender), frame.length(), frame.line_time,
                           (frame.line_time - return_report) / block_time, inst_name(inst)));
        end else if (frame.marked) begin
          marked++;
          if (marked <= 3)
            fail($sformatf("frame %0d of %s (%0d bytes) sent on the line at %0t, %0.3f blocks after the header of %s reporting rx_up, arrived with rx_er",
                           k, inst_name(sender), frame.length(), frame.line_time,
                           (frame.line_time - return_report) / block_time, inst_name(inst)));
        end else begin
          intact++;
        end
      end
      $display("[rx] RESULT %s: %0d frames of %s on the line after the header reporting rx_up: %0d intact, %0d marked, %0d lost",
               inst_name(inst), sent, inst_name(sender), intact, marked, lost);
      if (sent == 0) fail($sformatf("no frame of %s on the line after the header of %s reporting rx_up",
                                    inst_name(sender), inst_name(inst)));

      ebuf_rise = counters[inst]["EBUF_BAD_FRAME"] - ebuf_base;
      $display("[rx] RESULT %s: EBUF_BAD_FRAME rose by %0d from the header reporting rx_up", inst_name(inst), ebuf_rise);
      if (ebuf_base < 0) fail("EBUF_BAD_FRAME not read at the return");
      else if (ebuf_rise != 0)
        fail($sformatf("%s counted %0d frames marked by the elastic buffer after its receive path returned",
                       inst_name(inst), ebuf_rise));
    endtask

    // Checks after the counters have been read
    static task automatic check_rx_rules();
      realtime lead_time = 60_000.0 * TX_PERIOD_PS;
      stop_status_watch();
      for (int i = 0; i < 2; i++)
        $display("[rx] %s: %0d LINK_STATUS reads, %0d rises of LINK_UP, %0d reads with LINK_UP set and RX_UP clear",
                 inst_name(i), status_reads[i].size(), link_rises[i], up_without_rx[i]);
      if (rx_drop) begin
        int inst = event_inst;
        check_counted(1 - inst, drop_from - lead_time, drop_free_to, "before its link was read down");
        check_counted(inst, 1.0, 0.0, "without a count");
        if (scoreboard[inst].intact_after_windows < min_after)
          fail($sformatf("%s: only %0d intact frames after the loss window", scoreboard[inst].name,
                         scoreboard[inst].intact_after_windows));
      end else if (rx_silence) begin
        int inst = event_inst;
        int down = first_read(1 - inst, event_from, 3, 1'b0);
        realtime free_to = down < 0 ? return_report : status_reads[1-inst][down].to;
        if (link_rises[inst] == 0) fail($sformatf("LINK_UP of %s never read rising", inst_name(inst)));

        // Only the sender's frames ahead of the report of the silent end's
        // receive path going down may be lost without a count. The silent
        // end takes its link down with its receive path, and either link
        // returns only on a header received after its own receive path fell.
        check_counted(1 - inst, event_from - lead_time, free_to, "before its link was read down");
        check_counted(inst, 1.0, 0.0, "without a count");
      end else if (reset_kind != "none") begin
        int inst = reset_inst;
        // A client reset alone need not take the link down
        if (reset_kind != "client" && link_rises[inst] == 0)
          fail($sformatf("LINK_UP of %s never read rising", inst_name(inst)));
        if (resets_tx(reset_kind) || reset_kind == "rx_tx") check_tx_reset_states(inst, traffic_stop);
        if (reset_kind == "client") check_counted(1 - inst, client_fall - lead_time, return_report, "before the return");
        else check_partner_of_reset(inst);
      end
      if (rx_return) judge_return(rx_silence ? event_inst : reset_inst);
    endtask

    // Traffic from the reset release on, so that frames meet the link coming
    // up at both ends. Every frame is received or counted at its sender.
    static task automatic scenario_rx_power_up();
      bit up;
      for (int d = 0; d < 2; d++) scoreboard[d].open_window(0.0);
      start_traffic();
      start_both(up);
      if (!up) finish_scenario(1'b1);
      for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
      $display("[rx] %0t: loss windows close at %0t", $realtime, $realtime + block_time);
      #(traffic_blocks * block_time);
      stop_traffic();
      for (int i = 0; i < 2; i++) begin
        $display("[rx] %s: %0d LINK_STATUS reads, %0d rises of LINK_UP, %0d reads with LINK_UP set and RX_UP clear",
                 inst_name(i), status_reads[i].size(), link_rises[i], up_without_rx[i]);
        if (link_rises[i] == 0) fail($sformatf("LINK_UP of %s never read rising", inst_name(i)));
      end
      fork
        read_counters(0);
        read_counters(1);
      join
      check_counted(0, 1.0, 0.0, "without a count");
      check_counted(1, 1.0, 0.0, "without a count");
      finish_scenario(1'b1);
    endtask
