// Level-2 detector and receive PCS unit testbench

module tb_msd2 #(
    parameter int CW_PER_SB = 8
);
  import qph_pkg::*;
  import qph_model_dpi::*;
  import tb_msd2_pkg::*;

  localparam int CW_PER_BLOCK = 28 * CW_PER_SB;
  localparam int CW_CYCLES = 988;
  localparam int SMALL_CYCLES = 160;
  localparam int BLOCK_PHASE_STEP = (CW_PER_BLOCK * CW_BITS) % BLK_BITS;
  localparam int HEADER_CW = 200;
  localparam int EBUF_ENTRIES = 64;
  localparam int MAX_MESSAGES = 20;
  localparam int RESET_CYCLES = 20;
  localparam real RX_PERIOD_PS = 1.0e6 / 325.0;
  localparam real CLIENT_PERIOD_PS = 8000.0;

  // A frame cut by a failed codeword leaves the client port within this time
  // of the codeword's first point, the longest buffer latency with margin
  localparam real CUT_END_PS = 1300.0 * RX_PERIOD_PS;

  typedef enum int {
    MARK_FAIL,
    MARK_LENIENT
  } mark_e;

  // Case settings
  string test;
  int unsigned seed;
  int client_ppm;
  int start_cw;
  int last_cw;
  int slip_block;
  int slip_phase;
  int rx_reset_cw;
  int client_reset_cw;
  bit check_gaps;
  bit check_ppm;
  bit expect_fail_marks;
  bit xrun;
  int overflow_events = 0;

  // Clocks and resets
  logic clk_rx = 1'b0;
  logic clk_client = 1'b0;
  logic rst_rx_n = 1'b0;
  logic rst_client_n = 1'b0;
  real client_half_ps;

  // Decoder and level-2 buffer side
  logic dec_valid;
  logic [3:0] dec_bits;
  logic dec_first;
  logic dec_last;
  logic dec_fail;
  logic [4:0] dec_count;
  cw_tag_t dec_tag;
  logic [1:0] dec_slot;
  logic dec_cut = 1'b0;
  logic l2_rd_en;
  logic [1:0] l2_rd_slot;
  logic [8:0] l2_rd_point;
  l2_point_t l2_rd_data;
  logic phase_valid;
  logic [6:0] phase65;

  // Client side and status
  logic [7:0] gmii_rxd;
  logic gmii_rx_dv;
  logic gmii_rx_er;
  logic phase_locked;
  logic [31:0] cw_fail_count;
  logic [31:0] bits_corrected_count;
  logic [31:0] blk_err_count;
  logic [31:0] phase_mismatch_count;
  logic [6:0] ebuf_fill_sample;
  logic [31:0] idle_insert_count;
  logic [31:0] idle_delete_count;
  logic [31:0] ebuf_bad_frame_count;

  // Model state
  Rng rng;
  LineGen line;
  Scrambler scr;
  int phase_of_block[int];
  int cw_blk_lo[int];
  int cw_blk_hi[int];
  real blk_done_ps[longint];
  int lenient_lo[$];
  int lenient_hi[$];
  real fc_ok_lo[$];
  real fc_ok_hi[$];
  int errors = 0;
  longint cycle = 0;
  longint max_cycles;

  // Expected counters
  int failed_cw = 0;
  longint corrected_bits = 0;
  int quiet_fc_blocks = 0;
  int quiet_fail_cw[$];
  int spill_fail_cw[$];
  bit random_fails;
  bit blk_forced[longint];
  bit blk_failed[longint];

  // Runs of failed codewords: first and last codeword, the frame open at the
  // first failed block, and when that frame left the client port
  int run_first[$];
  int run_last[$];
  real run_start_ps[int];
  int cut_seq[int];
  real cut_end_ps[int];
  bit good_seqs[int];
  bit check_blocks;
  longint probe_blk = 1;
  longint slip_skip_blk = -1;
  int probe_count = 0;

  // Codeword being fed
  int feed_cw = -1;
  int feed_pt = 0;
  int next_cw;
  longint next_start;
  bit [3:0] feed_l1[CW_POINT_COUNT];
  bit feed_fail;
  int feed_count;
  l2_point_t l2_mem[3][CW_POINT_COUNT];
  logic rq_valid;
  logic [1:0] rq_slot;
  logic [8:0] rq_point;
  bit rx_in_reset = 1'b0;
  int rx_reset_left = 0;

  // Breaks in block timing: the codeword where each one falls and how its mark comes
  int break_cws[$];
  bit break_with_last[$];
  int breaks_done = 0;
  bit ever_locked = 1'b0;
  longint floor_watch_from = 0;
  int fill_min = 1000;
  int fill_max = -1;
  int sample_min = 1000;
  int sample_max = -1;

  // Receiver side of the scoreboard
  bit in_rx_frame = 1'b0;
  byte unsigned rx_bytes[$];
  bit rx_bad;
  real rx_first_ps;
  int last_seq = -1;
  int good_frames = 0;
  int bad_frames = 0;
  int fc_bytes = 0;
  int fc_bytes_free = 0;
  int gap_len = 0;
  bit gap_clean = 1'b0;
  int min_gap = 1000;
  real lat_min_ps = 1.0e18;
  real lat_max_ps = 0.0;
  longint client_cycle = 0;
  int client_reset_left = 0;
  logic client_stop = 1'b0;
  bit stop_ahead = 1'b0;
  int stop_left = 0;
  bit reset_now;
  real idle_check_until_ps = 0.0;
  real idle_check_from_ps = 0.0;

  // Link down while block timing stays: the codeword where it falls, the
  // codeword that comes back with the link, and the client port bound
  localparam real DOWN_END_PS = 10.0e6;
  logic dec_ignore = 1'b0;
  int down_cw = -1;
  int up_cw = -1;
  real down_ps = -1.0;
  real up_ps = -1.0;
  real down_last_ps = -1.0;
  int down_open_bytes = 0;

  qph_msd2 #(
      .CW_PER_SB(CW_PER_SB)
  ) dut (
      .clk_rx_i              (clk_rx),
      .rst_rx_ni             (rst_rx_n),
      .clk_client_i          (clk_client),
      .rst_client_ni         (rst_client_n),
      .client_stop_i         (client_stop),
      .dec_valid_i           (dec_valid),
      .dec_bits_i            (dec_bits),
      .dec_first_i           (dec_first),
      .dec_last_i            (dec_last),
      .dec_fail_i            (dec_fail),
      .dec_ignore_i          (dec_ignore),
      .dec_count_i           (dec_count),
      .dec_tag_i             (dec_tag),
      .dec_slot_i            (dec_slot),
      .dec_cut_i             (dec_cut),
      .l2_rd_en_o            (l2_rd_en),
      .l2_rd_slot_o          (l2_rd_slot),
      .l2_rd_point_o         (l2_rd_point),
      .l2_rd_data_i          (l2_rd_data),
      .phase_valid_i         (phase_valid),
      .phase65_i             (phase65),
      .gmii_rxd_o            (gmii_rxd),
      .gmii_rx_dv_o          (gmii_rx_dv),
      .gmii_rx_er_o          (gmii_rx_er),
      .phase_locked_o        (phase_locked),
      .cw_fail_count_o       (cw_fail_count),
      .bits_corrected_count_o(bits_corrected_count),
      .blk_err_count_o       (blk_err_count),
      .phase_mismatch_count_o(phase_mismatch_count),
      .ebuf_fill_sample_o    (ebuf_fill_sample),
      .idle_insert_count_o   (idle_insert_count),
      .idle_delete_count_o   (idle_delete_count),
      .ebuf_bad_frame_count_o(ebuf_bad_frame_count)
  );

  always #(RX_PERIOD_PS / 2.0) clk_rx = !clk_rx;
  always #(client_half_ps) clk_client = !clk_client;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_MESSAGES) $display("ERROR at %0t ps: %s", $realtime, text);
  endfunction

  // Codeword schedule
  function automatic int cw_gap_after(int cw);
    return ((cw + 1) % CW_PER_SB == 0) ? CW_CYCLES + SMALL_CYCLES : CW_CYCLES;
  endfunction

  function automatic bit is_lenient(int cw);
    foreach (lenient_lo[i]) begin
      if (cw >= lenient_lo[i] && cw <= lenient_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void allow_fc(real lo_ps, real hi_ps);
    fc_ok_lo.push_back(lo_ps);
    fc_ok_hi.push_back(hi_ps);
  endfunction

  // Time to feed a number of codewords, at least
  function automatic real cw_time_ps(int count);
    return real'(count) * real'(CW_CYCLES + SMALL_CYCLES / CW_PER_SB) * RX_PERIOD_PS;
  endfunction

  function automatic bit same_bytes(const ref byte unsigned a[$], const ref byte unsigned b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit fc_allowed(real t);
    foreach (fc_ok_lo[i]) begin
      if (t >= fc_ok_lo[i] && t <= fc_ok_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Note what a damaged codeword does to the frames whose blocks it touches
  function automatic void mark_blocks(int lo, int hi, mark_e kind);
    for (int m = lo; m <= hi; m++) begin
      if (line.blk_owner.exists(m) && line.blk_owner[m] >= 0) begin
        Frame f;
        f = line.frames[line.blk_owner[m]];
        f.may_drop = 1'b1;
        f.may_bad = 1'b1;
        if (kind == MARK_FAIL) f.may_good = 1'b0;
      end
    end
  endfunction

  function automatic void mark_lenient(int lo, int hi);
    lenient_lo.push_back(lo);
    lenient_hi.push_back(hi);
    for (int cw = lo; cw <= hi; cw++) begin
      if (cw_blk_lo.exists(cw)) mark_blocks(cw_blk_lo[cw], cw_blk_hi[cw], MARK_LENIENT);
    end
  endfunction

  function automatic bit fail_this_cw(int cw);
    if (!expect_fail_marks) return 1'b0;
    foreach (quiet_fail_cw[i]) if (quiet_fail_cw[i] == cw) return 1'b1;
    foreach (spill_fail_cw[i]) if (spill_fail_cw[i] == cw) return 1'b1;
    foreach (run_first[i]) if (cw >= run_first[i] && cw <= run_last[i]) return 1'b1;
    return random_fails && cw >= 20 && cw <= last_cw - 12 && rng.chance(6);
  endfunction

  // Offset of a received point from its constellation point, drawn so that
  // the specification's detection still gives the sent bits; a third of the
  // points sit on or next to a decision boundary
  function automatic void place_point(int x0, int x1, int u0, int u1, bit [2:0] l2, output int q0,
                                      output int q1);
    int d0;
    int d1;
    for (int attempt = 0; attempt < 16; attempt++) begin
      case (rng.range(
          0, 5
      ))
        0, 1, 2: begin
          d0 = rng.range(-48, 48);
          d1 = rng.range(-48, 48);
        end
        3: begin
          d0 = rng.range(-256, 256);
          d1 = 256 - (d0 < 0 ? -d0 : d0) + rng.range(-1, 0);
          if (rng.chance(50)) d1 = -d1;
          if (rng.chance(50)) begin
            int swap;
            swap = d0;
            d0   = d1;
            d1   = swap;
          end
        end
        4: begin
          d0 = rng.chance(50) ? 128 : -128;
          d1 = rng.range(-127, 127);
          if (rng.chance(50)) begin
            int swap;
            swap = d0;
            d0   = d1;
            d1   = swap;
          end
        end
        default: begin
          d0 = rng.range(-255, 255);
          d1 = rng.range(-255, 255);
        end
      endcase
      q0 = wrap_q(32 * x0 + d0);
      q1 = wrap_q(32 * x1 + d1);
      if (l2_detect(q0, q1, u0, u1) == l2) return;
    end
    q0 = wrap_q(32 * x0);
    q1 = wrap_q(32 * x1);
  endfunction

  // Build one codeword from the line: descramble order, level split, points
  function automatic void build_cw(int cw, bit fed, real start_ps);
    int blk_in_line;
    int lo;
    int hi;
    bit fail_cw;
    bit [2:0] l2;
    bit [3:0] l1;
    longint m;
    int pos;
    blk_in_line = cw / CW_PER_BLOCK;
    if (cw % CW_PER_BLOCK == 0) begin
      scr.restart();
      // The receiver drops the block cut by the phase jump and flags the
      // first block of the new phase, which repeats bits from before it
      if (blk_in_line == slip_block) begin
        longint first_new;
        line.fill_bits(1);
        first_new = line.bit_blk[0];
        if (line.bit_pos[0] != 0) begin
          slip_skip_blk = first_new;
          first_new++;
        end
        blk_forced[first_new] = 1'b1;
        mark_blocks(int'(line.bit_blk[0]) - 1, int'(first_new), MARK_FAIL);
        $display("phase jump cuts block %0d, owned by frame %0d", line.bit_blk[0],
                 line.blk_owner[line.bit_blk[0]]);
      end
      if (blk_in_line == 0 || blk_in_line == slip_block) line.reframe(phase_of_block[blk_in_line]);
    end
    lo = -1;
    hi = -1;
    fail_cw = fed && fail_this_cw(cw);
    for (int k = 0; k < CW_POINT_COUNT; k++) begin
      int u0;
      int u1;
      int w0;
      int w1;
      int q0;
      int q1;
      for (int i = 0; i < 7; i++) begin
        bit b;
        if (k >= INFO_POINT_COUNT && i < 4) begin
          l1[i] = rng.next() % 2;
          continue;
        end
        b = line.pop_bit(m, pos) ^ scr.step();
        if (lo < 0) lo = int'(m);
        hi = int'(m);
        if (pos == BLK_BITS - 1 && fed) blk_done_ps[m] = start_ps + real'(k) * RX_PERIOD_PS;
        if (i < 4) l1[i] = b;
        else l2[i-4] = b;
      end
      u0 = gray_coord(l1[0], l1[1]);
      u1 = gray_coord(l1[2], l1[3]);
      l2_coords(l2, w0, w1);
      place_point(u0 + w0, u1 + w1, u0, u1, l2, q0, q1);
      l2_mem[cw%3][k].c0 = 10'(q0);
      l2_mem[cw%3][k].c1 = 10'(q1);
      feed_l1[k] = l1;
    end
    cw_blk_lo[cw] = lo;
    cw_blk_hi[cw] = hi;
    feed_fail = fail_cw;
    feed_count = fail_cw ? rng.range(0, 31) : rng.range(0, 28);
    if (fail_cw) begin
      repeat (40) begin
        int k;
        int b;
        k = rng.range(0, CW_POINT_COUNT - 1);
        b = rng.range(0, 3);
        feed_l1[k][b] = !feed_l1[k][b];
      end
      mark_blocks(lo, hi, MARK_FAIL);
      for (int m = lo; m <= hi; m++) begin
        blk_forced[m] = 1'b1;
        blk_failed[m] = 1'b1;
      end
      foreach (run_first[i]) begin
        if (cw != run_first[i]) continue;
        run_start_ps[i] = start_ps;
        if (line.blk_owner[lo] >= 0 && line.frames[line.blk_owner[lo]].start_blk < lo) begin
          cut_seq[i] = line.blk_owner[lo];
        end
      end
      foreach (quiet_fail_cw[i]) if (quiet_fail_cw[i] == cw) quiet_fc_blocks += hi - lo + 1;
    end
    if (!fed || is_lenient(cw)) mark_blocks(lo, hi, MARK_LENIENT);
    if (fed) begin
      if (fail_cw) failed_cw++;
      else corrected_bits += feed_count;
    end
  endfunction

  // Feed the decoder stream and answer level-2 reads
  always @(posedge clk_rx) begin
    cycle++;
    if (cycle == RESET_CYCLES) rst_rx_n <= 1'b1;
    dec_valid <= 1'b0;
    dec_first <= 1'b0;
    dec_last <= 1'b0;
    dec_bits <= 4'(rng.next());
    dec_fail <= 1'bx;
    dec_count <= 5'bx;
    dec_tag <= 'x;
    dec_slot <= 2'bx;
    dec_cut <= 1'b0;
    phase_valid <= 1'b0;

    // A header ahead of the first block gives its phase at once
    if (cycle == RESET_CYCLES + 10 && start_cw == 0) begin
      phase_valid <= 1'b1;
      phase65 <= 7'(phase_of_block[0]);
    end

    // Answer exactly two cycles after the request, with noise otherwise
    if (rq_valid) l2_rd_data <= l2_mem[rq_slot][rq_point];
    else l2_rd_data <= l2_point_t'(rng.next());
    rq_valid <= l2_rd_en && rst_rx_n;
    rq_slot  <= l2_rd_slot;
    rq_point <= l2_rd_point;

    // Reset the rx side alone in mid-codeword
    if (!rx_in_reset && rx_reset_cw >= 0 && feed_cw == rx_reset_cw && feed_pt == 250) begin
      int lock_cw;
      $display("rx reset at cycle %0d in codeword %0d", cycle, feed_cw);
      rst_rx_n <= 1'b0;
      rx_in_reset = 1'b1;
      rx_reset_left = 40;
      lock_cw = (feed_cw / CW_PER_BLOCK + 1) * CW_PER_BLOCK;

      // The writer may miss the first sub-block while the buffer comes up
      mark_lenient(feed_cw - 3, lock_cw + CW_PER_SB);
      allow_fc($realtime, $realtime + cw_time_ps(lock_cw - feed_cw + 16));
      idle_check_from_ps = $realtime + 40.0 * CLIENT_PERIOD_PS;
      idle_check_until_ps = $realtime + real'(lock_cw - feed_cw - 1) * real'(CW_CYCLES) * RX_PERIOD_PS;
      feed_cw = -1;
      rq_valid <= 1'b0;
      floor_watch_from = 0;
    end else if (rx_in_reset) begin
      rx_reset_left--;
      if (rx_reset_left == 0) begin
        int block_now;
        rst_rx_n <= 1'b1;
        rx_in_reset = 1'b0;
        while (next_start < cycle) begin
          build_cw(next_cw, 1'b0, 0.0);
          next_start += cw_gap_after(next_cw);
          next_cw++;
        end
        next_start = cycle;
        block_now  = (next_cw + CW_PER_BLOCK - 1) / CW_PER_BLOCK;
        phase_valid <= 1'b1;
        phase65 <= 7'(phase_of_block[block_now]);
        $display("rx reset released at cycle %0d, codeword %0d and phase %0d follow at once",
                 cycle, next_cw, phase_of_block[block_now]);
      end
    end

    if (!rx_in_reset) begin
      // Drop the codeword of a break and resume at a later block start, as after relock
      if (feed_cw < 0 && break_cws.size() > 0 && next_cw == break_cws[0] && cycle >= next_start)
      begin
        int resume_cw;
        resume_cw = (next_cw / CW_PER_BLOCK + 1) * CW_PER_BLOCK;
        if (!break_with_last[0]) dec_cut <= 1'b1;
        $display(
            "break at cycle %0d ahead of codeword %0d, mark %s, stream resumes at codeword %0d",
            cycle, next_cw, break_with_last[0] ? "with the last point" : "alone", resume_cw);
        mark_lenient(next_cw - 3, resume_cw + CW_PER_BLOCK + CW_PER_SB);
        allow_fc($realtime, $realtime + cw_time_ps(resume_cw - next_cw + CW_PER_BLOCK + 16));
        idle_check_from_ps = $realtime + 1500.0 * RX_PERIOD_PS;
        while (next_cw < resume_cw) begin
          build_cw(next_cw, 1'b0, 0.0);
          next_cw++;
        end
        next_start = cycle + 4000;
        idle_check_until_ps = idle_check_from_ps + real'(2500 + (CW_PER_BLOCK - CW_PER_SB) * CW_CYCLES)
            * RX_PERIOD_PS;
        void'(break_cws.pop_front());
        void'(break_with_last.pop_front());
        breaks_done++;

        // The buffer runs empty while the stream is broken
        floor_watch_from = next_start + longint'(CW_PER_BLOCK + 2 * CW_PER_SB) * CW_CYCLES;
      end

      // Take the link down in mid-codeword, with the frame around it open
      if (down_cw >= 0 && feed_cw == down_cw && feed_pt == 250 && down_ps < 0.0) begin
        dec_ignore <= 1'b1;
        down_ps = $realtime;
        mark_lenient(down_cw, up_cw + 1);
        allow_fc($realtime, $realtime + cw_time_ps(up_cw - down_cw + 10));
        $display("link down at cycle %0d in codeword %0d, up again with codeword %0d", cycle,
                 down_cw, up_cw);
      end

      // Start the next codeword on schedule
      if (feed_cw < 0 && next_cw <= last_cw && cycle >= next_start &&
          !(break_cws.size() > 0 && next_cw == break_cws[0])) begin
        build_cw(next_cw, 1'b1, $realtime);
        if (next_cw > down_cw && next_cw < up_cw && !feed_fail) corrected_bits -= feed_count;
        if (up_cw >= 0 && next_cw == up_cw) begin
          dec_ignore <= 1'b0;
          up_ps = $realtime;
          $display("link up at cycle %0d with codeword %0d", cycle, next_cw);
        end
        feed_cw = next_cw;
        feed_pt = 0;
        if (next_cw % CW_PER_BLOCK == HEADER_CW) begin
          phase_valid <= 1'b1;
          phase65 <= 7'(phase_of_block[next_cw/CW_PER_BLOCK+1]);
        end
        next_start += cw_gap_after(next_cw);
        next_cw++;
      end

      if (feed_cw >= 0) begin
        dec_valid <= 1'b1;
        dec_bits  <= feed_l1[feed_pt];
        dec_first <= feed_pt == 0;
        dec_last  <= feed_pt == CW_POINT_COUNT - 1;
        if (feed_pt == 0) begin
          dec_fail <= feed_fail;
          dec_count <= 5'(feed_count);
          dec_tag.blk_first <= feed_cw % CW_PER_BLOCK == 0;
          dec_tag.cw_num <= 8'(feed_cw % CW_PER_BLOCK);
          dec_slot <= 2'(feed_cw % 3);
        end
        if (feed_pt == CW_POINT_COUNT - 1 && break_cws.size() > 0 && break_with_last[0] &&
            feed_cw + 1 == break_cws[0]) begin
          dec_cut <= 1'b1;
        end
        feed_pt++;
        if (feed_pt == CW_POINT_COUNT) feed_cw = -1;
      end
    end

    if ($test$plusargs("debug_fill") && dut.armed_q && dut.sb_end) begin
      $display("fill at the long gap start %0d at cycle %0d", dut.wr_fill, cycle);
    end

    if (rst_rx_n && dut.overflow) overflow_events++;

    // Elastic buffer fill from the first write, and its floor once the
    // reader runs
    if (!dut.armed_q) floor_watch_from = 0;
    else if (floor_watch_from == 0) floor_watch_from = cycle + 2 * CW_PER_SB * CW_CYCLES;
    if (rst_rx_n && dut.armed_q && !dut.wr_flushed && next_cw <= last_cw) begin
      if (cycle > floor_watch_from && int'(dut.wr_fill) < fill_min) fill_min = int'(dut.wr_fill);
      if (int'(dut.wr_fill) > fill_max) fill_max = int'(dut.wr_fill);
      if (dut.sb_end && (test != "break" || cycle > floor_watch_from)) begin
        if (int'(dut.wr_fill) < sample_min) sample_min = int'(dut.wr_fill);
        if (int'(dut.wr_fill) > sample_max) sample_max = int'(dut.wr_fill);
      end
    end

    if (cycle % 100000 == 0) begin
      $display("cycle %0d: codeword %0d fed, %0d good and %0d bad frames out, fill %0d", cycle,
               next_cw - 1, good_frames, bad_frames, dut.wr_fill);
    end
    if (cycle > max_cycles) begin
      $display("watchdog: %0d rx cycles without finishing", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Reference 64B/65B decoder of the model, one group per block, with the end
  // of a frame marked or cut in the group before when a later block asks for it
  int ref_dec;
  client_word_t ref_held;
  bit ref_held_valid = 1'b0;
  client_word_t ref_words[$];
  int words_checked = 0;

  function automatic void ref_decode(bit [64:0] blk, bit failed, bit forced);
    client_word_t w;
    bit [64:0] sent;
    int words[3];
    int lanes[24];
    int fix;

    // A block cut by a new phase decodes as an error block from the line
    sent = blk;
    if (forced && !failed) begin
      sent = '0;
      sent[0] = 1'b1;
      sent[8:1] = line.type_byte(3, 0, 1'b0);
    end
    words[0] = int'(sent[32:1]);
    words[1] = int'(sent[64:33]);
    words[2] = int'(sent[0]);
    qph_dpi_dec65_block(ref_dec, words, int'(failed), lanes);
    fix = qph_dpi_dec65_fix(ref_dec);
    for (int l = 0; l < 8; l++) begin
      w.lane[l] = '{data: 8'(lanes[3*l]), en: lanes[3*l+1] != 0, er: lanes[3*l+2] != 0};
    end
    if (ref_held_valid) begin
      if (fix == 1) ref_held.lane[7].er = ref_held.lane[7].er || ref_held.lane[7].en;
      if (fix == 2) begin
        ref_held.lane[7] = '{data: 8'h00, en: 1'b0, er: 1'b0};
        ref_held.lane[6].er = ref_held.lane[6].er || ref_held.lane[6].en;
      end
      ref_words.push_back(ref_held);
    end
    ref_held = w;
    ref_held_valid = 1'b1;
  endfunction

  always @(posedge clk_rx) begin
    if (check_blocks && rst_rx_n && dut.word_valid) begin
      if (ref_words.size() == 0) begin
        fail("decoded group without a block behind it");
      end else begin
        client_word_t w;
        w = ref_words.pop_front();
        if (dut.word != w) fail($sformatf("decoded group %020x, expected %020x", dut.word, w));
        words_checked++;
      end
    end
  end

  // Every aligned block matches the line, and exactly the blocks that take
  // bits from a failed codeword are error blocks
  always @(posedge clk_rx) begin
    if (check_blocks && rst_rx_n && dut.blk_valid) begin
      bit forced;
      if (probe_blk == slip_skip_blk) probe_blk++;
      forced = blk_forced.exists(probe_blk);
      if (dut.blk_err != forced) begin
        fail($sformatf("block %0d error flag %0d, expected %0d", probe_blk, dut.blk_err, forced));
      end
      if (dut.blk_lost != blk_failed.exists(probe_blk)) begin
        fail($sformatf("block %0d lost flag %0d, expected %0d", probe_blk, dut.blk_lost,
                       blk_failed.exists(probe_blk)));
      end
      if (!forced && dut.blk != line.blk_value[probe_blk]) begin
        fail($sformatf(
             "block %0d is %017x, sent %017x", probe_blk, dut.blk, line.blk_value[probe_blk]));
      end
      ref_decode(line.blk_value[probe_blk], blk_failed.exists(probe_blk), forced);
      probe_blk++;
      probe_count++;
    end
  end

  // Check one received frame against the frames sent
  function automatic void check_frame();
    int   s;
    bit   seq_ok;
    Frame f;
    s = -1;
    if (rx_bytes.size() >= 12) begin
      s = 0;
      for (int i = 0; i < 4; i++) s |= int'(rx_bytes[8+i]) << (8 * i);
    end
    seq_ok = s > last_seq && s < line.frames.size();
    if (seq_ok) begin
      for (int i = last_seq + 1; i < s; i++) begin
        if (!line.frames[i].may_drop) seq_ok = 1'b0;
      end
    end
    if ($test$plusargs("debug_frames")) begin
      $display("received %s frame of %0d bytes, sequence %0d, after %0d", rx_bad ? "bad" : "good",
               rx_bytes.size(), s, last_seq);
    end
    if (!rx_bad) begin
      good_frames++;
      if (!seq_ok) begin
        fail($sformatf(
             "good frame of %0d bytes with sequence %0d after %0d is out of order, a duplicate or follows a lost frame",
             rx_bytes.size(),
             s,
             last_seq
             ));
        return;
      end
      f = line.frames[s];
      good_seqs[s] = 1'b1;
      if (!f.may_good) fail($sformatf("frame %0d arrived intact but should be marked bad", s));
      if (!same_bytes(rx_bytes, f.data))
        fail($sformatf("frame %0d arrived with wrong contents", s));
      last_seq = s;
      if (gap_clean && check_gaps && gap_len < min_gap) min_gap = gap_len;
      if (check_gaps && gap_clean && gap_len < MIN_GAP_BYTES) begin
        fail($sformatf("gap of %0d bytes ahead of frame %0d", gap_len, s));
      end
      if (line.frames[s].start_blk >= 0 && blk_done_ps.exists(line.frames[s].start_blk)) begin
        real lat;
        lat = rx_first_ps - blk_done_ps[line.frames[s].start_blk];
        if (lat < lat_min_ps) lat_min_ps = lat;
        if (lat > lat_max_ps) lat_max_ps = lat;
      end
      return;
    end

    bad_frames++;
    foreach (cut_seq[r]) if (cut_seq[r] == s && !cut_end_ps.exists(r)) cut_end_ps[r] = $realtime;
    if (seq_ok && line.frames[s].may_bad) begin
      f = line.frames[s];
      if (f.check_bytes && !same_bytes(rx_bytes, f.data)) begin
        fail($sformatf("frame %0d marked bad arrived with wrong contents", s));
      end
      if (f.check_len && rx_bytes.size() != f.data.size()) begin
        fail($sformatf(
             "frame %0d with an error block arrived with %0d bytes, sent %0d",
             s,
             rx_bytes.size(),
             f.data.size()
             ));
      end
      last_seq = s;
      return;
    end
    if (last_seq + 1 < line.frames.size() && line.frames[last_seq+1].may_bad) return;
    fail($sformatf(
         "frame of %0d bytes marked bad after frame %0d, where no error was sent",
         rx_bytes.size(),
         last_seq
         ));
  endfunction

  // Watch the GMII receive port
  always @(posedge clk_client) begin
    client_cycle++;
    reset_now = 1'b0;
    if (client_cycle == RESET_CYCLES) rst_client_n <= 1'b1;
    if (client_reset_cw >= 0 && client_reset_left == 0 && stop_left == 0 &&
        feed_cw == client_reset_cw && feed_pt >= 300) begin
      int resume_cw;
      client_reset_cw = -1;
      resume_cw = (feed_cw / CW_PER_SB + 3) * CW_PER_SB;
      mark_lenient(feed_cw - 3, resume_cw);
      allow_fc($realtime, $realtime + cw_time_ps(resume_cw - feed_cw + 8));
      floor_watch_from = 0;

      // Announce the reset two cycles ahead as the core does, or reset at once
      if (stop_ahead) begin
        $display("client stop at client cycle %0d in codeword %0d", client_cycle, feed_cw);
        client_stop <= 1'b1;
        stop_left = 2;
      end else begin
        reset_now = 1'b1;
      end
    end else if (stop_left > 0) begin
      stop_left--;
      if (stop_left == 0) reset_now = 1'b1;
    end else if (client_reset_left > 0) begin
      if (gmii_rx_dv || gmii_rx_er) fail("GMII not idle while the client side is in reset");
      client_reset_left--;
      if (client_reset_left == 2) client_stop <= 1'b0;
      if (client_reset_left == 0) begin
        rst_client_n <= 1'b1;
        idle_check_from_ps  = $realtime;
        idle_check_until_ps = $realtime + 100.0 * CLIENT_PERIOD_PS;
        $display("client reset released at client cycle %0d", client_cycle);
      end
    end

    if (rst_client_n && client_reset_left == 0) begin
      if ($realtime > idle_check_from_ps && $realtime < idle_check_until_ps &&
          (gmii_rx_dv || gmii_rx_er)) begin
        fail("GMII not idle while the elastic buffer is flushed or restarting");
      end
      if (gmii_rx_dv) begin
        if (!in_rx_frame) begin
          in_rx_frame = 1'b1;
          rx_bytes.delete();
          rx_bad = 1'b0;
          rx_first_ps = $realtime - 2.0 * client_half_ps;
        end
        rx_bytes.push_back(gmii_rxd);
        if (gmii_rx_er) rx_bad = 1'b1;
      end else begin
        if (in_rx_frame) begin
          in_rx_frame = 1'b0;
          check_frame();
          gap_len   = 0;
          gap_clean = !rx_bad;
        end
        if (gmii_rx_er) begin
          if (gmii_rxd != GMII_FALSE_CARRIER)
            fail($sformatf("false carrier with data %02x", gmii_rxd));
          fc_bytes++;
          if (!fc_allowed($realtime)) fc_bytes_free++;
          gap_clean = 1'b0;
        end else begin
          gap_len++;
        end
      end
    end else if (!rst_client_n && client_cycle > 1 && (gmii_rx_dv || gmii_rx_er)) begin
      fail("GMII not idle in client reset");
    end

    // After a stop the port is idle from the next cycle, so a frame still open
    // must already carry rx_er. Without a stop the frame is simply gone.
    if (reset_now) begin
      $display("client reset at client cycle %0d", client_cycle);
      rst_client_n <= 1'b0;
      client_reset_left = 50;
      if (in_rx_frame) begin
        in_rx_frame = 1'b0;
        if (!stop_ahead) begin
          $display("frame of %0d bytes cut by the client reset", rx_bytes.size());
        end else if (!rx_bad) begin
          fail($sformatf("frame of %0d bytes cut by the client reset without rx_er", rx_bytes.size()
               ));
        end else begin
          $display("frame of %0d bytes ended with rx_er ahead of the client reset",
                   rx_bytes.size());
          check_frame();
        end
      end
    end
  end

  // The frame open when the link goes down ends within the bound, and the
  // port stays idle from then until the link is up again
  always @(posedge clk_client) begin
    if (down_ps >= 0.0 && (up_ps < 0.0 || $realtime < up_ps)) begin
      if (gmii_rx_dv || gmii_rx_er) begin
        down_last_ps = $realtime;
        if (gmii_rx_dv) down_open_bytes++;
        if ($realtime > down_ps + DOWN_END_PS) begin
          fail($sformatf("GMII not idle %0.0f ns after the link went down", ($realtime - down_ps)
                         / 1000.0));
        end
      end
    end
  end

  // Nothing leaves before the phase is known
  always @(posedge clk_client) begin
    if (phase_locked) ever_locked = 1'b1;
    if (!ever_locked && client_cycle > 1 && (gmii_rx_dv || gmii_rx_er)) begin
      fail("GMII output before the phase was known");
    end
  end

  // Frames against the failed codewords of the line: a frame with a clean
  // start block arrives once, bad if any of its blocks is lost, and the
  // frame open at a run ends within the bound
  function automatic void check_runs();
    int expect_good = 0;
    int expect_bad = 0;
    int cuts = 0;
    int starts_after = 0;
    foreach (line.frames[i]) begin
      bit hit = 1'b0;
      if (line.frames[i].start_blk < 0 || line.frames[i].end_blk < 0) continue;
      if (blk_failed.exists(line.frames[i].start_blk)) continue;
      for (longint m = line.frames[i].start_blk; m <= line.frames[i].end_blk; m++) begin
        if (blk_failed.exists(m)) hit = 1'b1;
      end
      if (hit) expect_bad++;
      else expect_good++;
    end
    $display("frames with a clean start: %0d expected intact and %0d bad, received %0d and %0d",
             expect_good, expect_bad, good_frames, bad_frames);
    if (good_frames != expect_good || bad_frames != expect_bad) begin
      fail($sformatf("%0d good and %0d bad frames received, expected %0d and %0d", good_frames,
                     bad_frames, expect_good, expect_bad));
    end
    foreach (run_first[r]) begin
      longint lo;
      longint hi;
      int first_after;
      if (cut_seq.exists(r)) begin
        cuts++;
        if (!cut_end_ps.exists(r)) begin
          fail($sformatf("frame %0d open at failed codeword %0d never left marked bad",
                         cut_seq[r], run_first[r]));
        end else begin
          $display("frame %0d cut by codewords %0d to %0d left %0.0f ns after the first failed point",
                   cut_seq[r], run_first[r], run_last[r], (cut_end_ps[r] - run_start_ps[r]) / 1000.0);
          if (cut_end_ps[r] - run_start_ps[r] > CUT_END_PS) begin
            fail($sformatf("frame %0d ended %0.0f ns after the failed codeword, bound %0.0f ns",
                           cut_seq[r], (cut_end_ps[r] - run_start_ps[r]) / 1000.0,
                           CUT_END_PS / 1000.0));
          end
        end
      end

      // The first frame that starts in the good codeword after the run
      lo = cw_blk_hi[run_last[r]] + 1;
      hi = cw_blk_hi[run_last[r]+1];
      first_after = -1;
      foreach (line.frames[i]) begin
        if (first_after < 0 && line.frames[i].start_blk >= lo && line.frames[i].start_blk <= hi) begin
          first_after = i;
        end
      end
      if (first_after >= 0) begin
        $display("frame %0d starts in codeword %0d, the first good one after the run", first_after,
                 run_last[r] + 1);
        if (good_seqs.exists(first_after)) starts_after++;
        else fail($sformatf("frame %0d after the run did not arrive intact", first_after));
      end
    end
    if (cuts == 0) fail("no run of failed codewords met an open frame");
    if (starts_after == 0) fail("no frame started in the first good codeword after a run");
  endfunction

  initial begin
    int phase0;
    int quiet_cw[$];
    longint drain_cycles;
    longint traffic_end_blk;
    int must_seq;

    test = "random";
    void'($value$plusargs("test=%s", test));
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    client_ppm = 0;
    void'($value$plusargs("ppm=%d", client_ppm));
    client_half_ps = CLIENT_PERIOD_PS / 2.0 / (1.0 + real'(client_ppm) * 1.0e-6);

    rng = new(longint'(seed));
    line = new(rng);
    ref_dec = qph_dpi_dec65_create();
    if (ref_dec == 0) $fatal(1, "model decoder not created");
    scr = new();
    start_cw = 0;
    last_cw = CW_PER_BLOCK + 56;
    slip_block = -1;
    rx_reset_cw = -1;
    client_reset_cw = -1;
    check_gaps = 1'b1;
    check_ppm = 1'b0;
    check_blocks = 1'b1;
    xrun = 1'b0;
    expect_fail_marks = 1'b0;
    random_fails = 1'b0;
    case (test)
      "random": ;
      "ppm": begin
        line.traffic = "b2b";
        last_cw = 4 * CW_PER_BLOCK;
        check_ppm = 1'b1;
      end
      "underflow", "overflow": begin
        line.traffic = "b2b";
        line.may_cut = 1'b1;
        xrun = 1'b1;
        check_gaps = 1'b0;

        // Turn off the assert directives of every unit, because this simulator
        // takes no scope for them, and rely on the scoreboard and the counters.
        // The arguments are Off, every assertion type and the assert directive
        // only, so the cover directives stay on and the full buffer is counted.
        if (test == "overflow") $assertcontrol(4, 255, 1);
      end
      "fail": begin
        expect_fail_marks = 1'b1;
        random_fails = 1'b1;
        check_gaps = 1'b0;
        last_cw = CW_PER_BLOCK;
        quiet_cw = '{45, 130};
      end
      "fail_runs": begin
        // A run that cuts a long frame, one between frames, a longer one in
        // traffic and a single codeword
        expect_fail_marks = 1'b1;
        check_gaps = 1'b0;
        last_cw = CW_PER_BLOCK;
        run_first = '{40, 80, 120, 170};
        run_last = '{42, 81, 123, 170};
        quiet_cw = '{80, 81};
      end
      "parity": begin
        line.inject_errors = 1'b1;
        line.idle_corrupt_pct = 2;
        check_gaps = 1'b0;
        last_cw = CW_PER_BLOCK;
      end
      "rx_reset": begin
        check_blocks = 1'b0;
        rx_reset_cw = 70;
        last_cw = CW_PER_BLOCK + 80;
      end
      "break": begin
        check_blocks = 1'b0;
        break_cws = '{70, CW_PER_BLOCK + 301};
        break_with_last = '{1'b1, 1'b0};
        last_cw = 3 * CW_PER_BLOCK + 60;
      end
      "client_reset": begin
        client_reset_cw = 63;
        last_cw = CW_PER_BLOCK;
      end
      "link_down": begin
        line.traffic = "b2b";
        check_blocks = 1'b0;
        down_cw = 90;
        up_cw = 102;
        last_cw = CW_PER_BLOCK + 40;
      end
      "phase": begin
        start_cw = 170;
        slip_block = 2;
        last_cw = 2 * CW_PER_BLOCK + 60;
      end
      default:  $fatal(1, "unknown +test=%s", test);
    endcase
    void'($value$plusargs("last_cw=%d", last_cw));
    if (rx_reset_cw >= 0) void'($value$plusargs("reset_cw=%d", rx_reset_cw));
    if (client_reset_cw >= 0) void'($value$plusargs("reset_cw=%d", client_reset_cw));
    stop_ahead = $test$plusargs("stop_ahead");

    phase0 = rng.range(0, BLK_BITS - 1);

    // Fail codewords whose last three bits straddle a block boundary, which
    // needs a phase of 1 or 2 modulo 5 because a codeword is 30 modulo 65
    if (test == "fail") begin
      phase0 = phase0 - phase0 % 5 + 1;
      for (int cw = 20; cw < last_cw - 12 && spill_fail_cw.size() < 3; cw++) begin
        int end_pos;
        end_pos = (cw + 1) * CW_BITS + phase0;
        if (end_pos % BLK_BITS inside {1, 2}) spill_fail_cw.push_back(cw);
      end
      $display("codewords %p fail with their last bits in the next block", spill_fail_cw);
    end

    // Phase of every block, with one deliberate jump in the phase case
    phase_of_block[0] = phase0;
    for (int b = 1; b <= last_cw / CW_PER_BLOCK + 2; b++) begin
      phase_of_block[b] = (phase_of_block[b-1] + BLOCK_PHASE_STEP) % BLK_BITS;
      if (b == slip_block) begin
        slip_phase = (phase_of_block[b] + rng.range(1, BLK_BITS - 1)) % BLK_BITS;
        phase_of_block[b] = slip_phase;
      end
    end

    // Keep the frames clear of chosen codewords, of the phase jump and of the end
    foreach (quiet_cw[i]) begin
      line.add_quiet((longint'(quiet_cw[i]) * CW_BITS + phase0) / BLK_BITS - 3,
                     (longint'(quiet_cw[i] + 1) * CW_BITS + phase0) / BLK_BITS + 3);
      quiet_fail_cw.push_back(quiet_cw[i]);
    end
    if (slip_block > 0) begin
      line.busy_blk = (longint'(slip_block) * CW_PER_BLOCK * CW_BITS + phase0) / BLK_BITS;
    end
    if (run_first.size() > 0) begin
      line.busy_blk = (longint'(run_first[0]) * CW_BITS + phase0) / BLK_BITS;
    end
    traffic_end_blk = (longint'(last_cw + 1) * CW_BITS) / BLK_BITS - 160;

    // The first block after the lock is dropped, the one after it is checked
    probe_blk = (longint'((start_cw + CW_PER_BLOCK - 1) / CW_PER_BLOCK) * CW_PER_BLOCK * CW_BITS +
                 phase0) / BLK_BITS + 1;
    line.stop_blk = traffic_end_blk;

    $display("test %s, seed %0d, client clock %0d ppm, codewords %0d to %0d, phase %0d", test,
             seed, client_ppm, start_cw, last_cw, phase0);
    if (slip_block > 0) $display("phase jumps to %0d at block %0d", slip_phase, slip_block);

    // The receiver locks at the first block start after a header
    line.gap_left = 100;
    if (start_cw == 0) begin
      mark_lenient(0, 0);
    end else begin
      int lock_cw;
      lock_cw = (start_cw / CW_PER_BLOCK + 1) * CW_PER_BLOCK;
      mark_lenient(0, lock_cw);
      allow_fc(0.0, cw_time_ps(lock_cw - start_cw + 12));
      for (int cw = 0; cw < start_cw; cw++) build_cw(cw, 1'b0, 0.0);
    end
    next_cw = start_cw;
    next_start = 300;
    max_cycles = longint'(last_cw - start_cw + 40) * (CW_CYCLES + 20) + 200000;

    dec_valid = 1'b0;
    dec_first = 1'b0;
    dec_last = 1'b0;

    wait (next_cw > last_cw && feed_cw < 0);
    drain_cycles = 6 * CW_PER_SB * CW_CYCLES;
    repeat (drain_cycles) @(posedge clk_rx);

    // Frames wholly inside the fed stream must have arrived
    must_seq = -1;
    foreach (line.frames[i]) begin
      if ($test$plusargs("debug_frames")) begin
        $display("frame %0d: %0d bytes, blocks %0d to %0d, inject %s, good %0d bad %0d drop %0d",
                 i, line.frames[i].data.size(), line.frames[i].start_blk, line.frames[i].end_blk,
                 line.frames[i].inject.name(), line.frames[i].may_good, line.frames[i].may_bad,
                 line.frames[i].may_drop);
      end
      if (line.frames[i].end_blk >= 0 && line.frames[i].end_blk < traffic_end_blk &&
          !line.frames[i].may_drop) begin
        must_seq = i;
      end
    end
    if (last_seq < must_seq)
      fail($sformatf("frames %0d to %0d never arrived", last_seq + 1, must_seq));
    if (in_rx_frame) fail("a frame is still open at the end");

    $display("%0d frames sent, %0d good and %0d bad received, last sequence %0d",
             line.frames.size(), good_frames, bad_frames, last_seq);
    $display("false carrier bytes %0d (%0d outside lock and reset windows)", fc_bytes,
             fc_bytes_free);
    $display(
        "counters: %0d codewords failed, %0d bits corrected, %0d blocks with errors, %0d phase mismatches",
        cw_fail_count, bits_corrected_count, blk_err_count, phase_mismatch_count);
    $display("idle bytes inserted %0d, deleted %0d, frames cut by the buffer %0d",
             idle_insert_count, idle_delete_count, ebuf_bad_frame_count);
    $display("elastic buffer fill %0d..%0d entries, at the long gap start %0d..%0d", fill_min,
             fill_max, sample_min, sample_max);
    if (lat_max_ps > 0.0) begin
      $display(
          "latency from codeword output to client byte %0.0f..%0.0f ns (%0.0f..%0.0f rx cycles)",
          lat_min_ps / 1000.0, lat_max_ps / 1000.0, lat_min_ps / RX_PERIOD_PS,
          lat_max_ps / RX_PERIOD_PS);
    end
    if (check_gaps) $display("shortest gap between good frames %0d bytes", min_gap);

    // Counters and case checks
    if (test == "fail" || test == "fail_runs") begin
      if (cw_fail_count != 32'(failed_cw)) begin
        fail($sformatf("failed codeword count %0d, expected %0d", cw_fail_count, failed_cw));
      end
      if (blk_err_count < 32'(blk_forced.size())) begin
        fail($sformatf(
             "blocks with errors %0d, at least %0d expected", blk_err_count, blk_forced.size()));
      end
      if (fc_bytes != 0) begin
        fail($sformatf("false carrier bytes %0d, none expected from %0d blocks of failed codewords between frames",
                       fc_bytes, quiet_fc_blocks));
      end
      if (failed_cw < 4) fail("too few codewords failed to exercise the marking");
    end
    if (test == "fail_runs") check_runs();
    if (test == "break" && breaks_done != 2) fail($sformatf("%0d of 2 breaks made", breaks_done));
    if (test == "link_down") begin
      if (down_ps < 0.0 || up_ps < 0.0) fail("the link never went down and up");
      $display("link down for %0.0f ns, %0d frame bytes after it, last byte %0.0f ns after it",
               (up_ps - down_ps) / 1000.0, down_open_bytes, (down_last_ps - down_ps) / 1000.0);
      if (down_open_bytes == 0) fail("no frame was open at the client when the link went down");
    end
    if (test != "rx_reset" && bits_corrected_count != 32'(corrected_bits)) begin
      fail($sformatf("corrected bit count %0d, expected %0d", bits_corrected_count, corrected_bits
           ));
    end
    if (test == "phase") begin
      if (phase_mismatch_count != 1) fail("phase jump not counted once");
      if (fc_bytes_free != 0)
        fail($sformatf("false carrier bytes %0d after the lock", fc_bytes_free));
    end else if (phase_mismatch_count != 0) begin
      fail("phase mismatch counted without a phase jump");
    end
    if (test == "parity" && (line.corrupted_idle == 0 || fc_bytes < 8 * line.corrupted_idle)) begin
      fail($sformatf(
           "false carrier bytes %0d for %0d corrupted idle blocks", fc_bytes, line.corrupted_idle));
    end
    if ((test == "random" || test == "ppm" || test == "rx_reset" || test == "client_reset" ||
         test == "break" || test == "link_down") &&
        fc_bytes_free != 0) begin
      fail("false carrier without an error on the line");
    end
    if (xrun) begin
      $display("%0d writes into a full buffer", overflow_events);
      if (ebuf_bad_frame_count == 0) fail("no frame marked bad by the elastic buffer");
      if (ebuf_bad_frame_count != 32'(bad_frames)) begin
        fail($sformatf(
             "%0d bad frames, %0d counted by the elastic buffer", bad_frames, ebuf_bad_frame_count
             ));
      end
      if (test == "overflow" && overflow_events == 0) fail("the buffer never overflowed");
    end else begin
      if (fill_max >= EBUF_ENTRIES || fill_min <= 0) fail("elastic buffer fill out of range");
      if (sample_min < 36 || sample_max > 44)
        fail("fill at the long gap start outside 36 to 44 entries");
    end
    if (check_ppm) begin
      if (bad_frames != 0) fail("frames marked bad at full rate");
      if (client_ppm >= 150 && idle_insert_count <= idle_delete_count)
        fail("no idle bytes inserted for a fast client");
      if (client_ppm <= -150 && idle_delete_count <= idle_insert_count)
        fail("no idle bytes deleted for a slow client");
    end
    if (good_frames < 50) fail("too few frames arrived to judge the case");
    if (check_blocks) begin
      $display("%0d aligned blocks and %0d decoded groups checked against the line", probe_count,
               words_checked);
      if (probe_count < 1000) fail("too few aligned blocks checked");
    end

    if (errors != 0) begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
