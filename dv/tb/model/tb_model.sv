// Reference and channel model self-test

module tb_model;
  import qph_pkg::*;
  import qph_model_dpi::*;
  import qph_channel_dpi::*;

`ifdef QPH_TB_BUILD_DIR
  localparam string BUILD_DIR = {`QPH_TB_BUILD_DIR, "/.."};
`else
  localparam string BUILD_DIR = "build";
`endif

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle watchdog
  longint unsigned cycles = 0;
  longint unsigned watchdog_limit = 64'd200_000;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  int errors = 0;
  int checks = 0;
  string test_name;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s", message);
    end
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Fibonacci register in the form of the specification, built from its wording
  function automatic void spec_lfsr(int len, int tap, int seed, ref int bits[2048], input int count);
    logic [31:0] r;
    for (int i = 0; i < len; i++) r[i] = seed[len-1-i];
    for (int n = 0; n < count; n++) begin
      logic feedback;
      bits[n] = int'(r[0]);
      feedback = r[tap-1] ^ r[len-1];
      for (int i = len - 1; i > 0; i--) r[i] = r[i-1];
      r[0] = feedback;
    end
  endfunction

  // Remainder modulo g(x) of a polynomial of degree below 2047
  function automatic logic [BCH_PARITY-1:0] bch_remainder(logic [BCH_N_FULL-1:0] poly);
    for (int i = BCH_N_FULL - 1; i >= int'(BCH_PARITY); i--)
      if (poly[i]) poly[i-:BCH_PARITY+1] = poly[i-:BCH_PARITY+1] ^ BCH_GEN;
    return poly[BCH_PARITY-1:0];
  endfunction

  function automatic logic [13:0] hdr_remainder(logic [126:0] poly);
    for (int i = 126; i >= 14; i--)
      if (poly[i]) poly[i-:15] = poly[i-:15] ^ HDR_BCH_GEN;
    return poly[13:0];
  endfunction

  function automatic logic [15:0] spec_crc(const ref int bits[1582], input int count);
    logic [15:0] r = CRC16_INIT;
    for (int i = 0; i < count; i++) begin
      logic feedback = logic'(bits[i]) ^ r[15];
      r = {r[14:0], 1'b0};
      if (feedback) r = r ^ CRC16_POLY;
    end
    return r;
  endfunction

  function automatic real fabs(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Two's-complement wrap to a width
  function automatic int wrap(longint value, int width);
    longint field = value & ((64'sd1 <<< width) - 1);
    return int'(field >= (64'sd1 <<< (width - 1)) ? field - (64'sd1 <<< width) : field);
  endfunction

  //--------------------------------------------------------------------------
  // Sequence generators against the specification
  //--------------------------------------------------------------------------
  task automatic test_seq();
    int s1[128];
    int s2[1664];
    int model[2048];
    int spec[2048];
    logic [127:0] s1_spec = 128'h223ACE19F65F6B225219186168EDB517;
    int lens[5] = '{S1_LFSR_LEN, S2_LFSR_LEN, BSCR_LFSR_LEN, HSCR_LFSR_LEN, SSCR_LFSR_LEN};
    int taps[5] = '{S1_LFSR_TAP, S2_LFSR_TAP, BSCR_LFSR_TAP, HSCR_LFSR_TAP, SSCR_LFSR_TAP};
    int seeds[5] = '{int'(S1_LFSR_SEED), int'(S2_LFSR_SEED), int'(BSCR_LFSR_SEED), int'(HSCR_LFSR_SEED),
                     int'(SSCR_LFSR_SEED)};

    $display("seq: S1 against the specification's 128 bits");
    qph_dpi_s1(s1);
    for (int i = 0; i < 128; i++) check(s1[i] == int'(s1_spec[127-i]), $sformatf("S1 bit %0d", i));

    $display("seq: every generator against the register description");
    for (int g = 0; g < 5; g++) begin
      qph_dpi_lfsr(lens[g], taps[g], seeds[g], model);
      spec_lfsr(lens[g], taps[g], seeds[g], spec, 2048);
      for (int i = 0; i < 2048; i++) check(model[i] == spec[i], $sformatf("generator %0d bit %0d", g, i));
      @(posedge clk);
    end

    $display("seq: S2 runs on across its 13 sub-blocks");
    qph_dpi_s2(s2);
    spec_lfsr(S2_LFSR_LEN, S2_LFSR_TAP, int'(S2_LFSR_SEED), spec, 1664);
    for (int i = 0; i < 1664; i++) check(s2[i] == spec[i], $sformatf("S2 bit %0d", i));
  endtask

  //--------------------------------------------------------------------------
  // Level-1 BCH code
  //--------------------------------------------------------------------------
  task automatic test_bch();
    int msg[1668];
    int cw[1976];
    int rx[1976];
    int out[1976];
    int fail, count;
    int codewords = 0;

    $display("bch: encoder against g(x) of the package, decoder on 0 to 28 errors");
    for (int errs = 0; errs <= 31; errs++) begin
      for (int trial = 0; trial < 4; trial++) begin
        logic [BCH_N_FULL-1:0] poly = '0;
        int placed = 0;

        for (int i = 0; i < 1668; i++) msg[i] = int'($urandom & 1);
        qph_dpi_bch_encode(msg, cw);
        for (int p = 0; p < 1976; p++) poly[1975-p] = logic'(cw[p]);
        check(bch_remainder(poly) == '0, "codeword not a multiple of g(x)");
        for (int i = 0; i < 1668; i++) check(cw[i] == msg[i], "encoder not systematic");

        rx = cw;
        while (placed < errs) begin
          int p = rand_range(0, 1975);
          if (rx[p] == cw[p]) begin
            rx[p] ^= 1;
            placed++;
          end
        end
        void'(qph_dpi_bch_decode(rx, out, fail, count));
        if (errs <= int'(BCH_T)) begin
          check(!fail && count == errs && out == cw, $sformatf("%0d errors not corrected (fail %0d, count %0d)",
                                                                errs, fail, count));
        end else begin
          check(fail && out == rx, $sformatf("%0d errors: fail %0d, word changed %0d", errs, fail, out != rx));
        end
        codewords++;
        @(posedge clk);
      end
    end

    $display("bch: error locations in shortened positions");
    for (int trial = 0; trial < 40; trial++) begin
      logic [BCH_N_FULL-1:0] poly = '0;
      logic [BCH_N_FULL-1:0] folded = '0;
      int beyond_count = rand_range(1, 6);
      int real_count = rand_range(0, int'(BCH_T) - beyond_count);
      int placed = 0;

      for (int i = 0; i < 1668; i++) msg[i] = int'($urandom & 1);
      qph_dpi_bch_encode(msg, cw);

      // Fold each error above degree 1975 into the received word as x^j mod g(x)
      while (placed < beyond_count) begin
        int degree = rand_range(int'(BCH_N), int'(BCH_N_FULL) - 1);
        logic [BCH_N_FULL-1:0] single = '0;
        if (poly[degree]) continue;
        poly[degree] = 1'b1;
        single[degree] = 1'b1;
        folded[BCH_PARITY-1:0] = folded[BCH_PARITY-1:0] ^ bch_remainder(single);
        placed++;
      end
      placed = 0;
      while (placed < real_count) begin
        int degree = rand_range(0, int'(BCH_N) - 1);
        if (folded[degree] || poly[degree]) continue;
        poly[degree] = 1'b1;
        folded[degree] = 1'b1;
        placed++;
      end
      for (int p = 0; p < 1976; p++) rx[p] = cw[p] ^ int'(folded[1975-p]);
      void'(qph_dpi_bch_decode(rx, out, fail, count));
      check(fail && out == rx, $sformatf("shortened-position errors (%0d beyond, %0d within the code) not flagged",
                                         beyond_count, real_count));
      codewords++;
      @(posedge clk);
    end
    $display("bch: %0d codewords checked", codewords);
  endtask

  //--------------------------------------------------------------------------
  // Header message, CRC, header code and scrambler
  //--------------------------------------------------------------------------
  task automatic test_hdr();
    int fields[HDR_FIELDS];
    int back[HDR_FIELDS];
    int msg[1582];
    int msg_back[1582];
    int sym[1792];
    int clean[1792];
    int scrambler[2048];
    int fail_mask, corrected, is_valid;
    int cw[128];
    int cw_out[128];
    int count;

    spec_lfsr(HSCR_LFSR_LEN, HSCR_LFSR_TAP, int'(HSCR_LFSR_SEED), scrambler, 1792);
    $display("hdr: 40 random headers through encoder and decoder");
    for (int trial = 0; trial < 40; trial++) begin
      hdr_msg_t packed_msg;
      logic [15:0] crc;

      fields[0] = rand_range(0, 7);
      fields[1] = rand_range(0, 65535);
      fields[2] = rand_range(0, 64);
      for (int i = 3; i < 7; i++) fields[i] = rand_range(0, 15);
      for (int i = 7; i < 23; i++) fields[i] = rand_range(-8192, 8191);
      fields[23] = rand_range(0, 255);
      fields[24] = rand_range(0, 1);
      fields[25] = rand_range(0, 1);
      fields[26] = rand_range(0, 1);
      qph_dpi_hdr_encode(fields, int'(HDR_AMP_DEFAULT), msg, sym);

      // Field layout from the package struct
      packed_msg = '0;
      packed_msg.state = link_state_e'(fields[0]);
      packed_msg.blk_count = 16'(fields[1]);
      packed_msg.phase65 = 7'(fields[2]);
      packed_msg.tx_set = 4'(fields[3]);
      packed_msg.next_set = 4'(fields[4]);
      packed_msg.countdown = 4'(fields[5]);
      packed_msg.offer_set = 4'(fields[6]);
      for (int i = 0; i < 16; i++) packed_msg.offer_taps[i] = thp_tap_t'(fields[7+i]);
      packed_msg.link_quality = 8'(fields[23]);
      packed_msg.offer_valid = 1'(fields[24]);
      packed_msg.fallback_req = 1'(fields[25]);
      packed_msg.rx_up = 1'(fields[26]);
      for (int i = 0; i < int'(HDR_CRC_LSB); i++) check(msg[i] == int'(packed_msg[i]), $sformatf("message bit %0d", i));

      crc = spec_crc(msg, int'(HDR_CRC_LSB));
      for (int i = 0; i < 16; i++) check(msg[int'(HDR_CRC_LSB)+i] == int'(crc[15-i]), "CRC bits");
      check(spec_crc(msg, 1582) == 16'h0, "CRC over the whole message");

      // Each PHS: amplitude, scrambler, header code
      for (int k = 0; k < 14; k++) begin
        logic [127:0] line;
        logic [126:0] poly;
        for (int i = 0; i < 128; i++) begin
          check(sym[128*k+i] == int'(HDR_AMP_DEFAULT) || sym[128*k+i] == -int'(HDR_AMP_DEFAULT), "amplitude");
          line[i] = logic'(sym[128*k+i] < 0) ^ logic'(scrambler[128*k+i]);
        end
        for (int i = 0; i < 113; i++) check(int'(line[i]) == msg[113*k+i], "systematic header bits");
        for (int i = 0; i < 127; i++) poly[126-i] = line[i];
        check(hdr_remainder(poly) == '0, $sformatf("PHS%0d not a header codeword", k));
        check(^line == 1'b0, $sformatf("PHS%0d parity", k));
      end

      // Up to two errors in every PHS are corrected
      clean = sym;
      for (int k = 0; k < 14; k++) begin
        int flips = rand_range(0, 2);
        int first = rand_range(0, 127);
        if (flips > 0) sym[128*k+first] = -sym[128*k+first];
        if (flips > 1) sym[128*k+(first+rand_range(1, 127))%128] *= -1;
      end
      is_valid = qph_dpi_hdr_decode(sym, back, msg_back, fail_mask, corrected);
      check(is_valid && fail_mask == 0 && back == fields && msg_back == msg, "header with correctable errors");

      // Three errors in one PHS are detected
      begin
        int k = rand_range(0, 13);
        int base = rand_range(0, 127);
        sym = clean;
        for (int j = 0; j < 3; j++) sym[128*k+(base+41*j)%128] *= -1;
        is_valid = qph_dpi_hdr_decode(sym, back, msg_back, fail_mask, corrected);
        check(!is_valid && fail_mask[k], $sformatf("three errors in PHS%0d not detected", k));
      end
      @(posedge clk);
    end

    $display("hdr: codeword decoder on every pattern of up to three errors around one position");
    for (int trial = 0; trial < 200; trial++) begin
      int info[113];
      int rx[128];
      int positions[3];
      for (int i = 0; i < 113; i++) info[i] = int'($urandom & 1);
      qph_dpi_hdr_cw_encode(info, cw);
      positions[0] = rand_range(0, 127);
      positions[1] = (positions[0] + rand_range(1, 63)) % 128;
      positions[2] = (positions[1] + rand_range(1, 63)) % 128;
      if (positions[2] == positions[0]) positions[2] = (positions[2] + 1) % 128;
      for (int errs = 0; errs <= 3; errs++) begin
        int fail;
        rx = cw;
        for (int j = 0; j < errs; j++) rx[positions[j]] ^= 1;
        fail = qph_dpi_hdr_cw_decode(rx, cw_out, count);
        if (errs < 3) check(!fail && cw_out == cw && count == errs, $sformatf("header code, %0d errors", errs));
        else check(fail && cw_out == rx, "header code, three errors");
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // 64B/65B encoder and decoder
  //--------------------------------------------------------------------------
  int sent_bytes[$];
  int sent_length[$];
  int sent_bad[$];

  task automatic check_block_format(const ref int blk[3]);
    logic [63:0] payload = {32'(blk[1]), 32'(blk[0])};
    logic [7:0] type_byte = payload[7:0];
    int lane = int'(type_byte[2:0]);
    int kind = int'(type_byte[5:3]);
    if (blk[2] == 0) return;
    check(^type_byte == 1'b0, "type byte parity");
    check(kind <= 3, "reserved kind");
    case (kind)
      0, 3: check(payload[63:8] == '0 && lane == 0 && !type_byte[6], "idle or error block payload");
      1: check(lane == 7 || (payload >> (8 + 8 * (7 - lane))) == '0, "start block unused bytes");
      2: check(lane == 7 || (payload >> (8 + 8 * lane)) == '0, "terminate block unused bytes");
      default: ;
    endcase
  endtask

  function automatic int type_byte(int kind, int lane, int bad);
    int value = lane | (kind << 3) | (bad << 6);
    return value | (($countones(value) & 1) << 7);
  endfunction

  // Decode one control block and return the lanes and the fix for the block before
  function automatic int decode_control(int dec, int kind, int lane, int bad, output int out[24]);
    int blk[3] = '{type_byte(kind, lane, bad) | 32'h1100, 0, 1};
    qph_dpi_dec65_block(dec, blk, 0, out);
    return qph_dpi_dec65_fix(dec);
  endfunction

  // Receive corners: start inside a frame, bad terminate in lane 0, amplitude saturation
  task automatic test_pcs_corners();
    int dec = qph_dpi_dec65_create();
    int data_blk[3] = '{32'h0403_0201, 32'h0807_0605, 0};
    int out[24];
    int fix;
    int fields[HDR_FIELDS];
    int msg[1582];
    int sym[1792];
    int over = 0;

    $display("pcs: receive corners");
    void'(decode_control(dec, int'(CK_START), 2, 0, out));
    qph_dpi_dec65_block(dec, data_blk, 0, out);
    fix = decode_control(dec, int'(CK_START), 3, 0, out);
    check(fix == 1, "start in lane 3 inside a frame does not mark the last byte before it");
    check(out[1] == 0 && out[4] == 0 && out[7] == 0, "lanes below a start inside a frame are not idle");
    check(out[10] == 1 && out[11] == 0 && out[9] == int'(GMII_PREAMBLE), "new frame after a start inside a frame");
    qph_dpi_dec65_block(dec, data_blk, 0, out);
    fix = decode_control(dec, int'(CK_START), 0, 0, out);
    check(fix == 2, "start in lane 0 inside a frame does not drop the last byte before it");
    check(out[1] == 1 && out[2] == 0, "frame after a start in lane 0 inside a frame");
    fix = decode_control(dec, int'(CK_TERM), 0, 1, out);
    check(fix == 1, "bad terminate in lane 0 does not mark the last byte before it");
    for (int lane = 0; lane < 8; lane++) check(out[3*lane+1] == 0, "lane after a terminate in lane 0 in the frame");
    fix = decode_control(dec, int'(CK_TERM), 0, 0, out);
    check(fix == 0, "terminate outside a frame changes the block before it");
    qph_dpi_dec65_free(dec);

    foreach (fields[i]) fields[i] = 0;
    fields[0] = int'(LS_DATA);
    qph_dpi_hdr_encode(fields, 511, msg, sym);
    foreach (sym[i]) over += sym[i] != 255 && sym[i] != -256;
    check(over == 0, $sformatf("%0d header symbols at amplitude 511 not saturated", over));
  endtask

  task automatic test_pcs();
    int enc = qph_dpi_enc65_create();
    int dec = qph_dpi_dec65_create();
    int blk[3];
    int out[24];
    int held[24];
    int have_held;
    int fix;
    int frames = 0, received = 0, bad_received = 0, lost = 0;
    int current[$];
    int current_bad = 0;
    int in_frame = 0;
    int idle_run = 0;
    int pass_errors;

    for (pass_errors = 0; pass_errors < 2; pass_errors++) begin
      sent_bytes.delete();
      sent_length.delete();
      sent_bad.delete();
      if (pass_errors) $display("pcs: frames with random gaps and tx_er, corrupted blocks");
      else $display("pcs: frames with random gaps and tx_er, clean line");
      for (int f = 0; f < 400; f++) begin
        int len = rand_range(8, 160);
        int gap = ($urandom % 4 == 0) ? rand_range(1, 7) : rand_range(8, 24);
        int error_at = ($urandom % 8 == 0) ? rand_range(0, len - 1) : -1;
        for (int i = 0; i < gap; i++) qph_dpi_enc65_push(enc, 0, 0, $urandom & 1);
        for (int i = 0; i < len; i++) begin
          int value = (i == 0) ? int'(GMII_PREAMBLE) : int'($urandom & 8'hFF);
          qph_dpi_enc65_push(enc, value, 1, int'(i == error_at));
          sent_bytes.push_back(value);
        end
        sent_length.push_back(len);
        sent_bad.push_back(int'(error_at >= 0));
      end
      for (int i = 0; i < 16; i++) qph_dpi_enc65_push(enc, 0, 0, 0);
      frames = sent_length.size();
      received = 0;
      bad_received = 0;
      lost = 0;
      have_held = 0;

      while (qph_dpi_enc65_queued(enc) >= 8) begin
        int corrupt = pass_errors && ($urandom % 40 == 0);
        qph_dpi_enc65_next(enc, blk);
        check_block_format(blk);
        qph_dpi_dec65_block(dec, blk, corrupt, out);
        fix = qph_dpi_dec65_fix(dec);

        // Mark or drop the last lane of the block before, as the decoder asks,
        // and take that block now
        if (fix == 1) begin
          held[23] |= held[22];
        end else if (fix == 2) begin
          held[21] = 0;
          held[22] = 0;
          held[23] = 0;
          held[20] |= held[19];
        end
        for (int lane = 0; lane < 8 && have_held; lane++) begin
          int data = held[3*lane], dv = held[3*lane+1], er = held[3*lane+2];
          if (dv) begin
            if (!in_frame && received > 0 && !pass_errors)
              check(idle_run >= int'(MIN_GAP_BYTES), $sformatf("gap of %0d bytes on the line", idle_run));
            current.push_back(data);
            current_bad |= er;
            in_frame = 1;
            idle_run = 0;
          end else if (in_frame) begin
            // Match the frame with the next one sent, skipping frames lost on a corrupted line
            int ok = 0;
            while (sent_length.size() > 0 && !ok) begin
              int len = sent_length.pop_front();
              int bad = sent_bad.pop_front();
              int same = (len == current.size());
              for (int i = 0; i < len; i++) begin
                int value = sent_bytes.pop_front();
                if (same && value != current[i]) same = 0;
              end
              if (current_bad) begin
                ok = 1;
                bad_received++;
                if (!pass_errors) check(bad && len == current.size(), "clean line: bad frame without tx_er");
              end else if (same && !bad) begin
                ok = 1;
              end else begin
                check(pass_errors, "clean line: frame lost or changed");
                lost++;
              end
            end
            check(ok, "received frame matches nothing that was sent");
            received++;
            current.delete();
            current_bad = 0;
            in_frame = 0;
            idle_run = 1;
          end else begin
            idle_run++;
            check(pass_errors || (!er && data == 0), "clean line: false carrier");
          end
        end
        held = out;
        have_held = 1;
        @(posedge clk);
      end
      $display("pcs: %0d frames sent, %0d received, %0d marked bad, %0d lost", frames, received, bad_received, lost);
      check(received >= (pass_errors ? frames / 2 : frames - 1), "too few frames received");
    end
    qph_dpi_enc65_free(enc);
    qph_dpi_dec65_free(dec);
  endtask

  //--------------------------------------------------------------------------
  // MLCC encoder, slicers and decoder
  //--------------------------------------------------------------------------
  function automatic int gray_coord(int g1, int g0);
    return 2 * (2 * g1 + (g1 ^ g0)) - 3;
  endfunction

  function automatic int spec_l2(int q0, int q1, int u0, int u1);
    int t[2], r[2], e[2], q[2], u[2];
    q[0] = q0;
    q[1] = q1;
    u[0] = u0;
    u[1] = u1;
    for (int i = 0; i < 2; i++) begin
      t[i] = q[i] - 32 * u[i] + 384;
      r[i] = (t[i] + 128) >>> 8;
      e[i] = t[i] - 256 * r[i];
    end
    if ((r[0] + r[1]) % 2 != 0) begin
      int m = ((e[0] < 0 ? -e[0] : e[0]) >= (e[1] < 0 ? -e[1] : e[1])) ? 0 : 1;
      r[m] += (e[m] >= 0) ? 1 : -1;
    end
    begin
      logic [1:0] ax = 2'(r[0]);
      logic [1:0] ay = 2'(r[1]);
      return int'(ax[1]) | (int'(ax[1] ^ ax[0]) << 1) | (int'(ay[1]) << 2);
    end
  endfunction

  task automatic test_mlcc();
    int payload[3150];
    int back[3150];
    int sym[988];
    int q[988];
    int hard[1976];
    int corrected[1976];
    int count, fail;

    $display("mlcc: level-1 slicer over every coordinate");
    for (int value = -512; value < 512; value++) begin
      int index = (wrap(value - 128, 8) + 128) >>> 6;
      int expected = ((index >> 1) << 1) | ((index >> 1) ^ (index & 1));
      check(qph_dpi_l1_slice(value) == expected, $sformatf("level-1 slice of %0d", value));
    end

    $display("mlcc: level-2 detection against the rounding rule");
    for (int trial = 0; trial < 20000; trial++) begin
      int q0 = rand_range(-512, 511), q1 = rand_range(-512, 511);
      int u0 = 2 * rand_range(0, 3) - 3, u1 = 2 * rand_range(0, 3) - 3;
      check(qph_dpi_l2_detect(q0, q1, u0, u1) == spec_l2(q0, q1, u0, u1), "level-2 detection");
    end

    $display("mlcc: 30 codewords through encoder and decoder");
    for (int trial = 0; trial < 30; trial++) begin
      logic [BCH_N_FULL-1:0] poly = '0;
      logic [BCH_PARITY-1:0] parity;
      int pos = 0;
      int flips = (trial % 3 == 0) ? 0 : rand_range(1, 28);

      for (int i = 0; i < 3150; i++) payload[i] = int'($urandom & 1);
      qph_dpi_mlcc_encode(payload, sym);

      // Rebuild every point from the payload with the specification's maps
      for (int k = 0; k < 417; k++) for (int j = 0; j < 4; j++) poly[1975-(4*k+j)] = logic'(payload[7*k+j]);
      parity = bch_remainder(poly);
      for (int k = 0; k < 494; k++) begin
        int c[4], l[3], ax, ay;
        for (int j = 0; j < 4; j++) c[j] = (k < 417) ? payload[pos+j] : int'(parity[307-(4*(k-417)+j)]);
        if (k < 417) pos += 4;
        for (int j = 0; j < 3; j++) l[j] = payload[pos+j];
        pos += 3;
        ax = 2 * l[0] + (l[0] ^ l[1]);
        ay = 2 * l[2] + (ax % 2);
        check(sym[2*k] == gray_coord(c[0], c[1]) + 8 * ax - 12, $sformatf("point %0d first coordinate", k));
        check(sym[2*k+1] == gray_coord(c[2], c[3]) + 8 * ay - 12, $sformatf("point %0d second coordinate", k));
      end

      // Noise below half a level, THP wraps, and some one-level errors
      for (int n = 0; n < 988; n++) begin
        int value = 32 * (sym[n] + 32 * rand_range(-1, 1)) + rand_range(-24, 24);
        q[n] = value;
      end
      for (int f = 0; f < flips; f++) begin
        int n = 2 * rand_range(0, 493) + f % 2;
        q[n] += ($urandom & 1) ? -64 : 64;
      end
      for (int n = 0; n < 988; n++) q[n] = wrap(q[n], 10);
      fail = qph_dpi_mlcc_decode(q, back, hard, corrected, count);
      check(!fail && back == payload, $sformatf("codeword %0d not recovered", trial));
      check(count <= flips && (flips < 2 || count > 0), $sformatf("codeword %0d corrected %0d of %0d", trial, count,
                                                                    flips));
      @(posedge clk);
    end
  endtask

  //--------------------------------------------------------------------------
  // Precoder and receive arithmetic against the specification's formulas
  //--------------------------------------------------------------------------
  // Pull one block of a model transmitter and decode its header
  task automatic pull_tx_block(int tx, int cw_per_sb, output int dac[], output int fields[HDR_FIELDS]);
    int length = int'(block_len(cw_per_sb));
    int period = int'(SMALL_LEN + data_sb_len(cw_per_sb));
    int info[TX_INFO];
    int phs[1792];
    int msg[1582];
    int fail_mask;
    int corrected;
    dac = new[length];
    for (int n = 0; n < length; n++) dac[n] = qph_dpi_tx_pull(tx, info);
    for (int k = 0; k < int'(NUM_PHS); k++)
      for (int i = 0; i < int'(PILOT_LEN); i++) phs[PILOT_LEN*k+i] = dac[(2*k+1)*period+GUARD_LEN+i];
    check(qph_dpi_hdr_decode(phs, fields, msg, fail_mask, corrected) != 0, "model transmitter header not valid");
  endtask

  // Restart of the transmitter: the live set stays, a pending switch is dropped
  task automatic test_tx_restart();
    int taps[3][16];
    int tx;
    int fresh;
    int dac[];
    int expected[];
    int fields[HDR_FIELDS];
    int differ = 0;

    $display("thp: restart of the transmitter with the last live set");
    for (int s = 0; s < 3; s++) foreach (taps[s][i]) taps[s][i] = rand_range(-1500, 1500) >>> i;
    tx = qph_dpi_tx_create(1, int'(PILOT_AMP_DEFAULT), int'(HDR_AMP_DEFAULT), int'(DATA_SCALE_UNIT), 0, 1, taps[0]);
    qph_dpi_tx_announce(tx, 2, taps[1], 1);
    pull_tx_block(tx, 1, dac, fields);
    check(fields[3] == 1 && fields[4] == 2 && fields[5] == 1, "countdown to set 2 before the restart");
    pull_tx_block(tx, 1, dac, fields);
    check(fields[3] == 2 && fields[5] == 0, "set 2 live before the restart");
    qph_dpi_tx_announce(tx, 3, taps[2], 2);
    pull_tx_block(tx, 1, dac, fields);
    check(fields[3] == 2 && fields[4] == 3 && fields[5] == 2, "countdown to set 3 before the restart");
    qph_dpi_tx_restart(tx);

    // The first block is S1 and zeros
    begin
      int info[TX_INFO];
      int s1_words = 0;
      for (int n = 0; n < int'(block_len(1)); n++) begin
        int word = qph_dpi_tx_pull(tx, info);
        if (n >= int'(GUARD_LEN) && n < int'(GUARD_LEN + PILOT_LEN)) s1_words += word != 0;
        else differ += word != 0;
      end
      check(differ == 0 && s1_words == int'(PILOT_LEN),
            $sformatf("first block after the restart: %0d S1 words, %0d other words not zero", s1_words, differ));
    end
    pull_tx_block(tx, 1, dac, fields);
    check(fields[3] == 2 && fields[4] == 2 && fields[5] == 0,
          $sformatf("first header after the restart carries set %0d, next %0d, countdown %0d", fields[3], fields[4],
                    fields[5]));

    // Block n after the restart starts at phase n * 60 (geometry table at CW_PER_SB = 1), S1-only block included
    check(fields[2] == (2 * 60) % 65, $sformatf("header of block 1 after the restart carries phase %0d", fields[2]));

    // Data and pilots of the same block from a transmitter started fresh with the live set at phase 60
    fresh = qph_dpi_tx_create(1, int'(PILOT_AMP_DEFAULT), int'(HDR_AMP_DEFAULT), int'(DATA_SCALE_UNIT), 60, 2,
                              taps[1]);
    pull_tx_block(fresh, 1, expected, fields);
    differ = 0;
    foreach (dac[n]) begin
      int sb = n / int'(SMALL_LEN + data_sb_len(1));
      int offset = n % int'(SMALL_LEN + data_sb_len(1));
      if (sb % 2 == 1 && offset < int'(SMALL_LEN)) continue;
      differ += dac[n] != expected[n];
    end
    check(differ == 0, $sformatf("%0d words of the first data block after the restart differ from set 2", differ));
    repeat (3) pull_tx_block(tx, 1, dac, fields);
    check(fields[3] == 2 && fields[5] == 0, "dropped switch to set 3 went live");
    qph_dpi_tx_free(tx);
    qph_dpi_tx_free(fresh);
  endtask

  task automatic test_thp();
    int v[500];
    int x[500];
    int taps[16];
    int window[16];
    int past[16];

    $display("thp: 40 sequences against F and X of the specification");
    for (int trial = 0; trial < 40; trial++) begin
      int span = (trial < 20) ? 4096 : 8192;
      for (int i = 0; i < 16; i++) taps[i] = rand_range(-span, span - 1);
      for (int n = 0; n < 500; n++) v[n] = 2 * rand_range(0, 15) - 15;
      qph_dpi_thp(v, taps, x);
      for (int n = 0; n < 500; n++) begin
        longint sum = 0;
        longint feedback;
        for (int i = 1; i <= 16; i++) if (n - i >= 0) sum += longint'(taps[i-1]) * x[n-i];
        feedback = (sum + 1024) >>> 11;
        check(x[n] == wrap(16 * longint'(v[n]) - feedback, 9), $sformatf("THP output %0d of sequence %0d", n, trial));
        check(x[n] >= -256 && x[n] <= 255, "THP output outside its modulo range");
      end
      @(posedge clk);
    end

    $display("thp: data scale, FFE, feedback filter and level-2 coordinate");
    for (int trial = 0; trial < 20000; trial++) begin
      int xs = rand_range(-256, 255);
      int scale = rand_range(0, 1023);
      longint scaled = (longint'(xs) * scale + 128) >>> 8;
      longint sum = 0;
      longint z;
      int zin = rand_range(-8192, 8191);
      int flip = rand_range(0, 1);
      int negated, coord;

      check(qph_dpi_data_scale(xs, scale) == int'(scaled > 255 ? 255 : (scaled < -256 ? -256 : scaled)),
            "data scale");

      for (int i = 0; i < 16; i++) begin
        taps[i] = (trial % 4 == 0) ? rand_range(-32768, 32767) : rand_range(-2048, 2047);
        window[i] = rand_range(-256, 255);
        sum += longint'(taps[i]) * window[i];
      end
      z = (sum + 32) >>> 6;
      z = z > 8191 ? 8191 : (z < -8192 ? -8192 : z);
      check(qph_dpi_ffe(taps, window) == int'(z), "FFE output");

      sum = 0;
      for (int i = 0; i < 16; i++) begin
        taps[i] = rand_range(-8192, 8191);
        past[i] = (trial % 2) ? rand_range(-256, 255) : 144 * rand_range(-1, 1);
        sum += longint'(taps[i]) * past[i];
      end
      z = longint'(zin) - ((sum + 128) >>> 8);
      z = z > 8191 ? 8191 : (z < -8192 ? -8192 : z);
      check(qph_dpi_fbf(zin, taps, past) == int'(z), "feedback filter output");

      negated = flip ? wrap(-longint'(zin), 14) : zin;
      coord = wrap((longint'(negated) + 2) >>> 2, 10);
      check(qph_dpi_l2_coord(zin, flip) == coord, "level-2 coordinate");
      if (trial % 1000 == 0) @(posedge clk);
    end
  endtask

  //--------------------------------------------------------------------------
  // Whole link in the model: transmitter, channel, receiver
  //--------------------------------------------------------------------------
  int expected_bytes[$];
  int expected_length[$];

  task automatic push_frame(int tx, int max_gap);
    int len = rand_range(64, 1518);
    int gap = ($urandom % 16 == 0) ? rand_range(1, 7) : rand_range(12, max_gap);
    for (int i = 0; i < gap; i++) qph_dpi_tx_push_byte(tx, 0, 0, 0);
    for (int i = 0; i < 7; i++) qph_dpi_tx_push_byte(tx, int'(GMII_PREAMBLE), 1, 0);
    qph_dpi_tx_push_byte(tx, int'(GMII_SFD), 1, 0);
    expected_length.push_back(len + 8);
    for (int i = 0; i < 7; i++) expected_bytes.push_back(int'(GMII_PREAMBLE));
    expected_bytes.push_back(int'(GMII_SFD));
    for (int i = 0; i < len; i++) begin
      int value = int'($urandom & 8'hFF);
      qph_dpi_tx_push_byte(tx, value, 1, 0);
      expected_bytes.push_back(value);
    end
  endtask

  task automatic test_link();
    int profile = PROFILE_IDEAL;
    real snr = 300.0;
    int cw_per_sb = 1;
    int blocks = 3;
    int do_switch = 0;
    int arm_set = -1;
    int blen;
    int delay, new_delay;
    int ffe[16], fb[16], new_ffe[16], new_fb[16];
    real adc_gain, new_gain;
    int tx, rx, chan;
    int info[TX_INFO];
    int fields[HDR_FIELDS];
    int stats[RX_STATS];
    int chan_stats[4];
    int frame[$];
    int frame_bad = 0;
    int frames = 0, failed = 0, headers = 0, armed = 0, skipped = 0;
    int dac_min = 0, dac_max = 0;
    int tx_phase = 0, rx_phase = 0, offset = 0;

    void'($value$plusargs("profile=%d", profile));
    void'($value$plusargs("snr=%f", snr));
    void'($value$plusargs("cw_per_sb=%d", cw_per_sb));
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("tx_phase=%d", tx_phase));
    void'($value$plusargs("rx_phase=%d", rx_phase));
    void'($value$plusargs("offset=%d", offset));
    do_switch = $test$plusargs("switch");
    if (!$value$plusargs("arm_set=%d", arm_set)) arm_set = -1;
    blen = int'(block_len(cw_per_sb));
    watchdog_limit = longint'(blocks) * blen + offset + 20000;

    void'(qph_chan_coef(profile, snr, delay, ffe, fb, adc_gain));
    void'(qph_chan_coef(profile, snr - 1.5, new_delay, new_ffe, new_fb, new_gain));
    $display("link: profile %0d, %s, %0d codewords a sub-block, %0d blocks, main-tap delay %0d", profile,
             snr >= 200.0 ? "no noise" : $sformatf("%0.2f dB", snr), cw_per_sb, blocks, delay);
    if (do_switch) $display("link: THP set 1 announced for block 1");
    if (rx_phase < 0)
      $display("link: transmitter phase %0d, receiver takes it from the header, block start after %0d samples",
               tx_phase, offset);
    tx = qph_dpi_tx_create(cw_per_sb, int'(PILOT_AMP_DEFAULT), int'(HDR_AMP_DEFAULT), int'(DATA_SCALE_UNIT), tx_phase,
                           0, fb);
    rx = qph_dpi_rx_create(cw_per_sb, int'(PILOT_AMP_DEFAULT), int'(HDR_AMP_DEFAULT), offset, rx_phase, delay, ffe,
                           fb);
    chan = qph_chan_create(profile, snr, int'($urandom), 0.0, 0.0);
    check(tx != 0 && rx != 0 && chan != 0, "instances created");
    qph_dpi_rx_trace(rx, TRACE_HDR);
    if (do_switch) qph_dpi_tx_announce(tx, 1, new_fb, 1);
    expected_bytes.delete();
    expected_length.delete();

    for (int n = 0; n < blocks * blen + offset; n++) begin
      int dac = 0;
      int adc, data, dv, er, blk_num, cw_num, fail, count, hdr_block, hdr_valid;

      // Line delay ahead of the first block
      if (n >= offset) begin
        while (qph_dpi_tx_queued(tx) < 64) push_frame(tx, 40);
        dac = qph_dpi_tx_pull(tx, info);
      end
      dac_min = dac < dac_min ? dac : dac_min;
      dac_max = dac > dac_max ? dac : dac_max;
      qph_chan_push(chan, dac);
      adc = qph_chan_pull(chan, 0, PGA_UNITY);
      qph_dpi_rx_push(rx, adc);

      while (qph_dpi_rx_pull_byte(rx, data, dv, er)) begin
        if (dv) begin
          frame.push_back(data);
          frame_bad |= er;
        end else if (frame.size() > 0) begin
          int len, same;

          // Frames sent before the receiver knows the phase are lost
          if (rx_phase < 0 && frames == 0) begin
            while (expected_length.size() > 1 && skipped < 64) begin
              int match = expected_length[0] == frame.size();
              for (int i = 0; i < frame.size() && match; i++) match = expected_bytes[i] == frame[i];
              if (match) break;
              len = expected_length.pop_front();
              for (int i = 0; i < len; i++) void'(expected_bytes.pop_front());
              skipped++;
            end
          end
          len = expected_length.pop_front();
          same = (len == frame.size()) && !frame_bad;
          for (int i = 0; i < len; i++) begin
            int value = expected_bytes.pop_front();
            if (same && value != frame[i]) same = 0;
          end
          check(same, $sformatf("frame %0d not intact (length %0d of %0d, bad %0d)", frames, frame.size(), len,
                                frame_bad));
          frames++;
          frame.delete();
          frame_bad = 0;
        end
      end

      while (qph_dpi_rx_pull_cw(rx, blk_num, cw_num, fail, count)) failed += fail;

      while (qph_dpi_rx_pull_hdr(rx, hdr_block, hdr_valid, fields)) begin
        int step = int'(phase65_step(cw_per_sb));
        headers++;
        check(hdr_valid != 0, $sformatf("header of block %0d not valid", hdr_block));
        check(fields[0] == int'(LS_DATA) && fields[1] == hdr_block &&
              fields[2] == (tx_phase + step * (hdr_block + 1)) % 65, $sformatf("header fields of block %0d", hdr_block));
        if (do_switch) begin
          check(fields[3] == (hdr_block >= 1) && fields[4] == 1 && fields[5] == (hdr_block == 0),
                $sformatf("THP set fields of block %0d", hdr_block));
          // Arm the new equalizer set once the partner's countdown is known
          if (hdr_block == 0 && !armed) begin
            qph_dpi_rx_arm(rx, 1, new_delay, new_ffe, new_fb);
            armed = 1;
          end
        end

        // Arm the running set again, which applies at once, or another set, which waits
        if (arm_set >= 0 && hdr_block == 0 && !armed) begin
          qph_dpi_rx_arm(rx, arm_set, delay, ffe, fb);
          armed = 1;
        end
      end
      @(posedge clk);
    end

    qph_dpi_rx_stats(rx, stats);
    qph_chan_stats(chan, chan_stats);
    $display("link: %0d frames, %0d codewords (%0d failed, %0d bits corrected), %0d headers, DAC %0d to %0d",
             frames, stats[0], stats[1], stats[2], headers, dac_min, dac_max);
    if (rx_phase < 0) $display("link: %0d frames lost before the phase was known", skipped);
    check(frames >= (blocks - (rx_phase < 0)) * (cw_per_sb == 1 ? 8 : 60), "too few frames");
    check(skipped < 64, "no frame matched after the phase was taken from the header");
    check(stats[1] == 0 && failed == 0, "failed codewords");
    check(stats[0] >= blocks * 28 * cw_per_sb - 1, "too few codewords");
    check(headers == blocks && stats[4] == 0 && stats[5] == 0, "headers or phase");
    check(stats[8] == (do_switch || arm_set == 0), $sformatf("equalizer switch count %0d", stats[8]));
    check(chan_stats[3] == 0 && chan_stats[2] == 0, "ADC clipping or late samples");
    check(dac_min >= -256 && dac_max <= 255, "DAC range");
    qph_dpi_tx_free(tx);
    qph_dpi_rx_free(rx);
    qph_chan_free(chan);
  endtask

  //--------------------------------------------------------------------------
  // Channel model: FIR, PGA, ADC, noise and sampling instants
  //--------------------------------------------------------------------------
  task automatic test_chan();
    real taps[64];
    int dac[4096];
    int stats[4];
    real gain = 0.9;

    $display("chan: ideal sampling against the symbol-spaced taps, PGA and ADC");
    for (int profile = 0; profile < 3; profile++) begin
      int count = qph_chan_taps(profile, taps);
      int chan = qph_chan_create_raw(profile, gain, 0.0, 1, 0.0, 0.0);
      int loud = qph_chan_create_raw(profile, gain, 0.0, 1, 0.0, 0.0);
      int late = qph_chan_create_raw(profile, gain, 0.0, 1, 1.0, 0.0);
      real sum = 0.0;
      for (int k = 0; k < count; k++) sum += taps[k];
      check(count > 0 && sum > 0.999 && sum < 1.001, $sformatf("profile %0d taps sum to %f", profile, sum));
      for (int n = 0; n < 4096; n++) begin
        real value = 0.0;
        real boosted;
        int adc, adc_loud;
        dac[n] = rand_range(-256, 255);
        for (int k = 0; k < count && k <= n; k++) value += taps[k] * dac[n-k];
        value *= gain;
        boosted = value * $pow(10.0, 24 * 0.25 / 20.0);
        qph_chan_push(chan, dac[n]);
        qph_chan_push(loud, dac[n]);
        qph_chan_push(late, dac[n]);
        adc = qph_chan_pull(chan, 0, PGA_UNITY);
        adc_loud = qph_chan_pull(loud, 0, PGA_UNITY + 24);
        check((value > 255.0 ? 255 : value) - adc <= 0.5 && adc - (value < -256.0 ? -256 : value) <= 0.5,
              $sformatf("profile %0d sample %0d: %0d for %f", profile, n, adc, value));
        check((boosted > 255.0 ? 255 : boosted) - adc_loud <= 0.5 &&
              adc_loud - (boosted < -256.0 ? -256 : boosted) <= 0.5, "PGA at +6 dB");
        if (n > 0) check(qph_chan_pull(late, 0, PGA_UNITY) == adc, "start phase of one symbol is a one-sample advance");
      end
      qph_chan_stats(loud, stats);
      check(stats[3] > 0, "no ADC saturation at +6 dB");
      qph_chan_free(chan);
      qph_chan_free(loud);
      qph_chan_free(late);
      @(posedge clk);
    end

    $display("chan: fractional phases keep the DC gain");
    for (int profile = 0; profile < 3; profile++) begin
      for (int step = 1; step < 16; step++) begin
        int chan = qph_chan_create_raw(profile, 1.0, 0.0, 1, step / 16.0, 0.0);
        int adc = 0;
        for (int n = 0; n < 64; n++) begin
          qph_chan_push(chan, 200);
          adc = qph_chan_pull(chan, 0, PGA_UNITY);
        end
        check(adc >= 196 && adc <= 204, $sformatf("profile %0d phase %0d/16: DC output %0d", profile, step, adc));
        qph_chan_free(chan);
      end
    end

    $display("chan: sampling instants follow the offset and the frequency word");
    begin
      int drift = qph_chan_create_raw(0, 1.0, 0.0, 1, 0.25, 100.0);
      int locked = qph_chan_create_raw(0, 1.0, 0.0, 1, 0.25, 100.0);
      int word = int'(100e-6 * 4294967296.0);
      for (int n = 0; n < 100000; n++) begin
        qph_chan_push(drift, 0);
        qph_chan_push(locked, 0);
        void'(qph_chan_pull(drift, 0, PGA_UNITY));
        void'(qph_chan_pull(locked, word, PGA_UNITY));
      end
      check(fabs(qph_chan_instant(drift) - (0.25 + 100000 * 1.0001)) < 1e-6, "instant with a 100 ppm offset");
      check(fabs(qph_chan_instant(locked) - 100000.25) < 1e-3, "positive word does not speed the receiver up");

      // Step the offset of the drifting channel to -100 ppm
      qph_chan_set_ppm(drift, -100.0);
      for (int n = 0; n < 100000; n++) begin
        qph_chan_push(drift, 0);
        void'(qph_chan_pull(drift, 0, PGA_UNITY));
      end
      check(fabs(qph_chan_instant(drift) - (0.25 + 100000 * 1.0001 + 100000 * 0.9999)) < 1e-6,
            "instant after a step of the offset");
      qph_chan_free(drift);
      qph_chan_free(locked);
    end

    $display("chan: noise at the slicer SNR");
    begin
      real sigma = qph_chan_noise_sigma(PROFILE_IDEAL, 20.0);
      real expected = $sqrt(256.0 / 3.0 / (2.0 * $pow(10.0, 2.0))) * 16.0;
      int chan = qph_chan_create_raw(PROFILE_IDEAL, 1.0, sigma, 7, 0.0, 0.0);
      real energy = 0.0;
      check(fabs(sigma - expected) < 1e-9 * expected, $sformatf("noise sigma %f, expected %f", sigma, expected));
      for (int n = 0; n < 20000; n++) begin
        int adc;
        qph_chan_push(chan, 0);
        adc = qph_chan_pull(chan, 0, PGA_UNITY);
        energy += real'(adc) * adc;
      end
      check(fabs($sqrt(energy / 20000) / sigma - 1.0) < 0.03, "measured noise");
      qph_chan_free(chan);
    end

    $display("chan: profile, gain, noise and silence changed mid-run");
    begin
      real taps_15m[64];
      real taps_50m[64];
      int count_15m = qph_chan_taps(PROFILE_15M, taps_15m);
      int count_50m = qph_chan_taps(PROFILE_50M, taps_50m);
      int chan = qph_chan_create_raw(PROFILE_15M, gain, 0.0, 3, 0.0, 0.0);
      int loud = qph_chan_create_raw(PROFILE_15M, gain, 0.0, 3, 0.0, 0.0);
      int mismatches = 0;
      int silent_nonzero = 0;
      real energy = 0.0;
      real sigma = qph_chan_noise_sigma(PROFILE_50M, 25.01);

      // Switch 15 m to 50 m at sample 2000, mute from 3000 and restore at 3500
      check(qph_chan_set_profile(chan, 7) < 0, "unknown profile accepted");
      for (int n = 0; n < 4096; n++) begin
        int adc;
        real value = 0.0;
        dac[n] = rand_range(-256, 255);
        if (n == 2000) begin
          check(qph_chan_set_profile(chan, PROFILE_50M) == 0, "profile change refused");
          check(qph_chan_change(loud, PROFILE_50M, 25.01) == 0, "profile change at an SNR refused");
        end
        if (n == 3000) qph_chan_mute(chan, 1);
        if (n == 3500) qph_chan_mute(chan, 0);
        qph_chan_push(chan, dac[n]);
        qph_chan_push(loud, dac[n]);
        adc = qph_chan_pull(chan, 0, PGA_UNITY);
        void'(qph_chan_pull(loud, 0, PGA_UNITY));
        if (n < 2000) begin
          for (int k = 0; k < count_15m && k <= n; k++) value += taps_15m[k] * dac[n-k];
        end else begin
          for (int k = 0; k < count_50m && k <= n; k++)
            if (n - k < 3000 || n - k >= 3500) value += taps_50m[k] * dac[n-k];
        end
        value *= gain;
        if (value > 255.0) value = 255.0;
        if (value < -256.0) value = -256.0;
        if (fabs(value - adc) > 0.5) mismatches++;
        if (n >= 3000 + count_50m && n < 3500 && adc != 0) silent_nonzero++;
      end
      check(mismatches == 0, $sformatf("%0d samples differ from the FIR of the profile in use", mismatches));
      check(silent_nonzero == 0, $sformatf("%0d samples of a silent line are not zero", silent_nonzero));
      qph_chan_free(chan);

      // The loud channel now has the noise of 50 m at 25.01 dB
      qph_chan_set_gain(loud, 1.0);
      for (int n = 0; n < 20000; n++) begin
        int adc;
        qph_chan_push(loud, 0);
        adc = qph_chan_pull(loud, 0, PGA_UNITY);
        if (n >= 64) energy += real'(adc) * adc;
      end
      check(fabs($sqrt(energy / (20000 - 64)) / sigma - 1.0) < 0.03, "noise after the change");
      qph_chan_set_noise(loud, 0.0);
      energy = 0.0;
      for (int n = 0; n < 1000; n++) begin
        qph_chan_push(loud, 0);
        energy += $pow(real'(qph_chan_pull(loud, 0, PGA_UNITY)), 2.0);
      end
      check(energy == 0.0, "noise left after it was removed");
      qph_chan_free(loud);
      check(fabs(qph_chan_pulse(PROFILE_50M, 3.0) - taps_50m[3]) < 1e-12, "pulse at an integer instant");
    end
  endtask

  //--------------------------------------------------------------------------
  // Timing reference against pilots sampled through the channel
  //--------------------------------------------------------------------------
  localparam int REF_GAP = 64;
  localparam int REF_PILOT_AMP = 128;

  // Mean pilot-aided error of the specification's formula on the ADC words of
  // a channel sampled at a fixed pulse position, over the 13 S2 pilots of a
  // number of blocks, with guard zeros or random DAC words in the gaps
  task automatic sampled_mean(int profile, int lag, real phase, bit with_data, int blocks, output real mean);
    int s2[2048];
    int pilots = blocks * 13;
    int sub_len = SMALL_LEN + REF_GAP;
    int total = (pilots + 1) * sub_len + 64;
    int dac[] = new[total];
    int adc[] = new[total];
    int stats[4];
    int chan = qph_chan_create_raw(profile, 0.9, 0.0, 7, phase - $floor(phase), 0.0);
    int shift = int'($floor(phase)) - lag;
    real sum = 0.0;

    spec_lfsr(S2_LFSR_LEN, S2_LFSR_TAP, int'(S2_LFSR_SEED), s2, 1664);

    // Build the line: gaps of data or zeros, each followed by one small sub-block
    for (int n = 0; n < total; n++) dac[n] = with_data ? rand_range(-256, 255) : 0;
    for (int k = 0; k < pilots; k++) begin
      int start = sub_len * k + REF_GAP;
      for (int i = 0; i < SMALL_LEN; i++) dac[start+i] = 0;
      for (int i = 0; i < 128; i++) dac[start+16+i] = s2[(k%13)*128+i] != 0 ? -REF_PILOT_AMP : REF_PILOT_AMP;
    end

    // Sample word n at instant n plus the fraction of the phase
    for (int n = 0; n < total; n++) begin
      qph_chan_push(chan, dac[n]);
      adc[n] = qph_chan_pull(chan, 0, PGA_UNITY);
    end
    qph_chan_stats(chan, stats);
    check(stats[3] == 0, $sformatf("profile %0d: %0d ADC words clipped", profile, stats[3]));
    qph_chan_free(chan);

    // Correlate each pilot at lags m - 1, m, m + 1 of the tags 16 + i + l
    for (int k = 0; k < pilots; k++) begin
      int start = sub_len * k + REF_GAP;
      longint h[3] = '{0, 0, 0};
      for (int l = 0; l < 3; l++) begin
        for (int i = 0; i < 128; i++) begin
          int word = adc[start+16+i+lag-1+l+shift];
          h[l] += s2[(k%13)*128+i] != 0 ? -word : word;
        end
      end
      check(h[1] > 0, $sformatf("profile %0d pilot %0d: main lag sum %0d", profile, k % 13, h[1]));
      sum += real'(h[0] - h[2]) / real'(h[1]);
    end
    mean = sum / real'(pilots);
  endtask

  task automatic test_timing_ref();
    int offsets[3] = '{-1638, 0, -819};

    $display("timing_ref: reference phase against S2 pilots sampled through the channel");
    for (int profile = 0; profile < 3; profile++) begin
      real taps[64];
      int count = qph_chan_taps(profile, taps);
      int lag = 0;
      real peak = -1.0;
      real peak_at = 0.0;
      real model_peak = qph_dpi_timing_pulse_max(profile);

      // Find the pulse maximum on a grid finer than the channel table
      for (int k = 1; k < count; k++) if (taps[k] > taps[lag]) lag = k;
      for (int n = 0; n < count * 1024; n++) begin
        real value = qph_chan_pulse(profile, real'(n) / 1024.0);
        if (value > peak) begin
          peak = value;
          peak_at = real'(n) / 1024.0;
        end
      end
      check(fabs(model_peak - peak_at) <= 1.0 / 512.0,
            $sformatf("profile %0d: pulse maximum %0.4f, the model gives %0.4f", profile, peak_at, model_peak));

      foreach (offsets[c]) begin
        real level = real'(offsets[c]) / 4096.0;
        real reference = qph_dpi_timing_reference(profile, offsets[c]);
        real early;
        real centre;
        real late;
        real noisy;
        real slope;
        if (reference != reference) begin
          check(0, $sformatf("profile %0d: no reference for offset %0d", profile, offsets[c]));
          continue;
        end
        check(fabs(reference - model_peak) <= 0.5,
              $sformatf("profile %0d offset %0d: reference %0.4f more than half a symbol from the pulse maximum",
                        profile, offsets[c], reference));

        // Read the sampled mean at the reference and 0.01 symbol to either side
        sampled_mean(profile, lag, reference - 0.01, 1'b0, 1, early);
        sampled_mean(profile, lag, reference, 1'b0, 1, centre);
        sampled_mean(profile, lag, reference + 0.01, 1'b0, 1, late);
        sampled_mean(profile, lag, reference, 1'b1, 20, noisy);
        slope = (late - early) / 0.02;
        $display("timing_ref: profile %0d offset %0d: reference %0.4f, pulse maximum %0.4f, static offset %0.4f symbol, sampled mean %0.5f (guard zeros), %0.5f (data), level %0.5f, slope %0.3f",
                 profile, offsets[c], reference, model_peak, reference - model_peak, centre, noisy, level,
                 slope);
        check(early < level && late > level,
              $sformatf("profile %0d offset %0d: sampled means %0.5f and %0.5f around the reference miss %0.5f",
                        profile, offsets[c], early, late, level));
        check(slope > 0.0 && fabs(centre - level) / slope < 0.001,
              $sformatf("profile %0d offset %0d: sampled mean %0.5f at the reference, %0.4f symbol from %0.5f",
                        profile, offsets[c], centre, (centre - level) / slope, level));
        check(slope > 0.0 && fabs(noisy - level) / slope < 0.005,
              $sformatf("profile %0d offset %0d: mean %0.5f with data in the gaps, %0.4f symbol from %0.5f",
                        profile, offsets[c], noisy, (noisy - level) / slope, level));
        check(fabs(qph_dpi_timing_pilot_mean(profile, reference) - level) < 1e-6,
              "pilot mean of the model at its own reference");
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Programs run from the testbench
  //--------------------------------------------------------------------------
  task automatic test_program(string command);
    int status;
    $display("run: %s", command);
    status = $system(command);
    check(status == 0, $sformatf("'%s' exited with status %0d", command, status));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "seq";
    $display("tb_model: test %s", test_name);
    @(posedge clk);
    case (test_name)
      "seq": test_seq();
      "bch": test_bch();
      "hdr": test_hdr();
      "pcs": begin
        test_pcs_corners();
        test_pcs();
      end
      "mlcc": test_mlcc();
      "thp": begin
        test_thp();
        test_tx_restart();
      end
      "link": test_link();
      "chan": test_chan();
      "timing_ref": test_timing_ref();
      "galois": test_program({"python3 dv/model/check_bch_galois.py --lib ", BUILD_DIR, "/model/libqph_model.so"});
      "cli": test_program({BUILD_DIR, "/model/qph_cli"});
      "cli_acq": test_program({BUILD_DIR, "/model/qph_cli --acq"});
      "cli_acq_reset": test_program({BUILD_DIR, "/model/qph_cli --acq --loop-reset"});
      default: check(0, {"unknown test ", test_name});
    endcase
    $display("tb_model: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
