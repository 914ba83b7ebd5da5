// Receive chain bench for one block size

module tb_rxchain_bench #(
    parameter int unsigned CW_PER_SB = 1
) (
    input logic enable
);

  import qph_pkg::*;
  import qph_model_dpi::*;
  import qph_channel_dpi::*;

  localparam int DataLen = int'(CW_PER_SB * CW_SYMS);
  localparam int Period = int'(SMALL_LEN) + DataLen;
  localparam int BlockLen = int'(NUM_SUBBLOCKS) * Period;
  localparam int BlockBits = int'(NUM_SUBBLOCKS * CW_PER_SB * CW_PAYLOAD_BITS);
  localparam int CwPerBlock = int'(NUM_SUBBLOCKS * CW_PER_SB);
  localparam int Points = int'(CW_POINTS);
  localparam int Ring = 8;
  localparam int EqLat = int'(qph_eq_pkg::EQ_LAT);

  //--------------------------------------------------------------------------
  // Case settings
  //--------------------------------------------------------------------------
  int unsigned seed;
  int profile;
  real snr_db;
  real blocks;
  real tail;
  real client_ppm;
  real client_rate;
  int pilot_amp;
  int hdr_amp;
  int offset;
  int len_min;
  int len_max;
  int gap_min;
  int gap_max;
  bit do_switch;
  int switch_len;
  bit expect_fail;
  int min_frames;
  int min_split;
  longint max_cycles;

  //--------------------------------------------------------------------------
  // Clocks, resets and ports
  //--------------------------------------------------------------------------
  logic clk_rx = 1'b0;
  logic clk_client = 1'b0;
  logic rst_rx_n = 1'b1;
  logic rst_client_n = 1'b1;

  logic smp_valid = 1'b0;
  adc_word_t smp = '0;
  rx_tag_t smp_tag = '0;
  logic cfg_valid = 1'b0;
  qph_eq_pkg::eq_cfg_t cfg = '0;
  logic psw_next;
  logic [3:0] psw_set;
  logic eq_valid;
  ffe_out_t eq_out;
  rx_tag_t eq_tag;
  qph_eq_pkg::commit_seq_t active_seq;
  logic armed;

  logic hdr_valid;
  hdr_msg_t hdr_msg;
  logic hdr_fail;
  logic psw_pending;
  logic phase_valid;
  logic [6:0] phase65;
  link_state_e partner_state;
  logic [3:0] partner_tx_set;
  link_state_e link_state;
  logic link_up;
  logic [31:0] hdr_fail_count;
  logic [31:0] hdr_good_count;
  logic [31:0] hdr_corrected_count;

  logic hb_valid;
  logic [3:0] hb_bits;
  logic hb_first;
  logic hb_last;
  cw_tag_t hb_tag;
  logic [1:0] hb_slot;
  logic hb_cut;
  logic l2_rd_en;
  logic [1:0] l2_rd_slot;
  logic [8:0] l2_rd_point;
  l2_point_t l2_rd_data;

  logic dec_valid;
  logic [3:0] dec_bits;
  logic dec_first;
  logic dec_last;
  logic dec_fail;
  qph_bch_dec_pkg::bch_count_t dec_count;
  cw_tag_t dec_tag;
  logic [1:0] dec_slot;
  logic dec_cut;

  logic [7:0] gmii_rxd;
  logic gmii_rx_dv;
  logic gmii_rx_er;
  logic phase_locked;
  logic pcs_ready;
  qph_msd2_pkg::count_t cw_fail_count;
  qph_msd2_pkg::count_t bits_corrected_count;
  qph_msd2_pkg::count_t blk_err_count;
  qph_msd2_pkg::count_t phase_mismatch_count;
  qph_msd2_pkg::fill_t ebuf_fill_sample;
  qph_msd2_pkg::count_t idle_insert_count;
  qph_msd2_pkg::count_t idle_delete_count;
  qph_msd2_pkg::count_t ebuf_bad_frame_count;

  qph_eq #(
      .CW_PER_SB(CW_PER_SB)
  ) u_eq (
      .clk_i              (clk_rx),
      .rst_ni             (rst_rx_n),
      .smp_valid_i        (smp_valid),
      .smp_i              (smp),
      .smp_tag_i          (smp_tag),
      .cfg_valid_i        (cfg_valid),
      .cfg_i              (cfg),
      .psw_next_i         (psw_next),
      .psw_set_i          (psw_set),
      .partner_valid_i    (partner_state != LS_S1_ONLY),
      .partner_set_i      (partner_tx_set),
      .psw_pending_i      (psw_pending),
      .pilot_amp_i        (amp_t'(pilot_amp)),
      .hdr_amp_i          (amp_t'(hdr_amp)),
      .eq_valid_o         (eq_valid),
      .eq_o               (eq_out),
      .eq_tag_o           (eq_tag),
      .active_commit_seq_o(active_seq),
      .armed_o            (armed),
      .mode_i             (EQ_MODE_FIXED),
      .train_restart_i    (1'b0),
      .lag_i              ('0),
      .adapt_cfg_i        (qph_eq_pkg::ADAPT_CFG_RESET),
      .report_o           (),
      .pilots_o           (),
      .est_valid_o        (),
      .est_main_lag_o     (),
      .status_o           ()
  );

  qph_link #(
      .CW_PER_SB(CW_PER_SB)
  ) u_link (
      .clk_i                (clk_rx),
      .rst_ni               (rst_rx_n),
      .eq_valid_i           (eq_valid),
      .eq_i                 (eq_out),
      .eq_tag_i             (eq_tag),
      .locked_i             (rst_rx_n),
      .timing_lock_i        (rst_rx_n),
      .lock_lost_i          (1'b0),
      .pilots_i             (1'b1),
      .cw_valid_i           (dec_valid && dec_first),
      .cw_fail_i            (dec_fail),
      .cw_corrected_i       (dec_count),
      .cw_num_lsb_i         (dec_tag.cw_num[1:0]),
      .pcs_ready_i          (pcs_ready),
      .eq_mode_o            (),
      .train_restart_o      (),
      .eq_report_i          ('0),
      .dd_enable_o          (),
      .dd_hold_o            (),
      .acq_restart_o        (),
      .force_data_i         (1'b1),
      .auto_start_i         (1'b0),
      .fallback_enable_i    (1'b0),
      .hdr_fail_limit_i     (4'd8),
      .link_up_run_i        (8'd64),
      .quality_threshold_i  (8'd0),
      .train_timeout_i      (8'd0),
      .offer_timeout_i      (8'd0),
      .data_timeout_i       (8'd0),
      .tx_o                 (),
      .hdr_valid_o          (hdr_valid),
      .hdr_msg_o            (hdr_msg),
      .hdr_fail_o           (hdr_fail),
      .psw_pending_o        (psw_pending),
      .psw_next_o           (psw_next),
      .psw_set_o            (psw_set),
      .phase_valid_o        (phase_valid),
      .phase65_o            (phase65),
      .partner_state_o      (partner_state),
      .partner_rx_up_o      (),
      .partner_tx_set_o     (partner_tx_set),
      .state_o              (link_state),
      .rx_up_o              (),
      .link_up_o            (link_up),
      .fallback_o           (),
      .link_quality_o       (),
      .relink_count_o       (),
      .fallback_count_o     (),
      .relink_cause_o       (),
      .hdr_fail_count_o     (hdr_fail_count),
      .hdr_good_count_o     (hdr_good_count),
      .hdr_corrected_count_o(hdr_corrected_count)
  );

  qph_msd1 #(
      .CW_PER_SB(CW_PER_SB)
  ) u_msd1 (
      .clk_i        (clk_rx),
      .rst_ni       (rst_rx_n),
      .eq_valid_i   (eq_valid),
      .eq_i         (eq_out),
      .eq_tag_i     (eq_tag),
      .hb_valid_o   (hb_valid),
      .hb_bits_o    (hb_bits),
      .hb_first_o   (hb_first),
      .hb_last_o    (hb_last),
      .hb_tag_o     (hb_tag),
      .hb_slot_o    (hb_slot),
      .hb_cut_o     (hb_cut),
      .l2_rd_en_i   (l2_rd_en),
      .l2_rd_slot_i (l2_rd_slot),
      .l2_rd_point_i(l2_rd_point),
      .l2_rd_data_o (l2_rd_data)
  );

  qph_bch_dec u_bch (
      .clk_i      (clk_rx),
      .rst_ni     (rst_rx_n),
      .hb_valid_i (hb_valid),
      .hb_bits_i  (hb_bits),
      .hb_first_i (hb_first),
      .hb_last_i  (hb_last),
      .hb_tag_i   (hb_tag),
      .hb_slot_i  (hb_slot),
      .hb_cut_i   (hb_cut),
      .dec_valid_o(dec_valid),
      .dec_bits_o (dec_bits),
      .dec_first_o(dec_first),
      .dec_last_o (dec_last),
      .dec_fail_o (dec_fail),
      .dec_count_o(dec_count),
      .dec_tag_o  (dec_tag),
      .dec_slot_o (dec_slot),
      .dec_cut_o  (dec_cut)
  );

  qph_msd2 #(
      .CW_PER_SB(CW_PER_SB)
  ) u_msd2 (
      .clk_rx_i              (clk_rx),
      .rst_rx_ni             (rst_rx_n),
      .clk_client_i          (clk_client),
      .rst_client_ni         (rst_client_n),
      .client_stop_i         (1'b0),
      .dec_valid_i           (dec_valid),
      .dec_bits_i            (dec_bits),
      .dec_first_i           (dec_first),
      .dec_last_i            (dec_last),
      .dec_fail_i            (dec_fail),
      .dec_ignore_i          (1'b0),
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
      .ready_o               (pcs_ready),
      .cw_fail_count_o       (cw_fail_count),
      .bits_corrected_count_o(bits_corrected_count),
      .blk_err_count_o       (blk_err_count),
      .phase_mismatch_count_o(phase_mismatch_count),
      .ebuf_fill_sample_o    (ebuf_fill_sample),
      .idle_insert_count_o   (idle_insert_count),
      .idle_delete_count_o   (idle_delete_count),
      .ebuf_bad_frame_count_o(ebuf_bad_frame_count)
  );

  //--------------------------------------------------------------------------
  // Run state
  //--------------------------------------------------------------------------
  longint cycle;
  longint samples;
  longint stop_cycle;
  longint end_cycle;
  bit running;
  bit stopped;
  bit traffic_on;
  int quiet;
  int model_tx;
  int model_rx;
  int chan;
  int delay[2];
  int ffe[2][16];
  int fb[2][16];
  real adc_gain[2];
  bit rx_armed;

  // Model records waiting for the RTL
  int sym_rec[$][RX_SYM_REC];
  longint eq_outputs;
  longint eq_checked;
  int q_store[Ring][CW_SYMS];

  int model_hard[Ring][CW_POINTS];
  int model_corr[Ring][CW_POINTS];
  int model_fail[Ring];
  int model_count[Ring];
  int model_cws;

  typedef struct {
    longint cycle;
    int cw;
    int point;
    int bits;
    bit first;
    bit last;
    cw_tag_t tag;
    int slot;
  } hb_obs_t;
  hb_obs_t hb_queue[$];
  int hb_cw = -1;
  int hb_point;
  longint points_checked;
  int slot_cw[3];

  int dec_cw = -1;
  int dec_point;
  int dec_failed;
  longint dec_corrected;
  int dec_codewords;

  typedef struct {
    longint cycle;
    int slot;
    int point;
  } read_obs_t;
  read_obs_t read_queue[$];
  longint reads_checked;

  typedef struct {
    int block;
    int valid;
    int fields[HDR_FIELDS];
  } hdr_rec_t;
  hdr_rec_t hdr_queue[$];
  int headers_checked;
  int headers_good;

  // Client frames sent, decoded by the model and by the RTL
  int sent_data[$];
  int sent_start[int];
  int sent_len[int];
  int frames_pushed;
  int tx_pulls;

  int tx_blk[$][3];
  int tx_frame = -1;
  int tx_next_frame;
  int frame_first_blk[int];
  int frame_last_blk[int];
  bit blk_hit[int];
  int rx_blocks;
  int first_blk;

  int model_bytes[$];
  bit model_frame_bad;
  bit model_good[int];
  int model_frames_good;
  int model_frames_bad;
  int model_queue_data[$];
  int model_queue_len[$];
  bit model_queue_bad[$];
  int model_false_carrier;
  bit model_fc_run;

  int rtl_bytes[$];
  bit rtl_frame_bad;
  bit rtl_in_frame;
  bit rtl_good[int];
  int rtl_frames_good;
  int rtl_frames_bad;
  int rtl_false_carrier;
  bit rtl_fc_run;
  int last_good_id = -1;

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
  // Position tags
  //--------------------------------------------------------------------------
  function automatic rx_tag_t tag_at(int position);
    rx_tag_t tag = '0;
    int sb = position / Period;
    int rest = position % Period;
    tag.blk_start = position == 0;
    tag.sb_index = 5'(sb);
    if (rest < int'(SMALL_LEN)) begin
      tag.sym = 13'(rest);
      if (sb == 0) begin
        tag.kind = SB_S1;
      end else if (sb % 2 == 1) begin
        tag.kind = SB_PHS;
        tag.small_index = 4'((sb - 1) / 2);
      end else begin
        tag.kind = SB_S2;
        tag.small_index = 4'((sb - 2) / 2);
      end
    end else begin
      tag.kind = SB_DATA;
      tag.sym = 13'(rest - int'(SMALL_LEN));
      tag.cw = 3'((rest - int'(SMALL_LEN)) / int'(CW_SYMS));
      tag.cw_sym = 10'((rest - int'(SMALL_LEN)) % int'(CW_SYMS));
    end
    return tag;
  endfunction

  // Sample k of the run, with the line delay ahead of block 0
  function automatic rx_tag_t sample_tag(longint k);
    longint position = (k - offset + longint'(BlockLen)) % BlockLen;
    return tag_at(int'(position));
  endfunction

  //--------------------------------------------------------------------------
  // Settings and coefficient sets
  //--------------------------------------------------------------------------
  function automatic qph_eq_pkg::eq_cfg_t make_cfg(int set, int number, bit apply_now, int commit_number);
    qph_eq_pkg::eq_cfg_t word = '0;
    for (int i = 0; i < 16; i++) begin
      word.ffe_taps[i] = ffe_tap_t'(ffe[set][i]);
      word.fb_taps[i] = thp_tap_t'(fb[set][i]);
    end
    word.main_delay = 4'(delay[set]);
    word.partner_set = 4'(number);
    word.apply_now = apply_now;
    word.commit_seq = 8'(commit_number);
    return word;
  endfunction

  function automatic void read_settings();
    int status;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("profile=%d", profile)) profile = PROFILE_15M;
    if (!$value$plusargs("snr=%f", snr_db)) snr_db = 300.0;
    if (!$value$plusargs("blocks=%f", blocks)) blocks = 5.0;
    if (!$value$plusargs("tail=%f", tail)) tail = CW_PER_SB == 1 ? 0.5 : 0.15;
    if (!$value$plusargs("offset=%d", offset)) offset = 5;
    if (!$value$plusargs("client_ppm=%f", client_ppm)) client_ppm = 0.0;

    // Run the client at the line's byte rate of the block size if asked
    client_rate = 1.0;
    if ($test$plusargs("client_match"))
      client_rate = real'(BlockBits) * 64.0 / 65.0 / real'(BlockLen) * 325.0 / 1000.0;
    if (!$value$plusargs("pilot_amp=%d", pilot_amp)) pilot_amp = int'(PILOT_AMP_DEFAULT);
    if (!$value$plusargs("hdr_amp=%d", hdr_amp)) hdr_amp = int'(HDR_AMP_DEFAULT);
    if (!$value$plusargs("len_min=%d", len_min)) len_min = 64;
    if (!$value$plusargs("len_max=%d", len_max)) len_max = CW_PER_SB == 1 ? 200 : 1522;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 12;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 200;
    if (!$value$plusargs("switch_len=%d", switch_len)) switch_len = 2;
    if (!$value$plusargs("min_frames=%d", min_frames)) min_frames = 20;
    if (!$value$plusargs("min_split=%d", min_split)) min_split = 0;
    do_switch = $test$plusargs("switch");
    expect_fail = $test$plusargs("expect_fail");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = longint'((blocks + 0.5) * BlockLen) + 20000;
    void'($urandom(seed));

    // Design the sets, the second one for a lower SNR
    status = qph_chan_coef(profile, snr_db, delay[0], ffe[0], fb[0], adc_gain[0]);
    if (status < 0) fail("no coefficient set for the channel");
    status = qph_chan_coef(profile, (snr_db < 200.0 ? snr_db : 40.0) - 2.0, delay[1], ffe[1], fb[1], adc_gain[1]);
    if (status < 0) fail("no second coefficient set for the channel");
  endfunction

  //--------------------------------------------------------------------------
  // Model transmitter
  //--------------------------------------------------------------------------
  function automatic void push_traffic();
    while (traffic_on && qph_dpi_tx_queued(model_tx) < 64) begin
      int length = len_min + int'($urandom_range(len_max - len_min));
      int gap = gap_min + int'($urandom_range(gap_max - gap_min));
      sent_start[frames_pushed] = sent_data.size();
      sent_len[frames_pushed] = length + 8;
      for (int i = 0; i < length + 8; i++) begin
        int value;
        if (i < 7) value = int'(GMII_PREAMBLE);
        else if (i == 7) value = int'(GMII_SFD);
        else if (i < 12) value = (frames_pushed >> (8 * (i - 8))) & 8'hFF;
        else value = int'($urandom_range(255));
        sent_data.push_back(value);
        qph_dpi_tx_push_byte(model_tx, value, 1, 0);
      end
      for (int i = 0; i < gap; i++) qph_dpi_tx_push_byte(model_tx, 0, 0, 0);
      frames_pushed++;
    end
  endfunction

  function automatic void random_header();
    int fields[HDR_FIELDS];
    foreach (fields[i]) fields[i] = 0;
    fields[0] = int'(LS_DATA);
    fields[6] = int'($urandom_range(15));
    for (int i = 0; i < 16; i++) fields[7+i] = int'($urandom_range(16383));
    fields[23] = int'($urandom_range(255));
    fields[24] = int'($urandom_range(1));
    fields[25] = int'($urandom_range(1));
    fields[26] = int'($urandom_range(1));
    qph_dpi_tx_header(model_tx, fields);
  endfunction

  // Map the 65-bit blocks sent to their frames
  function automatic void trace_tx_blocks();
    int blk[3];
    while (qph_dpi_tx_pull_block(model_tx, blk)) begin
      int index = tx_blk.size();
      tx_blk.push_back(blk);
      if (blk[2] == 1) begin
        int kind = (blk[0] >> 3) & 7;
        if (kind == int'(CK_START)) begin
          tx_frame = tx_next_frame++;
          frame_first_blk[tx_frame] = index;
        end else if (kind == int'(CK_TERM) && tx_frame >= 0) begin
          frame_last_blk[tx_frame] = index;
          tx_frame = -1;
        end
      end
    end
  endfunction

  //--------------------------------------------------------------------------
  // Model receiver outputs
  //--------------------------------------------------------------------------
  function automatic void model_frame_done();
    int id;
    if (model_frame_bad) begin
      model_frames_bad++;
    end else if (frame_id(model_bytes, id)) begin
      model_good[id] = 1'b1;
      model_frames_good++;
    end
    model_queue_len.push_back(model_bytes.size());
    model_queue_bad.push_back(model_frame_bad);
    foreach (model_bytes[i]) model_queue_data.push_back(model_bytes[i]);
    model_bytes.delete();
    model_frame_bad = 1'b0;
  endfunction

  function automatic void pull_receiver();
    int rec[RX_SYM_REC];
    int blk[3];
    int error;
    int block;
    int valid;
    int fields[HDR_FIELDS];
    int data;
    int dv;
    int er;

    while (qph_dpi_rx_pull_sym(model_rx, rec)) sym_rec.push_back(rec);

    // Collect headers, arm on the countdown
    while (qph_dpi_rx_pull_hdr(model_rx, block, valid, fields)) begin
      hdr_rec_t hdr;
      hdr.block = block;
      hdr.valid = valid;
      hdr.fields = fields;
      hdr_queue.push_back(hdr);

      // The first good header gives the phase of the next block, where decoding starts
      if (valid && first_blk < 0) first_blk = ((block + 1) * BlockBits + 64) / 65;
      if (do_switch && valid && fields[5] != 0 && !rx_armed) begin
        qph_dpi_rx_arm(model_rx, 2, delay[1], ffe[1], fb[1]);
        rx_armed = 1'b1;
      end
    end

    // Map the error flags to the blocks sent
    while (qph_dpi_rx_pull_blk(model_rx, blk, error)) begin
      int index = first_blk + rx_blocks;
      if (first_blk < 0) fail("model blocks ahead of the first good header");
      if (index >= tx_blk.size()) fail("model receiver ahead of the transmitter trace");
      if (error) blk_hit[index] = 1'b1;
      else if (blk[0] != tx_blk[index][0] || blk[1] != tx_blk[index][1] || blk[2] != tx_blk[index][2])
        fail($sformatf("model block %0d differs from block %0d sent without an error flag", rx_blocks, index));
      rx_blocks++;
    end

    // Collect the client frames
    while (qph_dpi_rx_pull_byte(model_rx, data, dv, er)) begin
      if (dv) begin
        model_bytes.push_back(data);
        model_frame_bad |= er[0];
        model_fc_run = 1'b0;
      end else begin
        if (model_bytes.size() > 0) model_frame_done();
        if (er && !model_fc_run) model_false_carrier++;
        model_fc_run = er[0];
      end
    end
  endfunction

  function automatic bit load_codeword();
    int block;
    int number;
    int fail_flag;
    int count;
    int rec[RX_POINT_REC];
    int slot = model_cws % Ring;
    if (!qph_dpi_rx_pull_cw(model_rx, block, number, fail_flag, count)) return 1'b0;
    if (block * CwPerBlock + number != model_cws)
      fail($sformatf("model codeword %0d of block %0d out of order", number, block));
    if (dec_cw >= 0 && model_cws - dec_cw >= Ring) fail("model codewords overrun the reference ring");
    model_fail[slot] = fail_flag;
    model_count[slot] = count;
    for (int p = 0; p < Points; p++) begin
      if (!qph_dpi_rx_pull_point(model_rx, rec)) fail("model points missing");
      if (rec[2] != p) fail("model points out of order");
      model_hard[slot][p] = rec[3];
      model_corr[slot][p] = rec[4];
    end
    model_cws++;
    return 1'b1;
  endfunction

  //--------------------------------------------------------------------------
  // Equalizer output
  //--------------------------------------------------------------------------
  function automatic void watch_eq();
    longint k;
    longint n;
    int rec[RX_SYM_REC];
    int expected;
    rx_tag_t sent_tag;
    if (!eq_valid) return;
    k = eq_outputs++;
    sent_tag = sample_tag(k);
    if (eq_tag !== sent_tag) mismatch("equalizer output", $sformatf("tag of sample %0d", k), cycle, sent_tag, eq_tag);
    if (k < offset) return;
    n = k - offset;
    if (sym_rec.size() == 0) fail($sformatf("model has no symbol %0d", n));
    rec = sym_rec[0];
    sym_rec.delete(0);
    if (longint'(rec[0]) * BlockLen + rec[1] != n)
      fail($sformatf("model symbol %0d of block %0d, expected symbol %0d", rec[1], rec[0], n));
    expected = rec[2] == int'(SB_DATA) ? rec[3] : rec[4];
    if (int'(eq_out) != expected)
      mismatch("equalizer output", $sformatf("block %0d position %0d, kind %0d, %s", rec[0], rec[1], rec[2],
                                             rec[2] == int'(SB_DATA) ? "Z" : "H"), cycle, expected, eq_out);
    if (rec[2] == int'(SB_DATA)) begin
      int cw = rec[0] * CwPerBlock + int'(eq_tag.sb_index) * int'(CW_PER_SB) + int'(eq_tag.cw);
      q_store[cw%Ring][eq_tag.cw_sym] = rec[5];
    end
    eq_checked++;
  endfunction

  //--------------------------------------------------------------------------
  // Hard bits of the level-1 detector
  //--------------------------------------------------------------------------
  function automatic void watch_hb();
    hb_obs_t obs;
    if (hb_valid) begin
      if (hb_first) begin
        hb_cw++;
        hb_point = 0;
        slot_cw[hb_slot] = hb_cw;
      end
      obs.cycle = cycle;
      obs.cw = hb_cw;
      obs.point = hb_point++;
      obs.bits = int'(hb_bits);
      obs.first = hb_first;
      obs.last = hb_last;
      obs.tag = hb_tag;
      obs.slot = int'(hb_slot);
      if (hb_cw < 0) mismatch("level-1 detector", "point ahead of the first codeword", cycle, 0, 1);
      hb_queue.push_back(obs);
    end

    // Compare once the model has decoded the codeword
    while (hb_queue.size() > 0) begin
      int slot;
      obs = hb_queue[0];
      if (obs.cw >= model_cws && !load_codeword()) break;
      if (obs.cw >= model_cws) break;
      void'(hb_queue.pop_front());
      slot = obs.cw % Ring;
      if (obs.first !== (obs.point == 0) || obs.last !== (obs.point == Points - 1))
        mismatch("level-1 detector", $sformatf("codeword %0d point %0d first/last", obs.cw, obs.point), obs.cycle,
                 (obs.point == 0) * 2 + (obs.point == Points - 1), obs.first * 2 + obs.last);
      if (int'(obs.tag.cw_num) != obs.cw % CwPerBlock || obs.tag.blk_first !== (obs.cw % CwPerBlock == 0))
        mismatch("level-1 detector", $sformatf("tag of codeword %0d", obs.cw), obs.cycle, obs.cw % CwPerBlock,
                 obs.tag.cw_num);
      if (obs.slot != obs.cw % 3)
        mismatch("level-1 detector", $sformatf("slot of codeword %0d", obs.cw), obs.cycle, obs.cw % 3, obs.slot);
      if (obs.bits != model_hard[slot][obs.point])
        mismatch("level-1 detector", $sformatf("hard bits of codeword %0d point %0d", obs.cw, obs.point), obs.cycle,
                 model_hard[slot][obs.point], obs.bits);
      points_checked++;
    end
  endfunction

  //--------------------------------------------------------------------------
  // Corrected bits, failure flags and counts
  //--------------------------------------------------------------------------
  function automatic void watch_dec();
    int slot;
    if (!dec_valid) return;
    if (dec_first) begin
      dec_cw++;
      dec_point = 0;
      if (dec_cw >= model_cws) mismatch("BCH decoder", "codeword released ahead of the model", cycle, model_cws, dec_cw);
      slot = dec_cw % Ring;
      if (int'(dec_fail) != model_fail[slot])
        mismatch("BCH decoder", $sformatf("failure flag of codeword %0d (block %0d, number %0d)", dec_cw,
                                          dec_cw / CwPerBlock, dec_cw % CwPerBlock), cycle, model_fail[slot], dec_fail);
      if (int'(dec_count) != model_count[slot])
        mismatch("BCH decoder", $sformatf("corrected-bit count of codeword %0d", dec_cw), cycle, model_count[slot],
                 dec_count);
      if (int'(dec_tag.cw_num) != dec_cw % CwPerBlock || dec_tag.blk_first !== (dec_cw % CwPerBlock == 0))
        mismatch("BCH decoder", $sformatf("tag of codeword %0d", dec_cw), cycle, dec_cw % CwPerBlock, dec_tag.cw_num);
      if (int'(dec_slot) != dec_cw % 3)
        mismatch("BCH decoder", $sformatf("slot of codeword %0d", dec_cw), cycle, dec_cw % 3, dec_slot);
      dec_codewords++;
      dec_failed += model_fail[slot];
      dec_corrected += model_count[slot];
      if (model_fail[slot]) $display("cycle %0d: codeword %0d (block %0d, number %0d) failed in the model and the RTL",
                                     cycle, dec_cw, dec_cw / CwPerBlock, dec_cw % CwPerBlock);
    end
    if (dec_cw < 0) mismatch("BCH decoder", "point ahead of the first codeword", cycle, 0, 1);
    slot = dec_cw % Ring;
    if (dec_last !== (dec_point == Points - 1))
      mismatch("BCH decoder", $sformatf("dec_last_o at codeword %0d point %0d", dec_cw, dec_point), cycle,
               dec_point == Points - 1, dec_last);
    if (int'(dec_bits) != model_corr[slot][dec_point])
      mismatch("BCH decoder", $sformatf("corrected bits of codeword %0d point %0d", dec_cw, dec_point), cycle,
               model_corr[slot][dec_point], dec_bits);
    dec_point++;
  endfunction

  //--------------------------------------------------------------------------
  // Level-2 coordinates
  //--------------------------------------------------------------------------
  function automatic void watch_l2();
    if (read_queue.size() > 0 && read_queue[0].cycle + 2 == cycle) begin
      read_obs_t obs = read_queue.pop_front();
      int cw = slot_cw[obs.slot];
      int q0 = q_store[cw%Ring][2*obs.point];
      int q1 = q_store[cw%Ring][2*obs.point+1];
      if (int'(l2_rd_data.c0) != q0 || int'(l2_rd_data.c1) != q1)
        mismatch("level-2 buffer", $sformatf("codeword %0d point %0d (first coordinate %0d, second %0d)", cw,
                                             obs.point, l2_rd_data.c0, l2_rd_data.c1), cycle,
                 int'(l2_rd_data.c0) != q0 ? q0 : q1, int'(l2_rd_data.c0) != q0 ? l2_rd_data.c0 : l2_rd_data.c1);
      reads_checked++;
    end
    if (l2_rd_en) begin
      if (int'(l2_rd_point) >= Points) mismatch("level-2 buffer", "read point", cycle, Points - 1, l2_rd_point);
      if (slot_cw[l2_rd_slot] != dec_cw)
        mismatch("level-2 buffer", "slot read against the codeword released", cycle, dec_cw % 3, l2_rd_slot);
      read_queue.push_back('{cycle, int'(l2_rd_slot), int'(l2_rd_point)});
    end
  endfunction

  //--------------------------------------------------------------------------
  // Header messages
  //--------------------------------------------------------------------------
  function automatic void watch_header();
    hdr_rec_t rec;
    int observed[HDR_FIELDS];
    if (!hdr_valid && !hdr_fail) return;
    if (hdr_valid && hdr_fail) mismatch("header receiver", "valid and fail in one cycle", cycle, 0, 1);
    if (hdr_queue.size() == 0) mismatch("header receiver", "header attempt without a model header", cycle, 0, 1);
    rec = hdr_queue.pop_front();
    if (int'(hdr_valid) != rec.valid)
      mismatch("header receiver", $sformatf("outcome of the header of block %0d", rec.block), cycle, rec.valid,
               hdr_valid);
    headers_checked++;
    if (!hdr_valid) return;
    headers_good++;
    observed[0] = int'(hdr_msg.state);
    observed[1] = int'(hdr_msg.blk_count);
    observed[2] = int'(hdr_msg.phase65);
    observed[3] = int'(hdr_msg.tx_set);
    observed[4] = int'(hdr_msg.next_set);
    observed[5] = int'(hdr_msg.countdown);
    observed[6] = int'(hdr_msg.offer_set);
    for (int i = 0; i < 16; i++) observed[7+i] = int'(hdr_msg.offer_taps[i]) & 16'h3FFF;
    observed[23] = int'(hdr_msg.link_quality);
    observed[24] = int'(hdr_msg.offer_valid);
    observed[25] = int'(hdr_msg.fallback_req);
    observed[26] = int'(hdr_msg.rx_up);
    for (int i = 0; i < HDR_FIELDS; i++)
      if (observed[i] != (rec.fields[i] & (i >= 7 && i < 23 ? 16'h3FFF : 32'hFFFF)))
        mismatch("header receiver", $sformatf("field %0d of the header of block %0d", i, rec.block), cycle,
                 rec.fields[i], observed[i]);
  endfunction

  //--------------------------------------------------------------------------
  // Client bytes
  //--------------------------------------------------------------------------
  function automatic bit frame_id(const ref int bytes[$], output int id);
    id = 0;
    if (bytes.size() < 12) return 1'b0;
    for (int i = 0; i < 4; i++) id |= bytes[8+i] << (8 * i);
    return id >= 0 && id < frames_pushed;
  endfunction

  function automatic void rtl_frame_done();
    int id;
    bit clean_run = !expect_fail;
    if (rtl_frame_bad) begin
      rtl_frames_bad++;
    end else begin
      if (!frame_id(rtl_bytes, id))
        mismatch("client port", "frame without rx_er whose frame number was never sent", cycle, frames_pushed, id);
      if (rtl_bytes.size() != sent_len[id])
        mismatch("client port", $sformatf("length of frame %0d", id), cycle, sent_len[id], rtl_bytes.size());
      foreach (rtl_bytes[i])
        if (rtl_bytes[i] != sent_data[sent_start[id]+i])
          mismatch("client port", $sformatf("frame %0d byte %0d", id, i), cycle, sent_data[sent_start[id]+i],
                   rtl_bytes[i]);
      if (id <= last_good_id) mismatch("client port", "frame order", cycle, last_good_id + 1, id);
      last_good_id = id;
      rtl_good[id] = 1'b1;
      rtl_frames_good++;
    end

    // Compare with the model's frames in a run without failures
    if (clean_run) begin
      int length;
      bit bad;
      if (model_queue_len.size() == 0) mismatch("client port", "frame that the model did not deliver", cycle, 0, 1);
      length = model_queue_len.pop_front();
      bad = model_queue_bad.pop_front();
      if (bad != rtl_frame_bad || length != rtl_bytes.size())
        mismatch("client port", $sformatf("frame %0d of the model: rx_er and length", rtl_frames_good + rtl_frames_bad),
                 cycle, bad * 100000 + length, rtl_frame_bad * 100000 + rtl_bytes.size());
      for (int i = 0; i < length; i++) begin
        int expected = model_queue_data.pop_front();
        if (expected != rtl_bytes[i]) mismatch("client port", $sformatf("byte %0d of a frame", i), cycle, expected,
                                               rtl_bytes[i]);
      end
    end
    rtl_bytes.delete();
    rtl_frame_bad = 1'b0;
  endfunction

  always @(posedge clk_client) begin
    if (running && !stopped) begin
      if (gmii_rx_dv) begin
        rtl_bytes.push_back(int'(gmii_rxd));
        rtl_frame_bad |= gmii_rx_er;
        rtl_in_frame = 1'b1;
        rtl_fc_run = 1'b0;
      end else begin
        if (rtl_in_frame) rtl_frame_done();
        rtl_in_frame = 1'b0;
        if (gmii_rx_er && !rtl_fc_run) rtl_false_carrier++;
        rtl_fc_run = gmii_rx_er;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------
  function automatic void drive_sample();
    int info[TX_INFO];
    int dac = 0;
    int adc;

    if (samples == 0) void'($urandom(seed + 1));

    // Send zeros for the line delay
    if (samples >= offset) begin
      if (tx_pulls % BlockLen == 0) random_header();
      push_traffic();
      dac = qph_dpi_tx_pull(model_tx, info);
      tx_pulls++;
      trace_tx_blocks();
    end
    qph_chan_push(chan, dac);
    adc = qph_chan_pull(chan, 0, PGA_UNITY);
    qph_dpi_rx_push(model_rx, adc);
    smp_valid <= 1'b1;
    smp <= adc_word_t'(adc);
    smp_tag <= sample_tag(samples);
    samples++;
    pull_receiver();
  endfunction

  //--------------------------------------------------------------------------
  // Clocks, reset and configuration
  //--------------------------------------------------------------------------
  initial begin
    realtime rx_half;
    realtime client_half;
    wait (enable === 1'b1);

    // Assert the resets with an edge, so that every flop is cleared before the first clock
    #1;
    rst_rx_n = 1'b0;
    rst_client_n = 1'b0;
    read_settings();
    rx_half = 1.0e6 / 325.0 / 2.0;
    client_half = 4000.0 / client_rate / (1.0 + client_ppm * 1.0e-6);
    $display("rxchain: CW_PER_SB %0d, profile %0d, %s, %0.2f blocks, line delay %0d, main-tap delay %0d, client %0.3f MHz %0.1f ppm",
             CW_PER_SB, profile, snr_db >= 200.0 ? "no noise" : $sformatf("%0.2f dB", snr_db), blocks, offset,
             delay[0], 125.0 * client_rate, client_ppm);
    if (do_switch)
      $display("rxchain: THP set 2 (main-tap delay %0d) announced with countdown %0d", delay[1], switch_len);

    // Create the models and the channel
    model_tx = qph_dpi_tx_create(CW_PER_SB, pilot_amp, hdr_amp, int'(DATA_SCALE_UNIT), 0, 1, fb[0]);
    model_rx = qph_dpi_rx_create(CW_PER_SB, pilot_amp, hdr_amp, offset, -1, delay[0], ffe[0], fb[0]);
    chan = qph_chan_create(profile, snr_db, int'(seed), 0.0, 0.0);
    if (model_tx == 0 || model_rx == 0 || chan == 0) fail("model instances not created");
    qph_dpi_rx_trace(model_rx, TRACE_SYM | TRACE_POINT | TRACE_BLK | TRACE_HDR);
    qph_dpi_tx_trace_blocks(model_tx, 1);
    if (do_switch) qph_dpi_tx_announce(model_tx, 2, fb[1], switch_len);
    first_blk = -1;
    traffic_on = 1'b1;

    fork
      forever #(rx_half) clk_rx = ~clk_rx;
      forever #(client_half) clk_client = ~clk_client;
    join_none

    repeat (10) @(posedge clk_rx);
    @(negedge clk_rx);
    rst_rx_n = 1'b1;
    rst_client_n = 1'b1;

    // Apply the first set at once and arm the second one
    @(posedge clk_rx);
    cfg_valid <= 1'b1;
    cfg <= make_cfg(0, 1, 1'b1, 1);
    @(posedge clk_rx);
    cfg_valid <= 1'b0;
    repeat (10) @(posedge clk_rx);
    if (do_switch) begin
      cfg_valid <= 1'b1;
      cfg <= make_cfg(1, 2, 1'b0, 2);
      @(posedge clk_rx);
      cfg_valid <= 1'b0;
    end
    repeat (10) @(posedge clk_rx);
    stop_cycle = longint'((blocks - tail) * BlockLen);
    end_cycle = longint'(blocks * BlockLen);
    running = 1'b1;
  end

  // Monitors and stimulus
  always @(posedge clk_rx) begin
    if (running && !stopped) begin
      watch_eq();
      watch_hb();
      watch_dec();
      watch_l2();
      watch_header();
      drive_sample();
      if (samples > offset && (samples - offset) % BlockLen == 1)
        $display("cycle %0d: block %0d, %0d symbols, %0d points, %0d codewords, %0d headers, %0d frames checked",
                 cycle, (samples - offset) / BlockLen, eq_checked, points_checked, dec_codewords, headers_checked,
                 rtl_frames_good + rtl_frames_bad);
      if (cycle == stop_cycle) traffic_on = 1'b0;
      cycle++;
      if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", cycle));
      quiet = dec_valid || l2_rd_en || read_queue.size() > 0 ? 0 : quiet + 1;
      if (cycle >= end_cycle && quiet >= 20) finish_run();
    end
  end

  //--------------------------------------------------------------------------
  // End of run
  //--------------------------------------------------------------------------
  function automatic void finish_run();
    int first_id = -1;
    int hit_frames = 0;
    int hit_clean_start = 0;
    int window = 0;
    int split = 0;
    int stats[RX_STATS];
    int chan_stats[4];

    running = 1'b0;
    qph_dpi_rx_stats(model_rx, stats);
    qph_chan_stats(chan, chan_stats);
    $display("rxchain: %0d symbols, %0d points, %0d level-2 reads, %0d codewords (%0d failed, %0d bits corrected)",
             eq_checked, points_checked, reads_checked, dec_codewords, dec_failed, dec_corrected);
    $display("rxchain: %0d headers (%0d good), model %0d good and %0d bad", headers_checked, headers_good, stats[3],
             stats[4]);
    $display("rxchain: client frames %0d good and %0d bad, model %0d good and %0d bad, false carrier %0d and %0d",
             rtl_frames_good, rtl_frames_bad, model_frames_good, model_frames_bad, rtl_false_carrier,
             model_false_carrier);
    $display("rxchain: %0d idle bytes inserted, %0d deleted, %0d frames marked by the elastic buffer", idle_insert_count,
             idle_delete_count, ebuf_bad_frame_count);

    // Check the counters
    if (cw_fail_count != dec_failed) mismatch("level-2 detector", "cw_fail_count_o", cycle, dec_failed, cw_fail_count);
    if (bits_corrected_count != dec_corrected)
      mismatch("level-2 detector", "bits_corrected_count_o", cycle, dec_corrected, bits_corrected_count);
    if (phase_mismatch_count != stats[5])
      mismatch("level-2 detector", "phase_mismatch_count_o", cycle, stats[5], phase_mismatch_count);
    if (hdr_good_count != headers_good) mismatch("header receiver", "hdr_good_count_o", cycle, headers_good,
                                                 hdr_good_count);
    // Frames lengthened by a lost terminate may run the buffer empty, which only marks a bad frame again
    if (ebuf_bad_frame_count != 0 && !expect_fail)
      fail($sformatf("%0d frames marked bad by the elastic buffer: traffic too dense for this block size",
                     ebuf_bad_frame_count));
    if (do_switch && active_seq != 8'd2) mismatch("equalizer", "active_commit_seq_o after the switch", cycle, 2,
                                                  active_seq);

    // Check every frame of the decoded window
    for (int id = 0; id < frames_pushed; id++) begin
      bit hit = 1'b0;
      if (!frame_first_blk.exists(id) || !frame_last_blk.exists(id)) continue;
      if (first_blk < 0 || frame_first_blk[id] < first_blk) continue;
      if (first_id < 0) first_id = id;
      for (int b = frame_first_blk[id]; b <= frame_last_blk[id]; b++) if (blk_hit.exists(b)) hit = 1'b1;
      window++;
      if (hit) begin
        hit_frames++;
        if (!blk_hit.exists(frame_first_blk[id])) hit_clean_start++;
      end
      if (rtl_good.exists(id) == hit)
        mismatch("client port", $sformatf("frame %0d (blocks %0d to %0d) %s", id, frame_first_blk[id],
                                          frame_last_blk[id], hit ? "overlaps a failed codeword" : "is clean"),
                 cycle, !hit, rtl_good.exists(id));
      if (model_good.exists(id) != rtl_good.exists(id))
        mismatch("client port", $sformatf("frame %0d intact at the model", id), cycle, model_good.exists(id),
                 rtl_good.exists(id));

      // Count intact frames whose start met the lost terminate of the frame before
      if (id > 0 && frame_last_blk.exists(id - 1) && blk_hit.exists(frame_last_blk[id-1]) && !hit &&
          rtl_good.exists(id))
        split++;
    end
    $display("rxchain: frames %0d to %0d decoded, %0d overlap failed codewords (%0d with a clean start)", first_id,
             first_id + window - 1, hit_frames, hit_clean_start);
    if (split > 0) $display("rxchain: %0d frames intact after a lost terminate", split);
    if (window < min_frames) fail($sformatf("only %0d frames in the decoded window", window));
    if (split < min_split) fail($sformatf("only %0d starts after a lost terminate", split));
    if (hit_clean_start > 0 && rtl_frames_bad == 0) fail("no frame with rx_er although failed codewords overlap frames");
    if (expect_fail && (dec_failed == 0 || hit_frames == 0)) fail("no failed codeword overlapped a frame");
    if (!expect_fail && dec_failed != 0) fail($sformatf("%0d codewords failed", dec_failed));
    if (dec_codewords < int'((blocks - 0.2) * CwPerBlock)) fail($sformatf("only %0d codewords", dec_codewords));
    if (stopped) return;
    $display("TEST PASSED");
    $finish;
  endfunction

endmodule
