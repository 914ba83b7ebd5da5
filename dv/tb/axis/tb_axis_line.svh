// Line readiness of the transmit adapter, included in tb_axis

  // The core holds line_ready low while its transmitter is in reset or the
  // link is down. Drops fall between packets, so they never cut one short.
  int line_drops;
  int line_every;
  int line_drops_done;
  int line_first_attempts;
  int line_left;
  longint line_next;
  bit line_first_pending;

  initial begin
    if (!$value$plusargs("line_drops=%d", line_drops)) line_drops = 0;
    if (!$value$plusargs("line_every=%d", line_every)) line_every = 3000;
    line_next = line_every;
  end

  // Drop the line before the first beat of a packet, for 40 to 200 cycles,
  // which empties the beat buffer
  task automatic drive_line();
    if (line_left > 0) begin
      line_left--;
      if (line_left == 0) begin
        line_ready = 1'b1;
        line_first_pending = 1'b1;
        line_next = cycle + line_every / 2 + $urandom_range(line_every);
      end
    end else if (line_drops_done < line_drops && cycle >= line_next && !in_reset()
                 && (src_pkt == null || src_pkt.accepted == 0)) begin
      line_ready = 1'b0;
      line_left  = $urandom_range(40, 200);
      line_drops_done++;
    end
  endtask

  // No transfer while the line is not ready, and one in the first ready cycle
  task automatic sample_line();
    if (!line_ready && s_tready) fail("tready high while the line is not ready");
    if (line_first_pending) begin
      line_first_pending = 1'b0;
      if (s_tvalid) begin
        line_first_attempts++;
        if (!s_tready) fail("beat not taken in the first cycle of a ready line");
      end
    end
  endtask

  function automatic void line_checks();
    if (line_drops_done != line_drops)
      fail($sformatf("%0d line drops made, %0d asked for", line_drops_done, line_drops));
    if (line_first_attempts != line_drops)
      fail($sformatf("%0d transfers in the first ready cycle after %0d line drops", line_first_attempts,
                     line_drops));
    if (line_drops > 0) $display("[tb] %0d line drops, a beat taken in the first ready cycle after each",
                                 line_drops);
  endfunction
