// PCS transmit testbench models

package tb_pcs_tx_pkg;

  // What the scoreboard accepts for a frame sent by the client
  typedef enum int {
    EXP_GOOD,   // arrives intact and good
    EXP_BAD,    // arrives marked bad
    EXP_LOST,   // never arrives
    EXP_WHOLE,  // arrives intact and good or not at all
    EXP_MAY,    // anything but a good frame that differs from what was sent
    EXP_ARRIVE  // arrives intact and good or marked bad
  } expect_e;

  class tx_frame;
    int id;
    byte unsigned data[$];
    bit has_er;
    bit runt;
    expect_e expect_kind;
    longint first_cycle;
    longint last_cycle;
    bit cut_by_link;
    bit arrived;
    bit arrived_bad;
    int arrived_len;
    longint fifo_pos = -1;
  endclass

  class rx_frame;
    byte unsigned data[$];
    bit known[$];
    bit bad;
    bit term_seen;
    bit term_bad;
    longint start_pos;
  endclass

  // Generator of the specification: r[0] is the output, each step moves r[i]
  // to r[i+1] and loads r[0] with r[tap-1] ^ r[len-1]
  class lfsr_ref;
    int len;
    int tap;
    longint unsigned seed;
    bit r[];

    function new(int len_i, int tap_i, longint unsigned seed_i);
      len  = len_i;
      tap  = tap_i;
      seed = seed_i;
      r    = new[len];
      restart();
    endfunction

    function void restart();
      for (int i = 0; i < len; i++) begin
        r[i] = bit'(seed >> (len - 1 - i));
      end
    endfunction

    function bit next();
      bit out;
      bit feedback;
      out = r[0];
      feedback = r[tap-1] ^ r[len-1];
      for (int i = len - 1; i > 0; i--) begin
        r[i] = r[i-1];
      end
      r[0] = feedback;
      return out;
    endfunction
  endclass

  // Descrambles the pulled bits and decodes 64B/65B blocks into frames
  class line_decoder;
    lfsr_ref scr;
    bit blk[65];
    int nbits;
    bit in_frame;
    rx_frame cur;
    rx_frame done_q[$];
    int gap;
    bit gap_known;
    int errors;
    longint blocks;
    longint line_bytes;
    int min_gap;
    string last_error;

    function new();
      scr = new(23, 18, 64'h2F4A1D);
      min_gap = 1 << 30;
      restart();
    endfunction

    // A transmit reset starts a new stream and loses the frame on the line
    function void restart();
      nbits = 0;
      in_frame = 0;
      cur = null;
      gap_known = 0;
      gap = 0;
      scr.restart();
    endfunction

    function void error(string msg);
      errors++;
      last_error = msg;
      $display("[tb] line error: %s (block %0d)", msg, blocks);
    endfunction

    function void take(logic [6:0] bits, int count, bit blk_first);
      if (blk_first) begin
        scr.restart();
      end
      for (int i = 0; i < count; i++) begin
        blk[nbits] = bits[i] ^ scr.next();
        nbits++;
        if (nbits == 65) begin
          decode();
          nbits = 0;
        end
      end
    endfunction

    function byte unsigned field(int first);
      byte unsigned value;
      value = 0;
      for (int i = 0; i < 8; i++) begin
        value[i] = blk[first+i];
      end
      return value;
    endfunction

    function void append(byte unsigned value, bit is_known);
      cur.data.push_back(value);
      cur.known.push_back(is_known);
    endfunction

    function void close_frame();
      done_q.push_back(cur);
      cur = null;
      in_frame = 0;
    endfunction

    function void decode();
      byte unsigned type_byte;
      byte unsigned p[7];
      int kind;
      int lane;
      bit bad;
      blocks++;
      line_bytes += 8;
      if (!blk[0]) begin
        if (!in_frame) begin
          error("data block outside a frame");
          return;
        end
        for (int i = 0; i < 8; i++) begin
          append(field(1 + 8 * i), 1);
        end
        return;
      end
      type_byte = field(1);
      for (int i = 0; i < 7; i++) begin
        p[i] = field(9 + 8 * i);
      end
      if (^type_byte) begin
        error($sformatf("type byte 0x%02x with odd parity", type_byte));
      end
      lane = type_byte & 7;
      kind = (type_byte >> 3) & 7;
      bad  = type_byte[6];
      case (kind)
        0: begin
          if (type_byte != 0) error($sformatf("idle type byte 0x%02x", type_byte));
          for (int i = 0; i < 7; i++) if (p[i] != 0) error("idle block with payload");
          if (in_frame) error("idle block inside a frame");
          gap += 8;
        end
        1: begin
          if (in_frame) begin
            error("start inside a frame");
            close_frame();
          end
          gap += lane;
          if (gap_known && gap < 8) begin
            error($sformatf("gap of %0d bytes", gap));
          end
          if (gap_known && gap < min_gap) min_gap = gap;
          cur = new();
          cur.bad = bad;
          cur.start_pos = 8 * (blocks - 1) + lane;
          in_frame = 1;
          append(8'h55, 1);
          for (int i = 0; i < 7; i++) begin
            if (i < 7 - lane) append(p[i], 1);
            else if (p[i] != 0) error("start block with stray payload");
          end
        end
        2: begin
          if (!in_frame) begin
            error("terminate outside a frame");
            return;
          end
          cur.bad |= bad;
          cur.term_seen = 1;
          cur.term_bad = bad;
          for (int i = 0; i < 7; i++) begin
            if (i < lane) append(p[i], 1);
            else if (p[i] != 0) error("terminate block with stray payload");
          end
          close_frame();
          gap = 8 - lane;
          gap_known = 1;
        end
        3: begin
          if (type_byte != 8'h18) error($sformatf("error type byte 0x%02x", type_byte));
          for (int i = 0; i < 7; i++) if (p[i] != 0) error("error block with payload");
          if (!in_frame) begin
            error("error block outside a frame");
            return;
          end
          cur.bad = 1;
          for (int i = 0; i < 8; i++) append(0, 0);
        end
        default: error($sformatf("reserved kind %0d", kind));
      endcase
    endfunction
  endclass

  // Matches decoded frames against the frames the client sent
  class scoreboard;
    tx_frame sent[$];
    int next;
    int received;
    int received_bad;
    int lost;
    int lost_whole;
    int errors;
    tx_frame last;
    rx_frame last_rx;
    string last_error;

    function void error(string msg);
      errors++;
      last_error = msg;
      $display("[tb] scoreboard error: %s", msg);
    endfunction

    function bit compatible(rx_frame rx, tx_frame tx);
      int count;
      count = rx.data.size() < tx.data.size() ? rx.data.size() : tx.data.size();
      for (int i = 0; i < count; i++) begin
        // A frame cut in its last block can carry filler bytes there
        if (rx.known[i] && rx.data[i] != tx.data[i]
            && !(rx.bad && rx.data[i] == 0 && i + 7 >= rx.data.size())) begin
          return 0;
        end
      end
      return 1;
    endfunction

    function int frame_id(rx_frame rx);
      int id;
      if (rx.data.size() < 12) return -1;
      for (int i = 8; i < 12; i++) begin
        if (!rx.known[i]) return -1;
      end
      id = {rx.data[11], rx.data[10], rx.data[9], rx.data[8]};
      if (id < 0 || id >= sent.size()) return -1;
      if (!compatible(rx, sent[id])) return -1;
      return id;
    endfunction

    function void skip(int index);
      tx_frame tx;
      tx = sent[index];
      if (tx.expect_kind == EXP_GOOD || tx.expect_kind == EXP_BAD || tx.expect_kind == EXP_ARRIVE)
      begin
        error($sformatf("frame %0d (%0d bytes) lost", tx.id, tx.data.size()));
      end
      lost++;
      if (tx.expect_kind == EXP_WHOLE) lost_whole++;
    endfunction

    function void check(rx_frame rx);
      int q;
      tx_frame tx;
      received++;
      if (rx.bad) received_bad++;
      q = frame_id(rx);
      if (q >= 0 && q < next) begin
        error($sformatf("frame %0d arrived again or out of order", q));
        return;
      end
      if (q < 0) begin
        for (int i = next; i < sent.size(); i++) begin
          if (sent[i].expect_kind != EXP_LOST && compatible(rx, sent[i])) begin
            q = i;
            break;
          end
        end
      end
      if (q < 0) begin
        string bytes;
        for (int i = 0; i < rx.data.size() && i < 16; i++) begin
          bytes = {bytes, $sformatf(" %02x%s", rx.data[i], rx.known[i] ? "" : "?")};
        end
        error($sformatf("frame of %0d bytes matches nothing sent:%s", rx.data.size(), bytes));
        return;
      end
      for (int i = next; i < q; i++) skip(i);
      next = q + 1;
      tx   = sent[q];
      last = tx;
      last_rx = rx;
      tx.arrived = 1;
      tx.arrived_bad = rx.bad;
      tx.arrived_len = rx.data.size();

      // Check that the preamble and SFD survive an error in the frame
      if (tx.expect_kind != EXP_MAY && rx.data.size() >= 8) begin
        for (int i = 0; i < 8; i++) begin
          if (!rx.known[i]) begin
            error($sformatf("frame %0d lost preamble byte %0d to an error block", q, i));
            break;
          end
        end
      end
      if (tx.expect_kind == EXP_LOST) begin
        error($sformatf("frame %0d should have been dropped", q));
      end
      if (!rx.bad) begin
        if (tx.expect_kind == EXP_BAD || tx.has_er) begin
          error($sformatf("frame %0d arrived good, expected bad", q));
        end
        if (rx.data.size() != tx.data.size() || !compatible(rx, tx)) begin
          error($sformatf(
                "frame %0d arrived good but altered (%0d of %0d bytes)",
                q,
                rx.data.size(),
                tx.data.size()
                ));
        end
      end else if (tx.expect_kind == EXP_GOOD || tx.expect_kind == EXP_WHOLE) begin
        error($sformatf("frame %0d (%0d bytes) arrived bad", q, tx.data.size()));
      end

      // Check that an error byte anywhere in the frame marks its terminate
      if (tx.has_er && tx.expect_kind != EXP_MAY && rx.term_seen && !rx.term_bad) begin
        error($sformatf("frame %0d has an error byte but its terminate is not bad", q));
      end
    endfunction

    // Every frame left over must be one that may be lost
    function void finish();
      for (int i = next; i < sent.size(); i++) skip(i);
      next = sent.size();
    endfunction
  endclass

endpackage
