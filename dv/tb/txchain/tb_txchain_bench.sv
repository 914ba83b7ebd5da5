// Transmit chain bench for one block size

module tb_txchain_bench #(
    parameter int unsigned CW_PER_SB = 1
) (
    input logic enable
);

  import qph_pkg::*;
  import qph_model_dpi::*;
  import qph_channel_dpi::*;

  localparam int DataLen = int'(CW_PER_SB * CW_SYMS);
  localparam int BlockLen = int'(NUM_SUBBLOCKS) * (int'(SMALL_LEN) + DataLen);
  localparam int BlockBits = int'(NUM_SUBBLOCKS * CW_PER_SB * CW_PAYLOAD_BITS);
  localparam int DataSyms = int'(NUM_SUBBLOCKS) * DataLen;
  localparam int PHASE_STEP = BlockBits % 65;
  localparam int InfoPoints = int'(INFO_POINTS);
  localparam int MaxCommits = 4;
  localparam int Ring = 4;
  localparam int KindStart = 1;
  localparam int KindTerm = 2;

  //--------------------------------------------------------------------------
  // Case settings
  //--------------------------------------------------------------------------
  int unsigned seed;
  real blocks;
  real client_ppm;
  string traffic;
  int len_min;
  int len_max;
  int gap_min;
  int gap_max;
  real margin;
  int data_scale;
  int pilot_amp;
  int hdr_amp;
  string taps_kind;
  bit random_fields;
  bit commit_edge;
  int er_pct;
  int runt_pct;
  bit sent_runt[$];
  int runts_sent;
  int runts_er;
  longint max_cycles;
  int num_commits;
  int commit_block[MaxCommits];
  int commit_len[MaxCommits];
  int commit_set[MaxCommits];
  int commit_pos[MaxCommits];
  int switch_block[MaxCommits];
  int commit_taps[MaxCommits][16];

  //--------------------------------------------------------------------------
  // Clocks, resets and ports
  //--------------------------------------------------------------------------
  logic clk_tx = 1'b0;
  logic clk_client = 1'b0;
  logic rst_tx_n = 1'b1;
  logic rst_client_n = 1'b1;
  realtime tx_half;
  realtime client_half;

  logic [7:0] gmii_txd = '0;
  logic gmii_tx_en = 1'b0;
  logic gmii_tx_er = 1'b0;
  qph_pcs_tx_pkg::drop_count_t client_frame_drop;
  logic client_frame_cut;

  logic [6:0] pay_bits;
  logic pay_take;
  logic pay_take7;
  logic pay_blk_first;
  logic pay_sb_first;
  logic tx_idle_insert;
  logic tx_idle_delete;
  logic tx_frame_cut;
  logic tx_fill_valid;
  qph_pcs_tx_pkg::fill_t tx_fill;

  logic req_valid;
  tx_req_t req;
  logic sym_valid;
  pam_sym_t sym;
  tx_req_t sym_req;
  thp_set_t taps_next;
  scale_t scale = DATA_SCALE_UNIT;
  logic thp_valid;
  dac_word_t thp_dac;
  tx_req_t thp_req;
  thp_set_t taps_active;

  amp_t pilot_amp_port = PILOT_AMP_DEFAULT;
  amp_t hdr_amp_port = HDR_AMP_DEFAULT;
  logic offer_valid = 1'b0;
  logic [3:0] offer_set = '0;
  thp_set_t offer_taps = '0;
  logic [7:0] link_quality = '0;
  logic fallback_req = 1'b0;
  logic rx_up = 1'b0;
  logic thp_commit;
  logic [3:0] thp_commit_set;
  logic [3:0] countdown_len;
  logic commit_pulse = 1'b0;
  logic reset_commit = 1'b0;
  int active_commit;
  dac_word_t dac;
  logic blk_start;
  logic [15:0] blk_count;
  logic [3:0] tx_set;
  logic switch_pending;
  logic [3:0] countdown;
  logic commit_refused;

  // Drive the commit fields of the latest commit. Offer the taps of a commit
  // from the block after it, as management does, and the zero set of the
  // first block after reset before that.
  assign thp_commit = commit_pulse | reset_commit;
  always_comb begin
    thp_commit_set = 4'(commit_set[active_commit]);
    countdown_len = 4'(commit_len[active_commit]);
    taps_next = '0;
    for (int i = 0; i < num_commits; i++) begin
      if (int'(blk_count) > commit_block[i]) begin
        for (int t = 0; t < 16; t++) taps_next[t] = thp_tap_t'(commit_taps[i][t]);
      end
    end
  end

  qph_pcs_tx u_pcs (
      .clk_client_i       (clk_client),
      .rst_client_ni      (rst_client_n),
      .gmii_txd_i         (gmii_txd),
      .gmii_tx_en_i       (gmii_tx_en),
      .gmii_tx_er_i       (gmii_tx_er),
      .link_up_i          (1'b1),
      .client_stop_i      (1'b0),
      .client_frame_drop_o(client_frame_drop),
      .client_frame_cut_o (client_frame_cut),
      .clk_tx_i           (clk_tx),
      .rst_tx_ni          (rst_tx_n),
      .pay_bits_o         (pay_bits),
      .pay_take_i         (pay_take),
      .pay_take7_i        (pay_take7),
      .pay_blk_first_i    (pay_blk_first),
      .pay_sb_first_i     (pay_sb_first),
      .tx_idle_insert_o   (tx_idle_insert),
      .tx_idle_delete_o   (tx_idle_delete),
      .tx_frame_cut_o     (tx_frame_cut),
      .tx_fill_valid_o    (tx_fill_valid),
      .tx_fill_o          (tx_fill)
  );

  qph_mlcc_enc u_enc (
      .clk_i          (clk_tx),
      .rst_ni         (rst_tx_n),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .pay_bits_i     (pay_bits),
      .pay_take_o     (pay_take),
      .pay_take7_o    (pay_take7),
      .pay_blk_first_o(pay_blk_first),
      .pay_sb_first_o (pay_sb_first),
      .sym_valid_o    (sym_valid),
      .sym_o          (sym),
      .sym_req_o      (sym_req)
  );

  qph_thp u_thp (
      .clk_i        (clk_tx),
      .rst_ni       (rst_tx_n),
      .sym_valid_i  (sym_valid),
      .sym_i        (sym),
      .sym_req_i    (sym_req),
      .taps_next_i  (taps_next),
      .scale_i      (scale),
      .dac_valid_o  (thp_valid),
      .dac_o        (thp_dac),
      .dac_req_o    (thp_req),
      .taps_active_o(taps_active)
  );

  qph_tx_framer #(
      .CW_PER_SB(CW_PER_SB)
  ) u_framer (
      .clk_i               (clk_tx),
      .rst_ni              (rst_tx_n),
      .state_i             (LS_DATA),
      .test_mode_i         (TM_NORMAL),
      .pilot_amp_i         (pilot_amp_port),
      .hdr_amp_i           (hdr_amp_port),
      .offer_valid_i       (offer_valid),
      .offer_set_i         (offer_set),
      .offer_taps_i        (offer_taps),
      .link_quality_i      (link_quality),
      .fallback_req_i      (fallback_req),
      .rx_up_i             (rx_up),
      .thp_commit_i        (thp_commit),
      .thp_commit_set_i    (thp_commit_set),
      .countdown_len_i     (countdown_len),
      .restart_set_i       ('0),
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
      .commit_refused_clr_i(1'b0)
  );

  //--------------------------------------------------------------------------
  // Run state
  //--------------------------------------------------------------------------
  longint cycle;
  longint end_cycle;
  bit running;
  bit stopped;
  bit traffic_stop;
  int model_tx;
  int dec65;
  int bscr[BlockBits];
  int sscr[DataSyms];
  int thp_v[DataLen];
  int thp_x[DataLen];

  // Requests waiting for the encoder, symbols waiting for THP
  typedef struct {
    longint cycle;
    tx_req_t req;
  } req_obs_t;
  req_obs_t enc_pending[$];
  req_obs_t thp_pending[$];
  int req_block = -1;
  int next_sb;
  int next_cw;
  int next_cw_sym;

  // Payload bits taken per codeword, scrambled as taken
  int take_seq = -1;
  int take_count[Ring];
  int take_bits[Ring][CW_PAYLOAD_BITS];
  int take_block = -1;
  int scr_index;
  longint stream_bits;
  int blk_bits[65];
  int blk_fill;
  longint blocks65;

  // Encoder symbols per codeword and per data sub-block
  int sym_seq = -1;
  int cw_syms[Ring][CW_SYMS];
  longint cw_cycles[Ring][CW_SYMS];
  int sym_block = -1;
  int sym_sb_seq = -1;
  int sb_syms[2][DataLen];
  int sb_block[2];
  int sb_index_of[2];
  longint codewords_checked;

  // THP outputs per data sub-block
  int thp_block = -1;
  int thp_sb_seq = -1;
  int thp_out[DataLen];
  longint thp_cycles[DataLen];
  longint subblocks_checked;

  // Framer output against the streaming model
  typedef struct {
    longint cycle;
    int dac;
    bit blk_start;
    int blk_count;
  } dac_obs_t;
  dac_obs_t dac_queue[$];
  bit dac_started;
  int dac_pos;
  int dac_block = -1;
  longint model_n;
  longint dac_checked;
  int fields_for[4][HDR_FIELDS];
  int fields_block[4] = '{-1, -1, -1, -1};

  // Client frames
  int sent_bytes[$];
  int sent_lengths[$];
  int sent_ids[$];
  int frames_sent;
  int frames_decoded;
  int frame_bytes[$];
  bit in_frame;
  int inserts;
  int deletes;

  // Frames with tx_er and the 65-bit blocks that carry them
  int sent_er[$];
  int model_bytes[$];
  int model_lengths[$];
  int model_er[$];
  int line_blocks[$];
  bit line_open;
  int er_in_start[8];
  int er_after_start;
  int frames_compared;

  //--------------------------------------------------------------------------
  // Failure reports
  //--------------------------------------------------------------------------
  // Report only the first failure, because $finish ends the run at the end of the time step
  function automatic void mismatch(string boundary, string what, longint at, longint expected, longint observed);
    if (stopped) return;
    stopped = 1'b1;
    $display("MISMATCH cycle %0d at %s: %s: expected %0d, observed %0d", at, boundary, what, expected, observed);
    $display("TEST FAILED");
    $finish;
  endfunction

  function automatic void fail(string message);
    if (stopped) return;
    stopped = 1'b1;
    $display("ERROR cycle %0d: %s", cycle, message);
    $display("TEST FAILED");
    $finish;
  endfunction

  //--------------------------------------------------------------------------
  // Settings and tap sets
  //--------------------------------------------------------------------------
  function automatic void random_taps(output int taps[16]);
    foreach (taps[i]) taps[i] = int'($urandom_range(16383)) - 8192;
  endfunction

  function automatic void read_settings();
    int delay;
    int ffe[16];
    int fb[16];
    real gain;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%f", blocks)) blocks = 8.0;
    if (!$value$plusargs("client_ppm=%f", client_ppm)) client_ppm = 0.0;
    if (!$value$plusargs("traffic=%s", traffic)) traffic = "random";
    if (!$value$plusargs("len_min=%d", len_min)) len_min = 64;
    if (!$value$plusargs("len_max=%d", len_max)) len_max = CW_PER_SB == 1 ? 160 : 1522;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 12;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 200;
    if (!$value$plusargs("margin=%f", margin)) margin = 1.25;
    if (!$value$plusargs("scale=%d", data_scale)) data_scale = int'(DATA_SCALE_UNIT);
    if (!$value$plusargs("pilot_amp=%d", pilot_amp)) pilot_amp = int'(PILOT_AMP_DEFAULT);
    if (!$value$plusargs("hdr_amp=%d", hdr_amp)) hdr_amp = int'(HDR_AMP_DEFAULT);
    if (!$value$plusargs("taps=%s", taps_kind)) taps_kind = "chan";
    random_fields = !$test$plusargs("fixed_fields");
    commit_edge = $test$plusargs("commit_edge");
    if (!$value$plusargs("er_start=%d", er_pct)) er_pct = 0;
    if (!$value$plusargs("runt_pct=%d", runt_pct)) runt_pct = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = longint'((blocks + 1.0) * BlockLen) + 10000;
    void'($urandom(seed));

    // Place the first commit in block 0 and the second one after the first switch
    num_commits = 2;
    commit_block[0] = 0;
    commit_set[0] = 1;
    if (!$value$plusargs("len_a=%d", commit_len[0])) commit_len[0] = 1;
    if (!$value$plusargs("commit_b=%d", commit_block[1])) commit_block[1] = 3;
    if (!$value$plusargs("len_b=%d", commit_len[1])) commit_len[1] = 2;
    commit_set[1] = 2;
    if (commit_block[1] < 0) num_commits = 1;
    for (int i = 0; i < num_commits; i++) begin
      commit_pos[i] = commit_edge ? 1 : 1000 + int'($urandom_range(BlockLen / 2));
      switch_block[i] = commit_block[i] + 1 + (commit_len[i] == 0 ? 1 : commit_len[i]);
      if (taps_kind == "random") begin
        random_taps(commit_taps[i]);
      end else begin
        void'(qph_chan_coef(i == 0 ? PROFILE_15M : PROFILE_50M, 25.01, delay, ffe, fb, gain));
        commit_taps[i] = fb;
      end
    end
    if (num_commits == 2 && commit_block[1] < switch_block[0])
      fail("the second commit must come after the first switch");
  endfunction

  function automatic void taps_for_block(int block, output int taps[16]);
    foreach (taps[i]) taps[i] = 0;
    for (int i = 0; i < num_commits; i++) if (block >= switch_block[i]) taps = commit_taps[i];
  endfunction

  // The first block after reset switches to the restart set
  function automatic bit is_switch_block(int block);
    if (block == 0) return 1'b1;
    for (int i = 0; i < num_commits; i++) if (block == switch_block[i]) return 1'b1;
    return 1'b0;
  endfunction

  //--------------------------------------------------------------------------
  // Header fields for the framer inputs and the model
  //--------------------------------------------------------------------------
  function automatic void set_fields(int block);
    int fields[HDR_FIELDS];
    thp_set_t taps;
    foreach (fields[i]) fields[i] = 0;
    fields[0] = int'(LS_DATA);
    if (random_fields) begin
      fields[6] = int'($urandom_range(15));
      for (int i = 0; i < 16; i++) begin
        fields[7+i] = int'($urandom_range(16383)) - 8192;
        taps[i] = thp_tap_t'(fields[7+i]);
      end
      fields[23] = int'($urandom_range(255));
      fields[24] = int'($urandom_range(1));
      fields[25] = int'($urandom_range(1));
      fields[26] = int'($urandom_range(1));
    end else begin
      taps = '0;
    end
    offer_set <= 4'(fields[6]);
    offer_taps <= taps;
    link_quality <= 8'(fields[23]);
    offer_valid <= fields[24][0];
    fallback_req <= fields[25][0];
    rx_up <= fields[26][0];
    fields_for[block%4] = fields;
    fields_block[block%4] = block;
  endfunction

  //--------------------------------------------------------------------------
  // Payload bits taken by the encoder
  //--------------------------------------------------------------------------
  function automatic void frame_done();
    int length;
    int id;
    bit runt;
    if (sent_lengths.size() == 0) begin
      mismatch("PCS to encoder", "frame decoded that was never sent", cycle, 0, frame_bytes.size());
    end
    length = sent_lengths.pop_front();
    id = sent_ids.pop_front();
    void'(sent_er.pop_front());
    runt = sent_runt.pop_front();

    // Check a frame of under 8 bytes only as far as it goes, because the
    // decoder passes the whole start block of it on, marked
    if (runt && frame_bytes.size() > length) frame_bytes = frame_bytes[0:length-1];
    for (int i = 0; i < length; i++) begin
      int expected = sent_bytes.pop_front();
      if (i >= frame_bytes.size())
        mismatch("PCS to encoder", $sformatf("frame %0d length", id), cycle, length, frame_bytes.size());
      if (frame_bytes[i] != expected)
        mismatch("PCS to encoder", $sformatf("frame %0d byte %0d", id, i), cycle, expected, frame_bytes[i]);
    end
    if (frame_bytes.size() != length)
      mismatch("PCS to encoder", $sformatf("frame %0d length", id), cycle, length, frame_bytes.size());
    frames_decoded++;
    frame_bytes.delete();
  endfunction

  function automatic void block65_done();
    int blk[3];
    int bytes[24];

    // Pack the 65 stream bits as the model does
    blk[0] = 0;
    blk[1] = 0;
    blk[2] = blk_bits[0];
    for (int i = 1; i < 65; i++) begin
      if (i <= 32) blk[0] |= blk_bits[i] << (i - 1);
      else blk[1] |= blk_bits[i] << (i - 33);
    end
    qph_dpi_tx_push_block(model_tx, blk);
    blocks65++;
    collect_frame_block(blk);

    // Decode and rebuild the client frames, with rx_er only in frames sent with tx_er
    qph_dpi_dec65_block(dec65, blk, 0, bytes);
    if (qph_dpi_dec65_fix(dec65) != 0 && !(sent_er.size() > 0 && sent_er[0] >= 0))
      mismatch("PCS to encoder", $sformatf("65-bit block %0d ends the frame before it with an error", blocks65 - 1),
               cycle, 0, qph_dpi_dec65_fix(dec65));
    for (int lane = 0; lane < 8; lane++) begin
      int data = bytes[3*lane];
      int dv = bytes[3*lane+1];
      int er = bytes[3*lane+2];
      if (er && !(sent_er.size() > 0 && sent_er[0] >= 0))
        mismatch("PCS to encoder", $sformatf("65-bit block %0d lane %0d has rx_er (dv %0d, data 0x%02x)",
                                             blocks65 - 1, lane, dv, data), cycle, 0, 1);
      if (dv) begin
        frame_bytes.push_back(data);
        in_frame = 1'b1;
      end else if (in_frame) begin
        in_frame = 1'b0;
        frame_done();
      end
    end
  endfunction

  // Gather the blocks of one frame, from its start to its terminate
  function automatic void collect_frame_block(int blk[3]);
    int kind = (blk[0] >> 3) & 7;
    bit control = blk[2] != 0;
    if (control && kind == KindStart) begin
      line_blocks.delete();
      line_open = 1'b1;
    end
    if (!line_open) return;
    for (int i = 0; i < 3; i++) line_blocks.push_back(blk[i]);
    if (control && kind == KindTerm) begin
      line_open = 1'b0;
      compare_frame_blocks();
    end
  endfunction

  // Encode the frame alone with the C model, its start in the lane the PCS
  // chose, and compare every block from the start to the terminate
  function automatic void compare_frame_blocks();
    int lane = line_blocks[0] & 7;
    int length;
    int er_at;
    int enc;
    int expected[$];
    int blk[3];
    bit open;
    if (model_lengths.size() == 0) begin
      mismatch("PCS to encoder", "65-bit frame with no frame sent", cycle, 0, 1);
      return;
    end
    length = model_lengths.pop_front();
    er_at = model_er.pop_front();
    enc = qph_dpi_enc65_create();
    for (int i = 0; i < lane; i++) qph_dpi_enc65_push(enc, 0, 0, 0);
    for (int i = 0; i < length; i++) qph_dpi_enc65_push(enc, model_bytes.pop_front(), 1, int'(i == er_at));
    for (int i = 0; i < 16; i++) qph_dpi_enc65_push(enc, 0, 0, 0);
    open = 1'b0;
    while (qph_dpi_enc65_queued(enc) >= 8) begin
      qph_dpi_enc65_next(enc, blk);
      if (blk[2] != 0 && ((blk[0] >> 3) & 7) == KindStart) open = 1'b1;
      if (open) for (int i = 0; i < 3; i++) expected.push_back(blk[i]);
      if (blk[2] != 0 && ((blk[0] >> 3) & 7) == KindTerm) break;
    end
    qph_dpi_enc65_free(enc);
    frames_compared++;

    // Name the group of the error byte, which the model judges the same way
    if (er_at >= 0 && er_at <= 7 - lane) er_in_start[lane]++;
    else if (er_at >= 0) er_after_start++;
    if (expected.size() != line_blocks.size()) begin
      mismatch("PCS to encoder", $sformatf("65-bit blocks of frame %0d (start lane %0d, tx_er on byte %0d)",
                                           frames_compared - 1, lane, er_at), cycle, expected.size() / 3,
               line_blocks.size() / 3);
      return;
    end
    for (int b = 0; b < expected.size() / 3; b++) begin
      bit last = b == expected.size() / 3 - 1;
      for (int i = 0; i < 3; i++)
        if (expected[3*b+i] != line_blocks[3*b+i]) begin
          mismatch("PCS to encoder", $sformatf(
                   "%s block of frame %0d (start lane %0d, tx_er on byte %0d), type byte 0x%02x against 0x%02x, word %0d",
                   b == 0 ? "start" : (last ? "terminate" : $sformatf("data %0d", b)), frames_compared - 1, lane,
                   er_at, line_blocks[3*b] & 8'hFF, expected[3*b] & 8'hFF, i), cycle, expected[3*b+i],
                   line_blocks[3*b+i]);
          return;
        end
    end
  endfunction

  function automatic void watch_take();
    int count;
    bit expect_take = req_valid && !req.cw_sym[0];

    // Check the take handshake
    if (pay_take !== expect_take)
      mismatch("encoder take", $sformatf("pay_take_o for cw_sym %0d", req.cw_sym), cycle, expect_take, pay_take);
    if (!pay_take) return;
    if (pay_take7 !== (int'(req.cw_sym) / 2 < InfoPoints))
      mismatch("encoder take", $sformatf("pay_take7_o at point %0d", req.cw_sym / 2), cycle,
               int'(req.cw_sym) / 2 < InfoPoints, pay_take7);
    if (pay_blk_first !== req.blk_first)
      mismatch("encoder take", "pay_blk_first_o", cycle, req.blk_first, pay_blk_first);
    if (pay_sb_first !== req.sb_first)
      mismatch("encoder take", "pay_sb_first_o", cycle, req.sb_first, pay_sb_first);

    // Restart the descrambler at the first point of every block
    if (pay_blk_first) begin
      if (take_block >= 0 && scr_index != BlockBits)
        mismatch("PCS to encoder", $sformatf("payload bits taken in block %0d", take_block), cycle, BlockBits,
                 scr_index);
      take_block++;
      scr_index = 0;
      if (int'(stream_bits % 65) != (take_block * PHASE_STEP) % 65)
        mismatch("PCS to encoder", $sformatf("65-bit phase at block %0d", take_block), cycle,
                 (take_block * PHASE_STEP) % 65, stream_bits % 65);
    end
    if (take_block < 0) mismatch("PCS to encoder", "bits taken before the first block", cycle, 0, 1);

    // Keep the bits of each codeword as taken
    if (req.cw_sym == 0) begin
      take_seq++;
      take_count[take_seq%Ring] = 0;
    end
    count = pay_take7 ? 7 : 3;
    for (int i = 0; i < count; i++) begin
      int bit_value = int'(pay_bits[i]);
      if (take_count[take_seq%Ring] >= int'(CW_PAYLOAD_BITS))
        mismatch("PCS to encoder", "payload bits in one codeword", cycle, CW_PAYLOAD_BITS,
                 take_count[take_seq%Ring] + 1);
      take_bits[take_seq%Ring][take_count[take_seq%Ring]] = bit_value;
      take_count[take_seq%Ring]++;
      blk_bits[blk_fill++] = bit_value ^ bscr[scr_index++];
      stream_bits++;
      if (blk_fill == 65) begin
        block65_done();
        blk_fill = 0;
      end
    end
  endfunction

  //--------------------------------------------------------------------------
  // Requests from the framer
  //--------------------------------------------------------------------------
  function automatic void watch_request();
    bit expect_switch;
    if (!req_valid) return;

    // Check the schedule order
    if (int'(req.sb_index) != next_sb || int'(req.cw) != next_cw || int'(req.cw_sym) != next_cw_sym)
      mismatch("framer request", $sformatf("position (sb %0d cw %0d sym %0d)", req.sb_index, req.cw, req.cw_sym),
               cycle, next_sb * 100000 + next_cw * 1000 + next_cw_sym,
               int'(req.sb_index) * 100000 + int'(req.cw) * 1000 + int'(req.cw_sym));
    if (req.blk_first !== (next_sb == 0 && next_cw == 0 && next_cw_sym == 0))
      mismatch("framer request", "blk_first", cycle, !req.blk_first, req.blk_first);
    if (req.sb_first !== (next_cw == 0 && next_cw_sym == 0))
      mismatch("framer request", "sb_first", cycle, !req.sb_first, req.sb_first);
    if (req.cw_first !== (next_cw_sym == 0)) mismatch("framer request", "cw_first", cycle, !req.cw_first, req.cw_first);
    if (req.blk_first) req_block++;
    expect_switch = req.blk_first && is_switch_block(req_block);
    if (req.tap_switch !== expect_switch)
      mismatch("framer request", $sformatf("tap_switch in block %0d", req_block), cycle, expect_switch,
               req.tap_switch);
    enc_pending.push_back('{cycle, req});

    // Step the expected position
    next_cw_sym++;
    if (next_cw_sym == int'(CW_SYMS)) begin
      next_cw_sym = 0;
      next_cw++;
      if (next_cw == int'(CW_PER_SB)) begin
        next_cw = 0;
        next_sb = (next_sb + 1) % int'(NUM_SUBBLOCKS);
      end
    end
  endfunction

  //--------------------------------------------------------------------------
  // Encoder symbols against the MLCC model
  //--------------------------------------------------------------------------
  function automatic void check_codeword(int seq);
    int payload[CW_PAYLOAD_BITS];
    int expected[CW_SYMS];
    if (take_count[seq%Ring] != int'(CW_PAYLOAD_BITS) || seq > take_seq)
      mismatch("encoder output", $sformatf("payload bits of codeword %0d at its last symbol", seq), cycle,
               CW_PAYLOAD_BITS, take_count[seq%Ring]);
    payload = take_bits[seq%Ring];
    qph_dpi_mlcc_encode(payload, expected);
    for (int i = 0; i < int'(CW_SYMS); i++)
      if (cw_syms[seq%Ring][i] != expected[i])
        mismatch("encoder output", $sformatf("codeword %0d symbol %0d", seq, i), cw_cycles[seq%Ring][i],
                 expected[i], cw_syms[seq%Ring][i]);
    codewords_checked++;
  endfunction

  function automatic void watch_symbol();
    req_obs_t front;
    int pos;
    if (enc_pending.size() > 0 && enc_pending[0].cycle + longint'(ENC_LAT) < cycle)
      mismatch("encoder output", "symbol missing for a request", enc_pending[0].cycle + ENC_LAT, 1, 0);
    if (!sym_valid) return;
    if (enc_pending.size() == 0) mismatch("encoder output", "symbol without a request", cycle, 0, 1);
    front = enc_pending.pop_front();
    if (front.cycle + longint'(ENC_LAT) != cycle)
      mismatch("encoder output", "latency", cycle, ENC_LAT, cycle - front.cycle);
    if (sym_req !== front.req) mismatch("encoder output", "sym_req_o", cycle, front.req, sym_req);

    // Collect the codeword and the data sub-block
    if (sym_req.cw_sym == 0) sym_seq++;
    cw_syms[sym_seq%Ring][sym_req.cw_sym] = int'(sym);
    cw_cycles[sym_seq%Ring][sym_req.cw_sym] = cycle;
    if (sym_req.blk_first) sym_block++;
    if (sym_req.sb_first) begin
      sym_sb_seq++;
      sb_block[sym_sb_seq%2] = sym_block;
      sb_index_of[sym_sb_seq%2] = int'(sym_req.sb_index);
    end
    pos = int'(sym_req.cw) * int'(CW_SYMS) + int'(sym_req.cw_sym);
    sb_syms[sym_sb_seq%2][pos] = int'(sym);
    thp_pending.push_back('{cycle, sym_req});
    if (sym_req.cw_sym == 10'(CW_SYMS - 1)) check_codeword(sym_seq);
  endfunction

  //--------------------------------------------------------------------------
  // THP output against the precoder model
  //--------------------------------------------------------------------------
  function automatic void check_subblock();
    int taps[16];
    int slot = thp_sb_seq % 2;
    int base = sb_index_of[slot] * DataLen;
    thp_set_t live;

    if (sym_sb_seq != thp_sb_seq || sb_block[slot] != thp_block)
      mismatch("THP output", "sub-block order", cycle, sym_sb_seq, thp_sb_seq);
    taps_for_block(thp_block, taps);
    for (int i = 0; i < DataLen; i++) thp_v[i] = sscr[base+i] ? -sb_syms[slot][i] : sb_syms[slot][i];
    qph_dpi_thp(thp_v, taps, thp_x);
    for (int i = 0; i < DataLen; i++) begin
      int expected = qph_dpi_data_scale(thp_x[i], data_scale);
      if (thp_out[i] != expected)
        mismatch("THP output", $sformatf("block %0d sub-block %0d symbol %0d (V %0d, X %0d)", thp_block,
                                         sb_index_of[slot], i, thp_v[i], thp_x[i]), thp_cycles[i], expected,
                 thp_out[i]);
    end
    foreach (taps[i]) live[i] = thp_tap_t'(taps[i]);
    if (taps_active !== live)
      mismatch("THP output", $sformatf("taps_active_o in block %0d", thp_block), cycle, 0, 1);
    subblocks_checked++;
  endfunction

  function automatic void watch_thp();
    req_obs_t front;
    int pos;
    if (thp_pending.size() > 0 && thp_pending[0].cycle + longint'(THP_LAT) < cycle)
      mismatch("THP output", "DAC word missing for a symbol", thp_pending[0].cycle + THP_LAT, 1, 0);
    if (!thp_valid) return;
    if (thp_pending.size() == 0) mismatch("THP output", "DAC word without a symbol", cycle, 0, 1);
    front = thp_pending.pop_front();
    if (front.cycle + longint'(THP_LAT) != cycle)
      mismatch("THP output", "latency", cycle, THP_LAT, cycle - front.cycle);
    if (thp_req !== front.req) mismatch("THP output", "dac_req_o", cycle, front.req, thp_req);
    if (thp_req.blk_first) thp_block++;
    if (thp_req.sb_first) thp_sb_seq++;
    pos = int'(thp_req.cw) * int'(CW_SYMS) + int'(thp_req.cw_sym);
    thp_out[pos] = int'(thp_dac);
    thp_cycles[pos] = cycle;
    if (pos == DataLen - 1) check_subblock();
  endfunction

  //--------------------------------------------------------------------------
  // DAC words against the streaming model
  //--------------------------------------------------------------------------
  function automatic void pull_model();
    int info[TX_INFO];
    int fields[HDR_FIELDS];
    while (dac_queue.size() > 0 && qph_dpi_tx_queued(model_tx) >= 16) begin
      dac_obs_t obs = dac_queue.pop_front();
      int block = int'(model_n / BlockLen);
      int index = int'(model_n % BlockLen);
      int expected;

      // Give the model the same header fields and commits as the framer
      if (index == 0) begin
        if (fields_block[block%4] != block) fail($sformatf("no header fields recorded for block %0d", block));
        fields = fields_for[block%4];
        qph_dpi_tx_header(model_tx, fields);
      end
      for (int i = 0; i < num_commits; i++)
        if (block == commit_block[i] && index == commit_pos[i])
          qph_dpi_tx_announce(model_tx, commit_set[i], commit_taps[i], commit_len[i] == 0 ? 1 : commit_len[i]);

      expected = qph_dpi_tx_pull(model_tx, info);

      if (obs.blk_start !== (index == 0))
        mismatch("framer DAC", $sformatf("blk_start_o at block %0d position %0d", block, index), obs.cycle,
                 index == 0, obs.blk_start);
      if (obs.dac != expected)
        mismatch("framer DAC", $sformatf("block %0d position %0d (kind %0d, sub-block %0d, symbol %0d)", block, index,
                                         info[2], info[3], info[4]), obs.cycle, expected, obs.dac);
      if (obs.blk_count != (block & 16'hFFFF))
        mismatch("framer DAC", $sformatf("blk_count_o at position %0d", index), obs.cycle, block, obs.blk_count);
      model_n++;
      dac_checked++;
    end
  endfunction

  function automatic void watch_dac();
    commit_pulse <= 1'b0;
    if (!dac_started) begin
      if (!blk_start) begin
        if (dac !== '0) mismatch("framer DAC", "word ahead of the first block", cycle, 0, dac);
        return;
      end
      dac_started = 1'b1;
    end
    if (blk_start) begin
      dac_block++;
      dac_pos = 0;
      $display("cycle %0d: block %0d, %0d frames sent, %0d decoded, %0d codewords, %0d sub-blocks, %0d DAC words",
               cycle, dac_block, frames_sent, frames_decoded, codewords_checked, subblocks_checked, dac_checked);
    end else begin
      dac_pos++;
    end
    dac_queue.push_back('{cycle, int'(dac), blk_start, int'(blk_count)});

    // Drive the header fields of the next block and the commits
    if (dac_pos == 1000) set_fields(dac_block + 1);
    for (int i = 0; i < num_commits; i++) begin
      if (commit_edge) begin
        if (commit_block[i] > 0 && dac_block == commit_block[i] - 1 && dac_pos == BlockLen - 2) drive_commit(i);
      end else if (dac_block == commit_block[i] && dac_pos == commit_pos[i]) begin
        drive_commit(i);
      end
    end
    pull_model();
  endfunction

  // The framer samples a commit one cycle later, while it processes the position after the next DAC word
  function automatic void drive_commit(int i);
    commit_pulse <= 1'b1;
    active_commit = i;
    $display("cycle %0d: commit of THP set %0d with countdown %0d%s, live from block %0d", cycle, commit_set[i],
             commit_len[i], commit_edge ? " in the block start cycle" : "", switch_block[i]);
  endfunction

  //--------------------------------------------------------------------------
  // Clocks and reset
  //--------------------------------------------------------------------------
  initial begin
    wait (enable === 1'b1);

    // Assert the resets with an edge, so that every flop is cleared before the first clock
    #1;
    rst_tx_n = 1'b0;
    rst_client_n = 1'b0;
    read_settings();
    tx_half = 1.0e6 / 325.0 / 2.0;
    client_half = 4000.0 / (1.0 + client_ppm * 1.0e-6);
    $display("txchain: CW_PER_SB %0d, %0.2f blocks, client %0.1f ppm, traffic %s, lengths %0d to %0d, scale %0d",
             CW_PER_SB, blocks, client_ppm, traffic, len_min, len_max, data_scale);
    $display("txchain: pilot amplitude %0d, header amplitude %0d, %s taps, %0d commits", pilot_amp, hdr_amp,
             taps_kind, num_commits);

    // Build the scrambler sequences of one block
    qph_dpi_lfsr(int'(BSCR_LFSR_LEN), int'(BSCR_LFSR_TAP), int'(BSCR_LFSR_SEED), bscr);
    qph_dpi_lfsr(int'(SSCR_LFSR_LEN), int'(SSCR_LFSR_TAP), int'(SSCR_LFSR_SEED), sscr);

    // Create the model instances
    begin
      int zero[16];
      foreach (zero[i]) zero[i] = 0;
      model_tx = qph_dpi_tx_create(CW_PER_SB, pilot_amp, hdr_amp, data_scale, 0, 0, zero);
    end
    dec65 = qph_dpi_dec65_create();
    if (model_tx == 0 || dec65 == 0) fail("model instances not created");
    qph_dpi_tx_trace_blocks(model_tx, 0);

    pilot_amp_port = amp_t'(pilot_amp);
    hdr_amp_port = amp_t'(hdr_amp);
    scale = scale_t'(data_scale);

    fork
      forever #(tx_half) clk_tx = ~clk_tx;
      forever #(client_half) clk_client = ~clk_client;
    join_none

    repeat (20) @(posedge clk_tx);
    @(negedge clk_tx);
    rst_tx_n = 1'b1;
    rst_client_n = 1'b1;
    running = 1'b1;

    // Commit in the first cycle after reset, which is the start cycle of block 0
    if (commit_edge && commit_block[0] == 0) begin
      $display("cycle 0: commit of THP set %0d with countdown %0d in the block start cycle, live from block %0d",
               commit_set[0], commit_len[0], switch_block[0]);
      reset_commit = 1'b1;
      @(posedge clk_tx);
      reset_commit <= 1'b0;
    end
    end_cycle = longint'(blocks * BlockLen) + 8;
  end

  //--------------------------------------------------------------------------
  // GMII driver
  //--------------------------------------------------------------------------
  real line_ratio = real'(BlockBits) * 64.0 / 65.0 / 8.0 / (real'(BlockLen) * 125.0 / 325.0);
  real excess;

  initial begin
    wait (enable === 1'b1);
    wait (running === 1'b1);
    void'($urandom(seed + 1));
    excess = margin * (1.0 - line_ratio * (1.0 + client_ppm * 1.0e-6));
    if (excess < 0.0) excess = 0.0;
    repeat (400) @(posedge clk_client);
    while (!traffic_stop) begin
      automatic int length = len_min + int'($urandom_range(len_max - len_min));
      automatic int gap = int'($ceil((8.0 + 2.0 * excess * real'(length + 8)) / (1.0 - 2.0 * excess)));
      automatic int drawn = traffic == "b2b" ? gap_min : gap_min + int'($urandom_range(gap_max - gap_min));
      automatic int er_at = -1;
      automatic bit runt = runt_pct > 0 && int'($urandom_range(99)) < runt_pct;

      // Make every gap long enough for the rate adapter, which deletes every other idle byte after the first 8
      if (drawn > gap) gap = drawn;

      // Put tx_er on one byte of the preamble and SFD of some frames
      if (er_pct > 0 && int'($urandom_range(99)) < er_pct) er_at = int'($urandom_range(7));

      // Send a frame of 1 to 7 bytes in place of some, half of them with tx_er.
      // Its start block is bad, so the decoder may mark it whatever its bytes.
      if (runt) begin
        length = int'($urandom_range(1, 7)) - 8;
        er_at = $urandom_range(1) ? int'($urandom_range(length + 7)) : -1;
        runts_sent++;
        if (er_at >= 0) runts_er++;
      end

      // Send preamble, SFD, frame number and random bytes
      sent_lengths.push_back(length + 8);
      sent_ids.push_back(frames_sent);
      sent_er.push_back(runt ? 0 : er_at);
      sent_runt.push_back(runt);
      model_lengths.push_back(length + 8);
      model_er.push_back(er_at);
      for (int i = 0; i < length + 8; i++) begin
        automatic int value;
        if (i < 7) value = int'(GMII_PREAMBLE);
        else if (i == 7) value = int'(GMII_SFD);
        else if (i < 12) value = (frames_sent >> (8 * (i - 8))) & 8'hFF;
        else value = int'($urandom_range(255));
        sent_bytes.push_back(value);
        model_bytes.push_back(value);
        @(posedge clk_client);
        gmii_txd <= 8'(value);
        gmii_tx_en <= 1'b1;
        gmii_tx_er <= i == er_at;
      end
      frames_sent++;
      for (int i = 0; i < gap; i++) begin
        @(posedge clk_client);
        gmii_txd <= '0;
        gmii_tx_en <= 1'b0;
        gmii_tx_er <= 1'b0;
      end
    end
  end

  always @(posedge clk_client) begin
    if (running) begin
      if (client_frame_drop != 0 || client_frame_cut)
        fail($sformatf("the PCS dropped or cut a client frame (%0d sent)", frames_sent));
    end
  end

  //--------------------------------------------------------------------------
  // Monitors
  //--------------------------------------------------------------------------
  always @(posedge clk_tx) begin
    if (enable && !running && cycle == 0 && fields_block[0] != 0) begin
      void'($urandom(seed + 2));
      set_fields(0);
    end
    if (running && !stopped) begin
      watch_take();
      watch_request();
      watch_symbol();
      watch_thp();
      watch_dac();
      if (tx_frame_cut) fail("the PCS cut a frame on the line side (tx_frame_cut_o)");
      inserts += int'(tx_idle_insert);
      deletes += int'(tx_idle_delete);
      if (commit_refused) fail("the framer refused a commit");
      if (dac_block >= 0 && real'(dac_block) >= blocks - 1.0) traffic_stop = 1'b1;
      cycle++;
      if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", cycle));
      if (cycle >= end_cycle) finish_run();
    end
  end

  function automatic void finish_run();
    longint min_words = longint'(blocks * BlockLen) - 400;
    longint min_codewords = longint'(blocks * NUM_SUBBLOCKS * CW_PER_SB) - 2;
    running = 1'b0;
    $display("txchain: %0d frames sent, %0d decoded, %0d 65-bit blocks, %0d idle bytes inserted, %0d deleted",
             frames_sent, frames_decoded, blocks65, inserts, deletes);
    $display("txchain: %0d codewords, %0d data sub-blocks and %0d DAC words checked, %0d words left unchecked",
             codewords_checked, subblocks_checked, dac_checked, dac_queue.size());
    if (er_pct > 0) begin
      int lanes_hit = 0;
      foreach (er_in_start[k]) lanes_hit += er_in_start[k] != 0;
      $display("txchain: %0d frames compared with the model's 65-bit blocks, tx_er in the start group by lane 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d, %0d behind it",
               frames_compared, er_in_start[0], er_in_start[1], er_in_start[2], er_in_start[3], er_in_start[4],
               er_in_start[5], er_in_start[6], er_in_start[7], er_after_start);
      if (lanes_hit < 4) fail($sformatf("tx_er in the start group of only %0d start lanes", lanes_hit));
      if (er_after_start == 0) fail("no frame with tx_er behind its start group");
    end
    if (runt_pct > 0) begin
      $display("txchain: %0d frames of under 8 bytes, %0d of them with tx_er", runts_sent, runts_er);
      if (runts_er == 0 || runts_er == runts_sent) fail("frames of under 8 bytes not sent both with and without tx_er");
    end
    if (frames_sent == 0) fail("no frame sent");
    if (sent_lengths.size() != 0 || in_frame)
      fail($sformatf("%0d frames sent but not decoded at the end", sent_lengths.size()));
    if (dac_checked < min_words) fail($sformatf("only %0d DAC words checked, %0d expected", dac_checked, min_words));
    if (codewords_checked < min_codewords)
      fail($sformatf("only %0d codewords checked, %0d expected", codewords_checked, min_codewords));
    if (subblocks_checked < min_codewords / CW_PER_SB)
      fail($sformatf("only %0d sub-blocks checked", subblocks_checked));
    if (tx_set != 4'(commit_set[num_commits-1]) && real'(switch_block[num_commits-1]) < blocks)
      fail($sformatf("tx_set_o %0d at the end", tx_set));
    if (stopped) return;
    $display("TEST PASSED");
    $finish;
  endfunction

endmodule
