// Client statistics against the scoreboards, included in tb_top

  // One frame at the byte interface of the core, with the range of its counts
  typedef struct {
    realtime first;
    realtime last;
    int frames;
    longint bytes_min;
    longint bytes_max;
    int bad_min;
    int bad_max;
  } stat_frame_t;

  localparam int STAT_DRY = 0;
  localparam int STAT_CUT = 1;
  localparam int STAT_DROP = 2;
  localparam int STAT_EMPTY = 3;
  localparam realtime STAT_MARGIN = 40.0 * CLIENT_PERIOD_PS;

  stat_frame_t stat_tx[2][$];
  stat_frame_t stat_rx[2][$];
  stat_frame_t stat_pulse[2][4][$];
  realtime stat_blur_from[2][$];
  realtime stat_blur_to[2][$];
  realtime stat_cleared[2];

  function automatic stat_frame_t stat_open(longint bytes);
    stat_frame_t frame;
    frame.first = $realtime;
    frame.last = $realtime;
    frame.frames = 1;
    frame.bytes_min = bytes;
    frame.bytes_max = bytes;
    frame.bad_min = 0;
    frame.bad_max = 0;
    return frame;
  endfunction

  function automatic stat_frame_t stat_event(int frames, longint bytes_min, longint bytes_max, int bad_min,
                                             int bad_max);
    stat_frame_t frame = stat_open(0);
    frame.frames = frames;
    frame.bytes_min = bytes_min;
    frame.bytes_max = bytes_max;
    frame.bad_min = bad_min;
    frame.bad_max = bad_max;
    return frame;
  endfunction

  // Follow the client and management resets of each instance
  for (genvar i = 0; i < 2; i++) begin : g_stat_resets
    initial begin
      forever begin
        bit cleared;
        wait (!rst_client_n[i] || !rst_mgmt_n[i]);
        stat_blur_from[i].push_back($realtime - STAT_MARGIN);
        stat_blur_to[i].push_back(1.0e30);
        cleared = 1'b0;
        while (!rst_client_n[i] || !rst_mgmt_n[i]) begin
          if (!rst_mgmt_n[i]) cleared = 1'b1;
          @(rst_client_n[i] or rst_mgmt_n[i]);
        end
        stat_blur_to[i][stat_blur_to[i].size()-1] = $realtime + STAT_MARGIN;
        if (cleared) stat_cleared[i] = stat_blur_from[i][stat_blur_from[i].size()-1];
      end
    end
  end

  // Count what the byte interface of the core sees
  for (genvar i = 0; i < 2; i++) begin : g_stat_monitor
    bit tx_open;
    bit rx_open;
    bit tx_dry;
    bit in_reset = 1'b1;
    stat_frame_t tx_frame;
    stat_frame_t rx_frame;

    always @(posedge clk_client[i]) begin
`ifdef QPH_VARIANT_B
      int count;

      // Ports in reset count nothing and may show random initial values
      if (!rst_client_n[i]) begin
        // Keep the packet open at the reset and a frame that the core may
        // still have been passing to the adapter, both as records that the
        // reset window lets count in part or not at all
        if (!in_reset) begin
          if (tx_open) begin
            tx_frame.bytes_max += 1;
            tx_frame.bad_max = 1;
            tx_frame.last = $realtime;
            stat_tx[i].push_back(tx_frame);
          end
          stat_rx[i].push_back(stat_event(1, 0, 2000, 0, 1));
        end
        in_reset = 1'b1;
        tx_open  = 1'b0;
        rx_open  = 1'b0;
      end else begin
        in_reset = 1'b0;
        // Packets taken on the sink, with 8 bytes of preamble and SFD added by the adapter
        if (s_tvalid[i] && s_tready[i]) begin
          count = $countones(s_tkeep[i]);
          if (!tx_open) begin
            tx_frame = stat_open(8 + count);
            tx_open = 1'b1;
            tx_dry = 1'b0;
          end else if (!tx_dry) begin
            tx_frame.bytes_min += count;
            tx_frame.bytes_max += count;
          end
          if (s_tuser[i]) begin
            tx_frame.bad_min = 1;
            tx_frame.bad_max = 1;
          end
          tx_frame.last = $realtime;
          if (s_tlast[i]) begin
            stat_tx[i].push_back(tx_frame);
            tx_open = 1'b0;
          end
        end

        // A dry end sends the beats taken so far and one error byte
        if (tx_packet_dry[i]) begin
          stat_pulse[i][STAT_DRY].push_back(stat_event(1, 0, 0, 0, 0));
          if (tx_open) begin
            tx_frame.bytes_max = tx_frame.bytes_min + 1;
            tx_frame.bytes_min = 9;
            tx_frame.bad_min = 1;
            tx_frame.bad_max = 1;
            tx_dry = 1'b1;
          end else if (stat_tx[i].size() > 0 && stat_tx[i][$].last == $realtime) begin
            stat_tx[i][$].bytes_max = stat_tx[i][$].bytes_min + 1;
            stat_tx[i][$].bytes_min = 9;
            stat_tx[i][$].bad_min = 1;
            stat_tx[i][$].bad_max = 1;
          end else begin
            fail($sformatf("dry end of %s without an open packet on the sink", inst_name(i)));
          end
        end

        // Packets delivered on the source, and frames that the adapter did not deliver
        if (m_tvalid[i] && m_tready[i]) begin
          count = $countones(m_tkeep[i]);
          if (!rx_open) begin
            rx_frame = stat_open(8 + count);
            rx_open = 1'b1;
          end else begin
            rx_frame.bytes_min += count;
            rx_frame.bytes_max += count;
          end
          rx_frame.last = $realtime;
          if (m_tlast[i]) begin
            if (m_tuser[i]) begin
              rx_frame.bad_min = 1;
              rx_frame.bad_max = 1;
            end
            stat_rx[i].push_back(rx_frame);
            rx_open = 1'b0;
          end
        end
        // A cut packet is delivered with tuser, so its frame is already counted
        if (rx_packet_cut[i]) stat_pulse[i][STAT_CUT].push_back(stat_event(1, 0, 2000, -1, 0));
        if (rx_packet_drop[i]) stat_pulse[i][STAT_DROP].push_back(stat_event(1, 1, 2000, 0, 1));
        if (rx_frame_empty[i]) begin
          stat_pulse[i][STAT_EMPTY].push_back(stat_event(1, 1, 16, 0, 1));
          $display("[tb] %0t: %s delivered no packet from a frame (rx_frame_empty)", $realtime, inst_name(i));
        end
      end
`else
      // Frames on the GMII ports
      if (tx_en[i]) begin
        if (!tx_open) tx_frame = stat_open(0);
        tx_open = 1'b1;
        tx_frame.bytes_min++;
        tx_frame.bytes_max++;
        if (tx_er[i]) begin
          tx_frame.bad_min = 1;
          tx_frame.bad_max = 1;
        end
        tx_frame.last = $realtime;
      end else if (tx_open) begin
        stat_tx[i].push_back(tx_frame);
        tx_open = 1'b0;
      end
      if (rx_dv[i]) begin
        if (!rx_open) rx_frame = stat_open(0);
        rx_open = 1'b1;
        rx_frame.bytes_min++;
        rx_frame.bytes_max++;
        if (rx_er[i]) begin
          rx_frame.bad_min = 1;
          rx_frame.bad_max = 1;
        end
        rx_frame.last = $realtime;
      end else if (rx_open) begin
        stat_rx[i].push_back(rx_frame);
        rx_open = 1'b0;
      end
