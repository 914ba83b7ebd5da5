// Header link testbench

module tb_link;

  import qph_pkg::*;

  localparam int unsigned CwPerSb = 1;
  localparam int DataLen = int'(CwPerSb * CW_SYMS);
  localparam int SbLen = int'(SMALL_LEN) + DataLen;
  localparam int BlkLen = int'(NUM_SUBBLOCKS) * SbLen;
  localparam int Lead = int'(TX_DATA_LEAD);
  localparam int ChannelDelay = 3;
  localparam int MaxBlocks = 48;
  localparam int NoiseMax = 300;
  localparam int WindowPos = 200;
  localparam int ModelPos = 27 * SbLen + int'(SMALL_LEN) + 600;
  localparam int PHASE_STEP = int'(phase65_step(CwPerSb));
  localparam logic [127:0] GenPattern = 128'h4377;

  typedef enum int {
    OutValid,
    OutFail,
    OutNone
  } outcome_e;

  typedef enum int {
    EvNone,
    EvGap,
    EvUnlock,
    EvMissing,
    EvReset
  } event_e;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Framer, standing in for the partner transmitter
  logic tx_rst_n;
  link_state_e tx_state;
  amp_t hdr_amp;
  logic offer_valid;
  logic [3:0] offer_set;
  thp_set_t offer_taps;
  logic [7:0] link_quality;
  logic fallback_req;
  logic partner_rx_report;
  logic thp_commit;
  logic [3:0] thp_commit_set;
  logic [3:0] countdown_len;
  logic req_valid;
  tx_req_t req;
  logic thp_valid;
  dac_word_t dac;
  logic tx_blk_start;
  logic [15:0] tx_blk_count;
  logic [3:0] tx_set;
  logic tx_pending;
  logic [3:0] tx_countdown;
  logic tx_refused;

  qph_tx_framer #(
      .CW_PER_SB(CwPerSb)
  ) u_framer (
      .clk_i               (clk),
      .rst_ni              (tx_rst_n),
      .state_i             (tx_state),
      .test_mode_i         (TM_NORMAL),
      .pilot_amp_i         (PILOT_AMP_DEFAULT),
      .hdr_amp_i           (hdr_amp),
      .offer_valid_i       (offer_valid),
      .offer_set_i         (offer_set),
      .offer_taps_i        (offer_taps),
      .link_quality_i      (link_quality),
      .fallback_req_i      (fallback_req),
      .rx_up_i             (partner_rx_report),
      .thp_commit_i        (thp_commit),
      .thp_commit_set_i    (thp_commit_set),
      .countdown_len_i     (countdown_len),
      .restart_set_i       ('0),
      .req_valid_o         (req_valid),
      .req_o               (req),
      .thp_valid_i         (thp_valid),
      .thp_dac_i           ('0),
      .dac_o               (dac),
      .blk_start_o         (tx_blk_start),
      .blk_count_o         (tx_blk_count),
      .tx_set_o            (tx_set),
      .switch_pending_o    (tx_pending),
      .countdown_o         (tx_countdown),
      .commit_refused_o    (tx_refused),
      .commit_refused_clr_i(1'b0)
  );

  // Link under test
  logic rx_rst_n;
  logic eq_valid;
  ffe_out_t eq;
  rx_tag_t eq_tag;
  logic locked;
  logic force_data;
  logic hdr_valid;
  hdr_msg_t hdr_msg;
  logic hdr_fail;
  logic psw_pending;
  logic psw_next;
  logic [3:0] psw_set;
  logic phase_valid;
  logic [6:0] phase65;
  link_state_e partner_state;
  logic partner_rx_up;
  logic [3:0] partner_tx_set;
  link_state_e state;
  logic rx_up;
  logic link_up;
  logic [31:0] fail_count;
  logic [31:0] good_count;
  logic [31:0] corrected_count;

  // Settings under test
  logic auto_start;
  logic fallback_enable;
  logic [3:0] hdr_fail_limit;
  logic [3:0] fail_blocks;
  logic own_tx_up;
  logic pcs_ready;
  logic [7:0] link_up_run;
  logic [7:0] quality_threshold;
  logic [7:0] train_timeout;
  logic [7:0] offer_timeout;
  logic [7:0] data_timeout;

  // Stand-ins for the timing loop, the equalizer and the decoder
  logic timing_lock;
  logic lock_lost;
  logic pilots;
  eq_report_t eq_report;
  eq_mode_e eq_mode;
  logic train_restart;
  logic dd_enable;
  logic dd_hold;
  logic acq_restart;
  logic cw_valid;
  logic cw_fail;
  logic [4:0] cw_corrected;
  logic [1:0] cw_num_lsb;
  link_tx_t link_tx;
  logic dut_fallback;
  logic [7:0] dut_quality;
  logic [15:0] dut_relinks;
  logic [15:0] dut_fallbacks;
  relink_cause_e dut_cause;

  qph_link #(
      .CW_PER_SB(CwPerSb)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rx_rst_n),
      .eq_valid_i           (eq_valid),
      .eq_i                 (eq),
      .eq_tag_i             (eq_tag),
      .locked_i             (locked),
      .timing_lock_i        (timing_lock),
      .lock_lost_i          (lock_lost),
      .pilots_i             (pilots),
      .cw_valid_i           (cw_valid),
      .cw_fail_i            (cw_fail),
      .cw_corrected_i       (cw_corrected),
      .cw_num_lsb_i         (cw_num_lsb),
      .tx_up_i              (own_tx_up),
      .pcs_ready_i          (pcs_ready),
      .eq_mode_o            (eq_mode),
      .train_restart_o      (train_restart),
      .eq_report_i          (eq_report),
      .dd_enable_o          (dd_enable),
      .dd_hold_o            (dd_hold),
      .acq_restart_o        (acq_restart),
      .force_data_i         (force_data),
      .auto_start_i         (auto_start),
      .fallback_enable_i    (fallback_enable),
      .hdr_fail_limit_i     (hdr_fail_limit),
      .fail_blocks_i        (fail_blocks),
      .link_up_run_i        (link_up_run),
      .quality_threshold_i  (quality_threshold),
      .train_timeout_i      (train_timeout),
      .offer_timeout_i      (offer_timeout),
      .data_timeout_i       (data_timeout),
      .tx_o                 (link_tx),
      .hdr_valid_o          (hdr_valid),
      .hdr_msg_o            (hdr_msg),
      .hdr_fail_o           (hdr_fail),
      .psw_pending_o        (psw_pending),
      .psw_next_o           (psw_next),
      .psw_set_o            (psw_set),
      .phase_valid_o        (phase_valid),
      .phase65_o            (phase65),
      .partner_state_o      (partner_state),
      .partner_rx_up_o      (partner_rx_up),
      .partner_tx_set_o     (partner_tx_set),
      .state_o              (state),
      .rx_up_o              (rx_up),
      .link_up_o            (link_up),
      .fallback_o           (dut_fallback),
      .link_quality_o       (dut_quality),
      .relink_count_o       (dut_relinks),
      .fallback_count_o     (dut_fallbacks),
      .relink_cause_o       (dut_cause),
      .hdr_fail_count_o     (fail_count),
      .hdr_good_count_o     (good_count),
      .hdr_corrected_count_o(corrected_count)
  );

  // Block plan, written one block ahead of the framer
  int p_state[MaxBlocks];
  int p_hdr_amp[MaxBlocks];
  hdr_msg_t p_msg[MaxBlocks];
  int p_switch[MaxBlocks];
  int p_commit[MaxBlocks];
  int p_commit_set[MaxBlocks];
  int p_commit_len[MaxBlocks];
  logic [HDR_CW_BITS-1:0] p_flip[MaxBlocks][NUM_PHS];
  outcome_e p_outcome[MaxBlocks];
  int p_corrections[MaxBlocks];
  event_e p_event[MaxBlocks];
  int p_event_pos[MaxBlocks];
  int p_event_len[MaxBlocks];
  int p_force[MaxBlocks];

  // Partner transmitter model
  int m_block;
  int m_armed;
  int m_armed_set;
  int m_armed_len;
  int m_countdown;
  int m_next_set;
  int m_tx_set;

  // What the receiver should know
  int k_switch_block;
  int k_seen_good;
  int k_switch_set;
  int k_tx_set;
  link_state_e k_state;
  logic k_rx_up;
  longint k_good;
  longint k_fail;
  longint k_corrected;

  // Channel delay line
  logic d_valid[ChannelDelay];
  ffe_out_t d_eq[ChannelDelay];
  rx_tag_t d_tag[ChannelDelay];
  logic d_locked[ChannelDelay];
  int d_block[ChannelDelay];
  int d_pos[ChannelDelay];

  // Run state
  string case_name;
  int num_blocks;
  int errors;
  int window_valid;
  int window_fail;
  int headers_checked;
  int switches_checked;
  int blind_switches;
  logic line_valid[Lead];

  int dut_restarts = 0;
  int dut_acq_restarts = 0;

  `include "tb_link_machine.svh"

  // Count training restarts where the link samples them
  always @(posedge clk) if (rx_rst_n && train_restart) dut_restarts++;

  // Count acquisition restarts, one for every relink
  always @(posedge clk) if (rx_rst_n && acq_restart) dut_acq_restarts++;

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
    if (errors >= 10) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  function automatic logic [15:0] crc16(hdr_msg_t msg);
    logic [15:0] value;
    value = 16'hFFFF;
    for (int i = 0; i < int'(HDR_CRC_LSB); i++) begin
      value = {value[14:0], 1'b0} ^ ((msg[i] ^ value[15]) ? 16'h1021 : 16'h0000);
    end
    return value;
  endfunction

  // Position tag of block position p
  function automatic rx_tag_t make_tag(int p);
    rx_tag_t tag;
    int sb;
    int r;
    tag = '0;
    sb = p / SbLen;
    r = p % SbLen;
    tag.blk_start = p == 0;
    tag.sb_index = 5'(sb);
    if (r < int'(SMALL_LEN)) begin
      tag.sym = sym_index_t'(r);
      if (sb == 0) begin
        tag.kind = SB_S1;
      end else if (sb % 2 == 1) begin
        tag.kind = SB_PHS;
        tag.small_index = 4'(sb / 2);
      end else begin
        tag.kind = SB_S2;
        tag.small_index = 4'(sb / 2 - 1);
      end
    end else begin
      tag.kind = SB_DATA;
      tag.sym = sym_index_t'(r - int'(SMALL_LEN));
      tag.cw = 3'((r - int'(SMALL_LEN)) / int'(CW_SYMS));
      tag.cw_sym = cw_sym_t'((r - int'(SMALL_LEN)) % int'(CW_SYMS));
    end
    return tag;
  endfunction

  // Pick n distinct bit positions of a header codeword
  function automatic logic [HDR_CW_BITS-1:0] random_errors(int n,
                                                           logic [HDR_CW_BITS-1:0] avoid = '0);
    logic [HDR_CW_BITS-1:0] mask;
    int position;
    mask = '0;
    while ($countones(
        mask
    ) < n) begin
      position = $urandom_range(int'(HDR_CW_BITS) - 1);
      if (!avoid[position]) mask[position] = 1'b1;
    end
    return mask;
  endfunction

  // Code bit i of a PHS is symbol i, and the BCH coefficient of x^(126-i)
  function automatic logic [HDR_CW_BITS-1:0] codeword_pattern(int shift);
    logic [HDR_CW_BITS-1:0] mask;
    mask = '0;
    for (int j = 0; j < 15; j++) begin
      if (GenPattern[j]) mask[126-(j+shift)] = 1'b1;
    end
    mask[127] = ^mask[126:0];
    return mask;
  endfunction

  // Choose the framer inputs, commit, errors and events of block b
  task automatic plan_block(int b);
    hdr_msg_t msg;
    int switch_now;
    int lose;
    msg = '0;
    p_state[b] = 1 + $urandom_range(2);
    p_hdr_amp[b] = 100 + $urandom_range(155);
    p_force[b] = $urandom_range(1);
    p_event[b] = EvNone;
    p_corrections[b] = 0;
    for (int k = 0; k < int'(NUM_PHS); k++) p_flip[b][k] = '0;

    // Advance the transmitter model to block b
    switch_now = 0;
    if (m_countdown == 1) begin
      m_countdown = 0;
      m_tx_set = m_next_set;
      switch_now = 1;
    end else if (m_countdown > 1) begin
      m_countdown--;
    end else if (m_armed != 0) begin
      m_countdown = m_armed_len;
      m_next_set = m_armed_set;
      m_armed = 0;
    end
    p_switch[b] = switch_now;
    msg.state = link_state_e'(p_state[b]);
    msg.blk_count = 16'(m_block);
    msg.phase65 = 7'(((m_block + 1) * PHASE_STEP) % 65);
    msg.tx_set = 4'(m_tx_set);
    msg.next_set = 4'(m_next_set);
    msg.countdown = 4'(m_countdown);
    msg.offer_set = 4'($urandom_range(15));
    for (int t = 0; t < int'(NUM_TAPS); t++) msg.offer_taps[t] = thp_tap_t'($urandom_range(16383));
    msg.link_quality = 8'($urandom_range(255));
    msg.offer_valid = 1'($urandom_range(1));
    msg.fallback_req = 1'($urandom_range(1));
    msg.rx_up = 1'($urandom_range(1));
    p_commit[b] = 0;
    if (machine_case()) plan_machine(b, msg);
    msg.crc = {<<{crc16(msg)}};
    p_msg[b] = msg;
    m_block++;

    // Commit a new set during the block when the countdown allows it
    if ((case_name == "countdown" || case_name == "reset") && m_armed == 0 && m_countdown == 0 &&
        $urandom_range(
            99
        ) < 60) begin
      p_commit[b] = 1;
      p_commit_set[b] = $urandom_range(15);
      p_commit_len[b] = 1 + $urandom_range(5);
      m_armed = 1;
      m_armed_set = p_commit_set[b];
      m_armed_len = p_commit_len[b];
    end

    // Corrupt the header or the block timing as the case asks
    p_outcome[b] = OutValid;
    case (case_name)
      "correct": begin
        for (int k = 0; k < int'(NUM_PHS); k++) begin
          p_flip[b][k] = random_errors(1 + $urandom_range(1));
          p_corrections[b] += $countones(p_flip[b][k]);
        end
      end
      "detect": begin
        for (int k = 0; k < int'(NUM_PHS); k++) begin
          p_flip[b][k] = random_errors($urandom_range(2));
          p_corrections[b] += $countones(p_flip[b][k]);
        end
        if (b % 3 != 2) begin
          lose = $urandom_range(int'(NUM_PHS) - 1);
          p_corrections[b] -= $countones(p_flip[b][lose]);
          if (b % 3 == 1) begin
            // Two errors in the BCH part and one in the overall parity bit
            p_flip[b][lose] = random_errors(2, 128'(1) << 127) | (128'(1) << 127);
          end else begin
            p_flip[b][lose] = random_errors(3);
          end
          p_outcome[b] = OutFail;
        end
      end
      "crc": begin
        lose = (b % 4 == 3) ? -1 : $urandom_range(int'(NUM_PHS) - 1);
        for (int k = 0; k < int'(NUM_PHS); k++) begin
          if (k == lose) begin
            p_flip[b][k] = codeword_pattern($urandom_range(112));
            p_flip[b][k] |= random_errors(b % 3, p_flip[b][k]);
          end else begin
            p_flip[b][k] = random_errors($urandom_range(2));
          end
          p_corrections[b] += (k == lose) ? b % 3 : $countones(p_flip[b][k]);
        end
        if (lose >= 0) p_outcome[b] = OutFail;
      end
      "countdown": begin
        // Keep the first header of each countdown and drop most of the last ones
        lose = $urandom_range(99) < (msg.countdown == 4'd1 ? 80 : 40);
        if (b > 0 && p_commit[b-1] != 0) lose = 0;
        if (lose != 0) begin
          p_flip[b][$urandom_range(int'(NUM_PHS)-1)] = random_errors(3);
          p_outcome[b] = OutFail;
        end
      end
      "timing": begin
        if (b > 0) begin
          p_event[b] = event_e'(b % 4);
          p_event_pos[b] = (2 * $urandom_range(int'(NUM_PHS) - 1) + 1) * SbLen + int'(GUARD_LEN) +
              $urandom_range(int'(PILOT_LEN) - 1);
          p_event_len[b] = 1 + $urandom_range(400);
          if (p_event[b] == EvMissing) begin
            p_event_pos[b] = p_event_pos[b] / SbLen * SbLen;
            p_event_len[b] = int'(SMALL_LEN);
          end
          // A header whose first symbol never arrives is not started at all
          if (p_event[b] != EvNone) begin
            p_outcome[b] = (p_event_pos[b] == SbLen + int'(GUARD_LEN) ||
                            p_event_pos[b] == SbLen) ? OutNone : OutFail;
          end
        end
      end
      "linkup", "startup", "apart", "partner", "relink", "timeout", "fallback",
          "abandon", "partner_train", "silent_return", "tx_reset", "fail_run", "rx_report",
          "tx_hold", "fail_forced", "pcs_ready", "stale_report": begin
        // A partner in S1-only sends no header, and a scripted run of headers fails
        if (p_state[b] == 0) p_outcome[b] = OutFail;
        if (ps_fail_hdr_from >= 0 && b >= ps_fail_hdr_from &&
            b < (ps_fail_hdr_to >= 0 ? ps_fail_hdr_to : ps_fail_hdr_from + int'(hdr_fail_limit))) begin
          p_flip[b][$urandom_range(int'(NUM_PHS) - 1)] = random_errors(3);
          p_outcome[b] = OutFail;
        end
        if (s_block_lock[b] == 0) begin
          p_outcome[b] = OutFail;
          p_event[b] = EvUnlock;
          p_event_pos[b] = MidPos;
          p_event_len[b] = 400;
        end
      end
      "reset": begin
        if (b % 3 == 1) begin
          p_event[b] = EvReset;
          p_event_pos[b] = (2 * (1 + $urandom_range(11)) + 1) * SbLen + int'(GUARD_LEN) +
              $urandom_range(int'(PILOT_LEN) - 1);
          p_event_len[b] = 1 + $urandom_range(20);
          p_outcome[b] = OutNone;
        end
      end
      default: ;
    endcase
  endtask

  task automatic apply_block(int b);
    tx_state = link_state_e'(p_state[b]);
    hdr_amp = amp_t'(p_hdr_amp[b]);
    offer_valid = p_msg[b].offer_valid;
    offer_set = p_msg[b].offer_set;
    offer_taps = p_msg[b].offer_taps;
    link_quality = p_msg[b].link_quality;
    fallback_req = p_msg[b].fallback_req;
    partner_rx_report = p_msg[b].rx_up;
  endtask

  // Update what the receiver should know once block b's header has been decoded
  task automatic learn_block(int b);
    // Failures and corrections count only after a good header since lock. A
    // partner in S1-only leaves noise in the PHS, and the corrections in those of
    // its PHS that happen to decode cannot be foreseen, so they are taken as read.
    if (p_outcome[b] != OutNone && k_seen_good) k_corrected += p_corrections[b];
    if (p_state[b] == 0 && k_seen_good) k_corrected = corrected_count;
    if (p_outcome[b] == OutFail && k_seen_good) k_fail++;
    if (p_outcome[b] == OutValid) begin
      k_seen_good = 1;
      k_good++;
      k_state  = p_msg[b].state;
      k_rx_up  = p_msg[b].rx_up;
      k_tx_set = int'(p_msg[b].tx_set);
      if (p_msg[b].countdown != 0) begin
        k_switch_block = b + int'(p_msg[b].countdown);
        k_switch_set   = int'(p_msg[b].next_set);
      end else begin
        k_switch_block = -1;
      end
    end
  endtask

  task automatic forget_all();
    k_switch_block = -1;
    k_tx_set = 0;
    k_state = LS_S1_ONLY;
    k_rx_up = 1'b0;
    k_good = 0;
    k_fail = 0;
    k_corrected = 0;
    k_seen_good = 0;
  endtask

  // Link outputs at a block start tag
  task automatic check_block_start(int b);
    logic expected;
    expected = k_switch_block == b;
    if (psw_next != expected) begin
      fail($sformatf("block %0d start: psw_next_o %0d, expected %0d", b, psw_next, expected));
    end else if (expected && int'(psw_set) != k_switch_set) begin
      fail($sformatf("block %0d start: psw_set_o %0d, expected %0d", b, psw_set, k_switch_set));
    end
    if (expected) begin
      if (machine_case()) model_partner_switch(b, k_switch_set);
      switches_checked++;
      if (b > 0 && p_outcome[b-1] != OutValid) blind_switches++;
      k_tx_set = k_switch_set;
      k_switch_block = -1;
      $display("block %0d: partner switch to set %0d seen", b, k_switch_set);
    end
  endtask

  // Outcome and status of block b, checked early in block b + 1
  task automatic check_window(int b);
    int expect_valid;
    int expect_fail;
    link_state_e expect_state;
    expect_valid = p_outcome[b] == OutValid;
    expect_fail  = p_outcome[b] == OutFail;
    if (window_valid != expect_valid || window_fail != expect_fail) begin
      fail($sformatf(
           "block %0d: %0d good and %0d failed headers, expected %0d and %0d",
           b,
           window_valid,
           window_fail,
           expect_valid,
           expect_fail
           ));
    end
    if (64'(good_count) != k_good || 64'(fail_count) != k_fail ||
        64'(corrected_count) != k_corrected) begin
      fail($sformatf(
           "block %0d: counters %0d %0d %0d, expected %0d %0d %0d",
           b,
           good_count,
           fail_count,
           corrected_count,
           k_good,
           k_fail,
           k_corrected
           ));
    end
    if (int'(partner_tx_set) != k_tx_set || partner_state != k_state ||
        partner_rx_up != k_rx_up) begin
      fail($sformatf(
           "block %0d: partner set %0d state %0d rx_up %0d, expected %0d %0d %0d",
           b,
           partner_tx_set,
           partner_state,
           partner_rx_up,
           k_tx_set,
           k_state,
           k_rx_up
           ));
    end
    // No codeword is released here, so the run that brings the receive path up never starts
    expect_state = force_data && locked ? LS_DATA : LS_S1_ONLY;
    if (!machine_case() && (state != expect_state || rx_up || link_up)) begin
      fail($sformatf(
           "block %0d: state %0d rx_up %0d link_up %0d with force %0d", b, state, rx_up, link_up,
           force_data));
    end
    $display(
        "block %0d: %0s, good %0d failed %0d corrected %0d, partner state %0d set %0d", b,
        p_outcome[b] == OutValid ? "header accepted" : p_outcome[b] == OutFail ? "header failed" : "header cut by reset",
        good_count, fail_count, corrected_count, partner_state, partner_tx_set);
    window_valid = 0;
    window_fail  = 0;
  endtask

  initial begin
    int n;
    int b;
    int p;
    int lb;
    int lp;
    int value;
    int max_cycles;
    int phs;
    int code_index;
    logic sym_valid;
    logic sym_locked;
    rx_tag_t tag;

    if (!$value$plusargs("case=%s", case_name)) case_name = "roundtrip";
    if (!$value$plusargs("blocks=%d", num_blocks)) num_blocks = 10;
    if (num_blocks > MaxBlocks - 2) num_blocks = MaxBlocks - 2;
    max_cycles = (num_blocks + 2) * BlkLen;
    $display("link bench: case %0s, %0d blocks of %0d symbols", case_name, num_blocks, BlkLen);
    if (!(case_name inside {"roundtrip", "correct", "detect", "crc", "countdown", "timing",
                            "reset"}) && !machine_case()) begin
      $display("ERROR: unknown case %0s", case_name);
      $display("TEST FAILED");
      $fatal(1, "bad case");
    end

    errors = 0;
    headers_checked = 0;
    switches_checked = 0;
    blind_switches = 0;
    window_valid = 0;
    window_fail = 0;
    m_block = 0;
    m_armed = 0;
    m_countdown = 0;
    m_next_set = 0;
    m_tx_set = 0;
    forget_all();
    tx_rst_n = 1'b0;
    rx_rst_n = 1'b0;
    thp_commit = 1'b0;
    thp_commit_set = '0;
    countdown_len = '0;
    thp_valid = 1'b0;
    eq_valid = 1'b0;
    eq = '0;
    eq_tag = '0;
    locked = 1'b0;
    force_data = 1'b0;
    auto_start = 1'b0;
    fallback_enable = 1'b0;
    hdr_fail_limit = 4'd15;
    fail_blocks = 4'd15;
    own_tx_up = 1'b1;
    link_up_run = 8'd64;
    quality_threshold = 8'd0;
    train_timeout = 8'd0;
    offer_timeout = 8'd0;
    data_timeout = 8'd0;
    timing_lock = 1'b0;
    lock_lost = 1'b0;
    pilots = 1'b0;
    eq_report = '0;
    cw_valid = 1'b0;
    cw_fail = 1'b0;
    cw_corrected = '0;
    cw_num_lsb = '0;
    pcs_ready = 1'b1;
    machine_checks = 0;
    link_ups_seen = 0;
    model_reset();
    if (machine_case()) machine_setup();
    for (int i = 0; i < Lead; i++) line_valid[i] = 1'b0;
    for (int i = 0; i < ChannelDelay; i++) begin
      d_valid[i] = 1'b0;
      d_eq[i] = '0;
      d_tag[i] = '0;
      d_locked[i] = 1'b0;
      d_block[i] = -1;
      d_pos[i] = 0;
    end

    plan_block(0);
    apply_block(0);
    repeat (4) @(negedge clk);
    tx_rst_n = 1'b1;
    rx_rst_n = 1'b1;
    n = -1;

    forever begin
      @(negedge clk);
      n++;
      if (n >= max_cycles) begin
        $display("ERROR: watchdog after %0d cycles", n);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end
      p = n % BlkLen;
      b = n / BlkLen;
      thp_commit = 1'b0;

      // Return every data request after TX_DATA_LEAD cycles
      thp_valid = line_valid[Lead-1];
      for (int i = Lead - 1; i > 0; i--) line_valid[i] = line_valid[i-1];
      line_valid[0] = req_valid;

      // Plan and present the next block, and commit during this one
      if (p == 0 && b + 1 < MaxBlocks) begin
        plan_block(b + 1);
        apply_block(b + 1);
        if (!machine_case()) force_data = p_force[b][0];
      end
      if (p == BlkLen / 2 && p_commit[b] != 0) begin
        thp_commit = 1'b1;
        thp_commit_set = 4'(p_commit_set[b]);
        countdown_len = 4'(p_commit_len[b]);
      end

      // Check the framer status against the model that the header plan came from
      if (p == 1 && (int'(tx_set) != int'(p_msg[b].tx_set) ||
                     int'(tx_countdown) != int'(p_msg[b].countdown))) begin
        fail($sformatf(
             "block %0d: framer set %0d countdown %0d, plan %0d %0d",
             b,
             tx_set,
             tx_countdown,
             p_msg[b].tx_set,
             p_msg[b].countdown
             ));
      end

      // Channel: scale the DAC word to the equalizer format, add noise, flip planned bits
      value = int'(dac) * 8 + $urandom_range(2 * NoiseMax) - NoiseMax;
      tag   = make_tag(p);
      if (tag.kind == SB_PHS && tag.sym >= sym_index_t'(GUARD_LEN) &&
          tag.sym < sym_index_t'(GUARD_LEN + PILOT_LEN)) begin
        phs = int'(tag.small_index);
        code_index = int'(tag.sym) - int'(GUARD_LEN);
        if (p_flip[b][phs][code_index]) value = -value;
      end
      if (machine_case() && tag.kind == SB_DATA) begin
        value = data_value(int'(tag.cw_sym) < s_loud[b][tag.sb_index]);
        if (s_loud[b][tag.sb_index] == 0) value = 0;
      end
      sym_valid  = 1'b1;
      sym_locked = 1'b1;
      if (p_event[b] inside {EvGap, EvMissing} && p >= p_event_pos[b] &&
          p < p_event_pos[b] + p_event_len[b]) begin
        sym_valid = 1'b0;
      end
      if (p_event[b] == EvUnlock && p >= p_event_pos[b] && p < p_event_pos[b] + p_event_len[b])
      begin
        sym_locked = 1'b0;
      end
      for (int i = ChannelDelay - 1; i > 0; i--) begin
        d_valid[i] = d_valid[i-1];
        d_eq[i] = d_eq[i-1];
        d_tag[i] = d_tag[i-1];
        d_locked[i] = d_locked[i-1];
        d_block[i] = d_block[i-1];
        d_pos[i] = d_pos[i-1];
      end
      d_valid[0] = sym_valid;
      d_eq[0] = ffe_out_t'(value);
      d_tag[0] = tag;
      d_locked[0] = sym_locked;
      d_block[0] = b;
      d_pos[0] = p;

      // Count the link's header outcomes
      if (hdr_valid) begin
        window_valid++;
        lb = d_block[ChannelDelay-1];
        if (lb >= 0 && hdr_msg != p_msg[lb]) begin
          fail($sformatf(
               "block %0d: message differs (state %0d count %0d phase %0d cd %0d)",
               lb,
               hdr_msg.state,
               hdr_msg.blk_count,
               hdr_msg.phase65,
               hdr_msg.countdown
               ));
        end
        if (!phase_valid || phase65 != p_msg[lb].phase65) begin
          fail($sformatf("block %0d: phase %0d valid %0d", lb, phase65, phase_valid));
        end
        headers_checked++;
      end else if (phase_valid) begin
        fail("phase_valid_o without a header");
      end
      if (hdr_fail) window_fail++;

      // Drive the link from the end of the channel
      eq_valid = d_valid[ChannelDelay-1];
      eq = d_eq[ChannelDelay-1];
      eq_tag = d_tag[ChannelDelay-1];
      locked = d_locked[ChannelDelay-1];
      if (!locked) k_seen_good = 0;
      lb = d_block[ChannelDelay-1];
      lp = d_pos[ChannelDelay-1];
      if (lb < 0) continue;

      if (machine_case()) machine_cycle(lb, lp);
      if (lp == 0 && eq_valid) check_block_start(lb);
      if (lp == ModelPos) learn_block(lb);
      if (lp == WindowPos && lb > 0) begin
        check_window(lb - 1);
        if (lb >= num_blocks) break;
      end

      // Reset the link in the middle of a header
      if (p_event[lb] == EvReset && lp == p_event_pos[lb]) begin
        $display("block %0d: link reset for %0d cycles at pos %0d", lb, p_event_len[lb], lp);
        rx_rst_n = 1'b0;
        forget_all();
        window_valid = 0;
        window_fail  = 0;
        repeat (p_event_len[lb]) begin
          @(negedge clk);
          n++;
          if (hdr_valid || hdr_fail || psw_next || good_count != 0) fail("link active in reset");
          thp_valid = line_valid[Lead-1];
          for (int i = Lead - 1; i > 0; i--) line_valid[i] = line_valid[i-1];
          line_valid[0] = req_valid;
          for (int i = ChannelDelay - 1; i > 0; i--) begin
            d_valid[i] = d_valid[i-1];
            d_eq[i] = d_eq[i-1];
            d_tag[i] = d_tag[i-1];
            d_locked[i] = d_locked[i-1];
            d_block[i] = d_block[i-1];
            d_pos[i] = d_pos[i-1];
          end
          d_valid[0] = 1'b1;
          d_eq[0] = ffe_out_t'(int'(dac) * 8);
          d_tag[0] = make_tag((n % BlkLen));
          d_locked[0] = 1'b1;
          d_block[0] = n / BlkLen;
          d_pos[0] = n % BlkLen;
          eq_valid = d_valid[ChannelDelay-1];
          eq = d_eq[ChannelDelay-1];
          eq_tag = d_tag[ChannelDelay-1];
          locked = d_locked[ChannelDelay-1];
      if (!locked) k_seen_good = 0;
        end
        rx_rst_n = 1'b1;
      end
    end

    $display("%0d messages compared, %0d partner switches seen, %0d after a lost header",
             headers_checked, switches_checked, blind_switches);
    if (headers_checked == 0) fail("no header was accepted");
    if ((case_name == "countdown" || case_name == "reset") && switches_checked == 0) begin
      fail("no partner switch was checked");
    end
    if (case_name == "countdown" && blind_switches == 0) fail("no switch followed a lost header");
    if (machine_case()) machine_final();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
