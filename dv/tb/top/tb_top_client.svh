// Client-edge checks at link events and tx resets, included in tb_top

  // Case settings
  string link_event = "none";
  int event_inst = 1;
  real down_blocks = 0.5;
  string reset_beat = "";
  string reset_lead = "";
  string client_cut = "";
  int cut_byte = 100;

  initial begin
    void'($value$plusargs("link_event=%s", link_event));
    void'($value$plusargs("event_inst=%d", event_inst));
    void'($value$plusargs("down_blocks=%f", down_blocks));
    void'($value$plusargs("reset_beat=%s", reset_beat));
    void'($value$plusargs("reset_lead=%s", reset_lead));
    void'($value$plusargs("client_cut=%s", client_cut));
    void'($value$plusargs("cut_byte=%d", cut_byte));
  end

  //--------------------------------------------------------------------------
  // End of the frame open at a receive port when the link goes down
  //--------------------------------------------------------------------------
  bit port_open[2];
  bit end_armed[2];
  bit quiet_check[2];
  realtime frame_end_time[2] = '{-1.0, -1.0};
  bit end_marked[2];
  int quiet_faults[2];
  realtime event_time;
`ifdef QPH_VARIANT_B
  localparam string END_MARK = "tuser on its last beat";
`else
  localparam string END_MARK = "rx_er on its last byte";
`endif

  for (genvar i = 0; i < 2; i++) begin : g_port_end
`ifndef QPH_VARIANT_B
    realtime last_byte_time;
    bit last_byte_er;
`endif

    always @(posedge clk_client[i]) begin
      bit ended;
      ended = frame_end_time[i] >= 0.0;
`ifdef QPH_VARIANT_B
      // Port delivers nothing once the frame has ended
      if (quiet_check[i] && ended && m_tvalid[i] && rst_client_n[i]) begin
        quiet_faults[i]++;
        if (quiet_faults[i] <= 3) fail($sformatf("m_axis_tvalid of %s high with the link down", inst_name(i)));
      end

      // Track the packet open on m_axis
      if (m_tvalid[i] && m_tready[i] && rst_client_n[i]) begin
        port_open[i] = !m_tlast[i];
        if (m_tlast[i] && end_armed[i]) begin
          frame_end_time[i] = $realtime;
          end_marked[i] = m_tuser[i];
          end_armed[i] = 1'b0;
        end
      end
`else
      // Track the frame open on the GMII port
      if (rx_dv[i]) begin
        port_open[i] = 1'b1;
        last_byte_time = $realtime;
        last_byte_er = rx_er[i];
      end else begin
        if (port_open[i] && end_armed[i]) begin
          frame_end_time[i] = last_byte_time;
          end_marked[i] = last_byte_er;
          end_armed[i] = 1'b0;
        end
        port_open[i] = 1'b0;
      end

      // Port delivers nothing once the frame has ended
      if (quiet_check[i] && ended && (rx_dv[i] || rx_er[i])) begin
        quiet_faults[i]++;
        if (quiet_faults[i] <= 3)
          fail($sformatf("receive port of %s shows rx_dv %0d rx_er %0d with the link down", inst_name(i), rx_dv[i],
                         rx_er[i]));
      end
`endif
    end
  end

  //--------------------------------------------------------------------------
  // Frame starts on the receive port of each end, counted while asked
  //--------------------------------------------------------------------------
  bit rx_count_on[2];
  int rx_port_starts[2];

  for (genvar i = 0; i < 2; i++) begin : g_rx_starts
    bit rx_dv_before;

    always @(posedge clk_client[i]) begin
      if (rx_count_on[i] && rx_dv[i] && !rx_dv_before) rx_port_starts[i]++;
      rx_dv_before = rx_dv[i];
    end
  end

  //--------------------------------------------------------------------------
  // Transmit adapter of variant B around a tx reset
  //--------------------------------------------------------------------------
  // The hold of s_axis_tready takes effect at most this many rising client
  // edges after rst_tx_n falls
  localparam int TX_HOLD_EDGES = 3;

  event first_beat[2];
  event last_beat[2];
  bit ready_check[2];
  int ready_faults[2];
  int dry_count[2];
  realtime dry_first[2] = '{-1.0, -1.0};
  realtime tx_fall[2] = '{-1.0, -1.0};
  realtime tx_rise[2] = '{-1.0, -1.0};

  realtime client_fall = -1.0;
  realtime client_rise = -1.0;
  qph_frame cut_frame;
  realtime reset_end = -1.0;

  for (genvar i = 0; i < 2; i++) begin : g_reset_edges
    always @(negedge rst_tx_n[i]) tx_fall[i] = $realtime;
    always @(posedge rst_tx_n[i]) tx_rise[i] = $realtime;
    always @(negedge rst_client_n[i]) if (i == reset_inst) client_fall = $realtime;
    always @(posedge rst_client_n[i]) if (i == reset_inst) client_rise = $realtime;
  end

