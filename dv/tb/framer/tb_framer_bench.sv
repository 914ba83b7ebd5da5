// Framer bench for one block size

module tb_framer_bench #(
    parameter int unsigned CW_PER_SB = 1
) (
    input logic clk,
    input logic enable
);

  import qph_pkg::*;

  localparam int DataLen = int'(CW_PER_SB * CW_SYMS);
  localparam int SbLen = int'(SMALL_LEN) + DataLen;
  localparam int BlkLen = int'(NUM_SUBBLOCKS) * SbLen;
  localparam int Lead = int'(TX_DATA_LEAD);
  localparam int MaxBlocks = 64;
  localparam int HdrSyms = int'(NUM_PHS * HDR_CW_BITS);
  localparam int S2Syms = int'(NUM_S2 * PILOT_LEN);
  localparam logic [127:0] S1Spec = 128'h223ACE19F65F6B225219186168EDB517;

  // Framer ports
  logic rst_n;
  link_state_e state;
  test_mode_e mode;
  amp_t pilot_amp;
  amp_t hdr_amp;
  logic offer_valid;
  logic [3:0] offer_set;
  thp_set_t offer_taps;
  logic [7:0] link_quality;
  logic fallback_req;
  logic rx_up;
  logic thp_commit;
  logic [3:0] thp_commit_set;
  logic [3:0] countdown_len;
  logic [3:0] restart_set;
  logic req_valid;
  tx_req_t req;
  logic thp_valid;
  dac_word_t thp_dac;
  dac_word_t dac;
  logic blk_start;
  logic [15:0] blk_count;
  logic [3:0] tx_set;
  logic switch_pending;
  logic [3:0] countdown;
  logic commit_refused;
  logic commit_refused_clr;

  qph_tx_framer #(
      .CW_PER_SB(CW_PER_SB)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .state_i             (state),
      .test_mode_i         (mode),
      .pilot_amp_i         (pilot_amp),
      .hdr_amp_i           (hdr_amp),
      .offer_valid_i       (offer_valid),
      .offer_set_i         (offer_set),
      .offer_taps_i        (offer_taps),
      .link_quality_i      (link_quality),
      .fallback_req_i      (fallback_req),
      .rx_up_i             (rx_up),
      .thp_commit_i        (thp_commit),
      .thp_commit_set_i    (thp_commit_set),
      .countdown_len_i     (countdown_len),
      .restart_set_i       (restart_set),
      .req_valid_o         (req_valid),
      .req_o               (req),
      .thp_valid_i         (thp_valid),
      .thp_dac_i           (thp_dac),
      .dac_o               (dac),
      .blk_start_o         (blk_start),
      .blk_count_o         (blk_count),
      .tx_set_o            (tx_set),
      .switch_pending_o    (switch_pending),
      .countdown_o         (countdown),
      .commit_refused_o    (commit_refused),
      .commit_refused_clr_i(commit_refused_clr)
  );

  // Block vectors
  int num_blocks;
  int v_rst[MaxBlocks];
  int v_state[MaxBlocks];
  int v_mode[MaxBlocks];
  int v_pilot_amp[MaxBlocks];
  int v_hdr_amp[MaxBlocks];
  int v_offer_valid[MaxBlocks];
  int v_offer_set[MaxBlocks];
  int v_link_quality[MaxBlocks];
  int v_fallback_req[MaxBlocks];
  int v_rx_up[MaxBlocks];
  int v_commit[MaxBlocks];
  int v_commit_at_start[MaxBlocks];
  int v_commit_set[MaxBlocks];
  int v_commit_len[MaxBlocks];
  int v_clear[MaxBlocks];
  int v_restart_set[MaxBlocks];
  int v_tx_set[MaxBlocks];
  int v_switch[MaxBlocks];
  int v_countdown[MaxBlocks];
  int v_pending[MaxBlocks];
  int v_refused[MaxBlocks];
  logic [NUM_TAPS*THP_TAP_W-1:0] v_taps[MaxBlocks];
  logic [HdrSyms-1:0] v_header[MaxBlocks];

  // Reference sequences
  logic s1_ref[PILOT_LEN];
  logic s2_ref[S2Syms];

  // Stand-in for the encoder and THP
  logic line_valid[Lead];
  tx_req_t line_req[Lead];

  // Check state
  int errors;
  longint checks;
  longint header_checks;
  int pam2_count;
  logic pam2_hist[$];

  function automatic void lfsr_run(input logic [24:0] seed, input int length, input int tap,
                                   input int count, ref logic bits[]);
    logic reg_bits [25];
    logic feedback;
    for (int i = 0; i < length; i++) reg_bits[i] = seed[length-1-i];
    bits = new[count];
    for (int n = 0; n < count; n++) begin
      bits[n]  = reg_bits[0];
      feedback = reg_bits[tap-1] ^ reg_bits[length-1];
      for (int i = length - 1; i > 0; i--) reg_bits[i] = reg_bits[i-1];
      reg_bits[0] = feedback;
    end
  endfunction

  // Recognizable THP word for a data symbol
  function automatic dac_word_t data_word(int sb, int cw, int cw_sym);
    return dac_word_t'((sb * 37 + cw * 101 + cw_sym * 7 + 5) % 511 - 255);
  endfunction

  // Level of a PAM2 symbol, saturated the way the DAC range demands
  function automatic int level(logic bit_value, int amp);
    if (bit_value) return (amp > 256) ? -256 : -amp;
    return (amp > 255) ? 255 : amp;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
    if (errors >= 10) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  task automatic load_vectors(string path);
    int fd;
    int count;
    int f[21];
    logic [NUM_TAPS*THP_TAP_W-1:0] taps;
    logic [HdrSyms-1:0] header;
    string title;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $display("TEST FAILED");
      $fatal(1, "no vectors");
    end
    num_blocks = 0;

    // Skip the generator's title line
    void'($fgets(title, fd));
    while (!$feof(
        fd
    ) && num_blocks < MaxBlocks) begin
      count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10],
          f[11],
          f[12],
          f[13],
          f[14],
          f[15],
          f[16],
          f[17],
          f[18],
          f[19],
          f[20],
          taps,
          header
      );
      if (count != 23) break;
      v_rst[num_blocks] = f[0];
      v_state[num_blocks] = f[1];
      v_mode[num_blocks] = f[2];
      v_pilot_amp[num_blocks] = f[3];
      v_hdr_amp[num_blocks] = f[4];
      v_offer_valid[num_blocks] = f[5];
      v_offer_set[num_blocks] = f[6];
      v_link_quality[num_blocks] = f[7];
      v_fallback_req[num_blocks] = f[8];
      v_rx_up[num_blocks] = f[9];
      v_commit[num_blocks] = f[10];
      v_commit_at_start[num_blocks] = f[11];
      v_commit_set[num_blocks] = f[12];
      v_commit_len[num_blocks] = f[13];
      v_clear[num_blocks] = f[14];
      v_restart_set[num_blocks] = f[15];
      v_tx_set[num_blocks] = f[16];
      v_switch[num_blocks] = f[17];
      v_countdown[num_blocks] = f[18];
      v_pending[num_blocks] = f[19];
      v_refused[num_blocks] = f[20];
      v_taps[num_blocks] = taps;
      v_header[num_blocks] = header;
      num_blocks++;
    end
    $fclose(fd);
    if (num_blocks < 2) begin
      $display("ERROR: %s holds %0d blocks", path, num_blocks);
      $display("TEST FAILED");
      $fatal(1, "no vectors");
    end
    $display("loaded %0d blocks from %s", num_blocks, path);
  endtask

  // Present the inputs that the next block start samples
  task automatic apply_block(int b);
    state = link_state_e'(v_state[b]);
    mode = test_mode_e'(v_mode[b]);
    pilot_amp = amp_t'(v_pilot_amp[b]);
    hdr_amp = amp_t'(v_hdr_amp[b]);
    offer_valid = v_offer_valid[b][0];
    offer_set = v_offer_set[b][3:0];
    offer_taps = v_taps[b];
    link_quality = v_link_quality[b][7:0];
    fallback_req = v_fallback_req[b][0];
    rx_up = v_rx_up[b][0];
    restart_set = v_restart_set[b][3:0];
  endtask

  task automatic drive_commit(int b);
    thp_commit = 1'b1;
    thp_commit_set = v_commit_set[b][3:0];
    countdown_len = v_commit_len[b][3:0];
  endtask

  // Expected DAC word at position p of block b, or a PAM2 test-mode symbol
  task automatic check_dac(int b, int p, bit pam2_entry);
    int   sb;
    int   r;
    int   expected;
    bit   small_on;
    bit   data_on;
    int   bit_index;
    logic bit_value;
    sb = p / SbLen;
    r = p % SbLen;
    small_on = v_mode[b] != int'(TM_S1_ONLY) && v_state[b] >= 1 && v_state[b] <= 3;
    data_on = v_mode[b] == int'(TM_PAM16) || (v_mode[b] == int'(TM_NORMAL) && v_state[b] == 3);
    checks++;
    if (v_mode[b] == int'(TM_ZEROS)) begin
      if (dac != 0) fail($sformatf("block %0d pos %0d: %0d in the zeros mode", b, p, dac));
      return;
    end
    if (v_mode[b] == int'(TM_PAM2)) begin
      bit_value = dac < 0;
      if (int'(dac) != level(bit_value, v_pilot_amp[b])) begin
        fail($sformatf("block %0d pos %0d: PAM2 level %0d", b, p, dac));
      end
      if (pam2_entry && p == 0) return;
      if (pam2_count < int'(PILOT_LEN) && bit_value != s1_ref[pam2_count]) begin
        fail($sformatf("block %0d pos %0d: PAM2 bit %0d differs from S1", b, p, pam2_count));
      end
      if (pam2_hist.size() >= 25 && bit_value != (pam2_hist[pam2_hist.size()-22] ^
                                                   pam2_hist[pam2_hist.size()-25])) begin
        fail($sformatf("block %0d pos %0d: PAM2 sequence breaks the S1 recurrence", b, p));
      end
      pam2_hist.push_back(bit_value);
      if (pam2_hist.size() > 25) void'(pam2_hist.pop_front());
      pam2_count++;
      return;
    end
    expected = 0;
    if (r < int'(SMALL_LEN)) begin
      if (r >= int'(GUARD_LEN) && r < int'(GUARD_LEN + PILOT_LEN)) begin
        bit_index = r - int'(GUARD_LEN);
        if (sb == 0) begin
          expected = level(s1_ref[bit_index], v_pilot_amp[b]);
        end else if (sb % 2 == 1 && small_on) begin
          bit_value = v_header[b][HdrSyms-1-((sb/2)*int'(HDR_CW_BITS)+bit_index)];
          expected  = level(bit_value, v_hdr_amp[b]);
          header_checks++;
        end else if (sb % 2 == 0 && small_on) begin
          expected = level(s2_ref[(sb/2-1)*int'(PILOT_LEN)+bit_index], v_pilot_amp[b]);
        end
      end
    end else if (data_on) begin
      expected = int'(data_word(sb, (r - int'(SMALL_LEN)) / int'(CW_SYMS),
                                (r - int'(SMALL_LEN)) % int'(CW_SYMS)));
    end
    if (int'(dac) != expected) begin
      fail($sformatf(
           "block %0d pos %0d (sub-block %0d symbol %0d): DAC %0d, expected %0d",
           b,
           p,
           sb,
           r,
           dac,
           expected
           ));
    end
  endtask

  // Expected request for the slot TX_DATA_LEAD + 1 positions ahead
  task automatic check_request(int b, int p);
    int q;
    int sb;
    int r;
    int d;
    tx_req_t expected;
    bit is_data;
    q = p + Lead + 1;
    is_data = 0;
    expected = '0;
    if (q < BlkLen) begin
      sb = q / SbLen;
      r  = q % SbLen;
      if (r >= int'(SMALL_LEN)) begin
        d = r - int'(SMALL_LEN);
        is_data = 1;
        expected.sb_index = 5'(sb);
        expected.cw = 3'(d / int'(CW_SYMS));
        expected.cw_sym = 10'(d % int'(CW_SYMS));
        expected.cw_first = expected.cw_sym == 0;
        expected.sb_first = d == 0;
        expected.blk_first = d == 0 && sb == 0;
        expected.tap_switch = expected.blk_first && v_switch[b] != 0;
      end
    end
    if (req_valid != is_data) begin
      fail($sformatf("block %0d pos %0d: request valid %0d, expected %0d", b, p, req_valid, is_data
           ));
    end else if (is_data && req != expected) begin
      fail($sformatf("block %0d pos %0d: request %h, expected %h", b, p, req, expected));
    end
  endtask

  initial begin
    string path;
    int max_cycles;
    int n;
    int b;
    int base;
    int p;
    int reset_len;
    bit pam2_entry;
    logic bits[];

    rst_n = 1'b0;
    state = LS_S1_ONLY;
    mode = TM_NORMAL;
    pilot_amp = '0;
    hdr_amp = '0;
    offer_valid = 1'b0;
    offer_set = '0;
    offer_taps = '0;
    link_quality = '0;
    fallback_req = 1'b0;
    rx_up = 1'b0;
    thp_commit = 1'b0;
    thp_commit_set = '0;
    countdown_len = '0;
    restart_set = '0;
    thp_valid = 1'b0;
    thp_dac = '0;
    commit_refused_clr = 1'b0;
    errors = 0;
    checks = 0;
    header_checks = 0;
    for (int i = 0; i < Lead; i++) begin
      line_valid[i] = 1'b0;
      line_req[i]   = '0;
    end

    wait (enable);
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("ERROR: +vectors=FILE missing");
      $display("TEST FAILED");
      $fatal(1, "no vectors");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000_000;
    $display("framer bench: CW_PER_SB %0d, block %0d symbols", CW_PER_SB, BlkLen);

    // Build the reference sequences and check S1 against the specification
    lfsr_run(S1_LFSR_SEED, S1_LFSR_LEN, S1_LFSR_TAP, PILOT_LEN, bits);
    for (int i = 0; i < int'(PILOT_LEN); i++) begin
      s1_ref[i] = bits[i];
      if (bits[i] != S1Spec[127-i]) fail($sformatf("reference S1 bit %0d", i));
    end
    lfsr_run(S2_LFSR_SEED, S2_LFSR_LEN, S2_LFSR_TAP, S2Syms, bits);
    for (int i = 0; i < S2Syms; i++) s2_ref[i] = bits[i];

    load_vectors(path);

    // Start from reset with block 0 on the inputs
    repeat (5) @(negedge clk);
    apply_block(0);
    if (v_commit[0] != 0 && v_commit_at_start[0] != 0) drive_commit(0);
    rst_n = 1'b1;
    n = -1;
    base = 0;
    b = 0;
    pam2_entry = 0;
    pam2_count = 0;

    forever begin
      @(negedge clk);
      n++;
      p = n % BlkLen;
      b = base + n / BlkLen;
      if (n >= max_cycles) begin
        $display("ERROR: watchdog after %0d cycles", n);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end

      // Release one-cycle pulses
      thp_commit = 1'b0;
      commit_refused_clr = 1'b0;

      // Answer each request exactly TX_DATA_LEAD cycles later
      thp_valid = line_valid[Lead-1];
      thp_dac = line_valid[Lead-1] ?
          data_word(int'(line_req[Lead-1].sb_index), int'(line_req[Lead-1].cw),
                    int'(line_req[Lead-1].cw_sym)) : '0;
      for (int i = Lead - 1; i > 0; i--) begin
        line_valid[i] = line_valid[i-1];
        line_req[i]   = line_req[i-1];
      end
      line_valid[0] = req_valid;
      line_req[0]   = req;

      // Track entry into the PAM2 test mode
      if (p == 0) begin
        pam2_entry = v_mode[b] == int'(TM_PAM2) && (b == base || v_mode[b-1] != int'(TM_PAM2));
        if (pam2_entry) begin
          pam2_count = 0;
          pam2_hist.delete();
        end
      end

      // Check every output of the cycle
      if (blk_start != (p == 0))
        fail($sformatf("block %0d pos %0d: blk_start_o %0d", b, p, blk_start));
      check_dac(b, p, pam2_entry);
      check_request(b, p);
      if (int'(tx_set) != v_tx_set[b]) begin
        fail($sformatf("block %0d pos %0d: tx_set_o %0d, expected %0d", b, p, tx_set, v_tx_set[b]));
      end
      if (int'(countdown) != v_countdown[b]) begin
        fail($sformatf(
             "block %0d pos %0d: countdown_o %0d, expected %0d", b, p, countdown, v_countdown[b]));
      end
      if (int'(blk_count) != ((b - base) & 16'hFFFF)) begin
        fail($sformatf("block %0d pos %0d: blk_count_o %0d", b, p, blk_count));
      end

      // Make this block's commit and clear
      if (p == BlkLen / 2 && v_commit[b] != 0 && v_commit_at_start[b] == 0) drive_commit(b);
      if (p == BlkLen * 3 / 4 && v_clear[b] != 0) commit_refused_clr = 1'b1;

      // Set up the next block
      if (p == 0 && b + 1 < num_blocks) apply_block(b + 1);
      if (p == BlkLen - 1) begin
        if (int'(switch_pending) != v_pending[b] || int'(commit_refused) != v_refused[b]) begin
          fail($sformatf(
               "block %0d end: pending %0d refused %0d, expected %0d %0d",
               b,
               switch_pending,
               commit_refused,
               v_pending[b],
               v_refused[b]
               ));
        end
        $display(
            "block %0d done: state %0d mode %0d tx_set %0d countdown %0d, %0d symbols and %0d header symbols checked, %0d errors",
            b, v_state[b], v_mode[b], tx_set, countdown, checks, header_checks, errors);
        if (b + 1 >= num_blocks) break;
        if (v_rst[b+1] == 0 && v_commit[b+1] != 0 && v_commit_at_start[b+1] != 0) begin
          drive_commit(b + 1);
        end
      end

      // Reset late in the block, then start the next block in the first cycle after it
      if (p == BlkLen * 7 / 8 && b + 1 < num_blocks && v_rst[b+1] != 0) begin
        reset_len = 1 + $urandom_range(40);
        $display("block %0d: reset for %0d cycles at pos %0d", b, reset_len, p);
        rst_n = 1'b0;
        for (int i = 0; i < Lead; i++) line_valid[i] = 1'b0;
        thp_valid = 1'b0;
        repeat (reset_len) begin
          @(negedge clk);
          if (dac != 0 || req_valid || blk_start) fail("outputs active in reset");
        end
        apply_block(b + 1);
        if (v_commit[b+1] != 0 && v_commit_at_start[b+1] != 0) drive_commit(b + 1);
        rst_n = 1'b1;
        base = b + 1;
        n = -1;
      end
    end

    if (header_checks == 0 || checks < longint'(BlkLen)) fail("nothing was checked");
    $display("%0d symbols checked, %0d of them header symbols", checks, header_checks);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
