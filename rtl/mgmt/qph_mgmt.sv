// Management unit

`include "qph_assert.svh"

module qph_mgmt
  import qph_pkg::*;
  import qph_eq_pkg::*;
  import qph_mgmt_pkg::*;
  import qph_stats_pkg::*;
#(
    parameter phy_id_t     PHY_ID    = '0,
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL
) (
    // Management, clk_tx_i domain
    input  logic      clk_tx_i,
    input  logic      rst_mgmt_ni,
    input  phy_addr_t phy_addr_i,
    input  logic      mdc_i,
    input  logic      mdio_i,
    output logic      mdio_o,
    output logic      mdio_oe_o,

    // Software reset requests, each in its own domain
    output logic sw_rst_tx_o,
    output logic sw_rst_rx_o,
    output logic sw_rst_client_o,

    // tx domain settings
    output test_mode_e test_mode_o,
    output amp_t       pilot_amp_o,
    output amp_t       hdr_amp_o,
    output scale_t     data_scale_o,
    output countdown_t countdown_len_o,

    // tx domain THP commit
    input  logic         rst_tx_ni,
    output logic         thp_commit_o,
    output thp_set_num_t thp_commit_set_o,
    output thp_set_t     thp_taps_o,
    output thp_set_num_t thp_restart_set_o,
    output logic         thp_refused_clr_o,
    input  logic         thp_refused_i,
    input  logic         link_updated_i,
    input  link_tx_t     link_tx_i,

    // tx domain status and events
    input logic         blk_start_i,
    input blk_count_t   blk_count_i,
    input thp_set_num_t tx_set_i,
    input logic         switch_pending_i,
    input countdown_t   countdown_i,
    input logic         tx_fill_valid_i,
    input tx_fill_t     tx_fill_i,
    input logic         tx_idle_insert_i,
    input logic         tx_idle_delete_i,
    input logic         tx_frame_cut_i,

    // rx domain configuration
    input  logic    clk_rx_i,
    input  logic    rst_rx_ni,
    output rx_cfg_t rx_cfg_o,
    output logic    eq_cfg_valid_o,
    output eq_cfg_t eq_cfg_o,
    output eq_adapt_cfg_t eq_adapt_cfg_o,
    output timing_cfg_t timing_cfg_o,
    input  timing_status_t timing_status_i,

    // rx domain status
    input logic             eq_armed_i,
    input commit_seq_t      eq_active_seq_i,
    input link_state_e      link_state_i,
    input logic             link_up_i,
    input logic             rx_up_i,
    input logic             locked_i,
    input logic             phase_locked_i,
    input link_state_e      partner_state_i,
    input logic             partner_rx_up_i,
    input thp_set_num_t     partner_tx_set_i,
    input thp_set_num_t     partner_next_set_i,
    input logic             partner_switch_pending_i,
    input ebuf_fill_t       ebuf_fill_i,
    input link_events_t     relink_count_i,
    input link_events_t     fallback_count_i,
    input link_quality_t    link_quality_i,
    input relink_cause_e    relink_cause_i,
    input logic             fallback_i,
    input eq_adapt_status_t eq_adapt_status_i,

    // rx domain running totals
    input count_t hdr_fail_count_i,
    input count_t hdr_good_count_i,
    input count_t hdr_corrected_count_i,
    input count_t cw_fail_count_i,
    input count_t bits_corrected_count_i,
    input count_t blk_err_count_i,
    input count_t phase_mismatch_count_i,

    // client domain events and running totals
    input logic clk_client_i,
    input logic rst_client_ni,
    input drop_count_t frame_drop_i,
    input logic frame_cut_i,
    input count_t idle_insert_count_i,
    input count_t idle_delete_count_i,
    input count_t ebuf_bad_frame_count_i,

    // Statistics and payload test
    output logic         prbs_tx_enable_o,
    output logic         prbs_rx_enable_o,
    input  prbs_step_t   prbs_bits_i,
    input  prbs_step_t   prbs_errors_i,
    input  logic         prbs_locked_i,
    input  logic         client_tx_en_i,
    input  logic         client_tx_er_i,
    input  logic         client_rx_dv_i,
    input  logic         client_rx_er_i,
    input  axis_status_t axis_status_i
);

  mdio_req_t mdio_req;
  logic rsp_valid;
  reg_word_t rsp_data;
  reg_word_t regfile_rdata;
  reg_word_t stats_rdata;
  settings_t settings;
  logic sw_reset;
  ext_req_t coef_req;
  reg_word_t coef_rdata;
  reg_word_t adapt_rdata;
  tx_status_t tx_status;
  counters_t counters;
  eq_cfg_t eq_commit;
  reg_word_t timing_rdata;

  logic rst_rx_stats_n;
  logic rst_client_stats_n;
  rx_word_t rx_word_src;
  rx_word_t rx_word;
  logic rx_word_updated;
  logic eq_live;
  rx_snap_t rx_snap_src;
  rx_snap_t rx_snap;
  client_snap_t client_snap_src;
  client_traffic_t client_traffic;
  rx_quality_t rx_quality;
  client_snap_t client_snap;

  logic unused_busy_rx_cfg;
  logic unused_busy_rx_snap;
  logic unused_busy_client_snap;
  logic unused_updated_rx_snap;
  logic unused_updated_client_snap;

  // Management reset in the rx and client clock domains, for the counters
  qph_reset_sync u_rx_stats_rst (
      .clk_i   (clk_rx_i),
      .rst_ni  (rst_mgmt_ni),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_rx_stats_n)
  );

  qph_reset_sync u_client_stats_rst (
      .clk_i   (clk_client_i),
      .rst_ni  (rst_mgmt_ni),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_client_stats_n)
  );

  // Registers
  qph_mdio_slave u_mdio (
      .clk_i      (clk_tx_i),
      .rst_ni     (rst_mgmt_ni),
      .phy_addr_i (phy_addr_i),
      .mdc_i      (mdc_i),
      .mdio_i     (mdio_i),
      .mdio_o     (mdio_o),
      .mdio_oe_o  (mdio_oe_o),
      .req_o      (mdio_req),
      .rsp_valid_i(rsp_valid),
      .rsp_data_i (rsp_data)
  );

  assign tx_status = '{
          blk_count: blk_count_i,
          tx_set: tx_set_i,
          countdown: countdown_i,
          switch_pending: switch_pending_i,
          fill_valid: tx_fill_valid_i,
          fill: tx_fill_i
      };

  qph_regfile #(
      .PHY_ID(PHY_ID)
  ) u_regfile (
      .clk_i         (clk_tx_i),
      .rst_ni        (rst_mgmt_ni),
      .req_i         (mdio_req),
      .rsp_valid_o   (rsp_valid),
      .rsp_data_o    (regfile_rdata),
      .settings_o    (settings),
      .sw_reset_o    (sw_reset),
      .coef_req_o    (coef_req),
      .coef_rdata_i  (coef_rdata),
      .adapt_rdata_i (adapt_rdata),
      .timing_rdata_i(timing_rdata),
      .stats_rdata_i (stats_rdata),
      .tx_status_i   (tx_status),
      .rx_status_i   (rx_snap.status),
      .counters_i    (counters)
  );

  qph_mgmt_coef u_coef (
      .clk_i           (clk_tx_i),
      .rst_ni          (rst_mgmt_ni),
      .req_i           (coef_req),
      .rdata_o         (coef_rdata),
      .rst_tx_ni       (rst_tx_ni),
      .blk_start_i     (blk_start_i),
      .switch_pending_i(switch_pending_i),
      .countdown_i     (countdown_i),
      .refused_i       (thp_refused_i),
      .thp_commit_o    (thp_commit_o),
      .thp_commit_set_o(thp_commit_set_o),
      .refused_clr_o   (thp_refused_clr_o),
      .thp_taps_o      (thp_taps_o),
      .restart_set_o   (thp_restart_set_o),
      .auto_start_i    (settings.rx.auto_start),
      .link_updated_i  (link_updated_i),
      .link_tx_i       (link_tx_i),
      .eq_cfg_o        (eq_commit),
      .eq_armed_i      (rx_snap.status.eq_armed),
      .eq_live_i       (rx_snap.status.eq_live)
  );

  qph_mgmt_eq_adapt u_eq_adapt (
      .clk_i          (clk_tx_i),
      .rst_ni         (rst_mgmt_ni),
      .req_i          (coef_req),
      .rdata_o        (adapt_rdata),
      .clk_rx_i       (clk_rx_i),
      .rst_rx_ni      (rst_rx_ni),
      .rst_rx_stats_ni(rst_rx_stats_n),
      .cfg_o          (eq_adapt_cfg_o),
      .status_i       (eq_adapt_status_i)
  );

  qph_mgmt_timing #(
      .CW_PER_SB(CW_PER_SB)
  ) u_timing (
      .clk_i          (clk_tx_i),
      .rst_ni         (rst_mgmt_ni),
      .req_i          (coef_req),
      .rdata_o        (timing_rdata),
      .clk_rx_i       (clk_rx_i),
      .rst_rx_ni      (rst_rx_ni),
      .rst_rx_stats_ni(rst_rx_stats_n),
      .cfg_o          (timing_cfg_o),
      .status_i       (timing_status_i)
  );

  assign test_mode_o = settings.test_mode;
  assign pilot_amp_o = settings.rx.pilot_amp;
  assign hdr_amp_o = settings.rx.hdr_amp;
  assign data_scale_o = settings.data_scale;
  assign countdown_len_o = settings.countdown_len;

  // Software reset requests
  assign sw_rst_tx_o = sw_reset;

  qph_sync u_sw_rst_rx_sync (
      .clk_i (clk_rx_i),
      .rst_ni(rst_rx_stats_n),
      .d_i   (sw_reset),
      .q_o   (sw_rst_rx_o)
  );

  qph_sync u_sw_rst_client_sync (
      .clk_i (clk_client_i),
      .rst_ni(rst_client_stats_n),
      .d_i   (sw_reset),
      .q_o   (sw_rst_client_o)
  );

  // tx domain counters
  qph_mgmt_counter u_tx_frame_cut (
      .clk_i     (clk_tx_i),
      .rst_ni    (rst_mgmt_ni),
      .rst_src_ni(rst_tx_ni),
      .value_i   (tx_frame_cut_i),
      .count_o   (counters[CNT_TX_FRAME_CUT])
  );

  qph_mgmt_counter u_tx_idle_insert (
      .clk_i     (clk_tx_i),
      .rst_ni    (rst_mgmt_ni),
      .rst_src_ni(rst_tx_ni),
      .value_i   (tx_idle_insert_i),
      .count_o   (counters[CNT_TX_IDLE_INSERT])
  );

  qph_mgmt_counter u_tx_idle_delete (
      .clk_i     (clk_tx_i),
      .rst_ni    (rst_mgmt_ni),
      .rst_src_ni(rst_tx_ni),
      .value_i   (tx_idle_delete_i),
      .count_o   (counters[CNT_TX_IDLE_DELETE])
  );

  // Configuration to the rx domain, sent again whenever the rx domain leaves reset
  assign rx_word_src = '{eq: eq_commit, cfg: settings.rx};

  qph_cdc_handshake #(
      .WIDTH      ($bits(rx_word_t)),
      .RESET_VALUE(RX_WORD_RESET)
  ) u_rx_cfg_cdc (
      .clk_src_i    (clk_tx_i),
      .rst_src_ni   (rst_mgmt_ni),
      .src_data_i   (rx_word_src),
      .src_send_i   (1'b0),
      .src_busy_o   (unused_busy_rx_cfg),
      .clk_dst_i    (clk_rx_i),
      .rst_dst_ni   (rst_rx_ni),
      .dst_data_o   (rx_word),
      .dst_updated_o(rx_word_updated)
  );

  assign rx_cfg_o = rx_word.cfg;

  qph_mgmt_eq_cfg u_eq_cfg (
      .clk_i          (clk_rx_i),
      .rst_ni         (rst_rx_ni),
      .rst_track_ni   (rst_rx_stats_n),
      .updated_i      (rx_word_updated),
      .cfg_i          (rx_word.eq),
      .eq_armed_i     (eq_armed_i),
      .eq_active_seq_i(eq_active_seq_i),
      .cfg_valid_o    (eq_cfg_valid_o),
      .cfg_o          (eq_cfg_o),
      .live_o         (eq_live)
  );

  // rx domain snapshot
  qph_stats_rx u_stats_rx (
      .clk_i                   (clk_rx_i),
      .rst_ni                  (rst_rx_ni),
      .rst_stats_ni            (rst_rx_stats_n),
      .link_state_i            (link_state_i),
      .link_up_i               (link_up_i),
      .rx_up_i                 (rx_up_i),
      .locked_i                (locked_i),
      .phase_locked_i          (phase_locked_i),
      .partner_state_i         (partner_state_i),
      .partner_rx_up_i         (partner_rx_up_i),
      .partner_tx_set_i        (partner_tx_set_i),
      .partner_next_set_i      (partner_next_set_i),
      .partner_switch_pending_i(partner_switch_pending_i),
      .eq_armed_i              (eq_armed_i),
      .eq_live_i               (eq_live),
      .eq_active_seq_i         (eq_active_seq_i),
      .ebuf_fill_i             (ebuf_fill_i),
      .relink_count_i          (relink_count_i),
      .fallback_count_i        (fallback_count_i),
      .link_quality_i          (link_quality_i),
      .relink_cause_i          (relink_cause_i),
      .fallback_i              (fallback_i),
      .hdr_fail_count_i        (hdr_fail_count_i),
      .hdr_good_count_i        (hdr_good_count_i),
      .hdr_corrected_count_i   (hdr_corrected_count_i),
      .cw_fail_count_i         (cw_fail_count_i),
      .bits_corrected_count_i  (bits_corrected_count_i),
      .blk_err_count_i         (blk_err_count_i),
      .phase_mismatch_count_i  (phase_mismatch_count_i),
      .prbs_bits_i             (prbs_bits_i),
      .prbs_errors_i           (prbs_errors_i),
      .prbs_locked_i           (prbs_locked_i),
      .snap_o                  (rx_snap_src),
      .quality_o               (rx_quality)
  );

  qph_cdc_handshake #(
      .WIDTH($bits(rx_snap_t))
  ) u_rx_snap_cdc (
      .clk_src_i    (clk_rx_i),
      .rst_src_ni   (rst_rx_stats_n),
      .src_data_i   (rx_snap_src),
      .src_send_i   (1'b0),
      .src_busy_o   (unused_busy_rx_snap),
      .clk_dst_i    (clk_tx_i),
      .rst_dst_ni   (rst_mgmt_ni),
      .dst_data_o   (rx_snap),
      .dst_updated_o(unused_updated_rx_snap)
  );

  // Client domain snapshot
  qph_stats_client u_stats_client (
      .clk_i                 (clk_client_i),
      .rst_ni                (rst_client_ni),
      .rst_stats_ni          (rst_client_stats_n),
      .tx_en_i               (client_tx_en_i),
      .tx_er_i               (client_tx_er_i),
      .rx_dv_i               (client_rx_dv_i),
      .rx_er_i               (client_rx_er_i),
      .frame_drop_i          (frame_drop_i),
      .frame_cut_i           (frame_cut_i),
      .axis_status_i         (axis_status_i),
      .idle_insert_count_i   (idle_insert_count_i),
      .idle_delete_count_i   (idle_delete_count_i),
      .ebuf_bad_frame_count_i(ebuf_bad_frame_count_i),
      .snap_o                (client_snap_src),
      .traffic_o             (client_traffic)
  );

  qph_cdc_handshake #(
      .WIDTH($bits(client_snap_t))
  ) u_client_snap_cdc (
      .clk_src_i    (clk_client_i),
      .rst_src_ni   (rst_client_stats_n),
      .src_data_i   (client_snap_src),
      .src_send_i   (1'b0),
      .src_busy_o   (unused_busy_client_snap),
      .clk_dst_i    (clk_tx_i),
      .rst_dst_ni   (rst_mgmt_ni),
      .dst_data_o   (client_snap),
      .dst_updated_o(unused_updated_client_snap)
  );

  // Counters in map order
  for (genvar i = 0; i < RX_COUNTERS; i++) begin : g_rx_counters
    assign counters[i] = rx_snap.count[i];
  end

  assign counters[CNT_FRAME_DROP] = client_snap.frame_drop;
  assign counters[CNT_CLIENT_FRAME_CUT] = client_snap.frame_cut;
  assign counters[CNT_RX_IDLE_INSERT] = client_snap.idle_insert;
  assign counters[CNT_RX_IDLE_DELETE] = client_snap.idle_delete;
  assign counters[CNT_EBUF_BAD_FRAME] = client_snap.ebuf_bad_frame;

  // Statistics registers
  qph_mgmt_stats u_stats (
      .clk_tx_i           (clk_tx_i),
      .rst_mgmt_ni        (rst_mgmt_ni),
      .req_i              (coef_req),
      .rdata_o            (stats_rdata),
      .prbs_tx_enable_o   (prbs_tx_enable_o),
      .cw_corrected_i     (rx_snap.count[CNT_CW_CORRECTED]),
      .cw_fail_i          (rx_snap.count[CNT_CW_FAIL]),
      .clk_rx_i           (clk_rx_i),
      .rst_rx_ni          (rst_rx_ni),
      .rst_rx_stats_ni    (rst_rx_stats_n),
      .prbs_rx_enable_o   (prbs_rx_enable_o),
      .rx_quality_i       (rx_quality),
      .clk_client_i       (clk_client_i),
      .rst_client_stats_ni(rst_client_stats_n),
      .client_traffic_i   (client_traffic)
  );

  assign rsp_data = regfile_rdata;
  `QPH_ASSERT_KNOWN(a_mdio_known, clk_tx_i, rst_mgmt_ni, {mdio_oe_o, mdio_o})
  `QPH_ASSERT_KNOWN(a_commit_known, clk_tx_i, rst_mgmt_ni, thp_commit_o)
  `QPH_ASSERT_KNOWN(a_eq_commit_known, clk_rx_i, rst_rx_ni, eq_cfg_valid_o)

endmodule
