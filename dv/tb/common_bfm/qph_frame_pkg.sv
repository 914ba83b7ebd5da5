// Client frames and frame scoreboard

package qph_frame_pkg;

  localparam int unsigned PREAMBLE_LEN = 8;
  localparam int unsigned TAG_OFFSET = PREAMBLE_LEN;
  localparam int unsigned ID_OFFSET = PREAMBLE_LEN + 2;
  localparam int unsigned HEAD_LEN = ID_OFFSET + 4;
  localparam int unsigned MAX_REPORTS = 20;

  // Ethernet CRC-32, reflected, sent least significant byte first
  function automatic logic [31:0] crc32(const ref byte unsigned data[$], input int first, input int count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = first; i < first + count; i++) begin
      crc = crc ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  class qph_frame;
    int unsigned id;
    byte unsigned stream;
    byte unsigned bytes[$];
    int gap;
    int er_index = -1;
    // Packet bytes offered before a pause that must end the packet dry, -1 without a pause
    int pause_bytes = -1;
    bit started;
    bit accepted;
    bit delivered;
    bit marked;
    realtime start_time;
    realtime accept_time;
    realtime end_time;
    realtime rx_time;

    // Line position of the 65-bit block that carries the start, filled by a line checker
    bit on_line;
    realtime line_time;

    // Build a frame of the given Ethernet length (destination address to FCS)
    function new(byte unsigned stream_tag, int unsigned frame_id, int length, bit with_fcs, int gap_before);
      int body;
      stream = stream_tag;
      id = frame_id;
      gap = gap_before;
      if (length < 6) length = 6;
      for (int i = 0; i < 7; i++) bytes.push_back(8'h55);
      bytes.push_back(8'hD5);
      bytes.push_back(8'hC0);
      bytes.push_back(stream_tag);
      for (int i = 0; i < 4; i++) bytes.push_back(8'(frame_id >> (8 * i)));
      body = with_fcs ? length - 4 : length;
      while (bytes.size() < PREAMBLE_LEN + body) bytes.push_back(8'($urandom));
      if (with_fcs) begin
        logic [31:0] fcs = crc32(bytes, PREAMBLE_LEN, body);
        for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
      end
    endfunction

    function int length();
      return bytes.size() - PREAMBLE_LEN;
    endfunction

    // Build the dry end of a paused packet, its beats before the pause and one error byte 0x00
    function void dry_bytes(output byte unsigned data[$]);
      data = {};
      for (int i = 0; i < PREAMBLE_LEN + pause_bytes; i++) data.push_back(bytes[i]);
      data.push_back(8'h00);
    endfunction
  endclass

  // Read the stream tag and frame number of a received byte sequence
  function automatic bit parse_head(const ref byte unsigned data[$], output byte unsigned stream_tag,
                                    output int unsigned frame_id);
    stream_tag = 0;
    frame_id = 0;
    if (data.size() < HEAD_LEN) return 1'b0;
    for (int i = 0; i < 7; i++) if (data[i] != 8'h55) return 1'b0;
    if (data[7] != 8'hD5 || data[8] != 8'hC0) return 1'b0;
    stream_tag = data[TAG_OFFSET+1];
    for (int i = 0; i < 4; i++) frame_id[8*i+:8] = data[ID_OFFSET+i];
    return 1'b1;
  endfunction

  function automatic bit same_bytes(const ref byte unsigned a[$], const ref byte unsigned b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Every frame sent in one direction must arrive in order, intact or with
  // rx_er, exactly once. Loss is accepted only for frames whose start falls
  // in a declared window around a reset.
  class qph_frame_scoreboard;
    string name;
    byte unsigned stream;
    bit bad_is_error = 1'b1;
    bit false_carrier_is_error = 1'b1;

    qph_frame frames[$];
    int unsigned next_id;
    int unsigned errors;
    int unsigned intact;
    int unsigned marked;
    int unsigned marked_unmatched;
    int unsigned lost;
    int unsigned lost_in_window;
    int unsigned duplicates;
    int unsigned reordered;
    int unsigned corrupted;
    int unsigned false_carriers;
    int unsigned expected_marks;
    int unsigned intact_after_windows;
    int unsigned er_frames_sent;
    int unsigned dry_ends;
    int unsigned dry_faults;

    realtime window_from[$];
    realtime window_to[$];
    realtime checking_from = 1.0e30;
    realtime last_rx_time;

    function new(string scoreboard_name, byte unsigned stream_tag);
      name = scoreboard_name;
      stream = stream_tag;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= MAX_REPORTS) $display("ERROR %0t: %s: %s", $realtime, name, message);
    endfunction

    // Register a frame in sending order, the driver fills in its times
    function qph_frame add(int length, bit with_fcs, int gap_before);
      qph_frame frame = new(stream, frames.size(), length, with_fcs, gap_before);
      frames.push_back(frame);
      return frame;
    endfunction

    function int unsigned started_count();
      int unsigned count = 0;
      foreach (frames[i]) count += frames[i].started;
      return count;
    endfunction

    function void open_window(realtime from);
      window_from.push_back(from);
      window_to.push_back(1.0e30);
    endfunction

    function void close_window(realtime to);
      if (window_to.size() > 0) window_to[window_to.size()-1] = to;
    endfunction

    function bit in_window(realtime at);
      foreach (window_from[i]) if (at >= window_from[i] && at <= window_to[i]) return 1'b1;
      return 1'b0;
    endfunction

    function bit after_windows(realtime at);
      foreach (window_to[i]) if (at <= window_to[i]) return 1'b0;
      return 1'b1;
    endfunction

    // Account for frames that the next arrival skipped
    function void skip_to(int unsigned id, realtime now);
      for (int unsigned k = next_id; k < id; k++) begin
        if (in_window(frames[k].start_time)) begin
          lost_in_window++;
        end else begin
          lost++;
          error($sformatf("frame %0d (%0d bytes, started %0t%s) lost", k, frames[k].length(),
                          frames[k].start_time,
                          frames[k].er_index >= 0 ? $sformatf(", tx_er on byte %0d", frames[k].er_index) : ""));
        end
      end
    endfunction

    function string byte_text(const ref byte unsigned data[$], input int index);
      return index < data.size() ? $sformatf("0x%02h", data[index]) : "no byte";
    endfunction

    // Compare a paused packet with its dry end, which must arrive marked
    function void check_dry(int unsigned id, qph_frame frame, const ref byte unsigned data[$], input bit bad);
      byte unsigned expected[$];
      int first = -1;
      string where = "every byte as expected";
      frame.dry_bytes(expected);
      for (int i = 0; i < data.size() || i < expected.size(); i++)
        if (first < 0 && (i >= data.size() || i >= expected.size() || data[i] != expected[i])) first = i;
      if (bad && first < 0) begin
        dry_ends++;
        return;
      end
      dry_faults++;
      if (first >= 0)
        where = $sformatf("first difference at byte %0d (expected %s, observed %s)", first,
                          byte_text(expected, first), byte_text(data, first));
      error($sformatf("frame %0d paused after %0d packet bytes: expected %0d bytes marked bad, observed %0d bytes %s, %s",
                      id, frame.pause_bytes, expected.size(), data.size(), bad ? "marked bad" : "not marked",
                      where));
    endfunction

    function void received(byte unsigned data[$], bit bad, realtime first_time);
      byte unsigned tag;
      int unsigned id;
      bit known;
      qph_frame frame;

      last_rx_time = first_time;
      known = parse_head(data, tag, id) && tag == stream && id < frames.size();
      if (known) frame = frames[id];

      // An error block from tx_er can wipe the tag and number, so take a marked
      // frame that keeps its preamble and SFD as the next one sent with tx_er
      // when the lengths agree and its number does not name a later frame
      if (bad && !(known && id >= next_id && !frame.delivered) && next_id < frames.size() &&
          frames[next_id].er_index >= 0 &&
          data.size() == frames[next_id].bytes.size() && data.size() >= PREAMBLE_LEN) begin
        bit start_kept = data[PREAMBLE_LEN-1] == 8'hD5;
        for (int i = 0; i < PREAMBLE_LEN - 1; i++) if (data[i] != 8'h55) start_kept = 1'b0;
        if (start_kept) begin
          known = 1'b1;
          id = next_id;
          frame = frames[id];
        end
      end

      // Hold a paused packet to its dry end outside the reset windows
      if (known && frame.pause_bytes >= 0 && !frame.delivered && !in_window(frame.start_time))
        check_dry(id, frame, data, bad);

      // Frames with rx_er are allowed, but not outside a reset window in a run without tx_er
      if (bad) begin
        marked++;
        if (known && (frame.er_index >= 0 || frame.pause_bytes >= 0)) expected_marks++;
        if (known && id >= next_id && id < next_id + 64 && !frame.delivered) begin
          skip_to(id, first_time);
          frame.delivered = 1'b1;
          frame.marked = 1'b1;
          frame.rx_time = first_time;
          next_id = id + 1;
        end else begin
          marked_unmatched++;
          $display("%0t: %s: marked frame of %0d bytes matches no frame, next expected %0d", $realtime, name,
                   data.size(), next_id);
        end
        if (bad_is_error && !(known && (frame.er_index >= 0 || frame.pause_bytes >= 0)) &&
            !in_window(known ? frame.start_time : first_time))
          error($sformatf("frame %s arrived with rx_er (%0d bytes)", known ? $sformatf("%0d", id) : "?",
                          data.size()));
        return;
      end

      if (!known) begin
        corrupted++;
        error($sformatf("frame of %0d bytes without rx_er matches no sent frame", data.size()));
        return;
      end

      if (!same_bytes(data, frame.bytes)) begin
        int first = -1;
        foreach (data[i]) if (first < 0 && (i >= frame.bytes.size() || data[i] != frame.bytes[i])) first = i;
        corrupted++;
        error($sformatf("frame %0d corrupted without rx_er: %0d bytes of %0d, first difference at byte %0d", id,
                        data.size(), frame.bytes.size(), first < 0 ? frame.bytes.size() : first));
        return;
      end

      if (frame.er_index >= 0) error($sformatf("frame %0d was sent with tx_er but arrived intact", id));

      if (frame.delivered) begin
        duplicates++;
        error($sformatf("frame %0d delivered twice", id));
        return;
      end
      if (id < next_id) begin
        reordered++;
        error($sformatf("frame %0d arrived after frame %0d", id, next_id - 1));
        frame.delivered = 1'b1;
        return;
      end

      skip_to(id, first_time);
      frame.delivered = 1'b1;
      frame.rx_time = first_time;
      next_id = id + 1;
      intact++;
      if (window_from.size() > 0 && after_windows(frame.start_time)) intact_after_windows++;
    endfunction

    function void false_carrier(realtime at);
      false_carriers++;
      if (false_carrier_is_error && at >= checking_from && !in_window(at))
        error($sformatf("false carrier at %0t", at));
    endfunction

    // Frames still missing at the end count as lost
    function void finish(int unsigned min_intact);
      for (int unsigned k = next_id; k < frames.size(); k++) begin
        if (!frames[k].started) continue;
        if (in_window(frames[k].start_time)) begin
          lost_in_window++;
        end else begin
          lost++;
          error($sformatf("frame %0d (%0d bytes, started %0t) never arrived", k, frames[k].length(),
                          frames[k].start_time));
        end
      end
      next_id = frames.size();
      foreach (frames[i]) if (frames[i].started && frames[i].er_index >= 0) er_frames_sent++;
      if (intact < min_intact) error($sformatf("only %0d intact frames arrived, at least %0d needed", intact,
                                               min_intact));
    endfunction

    function void report();
      $display("%s: %0d sent, %0d intact, %0d with rx_er (%0d expected from tx_er or dry ends, %0d unmatched), %0d lost",
               name, started_count(), intact, marked, expected_marks, marked_unmatched, lost);
      if (window_from.size() > 0)
        $display("%s: %0d lost or cut inside reset windows, %0d intact after the last window", name,
                 lost_in_window, intact_after_windows);
      $display("%s: %0d duplicates, %0d out of order, %0d corrupted, %0d false carriers, %0d errors", name,
               duplicates, reordered, corrupted, false_carriers, errors);
      if (dry_ends + dry_faults > 0)
        $display("%s: %0d paused packets ended dry as expected, %0d did not", name, dry_ends, dry_faults);
    endfunction
  endclass

endpackage
