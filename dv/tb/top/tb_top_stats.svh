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
    int cut_group;
  } stat_frame_t;

  localparam int STAT_DRY = 0;
  localparam int STAT_CUT = 1;
  localparam int STAT_DROP = 2;
  localparam int STAT_EMPTY = 3;
  localparam realtime STAT_MARGIN = 40.0 * CLIENT_PERIOD_PS;
  // The four buffer beats of the transmit adapter and the beat on its byte
  // path leave within 40 cycles, so an older frame still on the byte path has
  // taken its last beat within this time
  localparam realtime STAT_TX_HOLD = 40.0 * CLIENT_PERIOD_PS + STAT_MARGIN;
  localparam longint STAT_CUT_BYTES = 2;

`ifndef QPH_STREAM_B
  // Variant A has no stream end
  localparam int FIRST_STREAM = 2;
`endif

  stat_frame_t stat_tx[2][$];
  stat_frame_t stat_rx[2][$];
  stat_frame_t stat_pulse[2][4][$];
  realtime stat_blur_from[2][$];
  realtime stat_blur_to[2][$];
  realtime stat_cleared[2];
  int stat_groups;

  function automatic stat_frame_t stat_open(longint bytes);
    stat_frame_t frame;
    frame.first = $realtime;
    frame.last = $realtime;
    frame.frames = 1;
    frame.bytes_min = bytes;
    frame.bytes_max = bytes;
    frame.bad_min = 0;
    frame.bad_max = 0;
    frame.cut_group = 0;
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

`ifdef QPH_STREAM_B
    // Count packets on the stream ports
    if (i >= FIRST_STREAM) begin : g_stream
      always @(posedge clk_client[i]) begin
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
              if (tx_frame.cut_group != 0) tx_frame.bytes_max = tx_frame.bytes_min + 1;
              stat_tx[i].push_back(tx_frame);
              tx_open = 1'b0;
            end
          end

          // A dry end sends the beats taken so far of the open packet and one
          // error byte. A fall of line ready, which holds tready low, ends the
          // frame on the byte path in the next cycle, even inside its preamble.
          // That frame is the open packet's or that of an older packet still
          // leaving the adapter, and the other packets are sent whole, so
          // exactly one record of the group may count from 2 bytes.
          if (tx_packet_dry[i]) begin
            stat_pulse[i][STAT_DRY].push_back(stat_event(1, 0, 0, 0, 0));
            if (tx_open && !s_tready[i]) begin
              stat_groups++;
              tx_frame.cut_group = stat_groups;
              tx_frame.bad_max = 1;
              for (int k = stat_tx[i].size() - 1; k >= 0 && stat_tx[i][k].last >= $realtime - STAT_TX_HOLD; k--) begin
                stat_tx[i][k].cut_group = stat_groups;
                stat_tx[i][k].bytes_max += 1;
                stat_tx[i][k].bad_max = 1;
              end
            end else if (tx_open) begin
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
            end else if (stat_tx[i].size() > 0) begin
              // A tx reset or a link drop ends the frame that leaves the adapter
              // with an error byte, which can be any packet still in its buffer,
              // so every record since the newest packet began may count in part
              stat_blur_from[i].push_back(stat_tx[i][$].first - STAT_MARGIN);
              stat_blur_to[i].push_back($realtime + STAT_MARGIN);
              for (int k = stat_tx[i].size() - 1; k >= 0 && stat_tx[i][k].last >= stat_tx[i][$].first - STAT_MARGIN; k--) begin
                stat_tx[i][k].bytes_max += 1;
                stat_tx[i][k].bad_max = 1;
              end
              $display("[tb] %0t: dry end of %s after the last beat of its packet", $realtime, inst_name(i));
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
      end
    end
`endif

    // Count frames on the GMII ports
    if (i < FIRST_STREAM) begin : g_gmii
      always @(posedge clk_client[i]) begin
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
      end
    end
  end

`ifdef QPH_STREAM_B
  // Hold tready low while the transmitter or the receiver is in reset and before the first link up.
  // The first client cycles after power-up are skipped, as the assertions are, because a
  // flop whose reset has seen no edge yet keeps its random value.
  // The +auto cases force nothing, so there the link state comes from the
  // LINK_STATUS reads of the startup watcher, which checks tready against them
  bit data_forced[2];
  realtime ready_since[2] = '{-1.0, -1.0};
  localparam realtime READY_MARGIN = 100.0 * CLIENT_PERIOD_PS;

  for (genvar i = FIRST_STREAM; i < 2; i++) begin : g_ready_check
    int tx_low;
    int rx_low;
    int client_low;

    always @(posedge clk_client[i]) begin
      tx_low = rst_tx_n[i] ? 0 : tx_low + 1;
      rx_low = rst_rx_n[i] ? 0 : rx_low + 1;
      client_low = rst_client_n[i] ? 0 : client_low + 1;
      if (configured[i]) data_forced[i] = 1'b1;
      if (!s_tready[i]) ready_since[i] = -1.0;
      else if (ready_since[i] < 0.0) ready_since[i] = $realtime;
      if (s_tready[i] && $realtime > 10.0 * CLIENT_PERIOD_PS) begin
        if (tx_low > 4) fail($sformatf("s_axis_tready of %s high %0d cycles into its tx reset", inst_name(i), tx_low));
        if (rx_low > 4) fail($sformatf("s_axis_tready of %s high %0d cycles into its rx reset", inst_name(i), rx_low));
        if (client_low > 1)
          fail($sformatf("s_axis_tready of %s high %0d cycles into its client reset", inst_name(i), client_low));
        if (!data_forced[i] && !auto_start)
          fail($sformatf("s_axis_tready of %s high before the link came up", inst_name(i)));
      end
    end
  end

  // Fail when tready has been high since well before a read that shows the link down
  function automatic void check_ready_at_read(int inst, realtime read_start, logic [15:0] status);
    if (!status[3] && ready_since[inst] >= 0.0 && read_start - ready_since[inst] > READY_MARGIN)
      fail($sformatf("s_axis_tready of %s high since %0t, before a read of LINK_STATUS 0x%04h from %0t",
                     inst_name(inst), ready_since[inst], status, read_start));
  endfunction
`endif
