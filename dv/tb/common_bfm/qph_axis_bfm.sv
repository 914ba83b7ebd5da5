// AXI4-Stream client models

// Packet source, sends the bytes of queued frames after their SFD
module qph_axis_tx_bfm (
    input  logic        clk_i,
    input  logic        rst_n_i,
    output logic [63:0] tdata_o,
    output logic [ 7:0] tkeep_o,
    output logic        tlast_o,
    output logic        tuser_o,
    output logic        tvalid_o,
    input  logic        tready_i
);

  import qph_frame_pkg::*;

  localparam int LANES = 8;
  localparam int FRAME_GAP = 12;
  localparam int STALL_LIMIT = 64;

  qph_frame queue[$];
  qph_frame current;
  int index;
  longint cycle;
  longint line_end;
  int pause_left;
  int stall_run;
  bit hold;
  bit start_at_next_edge;
  longint unsigned frames_sent;
  longint unsigned bytes_sent;

  // Gaps between beats stay at 7 cycles or less, which never lets the adapter run dry
  int gap_pct = 10;
  int gap_max = 7;

  // A pause of 64 cycles or more inside a packet always ends it dry
  localparam int DRY_PAUSE = 64;
  int pause_pct = 0;
  int pause_len = 80;
  int pause_at = -1;

  initial begin
    tdata_o  = '0;
    tkeep_o  = '0;
    tlast_o  = 1'b0;
    tuser_o  = 1'b0;
    tvalid_o = 1'b0;
    void'($value$plusargs("axis_gap_pct=%d", gap_pct));
    void'($value$plusargs("axis_gap_max=%d", gap_max));
    void'($value$plusargs("axis_pause_pct=%d", pause_pct));
    void'($value$plusargs("axis_pause_len=%d", pause_len));
    if (pause_pct > 0 && pause_len < DRY_PAUSE)
      $fatal(1, "+axis_pause_len=%0d is shorter than the %0d cycles that end a packet dry", pause_len, DRY_PAUSE);
  end

  function automatic void push(qph_frame frame);
    queue.push_back(frame);
  endfunction

  function automatic int pending();
    return queue.size() + (current != null ? 1 : 0);
  endfunction

  // A packet held by a port that has not been ready for a long time (reset or
  // link down) does not count as busy, so a scenario that waits for the end of
  // a frame goes on while the beat stays offered.
  function automatic bit busy();
    return current != null && stall_run < STALL_LIMIT;
  endfunction

  // Start the next queued frame at the coming edge whatever its gap or the hold
  function automatic void start_next();
    start_at_next_edge = 1'b1;
  endfunction

  function automatic bit tuser_of_beat(int first);
    return current.er_index >= first && current.er_index < first + LANES;
  endfunction

  always @(posedge clk_i) begin
    bit taken;
    int count;
    taken = tvalid_o && tready_i && current != null;
    cycle++;

    // Estimate when the frame leaves the adapter, which paces the next packet as the GMII driver would
    if (taken && index == PREAMBLE_LEN) begin
      line_end = cycle > line_end + FRAME_GAP ? cycle : line_end + FRAME_GAP;
      line_end += current.bytes.size();
    end

    // Complete the beat taken at this edge
    if (taken) begin
      if (index == PREAMBLE_LEN) begin
        current.accepted = 1'b1;
        current.accept_time = $realtime;
      end
      count = 0;
      for (int lane = 0; lane < LANES; lane++) count += tkeep_o[lane];
      bytes_sent += count + (index == PREAMBLE_LEN ? PREAMBLE_LEN : 0);
      index += count;
      stall_run = 0;
      if (tlast_o) begin
        current.end_time = $realtime;
        current = null;
        frames_sent++;
      end
    end else if (tvalid_o) begin
      stall_run++;
    end

    // Drop the open packet in reset, as a source that shares the client reset does
    if (!rst_n_i) begin
      current   = null;
      stall_run = 0;
      tvalid_o <= 1'b0;
    end else if (!(tvalid_o && !tready_i)) begin
      // Pick the next packet once the gap beyond the adapter's own 12 bytes has passed
      if (current == null && queue.size() > 0 &&
          (start_at_next_edge || (!hold && cycle >= line_end + queue[0].gap - FRAME_GAP))) begin
        current = queue.pop_front();
        index = PREAMBLE_LEN;
        pause_left = 0;
        current.started = 1'b1;
        current.start_time = $realtime;
        start_at_next_edge = 1'b0;

        // Draw a pause before a beat other than the first, only when pauses are asked for
        pause_at = -1;
        if (pause_pct > 0 && current.length() > LANES && int'($urandom % 100) < pause_pct)
          pause_at = LANES * (1 + int'($urandom % ((current.length() - 1) / LANES)));
      end else if (taken && current != null && gap_max > 0 && int'($urandom % 100) < gap_pct) begin
        pause_left = 1 + int'($urandom % gap_max);
      end

      // Start the pause once the beats before it are taken
      if (taken && current != null && index == PREAMBLE_LEN + pause_at) begin
        pause_left = pause_len;
        current.pause_bytes = pause_at;
      end

      // Offer a beat, lane 0 first, with tuser on the beat that holds the error byte
      if (current != null && pause_left == 0) begin
        count = current.bytes.size() - index;
        if (count > LANES) count = LANES;
        tdata_o <= '0;
        for (int lane = 0; lane < count; lane++) tdata_o[8*lane+:8] <= current.bytes[index+lane];
        tkeep_o  <= 8'((1 << count) - 1);
        tlast_o  <= index + count == current.bytes.size();
        tuser_o  <= tuser_of_beat(index);
        tvalid_o <= 1'b1;
      end else begin
        if (pause_left > 0) pause_left--;
        tvalid_o <= 1'b0;
        tlast_o  <= 1'b0;
        tuser_o  <= 1'b0;
      end
    end
  end

endmodule

// Packet sink with random backpressure, hands rebuilt frames to a scoreboard
module qph_axis_rx_bfm (
    input  logic        clk_i,
    input  logic        rst_n_i,
    input  logic [63:0] tdata_i,
    input  logic [ 7:0] tkeep_i,
    input  logic        tlast_i,
    input  logic        tuser_i,
    input  logic        tvalid_i,
    output logic        tready_o
);

  import qph_frame_pkg::*;

  localparam int LANES = 8;

  qph_frame_scoreboard scoreboard;
  bit enable;
  byte unsigned bytes[$];
  bit in_packet;
  realtime first_time;
  longint unsigned frames_seen;
  longint unsigned beats_taken;
  longint unsigned protocol_errors;

  // Random tready that still takes beats far faster than the line brings them
  int ready_pct = 60;

  logic held_valid;
  logic [63:0] held_data;
  logic [7:0] held_keep;
  logic held_last;
  logic held_user;

  initial begin
    tready_o   = 1'b0;
    held_valid = 1'b0;
    void'($value$plusargs("axis_ready_pct=%d", ready_pct));
  end

  function automatic void protocol_error(string message);
    protocol_errors++;
    if (scoreboard != null) scoreboard.error(message);
    else $display("ERROR %0t: %s", $realtime, message);
  endfunction

  function automatic bit keep_ok(logic [7:0] keep, logic last);
    if (keep == '0) return 1'b0;
    if (!last && keep != 8'hFF) return 1'b0;
    return ((keep + 8'd1) & keep) == '0;
  endfunction

  always @(posedge clk_i) begin
    // Check the stream rules of the source port
    if (held_valid && rst_n_i) begin
      if (!tvalid_i) protocol_error("m_axis_tvalid fell before tready");
      else if (tdata_i != held_data || tkeep_i != held_keep || tlast_i != held_last || tuser_i != held_user)
        protocol_error("m_axis payload changed while stalled");
    end
    if (tvalid_i && rst_n_i) begin
      if (!keep_ok(tkeep_i, tlast_i)) protocol_error($sformatf("m_axis_tkeep 0x%02h with tlast %0d", tkeep_i, tlast_i));
      if (tuser_i && !tlast_i) protocol_error("m_axis_tuser set on a beat that is not the last");
    end
    held_valid = tvalid_i && !tready_o && rst_n_i;
    held_data  = tdata_i;
    held_keep  = tkeep_i;
    held_last  = tlast_i;
    held_user  = tuser_i;

    // Drop the partial packet in reset, as a sink that shares the client reset does
    if (!rst_n_i || !enable) begin
      in_packet = 1'b0;
    end else if (tvalid_i && tready_o) begin
      beats_taken++;
      if (!in_packet) begin
        in_packet = 1'b1;
        bytes = {};
        for (int i = 0; i < PREAMBLE_LEN - 1; i++) bytes.push_back(8'h55);
        bytes.push_back(8'hD5);
        first_time = $realtime;
      end
      for (int lane = 0; lane < LANES; lane++) if (tkeep_i[lane]) bytes.push_back(tdata_i[8*lane+:8]);
      if (tlast_i) begin
        in_packet = 1'b0;
        frames_seen++;
        if (scoreboard != null) scoreboard.received(bytes, tuser_i, first_time);
      end
    end

    tready_o <= rst_n_i && int'($urandom % 100) < ready_pct;
  end

endmodule
