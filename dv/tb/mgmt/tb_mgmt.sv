// Management unit testbench

module tb_mgmt;

  import qph_pkg::*;
  import qph_eq_pkg::*;
  import qph_mgmt_pkg::*;
  import tb_mgmt_pkg::*;

  localparam int unsigned CwPerSb = 1;
  localparam int unsigned TxHalf = 1538;
  localparam int unsigned RxHalf = 1541;
  localparam int unsigned ClientHalf = 4000;
  localparam int unsigned TxPeriod = 2 * TxHalf;
  localparam int unsigned RxBlockLen = 3000;
  localparam int unsigned NumCounters = 15;
  localparam realtime SnapLag = 1us;
  localparam realtime HistoryKept = 100us;

  // ---------------------------------------------------------------------------
  // Options

  string case_name;
  int unsigned mdc_high_ps = 40000;
  int unsigned mdc_low_ps = 40000;
  int unsigned max_cycles = 4_000_000;
  logic [4:0] phy = 5'd9;

  // ---------------------------------------------------------------------------
  // Clocks and resets

  logic clk_tx = 1'b0;
  logic clk_rx = 1'b0;
  logic clk_client = 1'b0;
  logic arst_mgmt_n = 1'b1;
  logic arst_tx_n = 1'b1;
  logic arst_rx_n = 1'b1;
  logic arst_client_n = 1'b1;
  logic rst_mgmt_n;
  logic rst_tx_n;
  logic rst_rx_n;
  logic rst_client_n;
  logic sw_rst_tx;
  logic sw_rst_rx;
  logic sw_rst_client;

  initial forever #(TxHalf * 1ps) clk_tx = ~clk_tx;
  initial begin
    #(1234ps);
    forever #(RxHalf * 1ps) clk_rx = ~clk_rx;
  end
  initial begin
    #(777ps);
    forever #(ClientHalf * 1ps) clk_client = ~clk_client;
  end

  // Every reset falls at 1 ps, so that each asynchronous reset in the
  // design sees an edge whatever its synchronizer held at time zero. The tx
  // reset asserts synchronously, and the power-on term covers its first edges.
  logic rst_mgmt_sync_n;
  logic rst_tx_sync_n;
  logic rst_rx_sync_n;
  logic rst_client_sync_n;
  logic power_up = 1'b1;
  logic power_on_n = 1'b1;

  initial begin
    #(1ps);
    arst_mgmt_n   = 1'b0;
    arst_tx_n     = 1'b0;
    arst_rx_n     = 1'b0;
    arst_client_n = 1'b0;
    power_up      = 1'b0;
    power_on_n    = 1'b0;
    #(20ns);
    power_on_n = 1'b1;
  end

  qph_reset_sync u_rst_mgmt (
      .clk_i   (clk_tx),
      .rst_ni  (arst_mgmt_n),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_mgmt_sync_n)
  );

  qph_reset_sync #(
      .SYNC_ASSERT(1'b1)
  ) u_rst_tx (
      .clk_i   (clk_tx),
      .rst_ni  (arst_tx_n),
      .arst_ni (1'b1),
      .sw_rst_i(sw_rst_tx),
      .rst_no  (rst_tx_sync_n)
  );

  qph_reset_sync u_rst_rx (
      .clk_i   (clk_rx),
      .rst_ni  (arst_rx_n),
      .arst_ni (1'b1),
      .sw_rst_i(sw_rst_rx),
      .rst_no  (rst_rx_sync_n)
  );

  qph_reset_sync u_rst_client (
      .clk_i   (clk_client),
      .rst_ni  (arst_client_n),
      .arst_ni (1'b1),
      .sw_rst_i(sw_rst_client),
      .rst_no  (rst_client_sync_n)
  );

  assign rst_mgmt_n = power_up || (power_on_n && rst_mgmt_sync_n);
  assign rst_tx_n = power_up || (power_on_n && rst_tx_sync_n);
  assign rst_rx_n = power_up || (power_on_n && rst_rx_sync_n);
  assign rst_client_n = power_up || (power_on_n && rst_client_sync_n);

  // ---------------------------------------------------------------------------
  // MDIO line with its pull-up

  logic mdc;
  logic bfm_mdio;
  logic bfm_oe;
  logic phy_mdio;
  logic phy_oe;
  logic mdio_line;

  assign mdio_line = bfm_oe ? bfm_mdio : (phy_oe ? phy_mdio : 1'b1);

  qph_mdio_bfm u_bfm (
      .mdc_o    (mdc),
      .mdio_o   (bfm_mdio),
      .mdio_oe_o(bfm_oe),
      .mdio_i   (mdio_line)
  );

  // ---------------------------------------------------------------------------
  // Device under test and the framer

  test_mode_e test_mode;
  amp_t pilot_amp;
  amp_t hdr_amp;
  scale_t data_scale;
  logic [3:0] countdown_len;
  logic thp_commit;
  logic [3:0] thp_commit_set;
  thp_set_t thp_taps;
  logic [3:0] restart_set;
  logic refused_clr;
  logic refused;
  logic blk_start;
  logic [15:0] blk_count;
  logic [3:0] tx_set;
  logic switch_pending;
  logic [3:0] countdown;
  logic tx_fill_valid = 1'b0;
  qph_pcs_tx_pkg::fill_t tx_fill = '0;
  logic tx_idle_insert = 1'b0;
  logic tx_idle_delete = 1'b0;
  logic tx_frame_cut = 1'b0;
  rx_cfg_t rx_cfg;
  timing_cfg_t timing_cfg;
  timing_status_t timing_status = '0;
  logic eq_cfg_valid;
  eq_cfg_t eq_cfg;
  logic eqm_armed;
  commit_seq_t eqm_active_seq;
  link_state_e link_state = LS_S1_ONLY;
  logic link_up = 1'b0;
  logic rx_up = 1'b0;
  logic locked = 1'b0;
  logic phase_locked = 1'b0;
  link_state_e partner_state = LS_S1_ONLY;
  logic partner_rx_up = 1'b0;
  logic [3:0] partner_tx_set = '0;
  logic [3:0] partner_next_set = '0;
  logic partner_switch_pending = 1'b0;
  qph_msd2_pkg::fill_t ebuf_fill = '0;
  logic [15:0] relink_count = '0;
  logic [15:0] fallback_count = '0;
  logic [7:0] link_quality = 8'd255;
  qph_eq_pkg::eq_adapt_status_t eq_adapt_status;
  relink_cause_e relink_cause = RELINK_NONE;
  logic link_fallback = 1'b0;
  logic link_updated = 1'b0;
  link_tx_t link_word = '0;
  count_t rx_total[7];
  logic frame_drop;
  logic frame_cut;
  count_t client_total[3];

  logic req_valid;
  tx_req_t req;
  logic [TX_DATA_LEAD-1:0] req_delay_q;
  dac_word_t dac;

  // Show the receive status as the datapath does after reset, with the
  // link-quality figure at 255 and the lag in use at the reset MAIN_LAG of 2
  always_comb begin
    eq_adapt_status = '0;
    eq_adapt_status.lag = 2;
  end

  `include "tb_mgmt_stats_env.svh"

  qph_mgmt #(
      .PHY_ID(32'h0000_0000)
  ) u_dut (
      .clk_tx_i                (clk_tx),
      .rst_mgmt_ni             (rst_mgmt_n),
      .phy_addr_i              (phy),
      .mdc_i                   (mdc),
      .mdio_i                  (mdio_line),
      .mdio_o                  (phy_mdio),
      .mdio_oe_o               (phy_oe),
      .sw_rst_tx_o             (sw_rst_tx),
      .sw_rst_rx_o             (sw_rst_rx),
      .sw_rst_client_o         (sw_rst_client),
      .test_mode_o             (test_mode),
      .pilot_amp_o             (pilot_amp),
      .hdr_amp_o               (hdr_amp),
      .data_scale_o            (data_scale),
      .countdown_len_o         (countdown_len),
      .rst_tx_ni               (rst_tx_n),
      .thp_commit_o            (thp_commit),
      .thp_commit_set_o        (thp_commit_set),
      .thp_taps_o              (thp_taps),
      .thp_restart_set_o       (restart_set),
      .thp_refused_clr_o       (refused_clr),
      .thp_refused_i           (refused),
      .link_updated_i          (link_updated),
      .link_tx_i               (link_word),
      .blk_start_i             (blk_start),
      .blk_count_i             (blk_count),
      .tx_set_i                (tx_set),
      .switch_pending_i        (switch_pending),
      .countdown_i             (countdown),
      .tx_fill_valid_i         (tx_fill_valid),
      .tx_fill_i               (tx_fill),
      .tx_idle_insert_i        (tx_idle_insert),
      .tx_idle_delete_i        (tx_idle_delete),
      .tx_frame_cut_i          (tx_frame_cut),
      .clk_rx_i                (clk_rx),
      .rst_rx_ni               (rst_rx_n),
      .rx_cfg_o                (rx_cfg),
      .eq_cfg_valid_o          (eq_cfg_valid),
      .eq_cfg_o                (eq_cfg),
      .eq_adapt_cfg_o          (),
      .eq_adapt_status_i       (eq_adapt_status),
      .timing_cfg_o            (timing_cfg),
      .timing_status_i         (timing_status),
      .eq_armed_i              (eqm_armed),
      .eq_active_seq_i         (eqm_active_seq),
      .link_state_i            (link_state),
      .link_up_i               (link_up),
      .rx_up_i                 (rx_up),
      .locked_i                (locked),
      .phase_locked_i          (phase_locked),
      .partner_state_i         (partner_state),
      .partner_rx_up_i         (partner_rx_up),
      .partner_tx_set_i        (partner_tx_set),
      .partner_next_set_i      (partner_next_set),
      .partner_switch_pending_i(partner_switch_pending),
      .ebuf_fill_i             (ebuf_fill),
      .relink_count_i          (relink_count),
      .fallback_count_i        (fallback_count),
      .link_quality_i          (link_quality),
      .relink_cause_i          (relink_cause),
      .fallback_i              (link_fallback),
      .hdr_fail_count_i        (rx_total[0]),
      .hdr_good_count_i        (rx_total[1]),
      .hdr_corrected_count_i   (rx_total[2]),
      .cw_fail_count_i         (rx_total[3]),
      .bits_corrected_count_i  (rx_total[4]),
      .blk_err_count_i         (rx_total[5]),
      .phase_mismatch_count_i  (rx_total[6]),
      .clk_client_i            (clk_client),
      .rst_client_ni           (rst_client_n),
      .frame_drop_i            (frame_drop),
      .frame_cut_i             (frame_cut),
      .idle_insert_count_i     (client_total[0]),
      .idle_delete_count_i     (client_total[1]),
      .ebuf_bad_frame_count_i  (client_total[2]),
      .prbs_tx_enable_o        (prbs_tx_enable),
      .prbs_rx_enable_o        (prbs_rx_enable),
      .prbs_bits_i             (prbs_bits),
      .prbs_errors_i           (prbs_errors),
      .prbs_locked_i           (prbs_locked),
      .client_tx_en_i          (client_tx_en),
      .client_tx_er_i          (client_tx_er),
      .client_rx_dv_i          (client_rx_dv),
      .client_rx_er_i          (client_rx_er),
      .axis_status_i           (axis_status)
  );

  qph_tx_framer #(
      .CW_PER_SB(CwPerSb)
  ) u_framer (
      .clk_i               (clk_tx),
      .rst_ni              (rst_tx_n),
      .state_i             (LS_DATA),
      .test_mode_i         (TM_NORMAL),
      .pilot_amp_i         (pilot_amp),
      .hdr_amp_i           (hdr_amp),
      .offer_valid_i       (1'b0),
      .offer_set_i         ('0),
      .offer_taps_i        ('0),
      .link_quality_i      ('0),
      .fallback_req_i      (1'b0),
      .rx_up_i             (1'b0),
      .thp_commit_i        (thp_commit),
      .thp_commit_set_i    (thp_commit_set),
      .countdown_len_i     (countdown_len),
      .restart_set_i       (restart_set),
      .req_valid_o         (req_valid),
      .req_o               (req),
      .thp_valid_i         (req_delay_q[TX_DATA_LEAD-1]),
      .thp_dac_i           ('0),
      .dac_o               (dac),
      .blk_start_o         (blk_start),
      .blk_count_o         (blk_count),
      .tx_set_o            (tx_set),
      .switch_pending_o    (switch_pending),
      .countdown_o         (countdown),
      .commit_refused_o    (refused),
      .commit_refused_clr_i(refused_clr)
  );

  // Return each request after the encoder and THP latency
  always_ff @(posedge clk_tx or negedge rst_tx_n) begin
    if (!rst_tx_n) req_delay_q <= '0;
    else req_delay_q <= {req_delay_q[TX_DATA_LEAD-2:0], req_valid};
  end

  // ---------------------------------------------------------------------------
  // Cycle count, watchdog, bus checks and strobe probes

  longint unsigned cyc = 0;
  longint unsigned wr_strobe_cyc = 0;
  longint unsigned rd_strobe_cyc = 0;
  longint unsigned blk_cyc = 0;
  longint unsigned commit_cyc = 0;
  realtime rd_strobe_time = 0;
  int unsigned phy_drive_cycles = 0;
  longint unsigned rst_end_cyc[string];
  int unsigned rst_falls[string];
  logic [3:0] rst_seen_q = '0;
  string rst_names[4] = '{"client", "rx", "tx", "mgmt"};

  // Cycle n ends at the edge that sets cyc to n, and every value sampled at
  // that edge is recorded against cycle n
  always @(posedge clk_tx) begin
    logic [3:0] rst_now;
    cyc++;
    if (u_dut.mdio_req.wr) wr_strobe_cyc = cyc;
    if (u_dut.mdio_req.rd) begin
      rd_strobe_cyc  = cyc;
      rd_strobe_time = $realtime;
    end
    if (blk_start) blk_cyc = cyc - 1;
    if (thp_commit) commit_cyc = cyc;
    rst_now = {rst_mgmt_n, rst_tx_n, rst_rx_n, rst_client_n};
    for (int i = 0; i < 4; i++) begin
      if (rst_now[i] && !rst_seen_q[i]) rst_end_cyc[rst_names[i]] = cyc;
      if (!rst_now[i] && rst_seen_q[i]) rst_falls[rst_names[i]]++;
    end
    rst_seen_q = rst_now;
    if (phy_oe) phy_drive_cycles++;
    if (bfm_oe && phy_oe) check(1'b0, "station and PHY drive MDIO at the same time");
    if (cyc == max_cycles) begin
      $display("ERROR: watchdog, case %s not finished after %0d cycles", case_name, max_cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Event sources and expected counters, one per counter index of the map

  int unsigned tx_rate = 0;
  int unsigned rx_rate = 0;
  int unsigned client_rate = 0;
  longint unsigned expected[NumCounters];
  typedef struct {
    realtime t;
    longint unsigned value;
  } sample_t;
  sample_t history[NumCounters][$];

  string counter_names[NumCounters] = '{
      "HDR_FAIL",
      "HDR_GOOD",
      "HDR_CORRECTED",
      "CW_FAIL",
      "CW_CORRECTED",
      "BLK_ERR",
      "PHASE_MISMATCH",
      "FRAME_DROP",
      "CLIENT_FRAME_CUT",
      "TX_FRAME_CUT",
      "TX_IDLE_INSERT",
      "TX_IDLE_DELETE",
      "RX_IDLE_INSERT",
      "RX_IDLE_DELETE",
      "EBUF_BAD_FRAME"
  };

  function automatic void count_event(int index, int unsigned amount);
    if (amount == 0) return;
    expected[index] += amount;
    history[index].push_back('{$realtime, expected[index]});
    while (history[index].size() > 2 && history[index][1].t < $realtime - HistoryKept)
    void'(history[index].pop_front());
  endfunction

  function automatic void clear_expected();
    foreach (expected[i]) begin
      expected[i] = 0;
      history[i]  = {};
      history[i].push_back('{$realtime, 0});
    end
  endfunction

  function automatic int unsigned draw(int unsigned rate, int unsigned most);
    if (rate == 0 || $urandom_range(99) >= rate) return 0;
    return $urandom_range(most, 1);
  endfunction

  // tx domain pulses
  always @(posedge clk_tx) begin
    int unsigned ins, del, cut;
    ins = rst_tx_n ? draw(tx_rate, 1) : 0;
    del = rst_tx_n ? draw(tx_rate, 1) : 0;
    cut = rst_tx_n ? draw(tx_rate / 4, 1) : 0;
    tx_idle_insert <= ins != 0;
    tx_idle_delete <= del != 0;
    tx_frame_cut   <= cut != 0;
    count_event(CNT_TX_IDLE_INSERT, ins);
    count_event(CNT_TX_IDLE_DELETE, del);
    count_event(CNT_TX_FRAME_CUT, cut);
  end

  // rx domain running totals, cleared with the units by the rx reset
  localparam int unsigned RxStep[7] = '{1, 1, 2, 1, 28, 1, 1};

  // Keep the steps of the last rx edge, which a reset right after it can lose
  int unsigned rx_last_step[7];
  realtime rx_last_time = 0;

  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      foreach (rx_total[i]) rx_total[i] <= '0;
    end else begin
      foreach (rx_total[i]) begin
        int unsigned step;
        step = draw(rx_rate, RxStep[i]);
        rx_total[i] <= rx_total[i] + step;
        count_event(i, step);
        rx_last_step[i] = step;
      end
      rx_last_time = $realtime;
    end
  end

  // Client domain pulses and running totals
  always @(posedge clk_client or negedge rst_client_n) begin
    if (!rst_client_n) begin
      frame_drop <= 1'b0;
      frame_cut  <= 1'b0;
      foreach (client_total[i]) client_total[i] <= '0;
    end else begin
      int unsigned drop, cut;
      drop = draw(client_rate, 1);
      cut  = draw(client_rate, 1);
      frame_drop <= drop != 0;
      frame_cut  <= cut != 0;
      count_event(CNT_FRAME_DROP, drop);
      count_event(CNT_CLIENT_FRAME_CUT, cut);
      foreach (client_total[i]) begin
        int unsigned step;
        step = draw(client_rate, 1);
        client_total[i] <= client_total[i] + step;
        count_event(CNT_RX_IDLE_INSERT + i, step);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receive block timing, partner countdown and the equalizer's commit logic

  int unsigned rx_pos = 0;
  logic rx_blk;
  logic psw_next = 1'b0;
  logic [3:0] psw_set = '0;
  int psw_request = -1;
  eq_cfg_t eqm_armed_cfg;
  eq_cfg_t eqm_active;
  int unsigned eq_sends = 0;
  int unsigned eq_applies = 0;
  eq_cfg_t eq_sent[$];

  assign rx_blk = rst_rx_n && rx_pos == 0;

  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      rx_pos <= 1;
    end else begin
      rx_pos <= (rx_pos == RxBlockLen - 1) ? 0 : rx_pos + 1;
    end
  end

  // Announce a partner switch at the next block start when asked
  always @(posedge clk_rx) begin
    if (rx_pos == RxBlockLen - 1 && psw_request >= 0) begin
      psw_next <= 1'b1;
      psw_set  <= 4'(psw_request);
      psw_request = -1;
    end else if (rx_pos == 0) begin
      psw_next <= 1'b0;
    end
  end

  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      eqm_armed      <= 1'b0;
      eqm_active     <= '0;
      eqm_active_seq <= '0;
    end else begin
      logic apply;
      apply = eqm_armed && rx_blk &&
          (eqm_armed_cfg.apply_now || (psw_next && psw_set == eqm_armed_cfg.partner_set));
      if (eq_cfg_valid) begin
        eqm_armed     <= 1'b1;
        eqm_armed_cfg <= eq_cfg;
        eq_sent.push_back(eq_cfg);
        eq_sends++;
      end else if (apply) begin
        eqm_armed <= 1'b0;
      end
      if (apply) begin
        eqm_active     <= eqm_armed_cfg;
        eqm_active_seq <= eqm_armed_cfg.commit_seq;
        eq_applies++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Framer countdown model, one cycle behind so that the block start of the
  // cycle under evaluation is known from blk_start_o

  typedef struct {
    thp_set_t   taps;
    logic [3:0] set;
  } thp_commit_t;

  thp_commit_t commit_queue[$];
  logic m_commit_d = 1'b0;
  logic [3:0] m_len_d;
  logic m_tx_up_d = 1'b0;
  logic m_armed = 1'b0;
  thp_commit_t m_armed_commit;
  logic [3:0] m_armed_len;
  logic [3:0] m_count = '0;
  thp_commit_t m_next_commit;
  logic [3:0] m_tx_set = '0;
  logic m_last_refused = 1'b0;
  logic [3:0] m_last_set = '0;
  int unsigned m_commits = 0;
  int unsigned m_refusals = 0;
  int unsigned m_at_block_start = 0;
  thp_set_t m_load_taps;
  logic m_load_due = 1'b0;
  logic m_load_restart = 1'b0;
  thp_set_t m_live_taps = '0;
  logic [3:0] m_live_set = '0;
  int unsigned m_loads = 0;

  always @(posedge clk_tx) begin
    logic busy;
    // A management reset clears the live set
    if (!rst_mgmt_n) begin
      m_live_taps = '0;
      m_live_set  = '0;
    end

    // The first block after a tx reset switches back to the live set
    if (!m_tx_up_d) begin
      m_armed     = 1'b0;
      m_count     = '0;
      m_tx_set    = m_live_set;
      m_load_taps = m_live_taps;
      m_load_due  = 1'b1;
      m_load_restart = 1'b1;
      busy        = 1'b1;
    end else begin
      busy = m_armed || m_count != '0;
      // Take a block start of the evaluated cycle first
      if (blk_start) begin
        if (m_count == 4'd1) begin
          m_tx_set    = m_next_commit.set;
          m_load_taps = m_next_commit.taps;
          m_load_due  = 1'b1;
          m_load_restart = 1'b0;
          m_live_taps = m_next_commit.taps;
          m_live_set  = m_next_commit.set;
          m_count     = '0;
        end else if (m_count != '0) begin
          m_count = m_count - 1'b1;
        end else if (m_armed) begin
          m_count       = m_armed_len;
          m_next_commit = m_armed_commit;
          m_armed       = 1'b0;
        end
        busy = m_count != '0;
      end
    end
    if (m_commit_d) begin
      thp_commit_t c;
      c = commit_queue.pop_front();
      m_commits++;
      if (blk_start && m_tx_up_d) m_at_block_start++;
      m_last_refused = busy;
      if (busy) begin
        m_refusals++;
      end else begin
        m_last_set     = c.set;
        m_armed        = 1'b1;
        m_armed_commit = c;
        m_armed_len    = (m_len_d == '0) ? 4'd1 : m_len_d;
      end
    end
    m_commit_d = thp_commit;
    m_len_d    = countdown_len;
    m_tx_up_d  = rst_tx_n;
  end

  // THP takes its next taps with the switching request, ENC_LAT cycles after
  // the framer issues it
  always @(posedge clk_tx) begin
    if (rst_tx_n && req_valid && req.tap_switch) begin
      fork
        begin
          thp_set_t at_request;
          at_request = thp_taps;
          repeat (ENC_LAT) @(posedge clk_tx);
          check(thp_taps == at_request,
                "THP taps changed between the switching request and its load");
          check(m_load_due, "framer switched taps while the model expects none");
          check(thp_taps == m_load_taps, $sformatf(
                "THP loads the wrong taps at the switch to set %0d", tx_set));
          check(tx_set == m_tx_set, $sformatf("framer set %0d, model %0d", tx_set, m_tx_set));
          m_load_due = 1'b0;
          if (m_load_restart) m_load_restart = 1'b0;
          else m_loads++;
        end
      join_none
    end
  end

  // ---------------------------------------------------------------------------
  // Register access through the model station

  logic [15:0] model[string];
  logic [15:0] ind_addr_model = '0;
  logic [23:0] freq_live = '0;

  function automatic logic [15:0] expect_idle(string name);
    reg_t r = reg_named(name);
    logic [15:0] value = model.exists(name) ? model[name] : r.reset;
    return (value & r.rw) | (r.reset & ~r.rw);
  endfunction

  function automatic void reset_model();
    model.delete();
    foreach (reg_table::regs[i]) model[reg_table::regs[i].name] = reg_table::regs[i].reset;
    ind_addr_model = reg_named("IND_ADDR").reset;
    freq_live = {
      8'(get("FREQ_HI", "VALUE", reg_named("FREQ_HI").reset)),
      16'(get("FREQ_LO", "VALUE", reg_named("FREQ_LO").reset))
    };
  endfunction

  function automatic void note_write(string name, logic [15:0] data);
    reg_t r = reg_named(name);
    model[name] = (model[name] & ~r.rw) | (data & r.rw);
    if (name == "FREQ_HI") freq_live = {8'(get("FREQ_HI", "VALUE", data)), model["FREQ_LO"]};
  endfunction

  function automatic void set_ind_addr(logic [15:0] addr);
    ind_addr_model = addr;
    model["IND_ADDR"] = addr;
  endfunction

  // Every register access runs in the process below, so that the station's
  // tasks are expanded once and the tests stay small
  typedef struct {
    bit          is_read;
    bit          c22;
    logic [4:0]  phy;
    logic [15:0] addr;
    logic [15:0] data;
    bit          ack;
  } access_t;

  access_t access_req;
  bit access_start = 1'b0;
  string name_of_ext[int unsigned];
  string name_of_c22[int unsigned];

  task automatic access (inout access_t request);
    wait (!access_start);
    access_req   = request;
    access_start = 1'b1;
    wait (!access_start);
    request = access_req;
  endtask

  initial begin
    forever begin
      bit own;
      wait (access_start);
      own = access_req.phy == phy && u_bfm.preamble_len >= 32;
      if (access_req.c22) begin
        if (access_req.is_read) begin
          u_bfm.read(access_req.phy, access_req.addr[4:0], access_req.data);
          access_req.ack = u_bfm.last_ack;
        end else begin
          u_bfm.write(access_req.phy, access_req.addr[4:0], access_req.data);
        end
        if (own && name_of_c22.exists(access_req.addr)) begin
          if (!access_req.is_read) note_write(name_of_c22[access_req.addr], access_req.data);
          if (!access_req.is_read && access_req.addr == 16'(addr_of("IND_ADDR")))
            set_ind_addr(access_req.data);
          if (access_req.addr == 16'(addr_of("IND_DATA_INC"))) set_ind_addr(ind_addr_model + 1'b1);
        end
      end else begin
        if (ind_addr_model != access_req.addr) begin
          u_bfm.write(phy, 5'(addr_of("IND_ADDR")), access_req.addr);
          set_ind_addr(access_req.addr);
        end
        if (access_req.is_read) begin
          u_bfm.read(phy, 5'(addr_of("IND_DATA_INC")), access_req.data);
          access_req.ack = u_bfm.last_ack;
        end else begin
          u_bfm.write(phy, 5'(addr_of("IND_DATA_INC")), access_req.data);
          if (name_of_ext.exists(access_req.addr))
            note_write(name_of_ext[access_req.addr], access_req.data);
        end
        set_ind_addr(ind_addr_model + 1'b1);
      end
      access_start = 1'b0;
    end
  end

  // A Clause 22 frame for any PHY address
  task automatic mdio_write(logic [4:0] to, logic [4:0] regad, logic [15:0] data);
    access_t request = '{
        is_read: 1'b0,
        c22: 1'b1,
        phy: to,
        addr: 16'(regad),
        data: data,
        ack: 1'b0
    };
    access (request);
  endtask

  task automatic mdio_read(input logic [4:0] to, input logic [4:0] regad, output logic [15:0] data,
                           output bit ack);
    access_t request = '{
        is_read: 1'b1,
        c22: 1'b1,
        phy: to,
        addr: 16'(regad),
        data: '0,
        ack: 1'b0
    };
    access (request);
    data = request.data;
    ack  = request.ack;
  endtask

  task automatic ext_write_addr(logic [15:0] addr, logic [15:0] data);
    access_t request = '{
        is_read: 1'b0,
        c22: 1'b0,
        phy: phy,
        addr: addr,
        data: data,
        ack: 1'b0
    };
    access (request);
  endtask

  task automatic ext_read_addr(input logic [15:0] addr, output logic [15:0] data);
    access_t request = '{is_read: 1'b1, c22: 1'b0, phy: phy, addr: addr, data: '0, ack: 1'b0};
    access (request);
    data = request.data;
    check(request.ack, $sformatf("no answer to a read of extended address 0x%04h", addr));
  endtask

  task automatic reg_write(string name, logic [15:0] data);
    reg_t r = reg_named(name);
    access_t request = '{
        is_read: 1'b0,
        c22: r.c22,
        phy: phy,
        addr: 16'(r.addr),
        data: data,
        ack: 1'b0
    };
    access (request);
  endtask

  task automatic reg_read(input string name, output logic [15:0] data);
    reg_t r = reg_named(name);
    access_t request = '{
        is_read: 1'b1,
        c22: r.c22,
        phy: phy,
        addr: 16'(r.addr),
        data: '0,
        ack: 1'b0
    };
    access (request);
    data = request.data;
    check(request.ack, $sformatf("no answer to a read of %s", name));
  endtask

  task automatic point_at(logic [15:0] addr);
    if (ind_addr_model != addr) reg_write("IND_ADDR", addr);
  endtask

  task automatic expect_reg(string name, logic [15:0] want, string why);
    logic [15:0] data;
    reg_read(name, data);
    check(data == want, $sformatf("%s: %s reads 0x%04h, expected 0x%04h", why, name, data, want));
  endtask

  task automatic expect_field(string name, string field, int unsigned want, string why);
    logic [15:0] data;
    reg_read(name, data);
    check(get(name, field, data) == want, $sformatf(
          "%s: %s.%s reads %0d, expected %0d", why, name, field, get(name, field, data), want));
  endtask

  // Registers whose value follows the running framer and equalizer, checked
  // by the commit steps instead
  function automatic bit follows_datapath(string base);
    return base inside {"TX_STATUS", "TX_BLOCK_COUNT", "THP_COMMIT", "EQ_STATUS", "FFE_COMMIT"};
  endfunction

  // Counter halves, which check_counters compares with the expected totals
  function automatic bit is_counter(int unsigned addr);
    foreach (counter_names[i]) begin
      if (addr == addr_of({counter_names[i], "_LO"}) || addr == addr_of({counter_names[i], "_HI"}))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read every register and compare it with the model, for idle status inputs
  task automatic check_all(string why, bit datapath_idle);
    logic [15:0] data;
    int unsigned compared = 0;
    foreach (reg_table::regs[i]) begin
      if (reg_table::regs[i].window) continue;
      if (!datapath_idle && (follows_datapath(
              reg_table::regs[i].base
          ) || is_counter(
              reg_table::regs[i].addr
          )))
        continue;
      reg_read(reg_table::regs[i].name, data);
      check(data == expect_idle(reg_table::regs[i].name), $sformatf(
            "%s: %s reads 0x%04h, expected 0x%04h",
            why,
            reg_table::regs[i].name,
            data,
            expect_idle(
                reg_table::regs[i].name
            )
            ));
      compared++;
    end
    $display("%s: %0d registers compared", why, compared);
  endtask

  // Compare the settings outputs with a register map. The comparisons are
  // class methods, which the simulator keeps out of line, because every case
  // step that checks the settings calls them.
  class settings_check;

    static function automatic int unsigned field_of(logic [15:0] values[string], string name, string field);
      return get(name, field, values[name]);
    endfunction

    static function automatic int unsigned rx_cfg_diff(logic [15:0] v[string], logic [23:0] freq,
                                                string why);
      int unsigned bad = 0;
      bad += !(rx_cfg.force_data == 1'(field_of(v, "MODE", "FORCE_DATA")));
      bad += !(rx_cfg.loop_hold == 1'(field_of(v, "MODE", "LOOP_HOLD")));
      bad += !(rx_cfg.agc_hold == 1'(field_of(v, "MODE", "AGC_HOLD")));
      bad += !(rx_cfg.freq_word == freq);
      bad += !(rx_cfg.gain == gain_t'(field_of(v, "GAIN", "VALUE")));
      bad += !(rx_cfg.pilot_amp == amp_t'(field_of(v, "PILOT_AMP", "VALUE")));
      bad += !(rx_cfg.hdr_amp == amp_t'(field_of(v, "HDR_AMP", "VALUE")));
      bad += !(rx_cfg.s1_miss_limit == 4'(field_of(v, "RELINK", "S1_MISS")));
      bad += !(rx_cfg.hdr_fail_limit == 4'(field_of(v, "RELINK", "HDR_FAIL")));
      bad += !(rx_cfg.link_up_run == 8'(field_of(v, "LINK_UP_RUN", "VALUE")));
      bad += !(rx_cfg.quality_threshold == 8'(field_of(v, "QUALITY_THRESHOLD", "VALUE")));
      bad += !(rx_cfg.acq_threshold == 8'(field_of(v, "ACQ_THRESHOLD", "VALUE")));
      bad += !(rx_cfg.agc_target == 8'(field_of(v, "AGC_TARGET", "VALUE")));
      bad += !(rx_cfg.main_lag == 4'(field_of(v, "MAIN_LAG", "VALUE")));
      bad += !(rx_cfg.auto_start == 1'(field_of(v, "LINK_CTRL", "AUTO_START")));
      bad += !(rx_cfg.fallback_enable == 1'(field_of(v, "LINK_CTRL", "FALLBACK_ENABLE")));
      bad += !(rx_cfg.train_timeout == 8'(field_of(v, "TRAIN_TIMEOUT", "VALUE")));
      bad += !(rx_cfg.offer_timeout == 8'(field_of(v, "OFFER_TIMEOUT", "VALUE")));
      bad += !(rx_cfg.data_timeout == 8'(field_of(v, "DATA_TIMEOUT", "VALUE")));
      for (int g = 0; g < 3; g++) begin
        bad += !(timing_cfg.gear[g].kp == 5'(field_of(v, $sformatf("TIM_GEAR%0d", g), "KP")));
        bad += !(timing_cfg.gear[g].ki == 5'(field_of(v, $sformatf("TIM_GEAR%0d", g), "KI")));
      end
      bad += !(timing_cfg.gear_length[0] == 8'(field_of(v, "TIM_GEAR_LENGTH", "GEAR0")));
      bad += !(timing_cfg.gear_length[1] == 8'(field_of(v, "TIM_GEAR_LENGTH", "GEAR1")));
      bad += !(timing_cfg.dd_gain.kp == 5'(field_of(v, "TIM_DD_GAIN", "KP")));
      bad += !(timing_cfg.dd_gain.ki == 5'(field_of(v, "TIM_DD_GAIN", "KI")));
      bad += !(timing_cfg.dd_length == 4'(field_of(v, "TIM_DD", "LENGTH")));
      bad += !(timing_cfg.dd_shift == 5'(field_of(v, "TIM_DD", "SHIFT")));
      bad += !(timing_cfg.pilot_in_data == 1'(field_of(v, "TIM_DD", "PILOT_IN_DATA")));
      bad += !(timing_cfg.pilot_s1 == 1'(field_of(v, "TIM_DD", "PILOT_S1")));
      bad += !(timing_cfg.ted_offset == 14'(field_of(v, "TIM_TED_OFFSET", "VALUE")));
      bad += !(timing_cfg.lock_thresh == 13'(field_of(v, "TIM_LOCK_THRESH", "VALUE")));
      bad += !(timing_cfg.unlock_thresh == 13'(field_of(v, "TIM_UNLOCK_THRESH", "VALUE")));
      bad += !(timing_cfg.lock_count == 8'(field_of(v, "TIM_LOCK_COUNT", "LOCK")));
      bad += !(timing_cfg.unlock_count == 8'(field_of(v, "TIM_LOCK_COUNT", "UNLOCK")));
      bad += !(timing_cfg.phase_offset == 6'(field_of(v, "TIM_PHASE_LOAD", "OFFSET")));
      bad += !(timing_cfg.phase_load_length == 4'(field_of(v, "TIM_PHASE_LOAD", "LENGTH")));
      bad += !(timing_cfg.phase_load_enable == 1'(field_of(v, "TIM_PHASE_LOAD", "ENABLE")));
      bad += !(timing_cfg.pilot_clip == TIM_CLIP_W'(field_of(v, "TIM_PILOT_CLIP", "VALUE")));
      bad += !(timing_cfg.s1_gain.kp == 5'(field_of(v, "TIM_S1_GAIN", "KP")));
      bad += !(timing_cfg.s1_gain.ki == 5'(field_of(v, "TIM_S1_GAIN", "KI")));
      bad += !(timing_cfg.dd_mean == TIM_FILTER_W'(field_of(v, "TIM_DD_FILTER", "MEAN")));
      bad += !(timing_cfg.dd_track == TIM_FILTER_W'(field_of(v, "TIM_DD_FILTER", "TRACK")));
      bad += !(timing_cfg.dd_bias == TIM_TED_W'(field_of(v, "TIM_DD_BIAS", "VALUE")));
      bad += !(timing_cfg.dd_limit == TIM_CLIP_W'(field_of(v, "TIM_DD_LIMIT", "VALUE")));
      if (bad != 0 && why != "")
        check(1'b0, $sformatf(
              "%s: %0d rx settings differ (freq 0x%06h, expected 0x%06h)",
              why,
              bad,
              rx_cfg.freq_word,
              freq
              ));
      return bad;
    endfunction

    static function automatic void tx_settings_check(logic [15:0] v[string], string why);
      check(test_mode == test_mode_e'(field_of(v, "MODE", "TEST_MODE")), {why, ": test_mode_o"});
      check(countdown_len == 4'(field_of(v, "MODE", "COUNTDOWN_LEN")), {why, ": countdown_len_o"});
      check(pilot_amp == amp_t'(field_of(v, "PILOT_AMP", "VALUE")), {why, ": pilot_amp_o"});
      check(hdr_amp == amp_t'(field_of(v, "HDR_AMP", "VALUE")), {why, ": hdr_amp_o"});
      check(data_scale == scale_t'(field_of(v, "DATA_SCALE", "VALUE")), {why, ": data_scale_o"});
    endfunction

  endclass

  function automatic int unsigned rx_cfg_diff(logic [15:0] v[string], logic [23:0] freq,
                                              string why);
    return settings_check::rx_cfg_diff(v, freq, why);
  endfunction

  function automatic void tx_settings_check(logic [15:0] v[string], string why);
    settings_check::tx_settings_check(v, why);
  endfunction

  function automatic void table_resets(ref logic [15:0] v[string], ref logic [23:0] freq);
    v.delete();
    foreach (reg_table::regs[i]) v[reg_table::regs[i].name] = reg_table::regs[i].reset;
    freq = {8'(get("FREQ_HI", "VALUE", v["FREQ_HI"])), 16'(get("FREQ_LO", "VALUE", v["FREQ_LO"]))};
  endfunction

  // Wait for the rx copy to reach the register values, then compare
  task automatic check_settings(string why);
    int unsigned n = 0;
    while (n < 4000 && !(rst_rx_n && rx_cfg_diff(
        model, freq_live, ""
    ) == 0)) begin
      @(posedge clk_rx);
      n++;
    end
    repeat (20) @(posedge clk_rx);
    void'(rx_cfg_diff(model, freq_live, why));
    tx_settings_check(model, why);
    $display("%s: settings outputs compared", why);
  endtask

  // Read a counter as its two halves, and check that the pair is a value the
  // counter held shortly before the low half was read
  longint unsigned last_read[NumCounters];

  function automatic bit held_value(int index, longint unsigned value, realtime from, realtime to);
    for (int k = 0; k < history[index].size(); k++) begin
      realtime ends = (k + 1 < history[index].size()) ? history[index][k+1].t : $realtime;
      if (history[index][k].value == value && ends >= from && history[index][k].t <= to)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic read_counter(input int index, output longint unsigned value);
    logic [15:0] low, high;
    realtime strobe;
    reg_read({counter_names[index], "_LO"}, low);
    strobe = rd_strobe_time;
    reg_read({counter_names[index], "_HI"}, high);
    value = {high, low};
    check(held_value(index, value, strobe - SnapLag, strobe), $sformatf(
          "%s reads %0d, a value it did not hold before the read (now %0d)",
          counter_names[index],
          value,
          expected[index]
          ));
    check(value >= last_read[index], $sformatf(
          "%s went back from %0d to %0d", counter_names[index], last_read[index], value));
    last_read[index] = value;
  endtask

  // Wait for the last events to reach the snapshots, then compare exactly
  task automatic check_counters(string why);
    longint unsigned value;
    repeat (400) @(posedge clk_tx);
    foreach (counter_names[i]) begin
      read_counter(i, value);
      check(value == expected[i], $sformatf(
            "%s: %s reads %0d, expected %0d", why, counter_names[i], value, expected[i]));
    end
    $display("%s: %0d counters compared", why, NumCounters);
  endtask

  function automatic void quiet();
    tx_rate = 0;
    rx_rate = 0;
    client_rate = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset helpers

  task automatic pulse_reset(string which, int unsigned hold_ps);
    case (which)
      "mgmt": arst_mgmt_n = 1'b0;
      "tx": arst_tx_n = 1'b0;
      "rx": arst_rx_n = 1'b0;
      "client": arst_client_n = 1'b0;
      default: check(1'b0, {"unknown reset ", which});
    endcase
    #(hold_ps * 1ps);
    case (which)
      "mgmt": arst_mgmt_n = 1'b1;
      "tx": arst_tx_n = 1'b1;
      "rx": arst_rx_n = 1'b1;
      "client": arst_client_n = 1'b1;
      default: ;
    endcase
  endtask

  task automatic wait_resets_done();
    wait (rst_mgmt_n && rst_tx_n && rst_rx_n && rst_client_n);
    repeat (50) @(posedge clk_tx);
  endtask

  // Make random shadow contents
  function automatic thp_set_t random_thp();
    thp_set_t taps;
    foreach (taps[i]) taps[i] = thp_tap_t'($urandom);
    return taps;
  endfunction

  function automatic ffe_set_t random_ffe();
    ffe_set_t taps;
    foreach (taps[i]) taps[i] = ffe_tap_t'($urandom);
    return taps;
  endfunction

  task automatic write_thp_shadows(thp_set_t taps, logic [3:0] set);
    for (int i = 0; i < NUM_TAPS; i++) reg_write($sformatf("THP_TAP%0d", i), 16'(taps[i]));
    reg_write("THP_SET", put("THP_SET", "VALUE", set));
  endtask

  // Commit the THP shadows, telling the framer model what the shadows held.
  // While AUTO_START is set the startup machine owns THP, so the commit is
  // refused without reaching the framer.
  task automatic thp_commit_now(thp_set_t taps, logic [3:0] set);
    bit owned = get("LINK_CTRL", "AUTO_START", model["LINK_CTRL"]) != 0;
    if (!owned) commit_queue.push_back('{taps, set});
    reg_write("THP_COMMIT", put("THP_COMMIT", "COMMIT", 1));
    repeat (4) @(posedge clk_tx);
    if (owned) begin
      m_last_refused = 1'b1;
      m_refusals++;
    end
  endtask

  // Stop the startup machine, as a host does before it commits its own sets
  task automatic manual_thp();
    reg_write("LINK_CTRL", model["LINK_CTRL"] & ~16'(put("LINK_CTRL", "AUTO_START", 1)));
  endtask

  // Deliver a word of the startup machine as its crossing would, and tell the
  // framer model about the commit that it must cause
  task automatic link_send(thp_set_t taps, logic [3:0] set, logic [3:0] seq, logic valid,
                           logic expect_commit);
    if (expect_commit) commit_queue.push_back('{taps, set});
    @(posedge clk_tx);
    link_word.load_valid <= valid;
    link_word.load_seq <= seq;
    link_word.load_set <= set;
    link_word.load_taps <= taps;
    link_updated <= 1'b1;
    @(posedge clk_tx);
    link_updated <= 1'b0;
    repeat (4) @(posedge clk_tx);
  endtask

  `include "tb_mgmt_cases.svh"
  `include "tb_mgmt_stats_cases.svh"

  // ---------------------------------------------------------------------------
  // Main sequence

  // Read the options and the register table, and power up with the tx domain
  // held, so the framer status reads as reset
  task automatic start_bench();
    int unsigned phy_arg;
    if (!$value$plusargs("case=%s", case_name)) case_name = "regs";
    void'($value$plusargs("mdc_high_ps=%d", mdc_high_ps));
    void'($value$plusargs("mdc_low_ps=%d", mdc_low_ps));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("phy=%d", phy_arg)) phy = 5'(phy_arg);
    $display("management bench: case %s, MDC %0d/%0d ps high/low, PHY address %0d", case_name,
             mdc_high_ps, mdc_low_ps, phy);
    u_bfm.set_clock(mdc_high_ps, mdc_low_ps);
    load_table("sw/qph_regs.csv");
    foreach (reg_table::regs[i]) begin
      if (reg_table::regs[i].c22) name_of_c22[reg_table::regs[i].addr] = reg_table::regs[i].name;
      else name_of_ext[reg_table::regs[i].addr] = reg_table::regs[i].name;
    end
    reset_model();
    clear_expected();
    foreach (last_read[i]) last_read[i] = 0;
    foreach (rst_names[i]) begin
      rst_falls[rst_names[i]]   = 0;
      rst_end_cyc[rst_names[i]] = 0;
    end

    #(20ns);
    arst_mgmt_n = 1'b1;
    arst_rx_n = 1'b1;
    arst_client_n = 1'b1;
    wait (rst_mgmt_n && rst_rx_n && rst_client_n);
    repeat (100) @(posedge clk_tx);
  endtask

  task automatic finish_bench();
    check(u_bfm.errors == 0, $sformatf("%0d MDIO protocol errors", u_bfm.errors));
    $display("%0d MDIO frames, %0d cycles", u_bfm.frames, cyc);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%0d errors", errors);
    end
  endtask

  string case_names[] = '{
      "regs",
      "phy_addr",
      "indirect",
      "thp_commit",
      "ffe_commit",
      "counters",
      "status",
      "mgmt_reset",
      "tx_reset",
      "rx_reset",
      "client_reset",
      "sw_reset",
      "stats",
      "link_load"
  };

  function automatic bit selected(string name);
    string chosen;
    if (!$value$plusargs("case=%s", chosen)) chosen = "regs";
    return chosen == name;
  endfunction

  // Each case runs whole in a process of its own, so that the simulator
  // expands the steps of one case per process and not of every case in one
  initial begin
    string chosen;
    if (!$value$plusargs("case=%s", chosen)) chosen = "regs";
    if (!(chosen inside {case_names})) begin
      check(1'b0, {"unknown case ", chosen});
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "unknown case %s", chosen);
    end
  end

  initial begin
    if (selected("regs")) begin
      start_bench();
      case_regs();
      finish_bench();
    end
  end

  initial begin
    if (selected("phy_addr")) begin
      start_bench();
      case_phy_addr();
      finish_bench();
    end
  end

  initial begin
    if (selected("indirect")) begin
      start_bench();
      case_indirect();
      finish_bench();
    end
  end

  initial begin
    if (selected("thp_commit")) begin
      start_bench();
      case_thp_commit();
      finish_bench();
    end
  end

  initial begin
    if (selected("ffe_commit")) begin
      start_bench();
      case_ffe_commit();
      finish_bench();
    end
  end

  initial begin
    if (selected("counters")) begin
      start_bench();
      case_counters();
      finish_bench();
    end
  end

  initial begin
    if (selected("status")) begin
      start_bench();
      case_status();
      finish_bench();
    end
  end

  initial begin
    if (selected("mgmt_reset")) begin
      start_bench();
      case_mgmt_reset();
      finish_bench();
    end
  end

  initial begin
    if (selected("tx_reset")) begin
      start_bench();
      case_tx_reset();
      finish_bench();
    end
  end

  initial begin
    if (selected("rx_reset")) begin
      start_bench();
      case_rx_reset();
      finish_bench();
    end
  end

  initial begin
    if (selected("client_reset")) begin
      start_bench();
      case_client_reset();
      finish_bench();
    end
  end

  initial begin
    if (selected("sw_reset")) begin
      start_bench();
      case_sw_reset();
      finish_bench();
    end
  end

  initial begin
    if (selected("stats")) begin
      start_bench();
      case_stats();
      finish_bench();
    end
  end

  initial begin
    if (selected("link_load")) begin
      start_bench();
      case_link_load();
      finish_bench();
    end
  end

endmodule
