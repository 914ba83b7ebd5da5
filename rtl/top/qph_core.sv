// Transceiver core

`include "qph_assert.svh"

module qph_core
  import qph_pkg::*;
  import qph_mgmt_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL,
    parameter phy_id_t     PHY_ID    = '0
) (
    input logic clk_tx_i,
    input logic clk_rx_i,
    input logic clk_client_i,
    input logic rst_tx_n_i,
    input logic rst_rx_n_i,
    input logic rst_client_n_i,
    input logic rst_mgmt_n_i,

    // Line
    output dac_word_t  dac_o,
    input  adc_word_t  adc_i,
    output gain_t      pga_gain_o,
    output freq_word_t pll_freq_o,

    // Management
    input  logic      mdc_i,
    input  logic      mdio_i,
    output logic      mdio_o,
    output logic      mdio_oe_o,
    input  phy_addr_t phy_addr_i,

    // Client bytes
    input  gmii_data_t gmii_txd_i,
    input  logic       gmii_tx_en_i,
    input  logic       gmii_tx_er_i,
    output gmii_data_t gmii_rxd_o,
    output logic       gmii_rx_dv_o,
    output logic       gmii_rx_er_o,

    // Client reset and transmit readiness for the adapters, client domain
    output logic                        client_rst_n_o,
    output logic                        client_tx_ready_o,
    input  qph_stats_pkg::axis_status_t axis_status_i
);

  // Resets
  logic rst_mgmt_n;
  logic rst_tx_n;
  logic rst_tx_request_n;
  logic rst_power_n;
  logic rst_rx_n;
  logic rst_client_n;
  logic rst_client_request_n;
  logic sw_rst_tx;
  logic sw_rst_rx;
  logic sw_rst_client;

  // Transmit path
  point_bits_t pay_bits;
  logic pay_take;
  logic pay_take7;
  logic pay_blk_first;
  logic pay_sb_first;
  logic req_valid;
  tx_req_t req;
  logic sym_valid;
  pam_sym_t sym;
  tx_req_t sym_req;
  logic thp_valid;
  dac_word_t thp_dac;
  tx_req_t thp_req;
  thp_set_t thp_taps_active;

  // Transmit status
  logic blk_start;
  blk_count_t blk_count;
  thp_set_num_t tx_set;
  logic switch_pending;
  countdown_t countdown;
  logic commit_refused;
  logic commit_refused_clr;
  qph_pcs_tx_pkg::drop_count_t client_frame_drop;
  logic client_frame_cut;
  logic tx_idle_insert;
  logic tx_idle_delete;
  logic tx_frame_cut;
  logic tx_fill_valid;
  qph_pcs_tx_pkg::fill_t tx_fill;

  // Management to the transmit path
  test_mode_e test_mode;
  amp_t pilot_amp;
  amp_t hdr_amp;
  scale_t data_scale;
  countdown_t countdown_len;
  logic thp_commit;
  thp_set_num_t thp_commit_set;
  thp_set_t thp_taps;
  thp_set_num_t thp_restart_set;

  // Receive path
  rx_cfg_t rx_cfg;
  logic eq_cfg_valid;
  qph_eq_pkg::eq_cfg_t eq_cfg;
  logic smp_valid;
  adc_word_t smp;
  rx_tag_t smp_tag;
  logic coarse_freq_valid;
  freq_word_t coarse_freq;
  logic locked;
  logic s1_hit;
  logic s1_miss;
  logic s1_lost;
  qph_acq_pkg::corr_t peak;
  qph_acq_pkg::phase_t coarse_phase;
  timing_cfg_t timing_cfg;
  logic dd_enable;
  logic timing_lock;
  logic timing_lock_lost;
  logic [TIM_GEAR_W-1:0] timing_gear;
  logic ted_valid;
  qph_acq_pkg::ted_t ted;
  logic dd_valid;
  qph_acq_pkg::ted_t dd;
  qph_acq_pkg::ted_t dd_offset;
  timing_status_t timing_status;
  logic eq_valid;
  ffe_out_t eq_out;
  rx_tag_t eq_tag;
  qph_eq_pkg::commit_seq_t eq_active_seq;
  logic eq_armed;
  qph_eq_pkg::eq_adapt_cfg_t eq_adapt_cfg;
  qph_eq_pkg::eq_adapt_status_t eq_adapt_status;
  eq_report_t eq_report;
  logic eq_pilots;
  logic est_valid;
  qph_acq_pkg::lag_t est_main_lag;
  qph_acq_pkg::lag_t main_lag;
  logic hb_valid;
  logic [L1_BITS-1:0] hb_bits;
  logic hb_first;
  logic hb_last;
  cw_tag_t hb_tag;
  cw_slot_t hb_slot;
  logic hb_cut;
  logic dec_valid;
  logic [L1_BITS-1:0] dec_bits;
  logic dec_first;
  logic dec_last;
  logic dec_fail;
  qph_bch_dec_pkg::bch_count_t dec_count;
  cw_tag_t dec_tag;
  cw_slot_t dec_slot;
  logic dec_cut;
  logic cw_released;
  logic l2_rd_en;
  cw_slot_t l2_rd_slot;
  point_index_t l2_rd_point;
  l2_point_t l2_rd_data;

  // Link
  logic hdr_valid;
  hdr_msg_t hdr_msg;
  logic hdr_fail;
  logic psw_pending;
  logic psw_next;
  thp_set_num_t psw_set;
  logic phase_valid;
  phase65_t phase65;
  link_state_e partner_state;
  logic partner_rx_up;
  logic partner_valid;
  thp_set_num_t partner_tx_set;
  link_state_e link_state;
  logic rx_up;
  logic link_up;
  logic phase_locked;
  logic pcs_ready;
  eq_mode_e eq_mode;
  logic eq_train_restart;
  logic timing_dd_enable;
  logic timing_dd_hold;
  logic acq_restart;
  link_tx_t link_tx;
  logic link_fallback;
  link_quality_t link_quality;
  link_events_t relink_count;
  link_events_t fallback_count;
  relink_cause_e relink_cause;

  // Receive counters
  count_t hdr_fail_count;
  count_t hdr_good_count;
  count_t hdr_corrected_count;
  count_t cw_fail_count;
  count_t bits_corrected_count;
  count_t blk_err_count;
  count_t phase_mismatch_count;
  qph_msd2_pkg::fill_t ebuf_fill;
  count_t idle_insert_count;
  count_t idle_delete_count;
  count_t ebuf_bad_frame_count;

  // Payload test and statistics
  point_bits_t pcs_bits;
  logic prbs_tx_enable;
  logic prbs_rx_enable;
  logic chunk_valid;
  qph_msd2_pkg::chunk_t chunk;
  qph_stats_pkg::prbs_step_t prbs_bits;
  qph_stats_pkg::prbs_step_t prbs_errors;
  logic prbs_locked;
  logic tx_up_client;

  // Crossings
  logic [$bits(link_state_e)-1:0] link_state_tx;
  link_tx_t link_tx_tx;
  logic link_tx_updated;
  link_state_e tx_state;
  logic link_up_client;
  logic tx_up_rx;

  // Synchronize resets
  qph_reset_sync u_rst_mgmt (
      .clk_i   (clk_tx_i),
      .rst_ni  (rst_mgmt_n_i),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_mgmt_n)
  );

  // Assert the tx datapath reset on a clock edge while management runs
  // Management shares clk_tx_i, so an asynchronous assertion could clear a
  // datapath event just before an edge and leave a register half updated. Only
  // both reset inputs together, as at power-up, reset the datapath at once. A
  // management reset alone must leave the datapath running.
  assign rst_power_n = rst_tx_n_i || rst_mgmt_n_i;

  qph_reset_sync #(
      .SYNC_ASSERT(1'b1)
  ) u_rst_tx_request (
      .clk_i   (clk_tx_i),
      .rst_ni  (rst_tx_n_i),
      .arst_ni (rst_power_n),
      .sw_rst_i(sw_rst_tx),
      .rst_no  (rst_tx_request_n)
  );

  qph_reset_sync u_rst_tx (
      .clk_i   (clk_tx_i),
      .rst_ni  (rst_power_n),
      .arst_ni (1'b1),
      .sw_rst_i(!rst_tx_request_n),
      .rst_no  (rst_tx_n)
  );

  qph_reset_sync u_rst_rx (
      .clk_i   (clk_rx_i),
      .rst_ni  (rst_rx_n_i),
      .arst_ni (1'b1),
      .sw_rst_i(sw_rst_rx),
      .rst_no  (rst_rx_n)
  );

  // Assert the client datapath reset on clock edges, two cycles after the
  // request. The receive port needs those cycles to end a frame in flight
  // with an error byte, because a frame cut short without a mark would pass
  // as good. Neither chain is cleared asynchronously, not even at power-up,
  // because a reset of all inputs under traffic must still mark the frame.
  qph_reset_sync #(
      .SYNC_ASSERT(1'b1)
  ) u_rst_client_request (
      .clk_i   (clk_client_i),
      .rst_ni  (rst_client_n_i),
      .arst_ni (1'b1),
      .sw_rst_i(sw_rst_client),
      .rst_no  (rst_client_request_n)
  );

  qph_reset_sync #(
      .SYNC_ASSERT(1'b1)
  ) u_rst_client (
      .clk_i   (clk_client_i),
      .rst_ni  (rst_client_request_n),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_client_n)
  );

  // Transmit PCS
  if (qph_pcs_tx_pkg::DROP_W != qph_mgmt_pkg::DROP_W) begin : g_drop_width_check
    $error("qph_core: the PCS and management widths of the frame drop count differ");
  end

  qph_pcs_tx u_pcs_tx (
      .clk_client_i       (clk_client_i),
      .rst_client_ni      (rst_client_n),
      .gmii_txd_i         (gmii_txd_i),
      .gmii_tx_en_i       (gmii_tx_en_i),
      .gmii_tx_er_i       (gmii_tx_er_i),
      .link_up_i          (link_up_client),
      .client_stop_i      (!rst_client_request_n),
      .client_frame_drop_o(client_frame_drop),
      .client_frame_cut_o (client_frame_cut),
      .clk_tx_i           (clk_tx_i),
      .rst_tx_ni          (rst_tx_n),
      .pay_bits_o         (pcs_bits),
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

  // Payload PRBS in place of the PCS stream
  qph_prbs_gen u_prbs_gen (
      .clk_i          (clk_tx_i),
      .rst_ni         (rst_tx_n),
      .enable_i       (prbs_tx_enable),
      .pcs_bits_i     (pcs_bits),
      .pay_bits_o     (pay_bits),
      .pay_take_i     (pay_take),
      .pay_take7_i    (pay_take7),
      .pay_blk_first_i(pay_blk_first)
  );

  // MLCC encoder
  qph_mlcc_enc u_mlcc_enc (
      .clk_i          (clk_tx_i),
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

  // Precoder
  qph_thp u_thp (
      .clk_i        (clk_tx_i),
      .rst_ni       (rst_tx_n),
      .sym_valid_i  (sym_valid),
      .sym_i        (sym),
      .sym_req_i    (sym_req),
      .taps_next_i  (thp_taps),
      .scale_i      (data_scale),
      .dac_valid_o  (thp_valid),
      .dac_o        (thp_dac),
      .dac_req_o    (thp_req),
      .taps_active_o(thp_taps_active)
  );

  // Framer
  qph_tx_framer #(
      .CW_PER_SB(CW_PER_SB)
  ) u_framer (
      .clk_i               (clk_tx_i),
      .rst_ni              (rst_tx_n),
      .state_i             (tx_state),
      .test_mode_i         (test_mode),
      .pilot_amp_i         (pilot_amp),
      .hdr_amp_i           (hdr_amp),
      .offer_valid_i       (link_tx_tx.offer_valid),
      .offer_set_i         (link_tx_tx.offer_set),
      .offer_taps_i        (link_tx_tx.offer_taps),
      .link_quality_i      (link_tx_tx.link_quality),
      .fallback_req_i      (link_tx_tx.fallback_req),
      .rx_up_i             (link_tx_tx.rx_up),
      .thp_commit_i        (thp_commit),
      .thp_commit_set_i    (thp_commit_set),
      .countdown_len_i     (countdown_len),
      .restart_set_i       (thp_restart_set),
      .req_valid_o         (req_valid),
      .req_o               (req),
      .thp_valid_i         (thp_valid),
      .thp_dac_i           (thp_dac),
      .dac_o               (dac_o),
      .blk_start_o         (blk_start),
      .blk_count_o         (blk_count),
      .tx_set_o            (tx_set),
      .switch_pending_o    (switch_pending),
      .countdown_o         (countdown),
      .commit_refused_o    (commit_refused),
      .commit_refused_clr_i(commit_refused_clr)
  );

  // Take the main-cursor lag from the register or the channel estimate
  assign main_lag = eq_adapt_cfg.est_select && est_valid ? est_main_lag : rx_cfg.main_lag;

  // A partner that sent a good header reports its running THP set
  assign partner_valid = partner_state != LS_S1_ONLY;

  // Acquisition
  qph_acq #(
      .CW_PER_SB(CW_PER_SB)
  ) u_acq (
      .clk_i              (clk_rx_i),
      .rst_ni             (rst_rx_n),
      .adc_i              (adc_i),
      .restart_i          (acq_restart),
      .thresh_i           (rx_cfg.acq_threshold),
      .main_lag_i         (main_lag),
      .s1_miss_limit_i    (rx_cfg.s1_miss_limit),
      .agc_enable_i       (!rx_cfg.agc_hold),
      .gain_i             (rx_cfg.gain),
      .agc_target_i       (rx_cfg.agc_target),
      .smp_valid_o        (smp_valid),
      .smp_o              (smp),
      .smp_tag_o          (smp_tag),
      .pga_gain_o         (pga_gain_o),
      .coarse_freq_valid_o(coarse_freq_valid),
      .coarse_freq_o      (coarse_freq),
      .locked_o           (locked),
      .s1_hit_o           (s1_hit),
      .s1_miss_o          (s1_miss),
      .s1_lost_o          (s1_lost),
      .peak_o             (peak),
      .coarse_phase_o     (coarse_phase)
  );

  // Timing recovery, decision-directed in Data
  assign dd_enable = timing_dd_enable;

  qph_timing u_timing (
      .clk_i              (clk_rx_i),
      .rst_ni             (rst_rx_n),
      .smp_valid_i        (smp_valid),
      .smp_i              (smp),
      .smp_tag_i          (smp_tag),
      .ffe_valid_i        (eq_valid),
      .ffe_i              (eq_out),
      .ffe_tag_i          (eq_tag),
      .dd_enable_i        (dd_enable),
      .dd_hold_i          (timing_dd_hold),
      .locked_i           (locked),
      .coarse_freq_valid_i(coarse_freq_valid),
      .coarse_freq_i      (coarse_freq),
      .coarse_phase_i     (coarse_phase),
      .loop_hold_i        (rx_cfg.loop_hold),
      .freq_hold_i        (rx_cfg.freq_word),
      .main_lag_i         (main_lag),
      .cfg_i              (timing_cfg),
      .freq_word_o        (pll_freq_o),
      .lock_o             (timing_lock),
      .lock_lost_o        (timing_lock_lost),
      .gear_o             (timing_gear),
      .ted_valid_o        (ted_valid),
      .ted_o              (ted),
      .dd_valid_o         (dd_valid),
      .dd_o               (dd),
      .dd_offset_o        (dd_offset)
  );

  assign timing_status = '{
          lock: timing_lock,
          gear: timing_gear,
          dd: dd_enable && !timing_dd_hold,
          freq_word: pll_freq_o,
          dd_offset: dd_offset
      };

  // Equalizer
  qph_eq #(
      .CW_PER_SB(CW_PER_SB)
  ) u_eq (
      .clk_i              (clk_rx_i),
      .rst_ni             (rst_rx_n),
      .smp_valid_i        (smp_valid),
      .smp_i              (smp),
      .smp_tag_i          (smp_tag),
      .cfg_valid_i        (eq_cfg_valid),
      .cfg_i              (eq_cfg),
      .psw_next_i         (psw_next),
      .psw_set_i          (psw_set),
      .partner_valid_i    (partner_valid),
      .partner_set_i      (partner_tx_set),
      .psw_pending_i      (psw_pending),
      .pilot_amp_i        (rx_cfg.pilot_amp),
      .hdr_amp_i          (rx_cfg.hdr_amp),
      .eq_valid_o         (eq_valid),
      .eq_o               (eq_out),
      .eq_tag_o           (eq_tag),
      .active_commit_seq_o(eq_active_seq),
      .armed_o            (eq_armed),
      .mode_i             (eq_mode),
      .train_restart_i    (eq_train_restart),
      .lag_i              (main_lag),
      .adapt_cfg_i        (eq_adapt_cfg),
      .report_o           (eq_report),
      .pilots_o           (eq_pilots),
      .est_valid_o        (est_valid),
      .est_main_lag_o     (est_main_lag),
      .status_o           (eq_adapt_status)
  );

  // Level-1 detection
  qph_msd1 #(
      .CW_PER_SB(CW_PER_SB)
  ) u_msd1 (
      .clk_i        (clk_rx_i),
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

  // Level-1 decoder
  qph_bch_dec u_bch_dec (
      .clk_i      (clk_rx_i),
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

  // Level-2 detection and receive PCS
  qph_msd2 #(
      .CW_PER_SB(CW_PER_SB)
  ) u_msd2 (
      .clk_rx_i              (clk_rx_i),
      .rst_rx_ni             (rst_rx_n),
      .clk_client_i          (clk_client_i),
      .rst_client_ni         (rst_client_n),
      .client_stop_i         (!rst_client_request_n),
      .dec_valid_i           (dec_valid),
      .dec_bits_i            (dec_bits),
      .dec_first_i           (dec_first),
      .dec_last_i            (dec_last),
      .dec_fail_i            (dec_fail),
      .dec_ignore_i          (!rx_up),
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
      .gmii_rxd_o            (gmii_rxd_o),
      .gmii_rx_dv_o          (gmii_rx_dv_o),
      .gmii_rx_er_o          (gmii_rx_er_o),
      .phase_locked_o        (phase_locked),
      .ready_o               (pcs_ready),
      .cw_fail_count_o       (cw_fail_count),
      .bits_corrected_count_o(bits_corrected_count),
      .blk_err_count_o       (blk_err_count),
      .phase_mismatch_count_o(phase_mismatch_count),
      .ebuf_fill_sample_o    (ebuf_fill),
      .idle_insert_count_o   (idle_insert_count),
      .idle_delete_count_o   (idle_delete_count),
      .ebuf_bad_frame_count_o(ebuf_bad_frame_count),
      .chunk_valid_o         (chunk_valid),
      .chunk_o               (chunk)
  );

  // Payload PRBS checker
  qph_prbs_check u_prbs_check (
      .clk_i        (clk_rx_i),
      .rst_ni       (rst_rx_n),
      .enable_i     (prbs_rx_enable),
      .chunk_valid_i(chunk_valid),
      .chunk_bits_i (chunk.bits),
      .chunk_long_i (chunk.long_chunk),
      .bits_o       (prbs_bits),
      .errors_o     (prbs_errors),
      .locked_o     (prbs_locked)
  );

  // Link controller
  assign cw_released = dec_valid && dec_first;

  // Take the link down within three rx cycles of a tx reset. The synchronizer
  // resets to high because an rx reset alone must not start the hold that
  // follows a tx reset.
  qph_sync #(
      .RESET_VALUE(1'b1)
  ) u_tx_up_to_rx (
      .clk_i (clk_rx_i),
      .rst_ni(rst_rx_n),
      .d_i   (rst_tx_n),
      .q_o   (tx_up_rx)
  );

  qph_link #(
      .CW_PER_SB(CW_PER_SB)
  ) u_link (
      .clk_i                (clk_rx_i),
      .rst_ni               (rst_rx_n),
      .eq_valid_i           (eq_valid),
      .eq_i                 (eq_out),
      .eq_tag_i             (eq_tag),
      .locked_i             (locked),
      .timing_lock_i        (timing_lock),
      .lock_lost_i          (timing_lock_lost),
      .pilots_i             (eq_pilots),
      .cw_valid_i           (cw_released),
      .cw_fail_i            (dec_fail),
      .cw_corrected_i       (dec_count),
      .cw_num_lsb_i         (dec_tag.cw_num[CW_SLOT_W-1:0]),
      .tx_up_i              (tx_up_rx),
      .pcs_ready_i          (pcs_ready),
      .eq_mode_o            (eq_mode),
      .train_restart_o      (eq_train_restart),
      .eq_report_i          (eq_report),
      .dd_enable_o          (timing_dd_enable),
      .dd_hold_o            (timing_dd_hold),
      .acq_restart_o        (acq_restart),
      .force_data_i         (rx_cfg.force_data),
      .auto_start_i         (rx_cfg.auto_start),
      .fallback_enable_i    (rx_cfg.fallback_enable),
      .hdr_fail_limit_i     (rx_cfg.hdr_fail_limit),
      .fail_blocks_i        (rx_cfg.fail_blocks),
      .link_up_run_i        (rx_cfg.link_up_run),
      .quality_threshold_i  (rx_cfg.quality_threshold),
      .train_timeout_i      (rx_cfg.train_timeout),
      .offer_timeout_i      (rx_cfg.offer_timeout),
      .data_timeout_i       (rx_cfg.data_timeout),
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
      .state_o              (link_state),
      .rx_up_o              (rx_up),
      .link_up_o            (link_up),
      .fallback_o           (link_fallback),
      .link_quality_o       (link_quality),
      .relink_count_o       (relink_count),
      .fallback_count_o     (fallback_count),
      .relink_cause_o       (relink_cause),
      .hdr_fail_count_o     (hdr_fail_count),
      .hdr_good_count_o     (hdr_good_count),
      .hdr_corrected_count_o(hdr_corrected_count)
  );

  // Carry the startup state to the framer
  qph_cdc_handshake #(
      .WIDTH      ($bits(link_state_e)),
      .RESET_VALUE(LS_S1_ONLY)
  ) u_state_to_tx (
      .clk_src_i    (clk_rx_i),
      .rst_src_ni   (rst_rx_n),
      .src_data_i   (link_state),
      .src_send_i   (1'b0),
      .src_busy_o   (),
      .clk_dst_i    (clk_tx_i),
      .rst_dst_ni   (rst_tx_n),
      .dst_data_o   (link_state_tx),
      .dst_updated_o()
  );

  assign tx_state = link_state_e'(link_state_tx);

  // Carry the header offer and THP loads to the tx domain
  qph_cdc_handshake #(
      .WIDTH($bits(link_tx_t))
  ) u_link_to_tx (
      .clk_src_i    (clk_rx_i),
      .rst_src_ni   (rst_rx_n),
      .src_data_i   (link_tx),
      .src_send_i   (1'b0),
      .src_busy_o   (),
      .clk_dst_i    (clk_tx_i),
      .rst_dst_ni   (rst_tx_n),
      .dst_data_o   (link_tx_tx),
      .dst_updated_o(link_tx_updated)
  );

  // Carry link up to the client writer
  qph_sync u_link_up_to_client (
      .clk_i (clk_client_i),
      .rst_ni(rst_client_n),
      .d_i   (link_up),
      .q_o   (link_up_client)
  );

  // Hold the client ports while the transmitter is in reset or the link is down
  qph_sync u_tx_up_to_client (
      .clk_i (clk_client_i),
      .rst_ni(rst_client_n),
      .d_i   (rst_tx_n),
      .q_o   (tx_up_client)
  );

  assign client_rst_n_o    = rst_client_n;
  assign client_tx_ready_o = tx_up_client && link_up_client;

  // Management
  qph_mgmt #(
      .PHY_ID   (PHY_ID),
      .CW_PER_SB(CW_PER_SB)
  ) u_mgmt (
      .clk_tx_i                (clk_tx_i),
      .rst_mgmt_ni             (rst_mgmt_n),
      .phy_addr_i              (phy_addr_i),
      .mdc_i                   (mdc_i),
      .mdio_i                  (mdio_i),
      .mdio_o                  (mdio_o),
      .mdio_oe_o               (mdio_oe_o),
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
      .thp_restart_set_o       (thp_restart_set),
      .thp_refused_clr_o       (commit_refused_clr),
      .thp_refused_i           (commit_refused),
      .link_updated_i          (link_tx_updated),
      .link_tx_i               (link_tx_tx),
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
      .clk_rx_i                (clk_rx_i),
      .rst_rx_ni               (rst_rx_n),
      .rx_cfg_o                (rx_cfg),
      .eq_cfg_valid_o          (eq_cfg_valid),
      .eq_cfg_o                (eq_cfg),
      .eq_adapt_cfg_o          (eq_adapt_cfg),
      .eq_adapt_status_i       (eq_adapt_status),
      .timing_cfg_o            (timing_cfg),
      .timing_status_i         (timing_status),
      .eq_armed_i              (eq_armed),
      .eq_active_seq_i         (eq_active_seq),
      .link_state_i            (link_state),
      .link_up_i               (link_up),
      .rx_up_i                 (rx_up),
      .locked_i                (locked),
      .phase_locked_i          (phase_locked),
      .partner_state_i         (partner_state),
      .partner_rx_up_i         (partner_rx_up),
      .partner_tx_set_i        (partner_tx_set),
      .partner_next_set_i      (psw_set),
      .partner_switch_pending_i(psw_pending),
      .ebuf_fill_i             (ebuf_fill),
      .relink_count_i          (relink_count),
      .fallback_count_i        (fallback_count),
      .link_quality_i          (link_quality),
      .relink_cause_i          (relink_cause),
      .fallback_i              (link_fallback),
      .hdr_fail_count_i        (hdr_fail_count),
      .hdr_good_count_i        (hdr_good_count),
      .hdr_corrected_count_i   (hdr_corrected_count),
      .cw_fail_count_i         (cw_fail_count),
      .bits_corrected_count_i  (bits_corrected_count),
      .blk_err_count_i         (blk_err_count),
      .phase_mismatch_count_i  (phase_mismatch_count),
      .clk_client_i            (clk_client_i),
      .rst_client_ni           (rst_client_n),
      .frame_drop_i            (client_frame_drop),
      .frame_cut_i             (client_frame_cut),
      .idle_insert_count_i     (idle_insert_count),
      .idle_delete_count_i     (idle_delete_count),
      .ebuf_bad_frame_count_i  (ebuf_bad_frame_count),
      .prbs_tx_enable_o        (prbs_tx_enable),
      .prbs_rx_enable_o        (prbs_rx_enable),
      .prbs_bits_i             (prbs_bits),
      .prbs_errors_i           (prbs_errors),
      .prbs_locked_i           (prbs_locked),
      .client_tx_en_i          (gmii_tx_en_i),
      .client_tx_er_i          (gmii_tx_er_i),
      .client_rx_dv_i          (gmii_rx_dv_o),
      .client_rx_er_i          (gmii_rx_er_o),
      .axis_status_i           (axis_status_i)
  );

  `QPH_ASSERT_KNOWN(a_dac_known, clk_tx_i, rst_tx_n, dac_o)
  `QPH_ASSERT_KNOWN(a_rx_dv_known, clk_client_i, rst_client_n, gmii_rx_dv_o)

endmodule