`endif
    end
  end

`ifdef QPH_VARIANT_B
  // Hold tready low while the transmitter or the receiver is in reset and before the first link up.
  // The first client cycles after power-up are skipped, as the assertions are, because a
  // flop whose reset has seen no edge yet keeps its random value.
  bit data_forced[2];

  for (genvar i = 0; i < 2; i++) begin : g_ready_check
    int tx_low;
    int rx_low;
    int client_low;

    always @(posedge clk_client[i]) begin
      tx_low = rst_tx_n[i] ? 0 : tx_low + 1;
      rx_low = rst_rx_n[i] ? 0 : rx_low + 1;
      client_low = rst_client_n[i] ? 0 : client_low + 1;
      if (configured[i]) data_forced[i] = 1'b1;
      if (s_tready[i] && $realtime > 10.0 * CLIENT_PERIOD_PS) begin
        if (tx_low > 4) fail($sformatf("s_axis_tready of %s high %0d cycles into its tx reset", inst_name(i), tx_low));
        if (rx_low > 4) fail($sformatf("s_axis_tready of %s high %0d cycles into its rx reset", inst_name(i), rx_low));
        if (client_low > 1)
          fail($sformatf("s_axis_tready of %s high %0d cycles into its client reset", inst_name(i), client_low));
        if (!data_forced[i]) fail($sformatf("s_axis_tready of %s high before the link came up", inst_name(i)));
      end
    end
  end
`endif

  // Sum the records that the statistic holds. A record near a client or
  // management reset may be counted in part or not at all, and one before the
  // last management reset is cleared.
  task automatic stat_range(int inst, stat_frame_t records[$], int field, output longint low,
                            output longint high);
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
    end
    if (low < 0) low = 0;
  endtask

  task automatic stat_expect(int inst, string name, longint value, longint low, longint high);
    string text = low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high);
    if (value < low || value > high) fail($sformatf("%s %s is %0d, expected %s", inst_name(inst), name, value, text));
    else $display("[tb] %s %s = %0d (expected %s)", inst_name(inst), name, value, text);
  endtask

  // Take a snapshot at the end of a case and compare it with the testbench counts
  task automatic check_stats_of(int inst);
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
    bit quiet = reset_kind == "none";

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
      int total = received.intact + received.marked + received.corrupted + received.duplicates + received.reordered;
      foreach (sent.frames[k]) begin
        if (!sent.frames[k].started) continue;
        bytes += sent.frames[k].bytes.size();
        marked_sent += sent.frames[k].er_index >= 0;
      end
      stat_expect(inst, "STAT_TX_FRAMES against the scoreboard", stat[0], sent.started_count(), sent.started_count());
      stat_expect(inst, "STAT_TX_BYTES against the scoreboard", stat[1], bytes, bytes);
      stat_expect(inst, "STAT_TX_BAD_FRAMES against the scoreboard", stat[2], marked_sent, marked_sent);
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

  task automatic check_stats();
    fork
      check_stats_of(0);
      check_stats_of(1);
    join
  endtask
