// Top-level testbench: transmit line checker

package tb_top_pkg;

  import qph_pkg::*;
  import qph_model_dpi::*;
  import qph_frame_pkg::*;

  localparam int MAX_REPORTS = 12;
  localparam int GUARD = int'(GUARD_LEN);
  localparam int SMALL = int'(SMALL_LEN);
  localparam int PILOT = int'(PILOT_LEN);
  localparam int SUBBLOCKS = int'(NUM_SUBBLOCKS);
  localparam int HDR_RX_UP_BIT = 276;

  // Register form of the specification's generators, written from its text
  function automatic void spec_lfsr(int len, int tap, int seed, ref bit bits[], input int count);
    logic [31:0] r;
    bits = new[count];
    for (int i = 0; i < len; i++) r[i] = seed[len-1-i];
    for (int n = 0; n < count; n++) begin
      logic feedback;
      bits[n] = r[0];
      feedback = r[tap-1] ^ r[len-1];
      for (int i = len - 1; i > 0; i--) r[i] = r[i-1];
      r[0] = feedback;
    end
  endfunction

  function automatic int wrap9(int value);
    logic signed [8:0] wrapped = value[8:0];
    return int'(wrapped);
  endfunction

  // Decodes the DAC words of one instance block by block. Pilots, guards and
  // header symbols are compared with the specification and the model, data
  // sub-blocks are decoded to their 65-bit blocks, which the model's own
  // transmitter then encodes again for a bit-exact comparison.
  class tb_top_line;
    string name;
    int cw_per_sb;
    int block_length;
    int period_length;
    int data_symbols;
    int payload_bits;
    int step;
    int pilot_amp = int'(PILOT_AMP_DEFAULT);
    int hdr_amp = int'(HDR_AMP_DEFAULT);
    bit hdr_sign_only;
    realtime period;

    int s1[128];
    int s2[1664];
    bit sscr[];
    bit bscr[];
    int thp_taps[16][16];
    bit thp_known[16];

    qph_frame_scoreboard scoreboard;
    tb_top_line partner;

    // Block alignment
    int word[];
    int base_of[28];
    int fill;
    realtime time0;
    bit locked;
    int zero_run;
    int candidate;
    bit restart_allowed;
    longint block_seq;

    // Block held until the next S1 confirms that no restart cut it
    bit held;
    int ahead;
    bit next_start_seen;

    // Header of the previous block
    bit prev_valid;
    int prev_fields[HDR_FIELDS];
    bit data_started;

    // 65-bit stream
    logic [64:0] carry;
    int carry_bits;
    bit carry_known;
    realtime carry_time;
    longint carry_sb;
    bit stream_valid;
    int dec65;
    logic [64:0] model_blocks[$];

    // Frames seen on the line
    bit line_in_frame;
    bit line_seen_start;
    byte unsigned line_bytes[$];
    bit line_bad;
    realtime line_time;
    realtime line_last_time;
    longint line_first_sb;
    longint line_last_sb;

    // Every frame seen on the line, by number, for the flush accounting
    int line_last_id = -1;
    bit line_cut_of[int];
    int line_bytes_of[int];
    realtime line_start_of[int];
    realtime line_end_of[int];

    // Start times of the frames cut before their number, which no frame can claim
    realtime fragment_at[$];

    // Results
    int errors;
    int blocks;
    int blocks_s1_only;
    int blocks_header;
    int blocks_data;
    int blocks_compared;
    int blocks_without_data;
    int restarts;
    longint symbols_compared;
    longint words_decoded;
    int line_frames;
    int line_frames_matched;
    int line_frames_bad;
    int line_errors;
    realtime first_error_time;
    int cross_s1;
    int cross_phs;
    int cross_s2;
    int last_state = -1;
    int last_tx_set = -1;
    int set_blocks[16];
    int restart_set = -1;
    bit restart_header;

    // Receive state reported in each header, and when a header reported it clear
    int sent_rx_up = -1;
    realtime rx_up_clear_times[$];
    realtime rx_up_set_times[$];
    realtime left_data_times[$];

    // Payload PRBS31 decoded from the DAC words, checked as the specification defines it
    bit prbs_check;
    bit prbs_hist[31];
    int prbs_fill;
    longint prbs_bits;
    longint prbs_mismatches;

    function new(string line_name, int cw, realtime tx_period);
      int s1_raw[128];
      int s2_raw[1664];
      name = line_name;
      cw_per_sb = cw;
      period = tx_period;
      block_length = int'(block_len(cw));
      period_length = SMALL + int'(data_sb_len(cw));
      data_symbols = SUBBLOCKS * int'(data_sb_len(cw));
      payload_bits = int'(block_payload_bits(cw));
      step = int'(phase65_step(cw));
      word = new[block_length];
      for (int sb = 0; sb < SUBBLOCKS; sb++) base_of[sb] = sb * period_length;
      qph_dpi_s1(s1_raw);
      qph_dpi_s2(s2_raw);
      s1 = s1_raw;
      s2 = s2_raw;
      spec_lfsr(int'(SSCR_LFSR_LEN), int'(SSCR_LFSR_TAP), int'(SSCR_LFSR_SEED), sscr, data_symbols);
      spec_lfsr(int'(BSCR_LFSR_LEN), int'(BSCR_LFSR_TAP), int'(BSCR_LFSR_SEED), bscr, payload_bits);
      thp_known[0] = 1'b1;
      dec65 = qph_dpi_dec65_create();
    endfunction

    function void error(string message);
      errors++;
      if (errors <= MAX_REPORTS) $display("ERROR %0t: line %s: %s", $realtime, name, message);
    endfunction

    function void set_thp(int set, int taps[16]);
      thp_taps[set] = taps;
      thp_known[set] = 1'b1;
    endfunction

    // Start of the first block after a time that is S1-only or reports a state below Data
    function realtime left_data_after(realtime from);
      foreach (left_data_times[k]) if (left_data_times[k] > from) return left_data_times[k];
      return 1.0e30;
    endfunction

    // Whether a header with rx_up clear left this end within a time span
    function bit reported_clear(realtime from, realtime to);
      foreach (rx_up_clear_times[k]) if (rx_up_clear_times[k] > from && rx_up_clear_times[k] <= to) return 1'b1;
      return 1'b0;
    endfunction

    // Last symbol of the first header after a time that reported rx_up clear
    function realtime first_clear_after(realtime from);
      foreach (rx_up_clear_times[k]) if (rx_up_clear_times[k] > from) return rx_up_clear_times[k];
      return 1.0e30;
    endfunction

    // Start of the first block after a time whose header reported rx_up set
    function realtime first_set_after(realtime from);
      foreach (rx_up_set_times[k]) if (rx_up_set_times[k] > from) return rx_up_set_times[k];
      return 1.0e30;
    endfunction

    function int pilot_level(int bit_value);
      return bit_value ? -pilot_amp : pilot_amp;
    endfunction

    // A tx restart of this instance cuts the block in flight and starts a new
    // block schedule. While a restart is allowed, every block is held until the
    // S1 of the next one is in place, and the first S1 found anywhere else is
    // taken as the start of the new schedule.
    function void allow_restart(bit allow, bit check_set);
      restart_allowed = allow;
      if (allow) begin
        restart_set = check_set ? last_tx_set : -1;
        candidate = 0;
        zero_run = 0;
      end
    endfunction

    // Drop the block schedule and everything decoded from it, keeping the S1 search
    function void drop_schedule();
      locked = 1'b0;
      held = 1'b0;
      fill = 0;
      prev_valid = 1'b0;
      stream_valid = 1'b0;
      line_in_frame = 1'b0;
      line_seen_start = 1'b0;
      qph_dpi_dec65_free(dec65);
      dec65 = qph_dpi_dec65_create();
    endfunction

    function void unlock();
      drop_schedule();
      candidate = 0;
      zero_run = 0;
    endfunction

    // Count a block cut by a restart of the transmitter
    function void restart_cut(string where);
      blocks++;
      block_seq++;
      restarts++;
      restart_header = restart_set >= 0;
      $display("%0t: line %s: block %0d cut by a restart, %s", $realtime, name, block_seq, where);
    endfunction

    // Take the S1 that ends with this word as a block start
    function void lock_at(realtime now);
      locked = 1'b1;
      for (int i = 0; i < SMALL; i++)
        word[i] = (i < GUARD || i >= (GUARD + PILOT)) ? 0 : pilot_level(s1[i-GUARD]);
      fill = SMALL;
      time0 = now - (SMALL - 1) * period;
    endfunction

    // One DAC word per tx cycle
    function void push(int dac, realtime now);
      if (!locked) begin
        if (s1_ends(dac)) lock_at(now);
        return;
      end

      // Look for a restart while one is allowed or a block is held
      if (restart_allowed || held) begin
        bit at_start = held ? ahead == SMALL - 1 : fill == SMALL - 1;
        if (s1_ends(dac)) begin
          if (!at_start) begin
            restart_cut("new S1 inside it");
            drop_schedule();
            lock_at(now);
            return;
          end
          if (held) next_start_seen = 1'b1;
        end
      end

      // Release a held block once the next S1 has been seen in place
      if (held) begin
        ahead++;
        if (ahead < SMALL) return;
        held = 1'b0;
        if (!next_start_seen) begin
          restart_cut("no S1 after it, searching S1");
          drop_schedule();
          return;
        end
        process_block();
        if (locked) lock_at(now);
        return;
      end

      if (fill == 0) time0 = now;
      word[fill] = dac;
      fill++;
      if (fill == block_length) begin
        fill = 0;
        if (restart_allowed) begin
          held = 1'b1;
          ahead = 0;
          next_start_seen = 1'b0;
        end else begin
          process_block();
        end
      end
    endfunction

    // Find S1 with its guards in the DAC stream, true on the last guard symbol
    function bit s1_ends(int dac);
      if (candidate > 0) begin
        if (candidate < PILOT) begin
          if (dac == pilot_level(s1[candidate])) candidate++;
          else candidate = 0;
        end else begin
          if (dac == 0) candidate++;
          else candidate = 0;
        end
        if (candidate == (PILOT + GUARD)) begin
          candidate = 0;
          zero_run = GUARD;
          return 1'b1;
        end
        if (candidate == 0) zero_run = dac == 0 ? 1 : 0;
        return 1'b0;
      end
      if (zero_run >= GUARD && dac == pilot_level(s1[0])) begin
        candidate = 1;
        return 1'b0;
      end
      zero_run = dac == 0 ? zero_run + 1 : 0;
      return 1'b0;
    endfunction


    function bit is_header_symbol(int n);
      int sb = n / period_length;
      int offset = n % period_length;
      return (sb % 2 == 1) && offset >= GUARD && offset < (GUARD + PILOT);
    endfunction

    // Symbol of payload bit p of the block
    function int symbol_of_bit(int p);
      int cw = p / int'(CW_PAYLOAD_BITS);
      int i = p % int'(CW_PAYLOAD_BITS);
      int point = i < int'(INFO_POINTS) * 7 ? i / 7 : int'(INFO_POINTS) + (i - int'(INFO_POINTS) * 7) / 3;
      return (cw / cw_per_sb) * period_length + SMALL + (cw % cw_per_sb) * int'(CW_SYMS) + 2 * point;
    endfunction

    function void process_block();
      int phs[1792];
      int fields[HDR_FIELDS];
      int msg[1582];
      int again[1582];
      int sym[1792];
      int fail_mask;
      int corrected;
      int valid;
      int differ;
      bit has_header;
      bit has_s2;
      bit has_data;
      bit bad_s1;
      int bad_guards;

      blocks++;
      block_seq++;

      // Check S1 and the guards of every small sub-block
      bad_s1 = 1'b0;
      for (int i = 0; i < SMALL; i++) begin
        int expected = (i < GUARD || i >= (GUARD + PILOT)) ? 0 : pilot_level(s1[i-GUARD]);
        if (word[i] != expected) bad_s1 = 1'b1;
      end
      bad_guards = 0;
      for (int sb = 1; sb < SUBBLOCKS; sb++) begin
        int nonzero = 0;
        int head = base_of[sb];
        int tail = head + SMALL - GUARD;
        for (int i = 0; i < GUARD; i++) nonzero += (word[head+i] != 0) + (word[tail+i] != 0);
        if (nonzero != 0) begin
          bad_guards++;
          if (!restart_allowed)
            error($sformatf("guard symbols of small sub-block %0d not zero in block %0d", sb, block_seq));
        end
      end

      // A transmitter that restarted inside this block leaves it broken, so search S1 again
      if (bad_s1 || (restart_allowed && bad_guards != 0)) begin
        if (restart_allowed) begin
          restarts++;
          restart_header = restart_set >= 0;
        end else begin
          error($sformatf("S1 missing at the start of block %0d", block_seq));
        end
        $display("%0t: line %s: block schedule lost after block %0d, searching S1", $realtime, name, block_seq);
        unlock();
        return;
      end

      // Gather header, S2 and data activity
      has_header = 1'b0;
      has_s2 = 1'b0;
      has_data = 1'b0;
      for (int k = 0; k < int'(NUM_PHS); k++)
        for (int i = 0; i < PILOT; i++) begin
          phs[PILOT*k+i] = word[base_of[2*k+1]+GUARD+i];
          has_header |= phs[PILOT*k+i] != 0;
        end
      for (int k = 0; k < int'(NUM_S2); k++)
        for (int i = 0; i < PILOT; i++) has_s2 |= word[base_of[2*k+2]+GUARD+i] != 0;
      for (int sb = 0; sb < SUBBLOCKS; sb++)
        for (int i = 0; i < int'(data_sb_len(cw_per_sb)) && !has_data; i++)
          has_data |= word[base_of[sb]+SMALL+i] != 0;

      if (!has_header) begin
        left_data_times.push_back(time0);
        blocks_s1_only++;
        if (has_s2 || has_data) error($sformatf("block %0d carries S2 or data without a header", block_seq));
        if (last_state != 0) $display("%0t: line %s: S1-only blocks from block %0d", $realtime, name, block_seq);
        last_state = 0;
        prev_valid = 1'b0;
        stream_valid = 1'b0;
        data_started = 1'b0;
        return;
      end
      blocks_header++;

      // Decode the header with the model, then encode its fields again
      valid = qph_dpi_hdr_decode(phs, fields, msg, fail_mask, corrected);
      if (valid == 0 || corrected != 0 || fail_mask != 0)
        error($sformatf("header of block %0d: valid %0d, failure mask 0x%0h, %0d bits corrected", block_seq, valid,
                        fail_mask, corrected));
      qph_dpi_hdr_encode(fields, hdr_amp, again, sym);
      differ = 0;
      // Compare only the signs while a case changes the header amplitude
      for (int i = 0; i < 1792; i++)
        differ += hdr_sign_only ? (sym[i] > 0) != (phs[i] > 0) || phs[i] == 0 : sym[i] != phs[i];
      if (differ != 0)
        error($sformatf("header of block %0d differs from the model's encoding of its fields in %0d symbols",
                        block_seq, differ));

      // Record the rx_up bit, taken from the message bits because the fields leave it out
      if (msg[HDR_RX_UP_BIT] != sent_rx_up)
        $display("%0t: line %s: block %0d reports rx_up %0d", $realtime, name, block_seq, msg[HDR_RX_UP_BIT]);
      sent_rx_up = msg[HDR_RX_UP_BIT];
      if (sent_rx_up == 0) rx_up_clear_times.push_back(time0 + (block_length - 1) * period);
      else rx_up_set_times.push_back(time0);

      // Check S2
      differ = 0;
      for (int k = 0; k < int'(NUM_S2); k++)
        for (int i = 0; i < PILOT; i++)
          differ += word[base_of[2*k+2]+GUARD+i] != pilot_level(s2[PILOT*k+i]);
      if (differ != 0) error($sformatf("S2 of block %0d wrong in %0d symbols", block_seq, differ));

      // Check the fields against the previous header
      if (prev_valid) begin
        if (fields[1] != ((prev_fields[1] + 1) & 16'hFFFF))
          error($sformatf("block counter %0d after %0d", fields[1], prev_fields[1]));
        if (fields[2] != (prev_fields[2] + step) % 65)
          error($sformatf("65-bit phase %0d after %0d", fields[2], prev_fields[2]));
        if (prev_fields[5] > 1 && (fields[5] != prev_fields[5] - 1 || fields[4] != prev_fields[4]))
          error($sformatf("countdown %0d to set %0d after %0d to set %0d", fields[5], fields[4], prev_fields[5],
                          prev_fields[4]));
        if (prev_fields[5] == 1 && (fields[3] != prev_fields[4] || fields[5] != 0))
          error($sformatf("set %0d with countdown %0d where set %0d was announced", fields[3], fields[5],
                          prev_fields[4]));
        if (prev_fields[5] == 0 && fields[3] != prev_fields[3])
          error($sformatf("set changed from %0d to %0d without a countdown", prev_fields[3], fields[3]));
      end
      if (fields[5] == 0 && fields[4] != fields[3])
        error($sformatf("next set %0d differs from set %0d with no switch pending", fields[4], fields[3]));

      // The first header after a tx restart carries the set that was live, with no switch pending
      if (restart_header) begin
        restart_header = 1'b0;
        if (fields[3] != restart_set || fields[4] != fields[3] || fields[5] != 0)
          error($sformatf("first header after the restart carries set %0d, next set %0d, countdown %0d; set %0d was live",
                          fields[3], fields[4], fields[5], restart_set));
        else $display("%0t: line %s: restarted with set %0d", $realtime, name, fields[3]);
      end

      // The partner precodes with the set that this end offers
      if (fields[24] != 0 && partner != null) begin
        int taps[16];
        for (int i = 0; i < 16; i++) taps[i] = fields[7+i];
        if (!partner.thp_known[fields[6]] || partner.thp_taps[fields[6]] != taps) begin
          partner.set_thp(fields[6], taps);
          $display("%0t: line %s: offers THP set %0d to the partner", $realtime, name, fields[6]);
        end
      end

      if (fields[0] != last_state || fields[3] != last_tx_set)
        $display("%0t: line %s: block %0d state %0d, THP set %0d, countdown %0d", $realtime, name, block_seq,
                 fields[0], fields[3], fields[5]);
      last_state = fields[0];
      last_tx_set = fields[3];

      if (fields[0] != int'(LS_DATA)) begin
        left_data_times.push_back(time0);
        if (has_data) error($sformatf("block %0d in state %0d carries data", block_seq, fields[0]));
        data_started = 1'b0;
        prev_fields = fields;
        prev_valid = 1'b1;
        stream_valid = 1'b0;
        return;
      end
      if (!has_data) begin
        blocks_without_data++;
        if (data_started) error($sformatf("Data block %0d without codewords", block_seq));
        prev_fields = fields;
        prev_valid = 1'b1;
        stream_valid = 1'b0;
        return;
      end
      data_started = 1'b1;
      blocks_data++;
      set_blocks[fields[3]]++;
      decode_data(fields);
      prev_fields = fields;
      prev_valid = 1'b1;
    endfunction

    // Invert THP, descramble and decode every codeword with the model
    function void decode_data(int fields[HDR_FIELDS]);
      int set = fields[3];
      int phase = (fields[2] + 65 - step) % 65;
      int taps[16];
      int hist[16];
      int q[988];
      int payload[3150];
      int hard[1976];
      int corrected[1976];
      int count;
      int fail;
      int d;
      int p;
      int invalid;
      int failed;
      int first_bad;

      if (!thp_known[set]) begin
        error($sformatf("block %0d uses THP set %0d, which was never loaded", block_seq, set));
        stream_valid = 1'b0;
        return;
      end
      taps = thp_taps[set];

      // Start or continue the 65-bit stream
      model_blocks = {};
      if (stream_valid && carry_bits != phase)
        error($sformatf("block %0d starts at 65-bit phase %0d, the stream is at %0d", block_seq, phase, carry_bits));
      if (!stream_valid || carry_bits != phase) begin
        carry = '0;
        carry_bits = phase;
        carry_known = 1'b0;
        carry_time = time0;
        carry_sb = block_seq * SUBBLOCKS;
      end

      d = 0;
      p = 0;
      invalid = 0;
      failed = 0;
      first_bad = -1;
      for (int c = 0; c < SUBBLOCKS * cw_per_sb; c++) begin
        int base = (c / cw_per_sb) * period_length + SMALL + (c % cw_per_sb) * int'(CW_SYMS);
        if (c % cw_per_sb == 0) hist = '{default: 0};
        for (int s = 0; s < int'(CW_SYMS); s++) begin
          int x = word[base+s];
          int acc = 0;
          int t;
          int v;
          for (int i = 0; i < 16; i++) acc += taps[i] * hist[i];
          t = wrap9(x + ((acc + 1024) >>> 11));
          if ((t & 15) != 0 || (t & 16) == 0) begin
            invalid++;
            if (first_bad < 0) first_bad = base + s;
          end
          v = t >>> 4;
          for (int i = 15; i > 0; i--) hist[i] = hist[i-1];
          hist[0] = x;
          q[s] = 32 * (sscr[d] ? -v : v);
          d++;
        end
        fail = qph_dpi_mlcc_decode(q, payload, hard, corrected, count);
        if (fail != 0 || count != 0) failed++;
        for (int i = 0; i < int'(CW_PAYLOAD_BITS); i++) begin
          if (prbs_check) prbs_bit(payload[i]);
          stream_bit(payload[i] ^ int'(bscr[p]), p);
          p++;
        end
      end
      words_decoded += data_symbols;
      if (invalid != 0)
        error($sformatf("block %0d: %0d data words are no THP output of set %0d (first at symbol %0d)", block_seq,
                        invalid, set, first_bad));
      if (failed != 0) error($sformatf("block %0d: %0d codewords are no codeword of the level-1 code", block_seq, failed));

      // The partial 65-bit block at the end goes to the model with zeros after the block
      if (carry_bits != 0) model_blocks.push_back(carry);
      stream_valid = 1'b1;
      compare_model(phase, set, taps);
    endfunction

    function void prbs_bit(int value);
      if (prbs_fill == 31) begin
        prbs_bits++;
        if (value[0] != (prbs_hist[27] ^ prbs_hist[30])) prbs_mismatches++;
      end else begin
        prbs_fill++;
      end
      for (int k = 30; k > 0; k--) prbs_hist[k] = prbs_hist[k-1];
      prbs_hist[0] = value[0];
    endfunction

    function void stream_bit(int value, int p);
      if (carry_bits == 0) begin
        int n = symbol_of_bit(p);
        carry = '0;
        carry_time = time0 + n * period;
        carry_sb = block_seq * SUBBLOCKS + n / period_length;
      end
      carry[carry_bits] = value[0];
      carry_bits++;
      if (carry_bits == 65) begin
        longint last_sb = block_seq * SUBBLOCKS + symbol_of_bit(p) / period_length;
        model_blocks.push_back(carry);
        if (carry_known && !prbs_check) line_block(carry, carry_time, carry_sb, last_sb);
        carry_bits = 0;
        carry_known = 1'b1;
      end
    endfunction

    // Decode one 65-bit block to client bytes with the model
    function void line_block(logic [64:0] blk, realtime first_time, longint first_sb, longint last_sb);
      int words[3];
      int lanes[24];
      words[0] = int'(blk[32:1]);
      words[1] = int'(blk[64:33]);
      words[2] = int'(blk[0]);
      qph_dpi_dec65_block(dec65, words, 0, lanes);

      // Mark or cut the open frame as the decoder asks, ending it before a start in lane 0
      case (qph_dpi_dec65_fix(dec65))
        1: line_bad |= line_in_frame;
        2:
        if (line_in_frame) begin
          void'(line_bytes.pop_back());
          line_bad = 1'b1;
          line_frame_end();
          line_in_frame = 1'b0;
        end
        default: ;
      endcase

      for (int lane = 0; lane < 8; lane++) begin
        int data = lanes[3*lane];
        int en = lanes[3*lane+1];
        int er = lanes[3*lane+2];
        if (en != 0) begin
          if (!line_in_frame) begin
            line_in_frame = 1'b1;
            line_seen_start = 1'b1;
            line_bytes = {};
            line_bad = 1'b0;
            line_time = first_time;
            line_first_sb = first_sb;
          end
          line_bytes.push_back(8'(data));
          line_bad |= er != 0;
          line_last_sb = last_sb;
          line_last_time = first_time;
        end else begin
          if (line_in_frame) line_frame_end();
          line_in_frame = 1'b0;
          if (er != 0 && line_seen_start) begin
            if (line_errors == 0) first_error_time = first_time;
            line_errors++;
          end
        end
      end
    endfunction

    function void line_frame_end();
      byte unsigned tag;
      int unsigned id;
      bit s1_crossed = 1'b0;
      bit phs_crossed = 1'b0;
      bit s2_crossed = 1'b0;

      line_frames++;
      if (line_bad) line_frames_bad++;
      for (longint g = line_first_sb + 1; g <= line_last_sb; g++) begin
        int kind = int'(g % SUBBLOCKS);
        if (kind == 0) s1_crossed = 1'b1;
        else if (kind % 2 == 1) phs_crossed = 1'b1;
        else s2_crossed = 1'b1;
      end
      cross_s1 += s1_crossed;
      cross_phs += phs_crossed;
      cross_s2 += s2_crossed;

      if (scoreboard == null) return;
      if (!parse_head(line_bytes, tag, id) || tag != scoreboard.stream || id >= scoreboard.frames.size()) begin
        if (!line_bad) error($sformatf("frame of %0d bytes on the line matches no sent frame", line_bytes.size()));
        else fragment_at.push_back(line_time);
        return;
      end
      record_line_frame(id);
      if (!line_bad && !same_bytes(line_bytes, scoreboard.frames[id].bytes)) begin
        int first = 0;
        while (first < line_bytes.size() && first < scoreboard.frames[id].bytes.size() &&
               line_bytes[first] == scoreboard.frames[id].bytes[first])
          first++;
        error($sformatf("frame %0d differs on the line without an error mark: %0d bytes of %0d, first difference at %0d",
                        id, line_bytes.size(), scoreboard.frames[id].bytes.size(), first));
      end
      if (!line_bad && scoreboard.frames[id].er_index >= 0)
        error($sformatf("frame %0d was sent with tx_er but is not marked on the line", id));
      if (!line_bad) line_frames_matched++;
      scoreboard.frames[id].on_line = 1'b1;
      scoreboard.frames[id].line_time = line_time;
    endfunction

    function void record_line_frame(int unsigned id);
      if (int'(id) > line_last_id) line_last_id = id;
      line_cut_of[id] = line_bad;
      line_bytes_of[id] = line_bytes.size();
      line_start_of[id] = line_time;
      line_end_of[id] = line_last_time;
    endfunction

    // Encode the same 65-bit blocks with the model's transmitter and compare every word but the header
    function void compare_model(int phase, int set, int taps[16]);
      int handle;
      int info[TX_INFO];
      int differ = 0;
      int first = -1;
      int words[3];

      handle = qph_dpi_tx_create(cw_per_sb, pilot_amp, hdr_amp, int'(DATA_SCALE_UNIT), phase, set, taps);
      if (handle == 0) begin
        error("model transmitter not created");
        return;
      end
      foreach (model_blocks[i]) begin
        words[0] = int'(model_blocks[i][32:1]);
        words[1] = int'(model_blocks[i][64:33]);
        words[2] = int'(model_blocks[i][0]);
        qph_dpi_tx_push_block(handle, words);
      end
      for (int n = 0; n < block_length; n++) begin
        int expected = qph_dpi_tx_pull(handle, info);
        if (is_header_symbol(n)) continue;
        symbols_compared++;
        if (expected != word[n]) begin
          differ++;
          if (first < 0) first = n;
        end
      end
      qph_dpi_tx_free(handle);
      blocks_compared++;
      if (differ != 0)
        error($sformatf("block %0d: %0d DAC words differ from the model (first at symbol %0d: %0d, model %0d)",
                        block_seq, differ, first, word[first], differ));
    endfunction

    function void report();
      $display("line %s: %0d blocks (%0d S1-only, %0d with header, %0d with data, %0d Data without codewords), %0d restarts",
               name, blocks, blocks_s1_only, blocks_header, blocks_data, blocks_without_data, restarts);
      $display("line %s: %0d blocks and %0d words compared with the model, %0d data words decoded, %0d errors",
               name, blocks_compared, symbols_compared, words_decoded, errors);
      $display("line %s: %0d frames (%0d matched, %0d marked); crossing S1 and block boundary %0d, PHS %0d, S2 %0d",
               name, line_frames, line_frames_matched, line_frames_bad, cross_s1, cross_phs, cross_s2);
      if (line_errors != 0)
        $display("line %s: %0d error lanes outside frames, the first in a block sent at %0t", name, line_errors,
                 first_error_time);
    endfunction
  endclass

endpackage