`ifdef QPH_VARIANT_B
  for (genvar i = 0; i < 2; i++) begin : g_adapter_reset
    bit sink_open;
    int edges_since_rise = 99;
    int edges_since_fall;

    always @(posedge clk_client[i]) begin
      // Name the beats of a packet taken on s_axis
      if (s_tvalid[i] && s_tready[i] && rst_client_n[i]) begin
        if (!sink_open) ->first_beat[i];
        if (s_tlast[i]) ->last_beat[i];
        sink_open = !s_tlast[i];
      end

      // tready is low from the hold after the fall of rst_tx_n to the second client edge after its rise
      if (rst_tx_n[i]) begin
        edges_since_rise = edges_since_rise < 99 ? edges_since_rise + 1 : 99;
        edges_since_fall = 0;
      end else begin
        edges_since_rise = 0;
        edges_since_fall++;
      end
      if (ready_check[i] && s_tready[i] && (rst_tx_n[i] ? edges_since_rise <= 2 : edges_since_fall > TX_HOLD_EDGES))
      begin
        ready_faults[i]++;
        if (ready_faults[i] <= 3)
          fail($sformatf("s_axis_tready of %s high %s", inst_name(i),
                         rst_tx_n[i] ? $sformatf("at client edge %0d after the tx reset", edges_since_rise) :
                                       "in its tx reset"));
      end

      // Dry ends from the fall of rst_tx_n on
      if (ready_check[i] && tx_packet_dry[i] && tx_fall[i] >= 0.0) begin
        dry_count[i]++;
        if (dry_first[i] < 0.0) dry_first[i] = $realtime;
      end
    end
  end

  // s_axis_tready of the reset end changes only at rising client edges from
  // the fall of rst_tx_n on, and is low after the hold edges
  bit edge_watch[2];
  realtime client_edge[2] = '{-1.0, -1.0};
  int off_edge_changes[2];
  int hold_edges[2];
  int ready_changes[2];
  realtime ready_low_at[2] = '{-1.0, -1.0};

  for (genvar i = 0; i < 2; i++) begin : g_ready_edges
    int edges_out;

    always @(posedge clk_client[i]) begin
      client_edge[i] = $realtime;

      // Watch until 20 client cycles after the tx reset
      edges_out = rst_tx_n[i] ? edges_out + 1 : 0;
      if (edge_watch[i] && tx_rise[i] > tx_fall[i] && edges_out >= 20) edge_watch[i] = 1'b0;
      if (edge_watch[i] && !rst_tx_n[i]) begin
        hold_edges[i]++;
        if (hold_edges[i] > TX_HOLD_EDGES && s_tready[i] && hold_edges[i] <= TX_HOLD_EDGES + 3)
          fail($sformatf("s_axis_tready of %s still high after client edge %0d of its tx reset", inst_name(i),
                         hold_edges[i] - 1));
      end
    end

    always @(s_tready[i]) begin
      if (edge_watch[i]) begin
        ready_changes[i]++;
        if (!s_tready[i] && ready_low_at[i] < 0.0) ready_low_at[i] = $realtime;
        if ($realtime != client_edge[i]) begin
          off_edge_changes[i]++;
          if (off_edge_changes[i] <= 3)
            fail($sformatf("s_axis_tready of %s went %0d at %0t, %0.0f ps after the rising client edge at %0t (rst_tx_n fell at %0t)",
                           inst_name(i), s_tready[i], $realtime, $realtime - client_edge[i], client_edge[i], tx_fall[i]));
        end
      end
    end
  end
`endif
