// Client-edge steps, included in the steps class of tb_top

    // Link of one end taken down under traffic with a frame open at its
    // receive port, by clearing MODE.FORCE_DATA with block timing kept, or by
    // muting the line into it
    static task automatic link_event_under_traffic();
      int inst = event_inst;
      realtime lead_time = 60_000.0 * TX_PERIOD_PS;
      realtime limit = 10_000_000.0;
      realtime taken;
      logic [15:0] status;
      bit up;

      // Allow the silent codeword to reach the decoder when the line is muted.
      // A silent codeword has at most 255 loud symbols, so the first one lies
      // within two data sub-blocks and the pilot and header sub-blocks between.
      if (link_event == "mute") limit += 2.0 * (988.0 * cw_per_sb + 3.0 * 160.0) * TX_PERIOD_PS;

      #((event_at * block_time) + ($urandom % 1000) * TX_PERIOD_PS);
      for (int d = 0; d < 2; d++) scoreboard[d].open_window($realtime - lead_time);

      // Start the event at the start of a frame, so that the frame is still open when it lands
      ext_lock[inst].get();
      if (link_event == "relink") begin
        line[inst].allow_restart(1'b1, 1'b0);
        c22_write(inst, C22_IND_ADDR, EXT_MODE);
      end
      wait (!port_open[inst]);
      wait (port_open[inst]);
      frame_end_time[inst] = -1.0;
      end_armed[inst] = 1'b1;
      case (link_event)
        "relink": begin
          c22_write(inst, C22_IND_DATA, mode_word(1'b0));
          event_time = tx_rise_at_mdc[inst];
          $display("[tb] %0t: MODE.FORCE_DATA of %s cleared, written at %0t", $realtime, inst_name(inst), event_time);
        end
        "mute": begin
          repeat (8) @(posedge clk_client[inst]);
          event_time = $realtime;
          qph_chan_mute(chan[1-inst], 1);
          $display("[tb] %0t: line into %s muted", $realtime, inst_name(inst));
        end
        default: fail($sformatf("unknown link event %s", link_event));
      endcase
      ext_lock[inst].put();
      if (frame_end_time[inst] >= 0.0 && frame_end_time[inst] <= event_time)
        fail($sformatf("the frame at %s ended at %0t, before the event", inst_name(inst), frame_end_time[inst]));
      quiet_check[inst] = 1'b1;

      // Hold the link down, then check that it went down
      #(down_blocks * block_time / 2.0);
      ext_read(inst, EXT_LINK_STATUS, status);
      $display("[tb] %0t: %s LINK_STATUS 0x%04h with the link held down", $realtime, inst_name(inst), status);
      if (status[3]) fail($sformatf("link of %s still up after the %s event", inst_name(inst), link_event));
      #(down_blocks * block_time / 2.0);
      quiet_check[inst] = 1'b0;
      end_armed[inst] = 1'b0;

      // Time from the event to the last byte of the open frame
      if (frame_end_time[inst] < 0.0) begin
        fail($sformatf("the frame open at %s did not end in %0.2f blocks after the %s event", inst_name(inst),
                       down_blocks, link_event));
      end else begin
        taken = frame_end_time[inst] - event_time;
        $display("[tb] RESULT %s: open frame ended %0.3f us after the %s event (limit %0.3f us), marked %0d, %0d port faults",
                 inst_name(inst), taken / 1.0e6, link_event, limit / 1.0e6, end_marked[inst], quiet_faults[inst]);
        if (taken > limit)
          fail($sformatf("the open frame ended %0.3f us after the event, the limit is %0.3f us", taken / 1.0e6,
                         limit / 1.0e6));
        if (!end_marked[inst]) fail($sformatf("the frame cut at %s ended without %s", inst_name(inst), END_MARK));
      end

      // Let the link come back
      if (link_event == "relink") ext_write(inst, EXT_MODE, mode_word(1'b1));
      else qph_chan_mute(chan[1-inst], 0);
      $display("[tb] %0t: %s event of %s ends", $realtime, link_event, inst_name(inst));
      wait_link_up(up, link_blocks);
      if (!up) begin
        fail($sformatf("link did not return within %0d blocks of the %s event", link_blocks, link_event));
      end else begin
        for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
        $display("[tb] %0t: loss windows close at %0t", $realtime, $realtime + block_time);
      end
      line[inst].allow_restart(1'b0, 1'b0);
    endtask

`ifdef QPH_VARIANT_B
    // Wait for the beat named by +reset_beat on the sink of one end
    static task automatic wait_beat(int inst);
      if (reset_beat == "first") @(first_beat[inst]);
      else if (reset_beat == "last") @(last_beat[inst]);
      else fail($sformatf("unknown beat %s", reset_beat));
      ready_check[inst] = 1'b1;
      dry_count[inst] = 0;
      dry_first[inst] = -1.0;
    endtask

    // Wait for a client edge after which a beat is offered and tready is high
    static task automatic wait_offered_beat(int inst);
      do begin
        @(posedge clk_client[inst]);
        #1;
      end while (!(s_tvalid[inst] && s_tready[inst]));
    endtask

    // Wait until the lead of +reset_lead before the next rising client edge
    // and watch tready from there
    static task automatic lead_reset(int inst, realtime period);
      realtime lead = reset_lead == "mid" ? period / 2.0 : reset_lead.atoreal();
      realtime next_edge = client_edge[inst] + period;
      if (lead <= 0.0 || lead >= period) fail($sformatf("lead of %s outside a client period", reset_lead));
      #(next_edge - lead - $realtime);
      if (!(s_tvalid[inst] && s_tready[inst]))
        fail($sformatf("no beat offered with s_axis_tready high at %s when its tx reset falls", inst_name(inst)));
      hold_edges[inst] = 0;
      off_edge_changes[inst] = 0;
      ready_changes[inst] = 0;
      ready_low_at[inst] = -1.0;
      edge_watch[inst] = 1'b1;
      $display("[tb] %0t: tx reset of %s falls %0.0f ps before the client edge at %0t, a beat offered and tready high",
               $realtime, inst_name(inst), next_edge - $realtime, next_edge);
    endtask

    // tready fell at a client edge within the hold and changed at no other time
    static function automatic void check_ready_edges(int inst);
      realtime period = 2.0 * client_half[inst];
      $display("[tb] RESULT %s: s_axis_tready changed %0d times from the tx reset until 20 client cycles after it, %0d off a rising client edge, low from %0.0f ps after rst_tx_n fell (%0.2f client cycles)",
               inst_name(inst), ready_changes[inst], off_edge_changes[inst],
               ready_low_at[inst] < 0.0 ? -1.0 : ready_low_at[inst] - tx_fall[inst],
               ready_low_at[inst] < 0.0 ? -1.0 : (ready_low_at[inst] - tx_fall[inst]) / period);
      if (ready_low_at[inst] < 0.0) fail($sformatf("s_axis_tready of %s never fell in its tx reset", inst_name(inst)));
      else if (ready_low_at[inst] - tx_fall[inst] > TX_HOLD_EDGES * period)
        fail($sformatf("s_axis_tready of %s fell %0.2f client cycles after rst_tx_n", inst_name(inst),
                       (ready_low_at[inst] - tx_fall[inst]) / period));
      if (off_edge_changes[inst] != 0)
        fail($sformatf("s_axis_tready of %s changed %0d times between client edges", inst_name(inst),
                       off_edge_changes[inst]));
    endfunction

    // Last packet of one end whose first beat was taken
    static function automatic qph_frame last_accepted(int inst);
      for (int k = scoreboard[inst].frames.size() - 1; k >= 0; k--)
        if (scoreboard[inst].frames[k].accepted) return scoreboard[inst].frames[k];
      return null;
    endfunction

    // The packet cut by the tx reset and the one behind it
    static function automatic void check_cut(int inst, qph_frame cut);
      qph_frame next;
      realtime period = 2.0 * client_half[inst];
      if (cut == null) begin
        fail("no packet taken before the tx reset");
        return;
      end
      $display("[tb] RESULT %s: packet %0d cut in its %s beat, delivered %0d, marked %0d; %0d dry ends, first %0.1f client cycles after the reset",
               inst_name(inst), cut.id, reset_beat, cut.delivered, cut.marked, dry_count[inst],
               dry_first[inst] < 0.0 ? -1.0 : (dry_first[inst] - tx_fall[inst]) / period);
      if (cut.end_time <= 0.0) fail($sformatf("the rest of packet %0d was never taken after the tx reset", cut.id));

      // The last beat cannot have left the adapter, so its frame must be cut.
      // After a first beat the adapter may not have started the frame yet.
      if (dry_count[inst] > 1 || (reset_beat == "last" && dry_count[inst] != 1))
        fail($sformatf("%0d dry ends of %s around the tx reset", dry_count[inst], inst_name(inst)));
      else if (dry_count[inst] == 1 && dry_first[inst] - tx_fall[inst] > (TX_HOLD_EDGES + 1.0) * period)
        fail($sformatf("dry end of %s %0.1f client cycles after the tx reset fell", inst_name(inst),
                       (dry_first[inst] - tx_fall[inst]) / period));
      if (ready_faults[inst] != 0) fail($sformatf("s_axis_tready of %s high in %0d cycles of its tx reset hold",
                                                  inst_name(inst), ready_faults[inst]));

      // The packet behind the cut one is whole and never marked bad
      if (cut.id + 1 >= scoreboard[inst].frames.size()) begin
        fail("no packet offered after the tx reset");
        return;
      end
      next = scoreboard[inst].frames[cut.id+1];
      $display("[tb] RESULT %s: packet %0d offered %0.1f client cycles from the end of the reset, taken whole %0d, delivered %0d, marked %0d",
               inst_name(inst), next.id, (next.start_time - tx_rise[inst]) / period, next.end_time > 0.0,
               next.delivered, next.marked);
      if (next.end_time <= 0.0) fail($sformatf("packet %0d after the tx reset was never taken whole", next.id));
      if (next.marked) fail($sformatf("packet %0d after the tx reset arrived marked bad", next.id));

      // Nothing taken after the reset is cut
      foreach (scoreboard[inst].frames[k])
        if (scoreboard[inst].frames[k].accepted && scoreboard[inst].frames[k].accept_time > tx_rise[inst] &&
            scoreboard[inst].frames[k].marked)
          fail($sformatf("packet %0d taken after the tx reset arrived marked bad", k));
    endfunction
`endif

    // Hold the partner's transmit driver and wait until nothing is on its way to the receive port
    static task automatic quiet_partner(int inst);
      int idle = 0;
      if (inst == 0) u_gmii_tx_b.hold = 1'b1;
      else u_gmii_tx_a.hold = 1'b1;
      while (inst == 0 ? u_gmii_tx_b.busy() : u_gmii_tx_a.busy()) @(posedge clk_client[1-inst]);
      while (idle < 3000) begin
        @(posedge clk_client[inst]);
        idle = rx_dv[inst] ? 0 : idle + 1;
      end
    endtask

    // Client statistics of one end from a fresh snapshot, STAT_TX_FRAMES to STAT_RX_BAD_FRAMES
    static task automatic client_stats(int inst, output longint stat[7]);
      logic [15:0] words[$];
      logic [15:0] control;
      ext_write(inst, EXT_STATS_CONTROL, 16'h0001);
      ext_read(inst, EXT_STATS_CONTROL, control);
      ext_read_burst(inst, EXT_STAT_TX_FRAMES_LO, 14, words);
      for (int k = 0; k < 7; k++) stat[k] = longint'({words[2*k+1], words[2*k]});
    endtask

    // A client reset of one end inside a long frame on its GMII transmit port,
    // with the MAC not reset, so that tx_en runs on across the reset. With
    // +client_cut=run the reset falls after byte +cut_byte of the frame, with a
    // frame of the partner open at the receive port. +client_cut=early does
    // the same from an idle line with the reset before the transmitter has
    // begun the frame. With +client_cut=start the frame's first byte comes
    // while the client domain is in reset.
    static task automatic client_cut_case();
      int inst = reset_inst;
      realtime period = 2.0 * client_half[inst];
      realtime lead_time = 60_000.0 * TX_PERIOD_PS;
      int hold_cycles = rand_range(20, 220);
      longint stat_before[7];
      longint stat_after[7];
      longint drop_before;
      longint cut_before;
      longint client_cut_before;
      longint delta[7];
      longint drop_delta;
      longint cut_delta;
      longint client_cut_delta;
      bit run_on = client_cut == "run" || client_cut == "early";
      bit rx_open;
      qph_frame frame;

`ifdef QPH_STREAM_B
      fail("the client cut case drives a GMII port");
      return;
`else
      if (!run_on && client_cut != "start") begin
        fail($sformatf("unknown client cut %s", client_cut));
        return;
      end
      #(block_time / 2.0);

      // Counts before, with nothing on the way
      quiet_partner(inst);
      client_stats(inst, stat_before);
      read_counters(inst);
      drop_before = counters[inst]["FRAME_DROP"];
      cut_before = counters[inst]["TX_FRAME_CUT"];
      client_cut_before = counters[inst]["CLIENT_FRAME_CUT"];
      for (int d = 0; d < 2; d++) scoreboard[d].open_window($realtime - lead_time);
      rx_port_starts[inst] = 0;
      rx_count_on[inst] = 1'b1;

      // Queue the frame of 1,400 to 1,500 bytes and let the partner send again
      frame = scoreboard[inst].add(rand_range(1392, 1492), with_fcs, 12);
      if (inst == 0) u_gmii_tx_a.hold = 1'b1;
      else u_gmii_tx_b.hold = 1'b1;
      push_frame(inst, frame);
      if (inst == 0) u_gmii_tx_b.hold = 1'b0;
      else u_gmii_tx_a.hold = 1'b0;

      if (run_on) begin
        // Start with a frame of the partner at the receive port, then count the bytes taken
        do @(posedge clk_client[inst]); while (!rx_dv[inst]);
        if (inst == 0) u_gmii_tx_a.start_next();
        else u_gmii_tx_b.start_next();
        do @(posedge clk_client[inst]); while (!tx_en[inst]);
        repeat (cut_byte - 1) @(posedge clk_client[inst]);
        #(period / 2.0);
        rx_open = rx_dv[inst];
        rst_client_n[inst] = 1'b0;
        $display("[tb] %0t: client reset of %s after byte %0d of frame %0d (%0d bytes), receive port %s, for %0d client cycles",
                 $realtime, inst_name(inst), cut_byte, frame.id, frame.bytes.size(), rx_open ? "open" : "idle",
                 hold_cycles);
        if (!rx_open) fail($sformatf("no frame open at the receive port of %s at its client reset", inst_name(inst)));
        fork
          watch_client_port(inst);
        join_none
        repeat (hold_cycles) @(posedge clk_client[inst]);
      end else begin
        // Let the frame's first byte come in the reset
        @(posedge clk_client[inst]);
        #(period / 2.0);
        rst_client_n[inst] = 1'b0;
        fork
          watch_client_port(inst);
        join_none
        repeat (8) @(posedge clk_client[inst]);
        if (inst == 0) u_gmii_tx_a.start_next();
        else u_gmii_tx_b.start_next();
        do @(posedge clk_client[inst]); while (!tx_en[inst]);
        $display("[tb] %0t: first byte of frame %0d (%0d bytes) at %s in its client reset, released after %0d client cycles",
                 $realtime, frame.id, frame.bytes.size(), inst_name(inst), hold_cycles);
        repeat (hold_cycles - 9) @(posedge clk_client[inst]);
      end

      // Release between edges while the frame goes on
      #(period / 2.0);
      if (!tx_en[inst]) fail($sformatf("frame %0d ended inside the client reset", frame.id));
      rst_client_n[inst] = 1'b1;
      reset_end = $realtime;
      $display("[tb] %0t: client reset of %s released, tx_en %0d", $realtime, inst_name(inst), tx_en[inst]);
      while (inst == 0 ? u_gmii_tx_a.busy() : u_gmii_tx_b.busy()) @(posedge clk_client[inst]);

      // Counts after, with nothing on the way
      #(block_time / 8.0);
      quiet_partner(inst);
      client_stats(inst, stat_after);
      read_counters(inst);
      rx_count_on[inst] = 1'b0;
      for (int k = 0; k < 7; k++) delta[k] = stat_after[k] - stat_before[k];
      drop_delta = counters[inst]["FRAME_DROP"] - drop_before;
      cut_delta = counters[inst]["TX_FRAME_CUT"] - cut_before;
      client_cut_delta = counters[inst]["CLIENT_FRAME_CUT"] - client_cut_before;
      $display("[tb] RESULT %s: STAT_TX_FRAMES +%0d, STAT_TX_DROPPED +%0d, FRAME_DROP +%0d, TX_FRAME_CUT +%0d, CLIENT_FRAME_CUT +%0d, STAT_TX_BAD_FRAMES +%0d",
               inst_name(inst), delta[0], delta[3], drop_delta, cut_delta,
               client_cut_delta, delta[2]);
      $display("[tb] RESULT %s: STAT_RX_FRAMES +%0d, STAT_RX_BAD_FRAMES +%0d, %0d frame starts on the receive port",
               inst_name(inst), delta[4], delta[6], rx_port_starts[inst]);

      // The frame counts once in the cycle of its first byte, or not at all in
      // the reset, and is counted as cut, never as dropped. The transmitter
      // counts it when it had begun the frame, and the writer otherwise.
      if (run_on) begin
        if (delta[0] != 1) fail($sformatf("STAT_TX_FRAMES of %s rose by %0d for one frame", inst_name(inst), delta[0]));
        if (delta[3] != 0) fail($sformatf("STAT_TX_DROPPED of %s rose by %0d", inst_name(inst), delta[3]));
        if (drop_delta != 0) fail($sformatf("FRAME_DROP of %s rose by %0d", inst_name(inst), drop_delta));
      end
      if (client_cut == "early") begin
        if (client_cut_delta != 1 || cut_delta != 0)
          fail($sformatf("CLIENT_FRAME_CUT of %s rose by %0d and TX_FRAME_CUT by %0d, the unbegun frame is cut once by the writer",
                         inst_name(inst), client_cut_delta, cut_delta));
        $display("[tb] RESULT %s: frame %0d delivered %0d", inst_name(inst), frame.id, frame.delivered);
        if (frame.delivered) fail($sformatf("frame %0d reached %s although the transmitter had not begun it", frame.id,
                                            inst_name(1 - inst)));
      end else if (client_cut == "run") begin
        if (cut_delta != 1 || client_cut_delta != 0)
          fail($sformatf("TX_FRAME_CUT of %s rose by %0d and CLIENT_FRAME_CUT by %0d, the frame is cut once on the line",
                         inst_name(inst), cut_delta, client_cut_delta));
        $display("[tb] RESULT %s: frame %0d delivered %0d, marked %0d", inst_name(inst), frame.id, frame.delivered,
                 frame.marked);
        if (!frame.delivered || !frame.marked)
          fail($sformatf("frame %0d cut by the client reset %s at %s", frame.id,
                         frame.delivered ? "arrived unmarked" : "never arrived", inst_name(1 - inst)));
      end else begin
        if (delta[0] != 0)
          fail($sformatf("STAT_TX_FRAMES of %s rose by %0d for a frame that began in the client reset", inst_name(inst),
                         delta[0]));
        if (delta[3] != drop_delta)
          fail($sformatf("STAT_TX_DROPPED of %s rose by %0d and FRAME_DROP by %0d", inst_name(inst), delta[3],
                         drop_delta));
      end

      // The receive port shows no frame across the reset, so every start there counts once
      if (delta[4] != rx_port_starts[inst])
        fail($sformatf("STAT_RX_FRAMES of %s rose by %0d for %0d frame starts on its receive port", inst_name(inst),
                       delta[4], rx_port_starts[inst]));
      if (inst == 0) u_gmii_tx_b.hold = 1'b0;
      else u_gmii_tx_a.hold = 1'b0;
      for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
      $display("[tb] %0t: loss windows close at %0t", $realtime, $realtime + block_time);
`endif
    endtask

    // Every frame that the client port of the reset end took over the whole
    // case must reach the partner intact or marked bad, or be counted as
    // dropped or cut at this end. The count may differ by two, which is
    // tighter than the specification's bound for a tx reset with short
    // frames. The reset times of these cases keep within it.
    static task automatic check_drop_count(int inst, longint dropped);
      int lost = 0;
      int lost_later = 0;
      longint counted = dropped + counters[inst]["CLIENT_FRAME_CUT"];
      if (reset_end < 0.0) fail("no end of the reset recorded");
      foreach (scoreboard[inst].frames[k]) begin
        qph_frame frame = scoreboard[inst].frames[k];
        if (!frame.accepted || frame.delivered) continue;

        // A GMII frame driven while the client datapath is in reset is taken by nothing
        if (reset_kind == "client" && frame.start_time >= client_fall && frame.start_time <= client_rise + 4.0 * CLIENT_PERIOD_PS)
          continue;
        lost++;
        if (frame.accept_time > reset_end) lost_later++;
      end
      $display("[tb] RESULT %s: %0d frames taken and never delivered, %0d of them after the reset ended at %0t, STAT_TX_DROPPED %0d + CLIENT_FRAME_CUT %0d = %0d",
               inst_name(inst), lost, lost_later, reset_end, dropped, counters[inst]["CLIENT_FRAME_CUT"], counted);
      if (counted < lost - 2 || counted > lost + 2)
        fail($sformatf("%s: %0d frames taken at the client port lost over the %s reset, %0d counted as dropped or cut",
                       inst_name(inst), lost, reset_kind, counted));
    endtask
