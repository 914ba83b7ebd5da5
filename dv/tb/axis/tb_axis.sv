// AXI4-Stream adapter testbench

module tb_axis;
  import qph_axis_pkg::*;
  import tb_axis_pkg::*;

  localparam int TX_BEATS = 4;
  localparam int RX_BEATS = 64;
  localparam int GAP_BYTES = 12;
  localparam int PREAMBLE_BYTES = 8;
  localparam logic [7:0] DRY_BYTE = 8'h00;
  localparam int DRY_PAUSE_MIN = 64;
  localparam int PROGRESS_CYCLES = 50000;

  // Case settings
  int unsigned seed;
  int packets;
  int len_min;
  int len_max;
  int small_pct;
  int user_pct;
  int gap_pct;
  int gap_max;
  int pkt_gap_max;
  int dry_pct;
  int ready_pct;
  int stall_every;
  int stall_min;
  int stall_max;
  int loop_gap_min;
  int loop_gap_max;
  int loop_er_pct;
  int fc_pct;
  int runt_pct;
  int resets;
  int reset_every;
  bit reset_hold_valid;
  bit expect_clean;
  bit tx_gap_exact;
  int min_dry;
  int min_cut;
  int min_drop;
  int min_intact;
  int min_runt;
  longint max_cycles;
  bit top_check;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_client_n = 1'b1;
  logic rst_n;
  logic port_rst_n;
  logic power_n = 1'b1;

  // Sink port of the transmit adapter
  logic [AXIS_DATA_W-1:0] s_tdata = '0;
  axis_keep_t s_tkeep = '0;
  logic s_tlast = 1'b0;
  logic s_tuser = 1'b0;
  logic s_tvalid = 1'b0;
  logic s_tready;

  // Byte loop
  logic [7:0] tx_d;
  logic tx_en;
  logic tx_er;
  logic tx_dry;
  logic [7:0] rx_d = 8'h00;
  logic rx_dv = 1'b0;
  logic rx_er = 1'b0;

  // Source port of the receive adapter
  logic [AXIS_DATA_W-1:0] m_tdata;
  axis_keep_t m_tkeep;
  logic m_tlast;
  logic m_tuser;
  logic m_tvalid;
  logic m_tready = 1'b0;
  logic rx_cut;
  logic rx_drop;
  logic rx_empty;

  // Run state
  longint cycle;
  int errors;
  axis_packet sent[$];
  int packets_made;
  int dry_frames;
  int dry_pulses;
  int dry_bytes_checked;
  int dry_packets_checked;
  int cut_pulses;
  int drop_pulses;
  int empty_pulses;
  int intact;
  int flagged;
  int runts_made;
  int injected;
  int false_carrier;
  int excused;
  int resets_done;
  int first_cycle_attempts;
  int occupancy_max;
  int top_errors;
  bit top_done;

  // Make the adapter reset as the core does, on the fourth edge after the
  // request and four edges after it ends, at once only at power-up. Both
  // chains start high, so that the reset at time 1 reaches the adapters as a
  // falling edge.
  logic [3:0] rst_chain = '1;
  logic [1:0] port_sync = '1;

  always @(posedge clk or negedge power_n) begin
    if (!power_n) rst_chain <= '0;
    else rst_chain <= {rst_chain[2:0], rst_client_n};
  end

  assign rst_n = rst_chain[3];

  // Make the port reset as qph_axis_top does, at once with the request
  always @(posedge clk or negedge rst_client_n) begin
    if (!rst_client_n) port_sync <= '0;
    else port_sync <= {port_sync[0], 1'b1};
  end

  assign port_rst_n = port_sync[1];

  bit line_ready = 1'b1;

  qph_axis_tx_adapter #(
      .BEATS(TX_BEATS)
  ) u_tx (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_rst_ni    (port_rst_n),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tkeep_i (s_tkeep),
      .s_axis_tlast_i (s_tlast),
      .s_axis_tuser_i (s_tuser),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .line_ready_i   (line_ready),
      .gmii_txd_o     (tx_d),
      .gmii_tx_en_o   (tx_en),
      .gmii_tx_er_o   (tx_er),
      .packet_dry_o   (tx_dry)
  );

  qph_axis_rx_adapter #(
      .BEATS(RX_BEATS)
  ) u_rx (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_rst_ni    (port_rst_n),
      .gmii_rxd_i     (rx_d),
      .gmii_rx_dv_i   (rx_dv),
      .gmii_rx_er_i   (rx_er),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tkeep_o (m_tkeep),
      .m_axis_tlast_o (m_tlast),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i(m_tready),
      .packet_cut_o   (rx_cut),
      .packet_drop_o  (rx_drop),
      .frame_empty_o  (rx_empty)
  );

  tb_axis_top_check u_top_check (
      .enable_i(top_check),
      .errors_o(top_errors),
      .done_o  (top_done)
  );

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("[tb] error at cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Case

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", packets)) packets = 300;
    if (!$value$plusargs("len_min=%d", len_min)) len_min = 60;
    if (!$value$plusargs("len_max=%d", len_max)) len_max = 1522;
    if (!$value$plusargs("small_pct=%d", small_pct)) small_pct = 0;
    if (!$value$plusargs("user_pct=%d", user_pct)) user_pct = 0;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 7;
    if (!$value$plusargs("pkt_gap_max=%d", pkt_gap_max)) pkt_gap_max = 0;
    if (!$value$plusargs("dry_pct=%d", dry_pct)) dry_pct = 0;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("stall_every=%d", stall_every)) stall_every = 0;
    if (!$value$plusargs("stall_min=%d", stall_min)) stall_min = 100;
    if (!$value$plusargs("stall_max=%d", stall_max)) stall_max = 1000;
    if (!$value$plusargs("loop_gap_min=%d", loop_gap_min)) loop_gap_min = GAP_BYTES;
    if (!$value$plusargs("loop_gap_max=%d", loop_gap_max)) loop_gap_max = GAP_BYTES;
    if (!$value$plusargs("loop_er_pct=%d", loop_er_pct)) loop_er_pct = 0;
    if (!$value$plusargs("fc_pct=%d", fc_pct)) fc_pct = 0;
    if (!$value$plusargs("runt_pct=%d", runt_pct)) runt_pct = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 20000;
    if (!$value$plusargs("min_dry=%d", min_dry)) min_dry = 0;
    if (!$value$plusargs("min_cut=%d", min_cut)) min_cut = 0;
    if (!$value$plusargs("min_drop=%d", min_drop)) min_drop = 0;
    if (!$value$plusargs("min_intact=%d", min_intact)) min_intact = 1;
    if (!$value$plusargs("min_runt=%d", min_runt)) min_runt = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    reset_hold_valid = $test$plusargs("reset_hold_valid");
    expect_clean = $test$plusargs("expect_clean");
    tx_gap_exact = $test$plusargs("tx_gap_exact");
    top_check = $test$plusargs("top_check");
    void'($urandom(seed));
    occupancy_max = 0;
    if (top_check) begin
      $display("[tb] case: qph_axis_top reset check, CW_PER_SB = 1");
    end else begin
      $display("[tb] case: %0d packets of %0d to %0d bytes (%0d%% of 1 to 59), tuser %0d%%",
               packets, len_min, len_max, small_pct, user_pct);
      $display(
          "[tb] case: tvalid gaps %0d%% up to %0d, dry pauses %0d%%, tready %0d%%, stalls 1/%0d of %0d to %0d",
          gap_pct, gap_max, dry_pct, ready_pct, stall_every, stall_min, stall_max);
      $display(
          "[tb] case: loop gap %0d to %0d, loop errors %0d%%, false carrier %0d%%, runts %0d%%, resets %0d",
          loop_gap_min, loop_gap_max, loop_er_pct, fc_pct, runt_pct, resets);
    end
  end

  // Give the reset a falling edge, which a variable set to 0 at time 0 lacks
  initial begin
    #1;
    rst_client_n = 1'b0;
    power_n = 1'b0;
    fork
      #(20ns) power_n = 1'b1;
    join_none
    forever #(4ns) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Source

  axis_packet src_pkt;
  int src_beat;
  int src_wait;
  bit src_taken;
  bit src_restart;

  function automatic axis_packet make_packet();
    axis_packet packet;
    int len;
    packet = new(sent.size());
    if (small_pct > 0 && $urandom_range(99) < small_pct) len = $urandom_range(1, 59);
    else len = $urandom_range(len_min, len_max);
    for (int i = 0; i < len; i++) packet.data.push_back(8'($urandom));
    for (int beat = 0; beat < packet.beats(); beat++) packet.user_beat.push_back(1'b0);
    if (user_pct > 0 && $urandom_range(99) < user_pct) begin
      packet.user_beat[$urandom_range(packet.beats()-1)] = 1'b1;
      packet.user = 1'b1;
    end
    if (dry_pct > 0 && packet.beats() >= 2 && $urandom_range(99) < dry_pct) begin
      packet.pause_beat = $urandom_range(1, packet.beats() - 1);
      packet.pause_len  = $urandom_range(DRY_PAUSE_MIN, 2 * DRY_PAUSE_MIN);
    end
    sent.push_back(packet);
    packets_made++;
    return packet;
  endfunction

  function automatic int beat_wait(axis_packet packet, int beat);
    if (beat == packet.pause_beat) return packet.pause_len;
    if (gap_pct > 0 && $urandom_range(99) < gap_pct) return $urandom_range(1, gap_max);
    return 0;
  endfunction

  // Put a beat on the port, with random bytes in the lanes that tkeep leaves out
  function automatic void show_beat();
    int base;
    int count;
    base  = 8 * src_beat;
    count = src_pkt.data.size() - base;
    if (count > 8) count = 8;
    for (int lane = 0; lane < 8; lane++) begin
      s_tdata[8*lane+:8] = lane < count ? src_pkt.data[base+lane] : 8'($urandom);
    end
    s_tkeep  = keep_mask(axis_count_t'(count));
    s_tlast  = base + count == src_pkt.data.size();
    s_tuser  = src_pkt.user_beat[src_beat];
    s_tvalid = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit checker: preamble, SFD, gap, bytes, tx_er and dry ends

  int tx_id;
  bit tx_in_frame;
  int tx_pos;
  int tx_idle;
  bit tx_gap_valid;
  int tx_dry_at;
  bit tx_line_cut;
  bit line_cut_byte;
  int line_cut_frames;
  byte unsigned tx_body[$];
  bit tx_body_er[$];
  bit tx_busy;
  int acc_id_hist[3];
  longint acc_bytes_hist[3];
  bit acc_done_hist[3];
  int tx_dry_acc_id;
  longint tx_dry_acc_bytes;
  bit tx_dry_acc_done;

  function automatic void finish_tx_frame();
    axis_packet packet;
    int len;
    int count;
    byte unsigned closing;
    if (tx_id >= sent.size()) begin
      fail($sformatf("frame %0d on the byte path has no packet", tx_id));
      tx_id++;
      return;
    end
    packet = sent[tx_id];
    len = packet.data.size();
    count = tx_body.size();
    // The closing byte of a line cut has no specified value, so only its place
    // and tx_er are checked
    if (tx_line_cut) begin
      count = tx_dry_at - PREAMBLE_BYTES;
      if (tx_dry_at != tx_pos - 1)
        fail($sformatf("packet %0d: line cut byte not the last byte", tx_id));
      if (count < 0 || count >= len)
        fail($sformatf("packet %0d: closed by a line cut after %0d of %0d bytes", tx_id, count, len));
      packet.dry = 1'b1;
      packet.dry_len = count;
      packet.line_cut = 1'b1;
      dry_frames++;
      line_cut_frames++;
    end else if (tx_dry_at >= 0) begin
      count = tx_dry_at - PREAMBLE_BYTES;
      if (tx_dry_at != tx_pos - 1)
        fail($sformatf("packet %0d: dry pulse not on the last byte", tx_id));
      if (count <= 0 || count % 8 != 0 || count >= len) begin
        fail($sformatf("packet %0d: ended dry after %0d of %0d bytes", tx_id, count, len));
      end
      // Check the closing byte, which tx_body holds only with tx_en
      if (count >= 0 && count < tx_body.size()) begin
        closing = tx_body[count];
        if (closing != DRY_BYTE || !tx_body_er[count]) begin
          fail($sformatf("packet %0d: dry end closed by 0x%02x er %0d, 0x%02x with tx_er expected", tx_id,
                         closing, tx_body_er[count], DRY_BYTE));
        end
        dry_bytes_checked++;
      end
      if (tx_dry_acc_id != tx_id || tx_dry_acc_bytes != count || tx_dry_acc_done) begin
        fail($sformatf(
             "packet %0d: ended dry after %0d bytes with %0d accepted (packet %0d%s)",
             tx_id,
             count,
             tx_dry_acc_bytes,
             tx_dry_acc_id,
             tx_dry_acc_done ? ", complete" : ""
             ));
      end
      if (packet.pause_beat < 0 && gap_max <= 7) begin
        fail($sformatf(
             "packet %0d: ended dry with tvalid gaps of at most %0d cycles", tx_id, gap_max));
      end

      // A pause of DRY_PAUSE_MIN cycles or more ends the packet after the beats before it
      if (packet.pause_beat >= 0 && count != 8 * packet.pause_beat) begin
        fail($sformatf("packet %0d: ended dry after %0d bytes, the pause came after %0d", tx_id, count,
                       8 * packet.pause_beat));
      end
      packet.dry = 1'b1;
      packet.dry_len = count;
      dry_frames++;
    end else begin
      if (count != len) begin
        fail($sformatf("packet %0d: %0d bytes on the byte path, %0d sent", tx_id, count, len));
      end
      if (packet.pause_beat >= 0) begin
        fail($sformatf(
             "packet %0d: a pause of %0d cycles before beat %0d did not end the frame",
             tx_id,
             packet.pause_len,
             packet.pause_beat
             ));
      end
    end
    for (int i = 0; i < count && i < len && i < tx_body.size(); i++) begin
      if (tx_body[i] != packet.data[i] || tx_body_er[i] != packet.user_beat[i/8]) begin
        fail($sformatf(
             "packet %0d byte %0d: 0x%02x er %0d on the byte path, 0x%02x user %0d sent",
             tx_id,
             i,
             tx_body[i],
             tx_body_er[i],
             packet.data[i],
             packet.user_beat[i/8]
             ));
        break;
      end
    end
    tx_id++;
  endfunction

  // ---------------------------------------------------------------------------
  // Byte loop between the adapters

  loop_item_t loop_q[$];
  loop_frame rx_frames[$];
  loop_frame loop_cur;
  bit loop_emitting;
  int loop_idle;
  int loop_gap_target;
  int loop_owner;
  int owner_hist[3];
  int inject_pos;
  bit inject_corrupt;
  longint completed;
  longint delivered;

  function automatic void loop_push(loop_kind_e kind, byte unsigned data, bit er, int tag);
    loop_item_t item;
    item.kind = kind;
    item.data = data;
    item.er   = er;
    item.tag  = tag;
    loop_q.push_back(item);
  endfunction

  // Insert a frame with no packet bytes: preamble only, or preamble and SFD
  function automatic void push_runt();
    int count;
    count = $urandom_range(1, 7);
    loop_push(LOOP_START, 8'h00, 1'b0, -1);
    for (int i = 0; i < count; i++) loop_push(LOOP_BYTE, 8'h55, 1'b0, -1);
    if ($urandom_range(1) != 0) loop_push(LOOP_BYTE, 8'hD5, 1'b0, -1);
    loop_push(LOOP_END, 8'h00, 1'b0, -1);
    runts_made++;
  endfunction

  function automatic void drive_idle();
    if (fc_pct > 0 && $urandom_range(99) < fc_pct) begin
      rx_d  = 8'h0E;
      rx_dv = 1'b0;
      rx_er = 1'b1;
      false_carrier++;
    end else begin
      rx_d  = 8'h00;
      rx_dv = 1'b0;
      rx_er = 1'b0;
    end
  endfunction

  // Drive one frame byte and follow the frame as the receiver must parse it
  function automatic void drive_byte(loop_item_t item);
    byte unsigned data;
    bit er;
    int pos;
    data = item.data;
    er   = item.er;
    pos  = loop_cur.bytes.size();
    if (pos == inject_pos) begin
      if (inject_corrupt) data = 8'h00;
      else er = 1'b1;
      loop_cur.injected = 1'b1;
      injected++;
    end
    loop_cur.bytes.push_back(data);
    loop_cur.er.push_back(er);
    loop_cur.er_any |= er;
    if (!loop_cur.sfd_seen) begin
      if (data == 8'hD5) loop_cur.sfd_seen = 1'b1;
      else if (data != 8'h55) loop_cur.pre_bad = 1'b1;
    end else begin
      if (loop_cur.body_bytes > 0 && loop_cur.body_bytes % 8 == 0 && !loop_cur.cut && !loop_cur.drop) begin
        loop_cur.full_beats++;
        completed++;
      end
      loop_cur.body_bytes++;
    end
    rx_d  = data;
    rx_dv = 1'b1;
    rx_er = er;
  endfunction

  // ---------------------------------------------------------------------------
  // Sink and scoreboard

  byte unsigned sink_bytes[$];
  bit sink_stalled;
  logic [AXIS_DATA_W+AXIS_LANES+1:0] sink_payload;
  int match_ptr;
  bit first_cycle_pending;

  function automatic bit same_bytes(const ref byte unsigned a[$], const ref byte unsigned b[$],
                                    input int count);
    if (a.size() < count || b.size() < count) return 1'b0;
    for (int i = 0; i < count; i++) begin
      if (a[i] != b[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Step over frames that deliver nothing
  function automatic void skip_silent_frames();
    loop_frame frame;
    while (match_ptr < rx_frames.size()) begin
      frame = rx_frames[match_ptr];
      if (frame.tag < 0) begin
        if (!frame.ended) break;
        if (!frame.empty) fail("a frame without packet bytes was not reported empty");
      end else if (frame.drop) begin
        sent[frame.tag].dropped = 1'b1;
      end else begin
        if (frame.empty) fail($sformatf("packet %0d reported as an empty frame", frame.tag));
        break;
      end
      match_ptr++;
    end
  endfunction

  function automatic void match_packet(bit user);
    loop_frame frame;
    axis_packet packet;
    byte unsigned body[$];
    byte unsigned expected[$];
    int kept;
    int first = -1;
    bit want_user;
    skip_silent_frames();
    if (match_ptr >= rx_frames.size() || rx_frames[match_ptr].tag < 0) begin
      fail($sformatf("packet of %0d bytes delivered with no frame to match", sink_bytes.size()));
      return;
    end
    frame  = rx_frames[match_ptr++];
    packet = sent[frame.tag];
    frame.body(body);
    want_user = frame.er_any || frame.pre_bad || frame.cut;
    if (user != want_user) begin
      fail($sformatf(
           "packet %0d: tuser %0d, expected %0d (errors %0d, preamble %0d, cut %0d)",
           packet.id,
           user,
           want_user,
           frame.er_any,
           frame.pre_bad,
           frame.cut
           ));
    end
    if (frame.cut) begin
      if (sink_bytes.size() % 8 != 0 || sink_bytes.size() >= body.size() || !same_bytes(
              sink_bytes, body, sink_bytes.size()
          )) begin
        fail($sformatf(
             "packet %0d: cut to %0d bytes of %0d, not a whole-beat prefix",
             packet.id,
             sink_bytes.size(),
             body.size()
             ));
      end
    end else if (sink_bytes.size() != body.size() || !same_bytes(
            sink_bytes, body, body.size()
        )) begin
      fail($sformatf(
           "packet %0d: %0d bytes delivered, frame carried %0d",
           packet.id,
           sink_bytes.size(),
           body.size()
           ));
    end
    if ((packet.user || packet.dry) && !user) begin
      fail($sformatf("packet %0d: sent with tuser or ended dry, delivered without tuser", packet.id
           ));
    end
    if (!user) begin
      if (sink_bytes.size() != packet.data.size() || !same_bytes(
              sink_bytes, packet.data, packet.data.size()
          )) begin
        fail($sformatf("packet %0d: delivered clean but differs from what was sent", packet.id));
      end
      intact++;
    end else begin
      flagged++;
    end

    // Compare a dry end with the source's own bytes, unless the loop or the
    // buffer changed the frame
    if (packet.dry && !packet.line_cut && !frame.injected && !frame.cut) begin
      kept = packet.pause_beat >= 0 ? 8 * packet.pause_beat : packet.dry_len;
      for (int i = 0; i < kept && i < packet.data.size(); i++) begin
        expected.push_back(packet.data[i]);
      end
      expected.push_back(DRY_BYTE);
      for (int i = 0; i < sink_bytes.size() || i < expected.size(); i++) begin
        if (first < 0 && (i >= sink_bytes.size() || i >= expected.size() || sink_bytes[i] != expected[i])) first = i;
      end
      if (!user || first >= 0) begin
        fail($sformatf(
             "packet %0d: dry end delivered as %0d bytes with tuser %0d, expected %0d sent bytes and 0x%02x with tuser%s",
             packet.id,
             sink_bytes.size(),
             user,
             kept,
             DRY_BYTE,
             first < 0 ? "" : $sformatf(", first difference at byte %0d (expected %s, delivered %s)", first,
                                        first < expected.size() ? $sformatf("0x%02x", expected[first]) : "none",
                                        first < sink_bytes.size() ? $sformatf("0x%02x", sink_bytes[first]) : "none")
             ));
      end
      dry_packets_checked++;
    end
    packet.delivered = 1'b1;
  endfunction

  // Beats held in the receive adapter, from the frames and the deliveries
  function automatic void check_occupancy(string what, int low, int high);
    longint held;
    held = completed - delivered;
    if (held < low || held > high) begin
      fail($sformatf("%s with %0d beats held, expected %0d to %0d", what, held, low, high));
    end
  endfunction

  // Forget everything in flight when the client reset hits
  function automatic void start_reset();
    rst_client_n = 1'b0;
    resets_done++;
    foreach (sent[i]) begin
      if (!sent[i].delivered && !sent[i].dropped && !sent[i].excused) begin
        sent[i].excused = 1'b1;
        excused++;
      end
    end
    src_pkt = null;
    src_taken = 1'b0;
    src_restart = 1'b1;
    s_tvalid = 1'b0;
    tx_id = sent.size();
    tx_in_frame = 1'b0;
    tx_gap_valid = 1'b0;
    loop_q = {};
    loop_emitting = 1'b0;
    loop_owner = -1;
    rx_frames = {};
    match_ptr = 0;
    completed = 0;
    delivered = 0;
    sink_bytes = {};
    sink_stalled = 1'b0;
    first_cycle_pending = 1'b1;
    $display("[tb] cycle %0d: client reset %0d in the middle of packet %0d", cycle, resets_done,
             tx_id - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Sample at the rising edge

  always @(posedge clk) begin
    cycle++;
    if (!top_check) begin
      if (in_reset()) begin
        if (s_tready) fail("tready high in reset");
        if (m_tvalid) fail("tvalid high in reset");
        if (!rst_n && tx_en) fail("tx_en high in reset");
      end else begin
        sample_line();
        sample_source();
        sample_tx();
        sample_rx_status();
        sample_sink();
      end
    end
  end

  task automatic sample_source();
    if (first_cycle_pending) begin
      first_cycle_pending = 1'b0;
      if (s_tvalid) first_cycle_attempts++;
    end
    if (s_tvalid && s_tready) begin
      src_pkt.accepted += popcount8(s_tkeep);
      src_pkt.complete = s_tlast;
      src_taken = 1'b1;
    end
    for (int i = 2; i > 0; i--) begin
      acc_id_hist[i] = acc_id_hist[i-1];
      acc_bytes_hist[i] = acc_bytes_hist[i-1];
      acc_done_hist[i] = acc_done_hist[i-1];
    end
    acc_id_hist[0] = src_pkt != null ? src_pkt.id : -1;
    acc_bytes_hist[0] = src_pkt != null ? src_pkt.accepted : 0;
    acc_done_hist[0] = src_pkt != null ? src_pkt.complete : 1'b1;
  endtask

  task automatic sample_tx();
    tx_busy = tx_en;
    if (tx_dry) begin
      dry_pulses++;
      if (!tx_en) fail("dry pulse outside a frame");
    end
    if (tx_en) begin
      if (!tx_in_frame) begin
        if (tx_gap_valid && tx_idle < GAP_BYTES) fail($sformatf("gap of %0d bytes", tx_idle));
        if (tx_gap_exact && tx_gap_valid && tx_idle != GAP_BYTES) begin
          fail($sformatf("gap of %0d bytes while the source kept up", tx_idle));
        end
        tx_in_frame = 1'b1;
        tx_pos = 0;
        tx_body = {};
        tx_body_er = {};
        tx_dry_at = -1;
        tx_line_cut = 1'b0;
        loop_push(LOOP_START, 8'h00, 1'b0, tx_id);
      end
      if (line_cut_byte) tx_line_cut = 1'b1;
      if (tx_pos < PREAMBLE_BYTES && !line_cut_byte) begin
        if (tx_d != (tx_pos == PREAMBLE_BYTES - 1 ? 8'hD5 : 8'h55) || tx_er) begin
          fail($sformatf(
               "packet %0d: preamble byte %0d is 0x%02x er %0d", tx_id, tx_pos, tx_d, tx_er));
        end
      end else begin
        tx_body.push_back(tx_d);
        tx_body_er.push_back(tx_er);
      end
      if (tx_dry) begin
        tx_dry_at = tx_pos;
        tx_dry_acc_id = acc_id_hist[2];
        tx_dry_acc_bytes = acc_bytes_hist[2];
        tx_dry_acc_done = acc_done_hist[2];
      end
      loop_push(LOOP_BYTE, tx_d, tx_er, tx_id);
      tx_pos++;
    end else begin
      if (tx_in_frame) begin
        finish_tx_frame();
        loop_push(LOOP_END, 8'h00, 1'b0, tx_id - 1);
        if (runt_pct > 0 && $urandom_range(99) < runt_pct) push_runt();
        tx_in_frame = 1'b0;
        tx_idle = 0;
        tx_gap_valid = 1'b1;
      end
      if (tx_er) fail("tx_er outside a frame");
      tx_idle++;
    end
  endtask

  task automatic sample_rx_status();
    loop_frame frame;
    int count;
    count = int'(rx_cut) + int'(rx_drop) + int'(rx_empty);
    if (count == 0) return;
    if (count > 1) fail("two receive status pulses at once");
    if (owner_hist[2] < 0 || owner_hist[2] >= rx_frames.size()) begin
      fail("receive status pulse with no frame");
      return;
    end
    frame = rx_frames[owner_hist[2]];
    if (frame.cut || frame.drop || frame.empty) fail("second status pulse for one frame");
    // A short frame may have counted its last beat before the pulse came, and
    // the cut beat is the last full beat counted
    if (rx_cut) begin
      frame.cut = 1'b1;
      cut_pulses++;
      completed -= int'(frame.last_beat);
      frame.last_beat = 1'b0;
      check_occupancy("cut", RX_BEATS - 1, RX_BEATS + 2);
    end
    if (rx_drop) begin
      frame.drop = 1'b1;
      drop_pulses++;
      completed -= frame.full_beats + int'(frame.last_beat);
      frame.full_beats = 0;
      frame.last_beat  = 1'b0;
      check_occupancy("drop", RX_BEATS - 1, RX_BEATS + 2);
    end
    if (rx_empty) begin
      frame.empty = 1'b1;
      empty_pulses++;
      if (frame.body_bytes != 0) fail("empty pulse for a frame with packet bytes");
    end
  endtask

  task automatic sample_sink();
    logic [AXIS_DATA_W+AXIS_LANES+1:0] payload;
    payload = {m_tdata, m_tkeep, m_tlast, m_tuser};
    if (sink_stalled) begin
      if (!m_tvalid) fail("tvalid dropped before tready");
      else if (payload != sink_payload) fail("payload changed while stalled");
    end
    if (m_tvalid) begin
      if (!keep_legal(m_tkeep))
        fail($sformatf("tkeep 0x%02x is not contiguous from lane 0", m_tkeep));
      if (!m_tlast && m_tkeep != '1) fail("partial beat before the last one");
      if (m_tuser && !m_tlast) fail("tuser on a beat before the last one");
    end
    sink_stalled = m_tvalid && !m_tready;
    sink_payload = payload;
    if (m_tvalid && m_tready) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (m_tkeep[lane]) sink_bytes.push_back(m_tdata[8*lane+:8]);
      end
      delivered++;
      if (m_tlast) begin
        match_packet(m_tuser);
        sink_bytes = {};
      end
    end
    if (completed - delivered > occupancy_max) occupancy_max = int'(completed - delivered);
    // Allow two beats over the 66 that the adapter can hold, because a frame
    // of 9 to 16 packet bytes counts both its beats before its drop pulse
    check_occupancy("buffer", 0, RX_BEATS + 4);
  endtask

  // ---------------------------------------------------------------------------
  // Drive at the falling edge

  // The synchronizer output follows the reset request only after this process
  function automatic bit in_reset();
    return !rst_client_n || !rst_n;
  endfunction

  int reset_left = 10;
  longint next_reset;
  int stall_left;

  always @(negedge clk) begin
    if (!top_check) begin
      drive_reset();
      drive_source();
      drive_line();
      drive_loop();
      drive_sink();
    end
  end

  task automatic drive_reset();
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_client_n = 1'b1;
        next_reset   = cycle + reset_every / 2 + $urandom_range(reset_every);
      end
    end else if (resets_done < resets && cycle >= next_reset && tx_busy && src_pkt != null) begin
      start_reset();
      reset_left = $urandom_range(2, 12);
    end
  endtask

  task automatic drive_source();
    if (src_taken) begin
      src_taken = 1'b0;
      s_tvalid  = 1'b0;
      if (s_tlast) begin
        src_pkt  = null;
        src_wait = pkt_gap_max > 0 ? $urandom_range(pkt_gap_max) : 0;
      end else begin
        src_beat++;
        src_wait = beat_wait(src_pkt, src_beat);
      end
    end
    if (src_restart) begin
      // Offer a new packet in the first cycle out of reset, or through the
      // reset when the source is not reset with the adapter
      if (!in_reset() || reset_hold_valid) begin
        src_restart = 1'b0;
        src_pkt = make_packet();
        src_beat = 0;
        src_wait = 0;
      end
    end else if (src_pkt == null) begin
      if (src_wait > 0) src_wait--;
      else if (!in_reset() && packets_made < packets && !line_drop_due()) begin
        src_pkt  = make_packet();
        src_beat = 0;
        src_wait = 0;
      end
    end
    if (src_pkt != null && !s_tvalid) begin
      if (src_wait > 0) src_wait--;
      else show_beat();
    end
  endtask

  task automatic drive_loop();
    loop_item_t item;
    if (in_reset()) begin
      drive_idle();
    end else if (loop_emitting) begin
      if (loop_q.size() == 0) begin
        fail("byte loop ran dry inside a frame");
        loop_emitting = 1'b0;
        drive_idle();
      end else begin
        item = loop_q.pop_front();
        if (item.kind == LOOP_END) begin
          loop_emitting  = 1'b0;
          loop_cur.ended = 1'b1;
          if (loop_cur.body_bytes > 0 && !loop_cur.cut && !loop_cur.drop) begin
            loop_cur.last_beat = 1'b1;
            completed++;
          end
          loop_gap_target = $urandom_range(loop_gap_min, loop_gap_max);
          loop_idle = 1;
          drive_idle();
        end else begin
          drive_byte(item);
        end
      end
    end else if (loop_q.size() > 1 && loop_q[0].kind == LOOP_START && loop_idle >= loop_gap_target) begin
      item = loop_q.pop_front();
      loop_cur = new(item.tag);
      rx_frames.push_back(loop_cur);
      loop_owner = rx_frames.size() - 1;
      loop_emitting = 1'b1;
      inject_pos = -1;
      inject_corrupt = 1'b0;
      if (loop_er_pct > 0 && item.tag >= 0 && $urandom_range(99) < loop_er_pct) begin
        inject_pos = $urandom_range(0, 40);
        inject_corrupt = inject_pos < PREAMBLE_BYTES - 1 && $urandom_range(1) != 0;
      end
      drive_byte(loop_q.pop_front());
    end else begin
      drive_idle();
      loop_idle++;
    end
    for (int i = 2; i > 0; i--) owner_hist[i] = owner_hist[i-1];
    owner_hist[0] = loop_owner;
  endtask

  task automatic drive_sink();
    if (stall_left > 0) begin
      stall_left--;
      m_tready = 1'b0;
    end else if (stall_every > 0 && $urandom_range(stall_every - 1) == 0) begin
      stall_left = $urandom_range(stall_min, stall_max);
      m_tready   = 1'b0;
    end else begin
      m_tready = $urandom_range(99) < ready_pct;
    end
  endtask

  `include "tb_axis_line.svh"

  // ---------------------------------------------------------------------------
  // Progress, drain and verdict

  function automatic int pending_packets();
    int count = 0;
    foreach (sent[i]) begin
      if (!sent[i].delivered && !sent[i].dropped && !sent[i].excused) count++;
    end
    return count;
  endfunction

  initial begin
    for (int i = 0; i < 3; i++) begin
      owner_hist[i]  = -1;
      acc_id_hist[i] = -1;
    end
    loop_owner = -1;
    #10ns;
    if (top_check) begin
      wait (top_done);
      errors += top_errors;
    end else begin
      while (!(packets_made >= packets && src_pkt == null && resets_done >= resets
               && pending_packets() == 0 && loop_q.size() == 0 && !loop_emitting)) begin
        repeat (100) @(posedge clk);
        if (cycle % PROGRESS_CYCLES < 100) begin
          $display(
              "[tb] cycle %0d: %0d packets offered, %0d intact, %0d flagged, dry %0d, cut %0d, drop %0d",
              cycle, packets_made, intact, flagged, dry_frames, cut_pulses, drop_pulses);
        end
        if (cycle >= max_cycles) begin
          fail($sformatf(
               "watchdog: %0d packets still pending after %0d cycles", pending_packets(), cycle));
          break;
        end
      end
      repeat (200) @(posedge clk);
      final_checks();
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  function automatic void final_checks();
    skip_silent_frames();
    if (match_ptr != rx_frames.size()) begin
      fail($sformatf("%0d frames never delivered", rx_frames.size() - match_ptr));
    end
    foreach (sent[i]) begin
      if (!sent[i].delivered && !sent[i].dropped && !sent[i].excused) begin
        fail($sformatf("packet %0d lost", i));
        break;
      end
    end
    if (dry_pulses != dry_frames)
      fail($sformatf("%0d dry pulses for %0d dry frames", dry_pulses, dry_frames));
    if (completed != delivered)
      fail($sformatf("%0d beats written, %0d delivered", completed, delivered));
    if (first_cycle_attempts != resets_done) begin
      fail($sformatf(
           "%0d transfer attempts in the first cycle after %0d resets",
           first_cycle_attempts,
           resets_done
           ));
    end
    line_checks();
    if (expect_clean && (dry_frames != 0 || cut_pulses != 0 || drop_pulses != 0)) begin
      fail("a clean case ended a packet dry, cut or dropped one");
    end
    if (dry_frames < min_dry)
      fail($sformatf("%0d dry frames, at least %0d expected", dry_frames, min_dry));
    if (min_dry > 0 && (dry_bytes_checked < dry_frames - line_cut_frames ||
                        dry_packets_checked < dry_frames - line_cut_frames)) begin
      fail($sformatf("only %0d closing bytes and %0d delivered packets checked of %0d dry ends",
                     dry_bytes_checked, dry_packets_checked, dry_frames - line_cut_frames));
    end
    if (cut_pulses < min_cut)
      fail($sformatf("%0d cuts, at least %0d expected", cut_pulses, min_cut));
    if (drop_pulses < min_drop)
      fail($sformatf("%0d drops, at least %0d expected", drop_pulses, min_drop));
    if (empty_pulses < min_runt) begin
      fail($sformatf("%0d empty frames, at least %0d expected", empty_pulses, min_runt));
    end
    if (intact < min_intact)
      fail($sformatf("%0d intact packets, at least %0d expected", intact, min_intact));
    $display("[tb] %0d packets: %0d intact, %0d with tuser, %0d dropped, %0d lost to %0d resets",
             packets_made, intact, flagged, drop_pulses, excused, resets_done);
    $display(
        "[tb] dry %0d, cut %0d, empty %0d of %0d runts, %0d loop errors, %0d false carrier bytes",
        dry_frames, cut_pulses, empty_pulses, runts_made, injected, false_carrier);
    $display("[tb] most beats held in the receive buffer: %0d", occupancy_max);
    $display("[tb] %0d dry ends and %0d line cuts, dry ends checked: %0d closing bytes, %0d delivered packets",
             dry_frames - line_cut_frames, line_cut_frames, dry_bytes_checked, dry_packets_checked);
  endfunction

endmodule
