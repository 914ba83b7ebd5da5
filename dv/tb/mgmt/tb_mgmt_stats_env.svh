// Statistics sources and expected values, included ahead of the device

  localparam int unsigned NumStats = 16;
  localparam int unsigned StatCwCorrected = 11;
  localparam int unsigned StatCwFail = 12;
  localparam int unsigned StatLinkQuality = 15;

  string stat_names[NumStats] = '{
      "STAT_TX_FRAMES",
      "STAT_TX_BYTES",
      "STAT_TX_BAD_FRAMES",
      "STAT_TX_DROPPED",
      "STAT_RX_FRAMES",
      "STAT_RX_BYTES",
      "STAT_RX_BAD_FRAMES",
      "STAT_RX_DROPPED",
      "STAT_TX_PACKET_DRY",
      "STAT_RX_PACKET_CUT",
      "STAT_RX_FRAME_EMPTY",
      "STAT_CW_CORRECTED",
      "STAT_CW_FAIL",
      "STAT_PRBS_ERRORS",
      "STAT_PRBS_BITS",
      "STAT_LINK_QUALITY"
  };

  int unsigned traffic_pct = 0;
  int unsigned er_pct = 10;
  int unsigned pulse_pct = 0;
  int unsigned prbs_pct = 0;
  longint unsigned stat_count[NumStats];
  typedef struct {
    realtime t;
    longint unsigned value;
  } stat_sample_t;
  stat_sample_t stat_history[NumStats][$];

  // Steps that an rx reset may have lost, until a quiet snapshot settles
  // them, and the losses that such snapshots found
  int unsigned stat_may_lose[NumStats][$];
  longint unsigned stat_deficit[NumStats];

  logic client_tx_en = 1'b0;
  logic client_tx_er = 1'b0;
  logic client_rx_dv = 1'b0;
  logic client_rx_er = 1'b0;
  qph_stats_pkg::axis_status_t axis_status = '0;
  logic prbs_tx_enable;
  logic prbs_rx_enable;
  qph_stats_pkg::prbs_step_t prbs_bits = '0;
  qph_stats_pkg::prbs_step_t prbs_errors = '0;
  logic prbs_locked = 1'b0;

  function automatic void stat_event(int index, longint unsigned amount);
    if (amount == 0) return;
    stat_count[index] += amount;
    stat_stamp(index);
  endfunction

  function automatic void stat_stamp(int index);
    stat_history[index].push_back('{$realtime, stat_count[index]});
    while (stat_history[index].size() > 2 && stat_history[index][1].t < $realtime - HistoryKept)
    void'(stat_history[index].pop_front());
  endfunction

  function automatic void clear_stats();
    foreach (stat_count[i]) begin
      stat_count[i]   = 0;
      stat_history[i] = {};
      stat_history[i].push_back('{$realtime, 0});
      stat_may_lose[i] = {};
      stat_deficit[i] = 0;
    end
  endfunction

  // Client byte streams: frames of 1 to 40 bytes with gaps of 1 to 6 cycles,
  // counted as the interface description defines them
  int unsigned tx_left = 0;
  int unsigned tx_gap = 0;
  int unsigned rx_left = 0;
  int unsigned rx_gap = 0;
  bit client_live = 1'b0;

  task automatic next_byte(inout int unsigned left, inout int unsigned gap, output logic en, output logic er);
    en = 1'b0;
    er = 1'b0;
    if (left == 0 && gap > 0) begin
      gap--;
      er = $urandom_range(99) < 3;  // false carrier, never counted
    end else if (left == 0 && traffic_pct != 0 && $urandom_range(99) < traffic_pct) begin
      left = $urandom_range(40, 1);
    end
    if (left != 0) begin
      en = 1'b1;
      er = $urandom_range(999) < er_pct;
      left--;
      if (left == 0) gap = $urandom_range(6, 1);
    end
  endtask

  always @(posedge clk_client or negedge rst_client_n) begin
    if (!rst_client_n) begin
      client_live = 1'b0;
      tx_left = 0;
      rx_left = 0;
      client_tx_en <= 1'b0;
      client_tx_er <= 1'b0;
      client_rx_dv <= 1'b0;
      client_rx_er <= 1'b0;
      axis_status <= '0;
    end else begin
      logic en, er;
      logic [1:0] which;
      qph_stats_pkg::axis_status_t status;
      if (client_live) begin
        next_byte(tx_left, tx_gap, en, er);
        client_tx_en <= en;
        client_tx_er <= er;
        next_byte(rx_left, rx_gap, en, er);
        client_rx_dv <= en;
        client_rx_er <= er;

        status = '0;
        status.tx_packet_dry = $urandom_range(99) < pulse_pct;
        which = 2'($urandom_range(3));
        if ($urandom_range(99) < pulse_pct && which != 2'd3) begin
          status.rx_packet_cut  = which == 2'd0;
          status.rx_packet_drop = which == 2'd1;
          status.rx_frame_empty = which == 2'd2;
        end
        axis_status <= status;
      end else begin
        client_tx_en <= 1'b0;
        client_rx_dv <= 1'b0;
        axis_status  <= '0;
      end
      client_live = 1'b1;
    end
  end

  // Count what the device sees, as the interface description defines it: a
  // frame with its first byte, a bad frame with its first byte with an error
  bit tx_seen_en = 1'b0;
  bit tx_seen_bad = 1'b0;
  bit rx_seen_dv = 1'b0;
  bit rx_seen_bad = 1'b0;

  always @(posedge clk_client) begin
    if (!rst_client_n) begin
      tx_seen_en = 1'b0;
      rx_seen_dv = 1'b0;
    end else begin
      if (client_tx_en && !tx_seen_en) begin
        stat_event(0, 1);
        tx_seen_bad = 1'b0;
      end
      if (client_tx_en) stat_event(1, 1);
      if (client_tx_en && client_tx_er && !tx_seen_bad) begin
        stat_event(2, 1);
        tx_seen_bad = 1'b1;
      end
      tx_seen_en = client_tx_en;
      if (client_rx_dv && !rx_seen_dv) begin
        stat_event(4, 1);
        rx_seen_bad = 1'b0;
      end
      if (client_rx_dv) stat_event(5, 1);
      if (client_rx_dv && client_rx_er && !rx_seen_bad) begin
        stat_event(6, 1);
        rx_seen_bad = 1'b1;
      end
      rx_seen_dv = client_rx_dv;
      if (axis_status.rx_packet_drop) stat_event(7, 1);
      if (axis_status.tx_packet_dry) stat_event(8, 1);
      if (axis_status.rx_packet_cut) stat_event(9, 1);
      if (axis_status.rx_frame_empty) stat_event(10, 1);
    end
  end

  // Frames discarded by the transmit writer come from the counter sources
  always @(posedge clk_client) begin
    if (frame_drop && rst_client_n) stat_event(3, 1);
  end

  // Checker steps, at most as many errors as bits, and the figures
  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      prbs_bits   <= '0;
      prbs_errors <= '0;
    end else begin
      int unsigned bits, errs;
      bits = $urandom_range(99) < prbs_pct ? ($urandom_range(1) ? 7 : 3) : 0;
      errs = bits != 0 && $urandom_range(3) == 0 ? $urandom_range(bits) : 0;
      prbs_bits   <= 3'(bits);
      prbs_errors <= 3'(errs);
    end
  end

  // Count the steps that the device samples, since a reset can clear a step first
  always @(posedge clk_rx) begin
    stat_event(14, prbs_bits);
    stat_event(13, prbs_errors);
  end

