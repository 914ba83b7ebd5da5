// Link controller

`include "qph_assert.svh"

module qph_link #(
    parameter int unsigned CW_PER_SB = qph_pkg::CW_PER_SB_FULL
) (
    input logic clk_i,
    input logic rst_ni,

    // Equalizer output and block timing
    input logic              eq_valid_i,
    input qph_pkg::ffe_out_t eq_i,
    input qph_pkg::rx_tag_t  eq_tag_i,
    input logic              locked_i,
    input logic              timing_lock_i,
    input logic              lock_lost_i,
    input logic              pilots_i,

    // Codewords released by the decoder, flagged on their first point
    input logic                        cw_valid_i,
    input logic                        cw_fail_i,
    input qph_bch_dec_pkg::bch_count_t cw_corrected_i,
    input qph_pkg::cw_slot_t           cw_num_lsb_i,

    // Own transmitter out of reset, synchronized to clk_i
    input logic tx_up_i,

    // Receive PCS phase taken and elastic buffer at its set point
    input logic pcs_ready_i,

    // Equalizer and timing loop
    output qph_pkg::eq_mode_e   eq_mode_o,
    output logic                train_restart_o,
    input  qph_pkg::eq_report_t eq_report_i,
    output logic                dd_enable_o,
    output logic                dd_hold_o,
    output logic                acq_restart_o,

    // Management
    input logic                   force_data_i,
    input logic                   auto_start_i,
    input logic                   fallback_enable_i,
    input qph_pkg::link_limit_t   hdr_fail_limit_i,
    input qph_pkg::link_limit_t   fail_blocks_i,
    input qph_pkg::link_run_t     link_up_run_i,
    input qph_pkg::link_quality_t quality_threshold_i,
    input qph_pkg::link_blocks_t  train_timeout_i,
    input qph_pkg::link_blocks_t  offer_timeout_i,
    input qph_pkg::link_blocks_t  data_timeout_i,

    // Header fields and THP load for the own transmitter
    output qph_pkg::link_tx_t tx_o,

    // Partner header
    output logic                  hdr_valid_o,
    output qph_pkg::hdr_msg_t     hdr_msg_o,
    output logic                  hdr_fail_o,
    output logic                  psw_pending_o,
    output logic                  psw_next_o,
    output qph_pkg::thp_set_num_t psw_set_o,
    output logic                  phase_valid_o,
    output qph_pkg::phase65_t     phase65_o,
    output qph_pkg::link_state_e  partner_state_o,
    output logic                  partner_rx_up_o,
    output qph_pkg::thp_set_num_t partner_tx_set_o,

    // Local state
    output qph_pkg::link_state_e   state_o,
    output logic                   rx_up_o,
    output logic                   link_up_o,
    output logic                   fallback_o,
    output qph_pkg::link_quality_t link_quality_o,
    output qph_pkg::link_events_t  relink_count_o,
    output qph_pkg::link_events_t  fallback_count_o,
    output qph_pkg::relink_cause_e relink_cause_o,

    // Counters
    output qph_pkg::link_count_t hdr_fail_count_o,
    output qph_pkg::link_count_t hdr_good_count_o,
    output qph_pkg::link_count_t hdr_corrected_count_o
);

  import qph_pkg::*;

  localparam phase65_t PHASE_LIMIT = phase65_t'(65);
  localparam int unsigned SLOT_W = CW_SLOT_W;
  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned LOUD_W = 9;
  localparam ffe_out_t LOUD_LEVEL = ffe_out_t'(2 << FFE_OUT_F);
  localparam logic [LOUD_W-1:0] LOUD_MIN = LOUD_W'(256);
  localparam int unsigned ERROR_W = 13;
  localparam logic [ERROR_W-1:0] FAIL_WEIGHT = ERROR_W'(32);
  localparam logic [ERROR_W-1:0] ERROR_MAX = ERROR_W'(255 << 4);

  if (CW_PER_SB < 1 || CW_PER_SB > 8) begin : g_cw_check
    $error("CW_PER_SB must be 1 to 8");
  end

  logic hdr_valid;
  hdr_msg_t hdr_msg;
  logic hdr_fail;
  logic phs_done;
  hdr_corrected_t phs_corrected;
  logic blk_start;

  countdown_t psw_count_q;
  countdown_t psw_count_base;
  thp_set_num_t psw_set_q;
  thp_set_num_t psw_set_base;
  logic psw_pending;
  link_state_e partner_state_q;
  logic partner_rx_up_q;
  thp_set_num_t partner_tx_set_q;
  link_state_e state;
  logic rx_up_d;
  logic rx_up_q;
  logic rx_fall;
  logic link_up_q;
  link_count_t fail_count_q;
  logic seen_good_q;
  logic seen_start_q;
  logic hdr_good_q;
  logic restart;
  logic prev_valid_q;
  link_state_e prev_state_q;
  logic partner_reset;
  link_count_t good_count_q;
  link_count_t corrected_count_q;

  // Silent codewords
  logic data_sym;
  logic loud;
  logic [SLOT_W-1:0] slot;
  logic sym_valid_q;
  logic sym_first_q;
  logic sym_last_q;
  logic sym_loud_q;
  logic [SLOT_W-1:0] sym_slot_q;
  logic [LOUD_W-1:0] loud_count_q;
  logic [LOUD_W-1:0] loud_count_d;
  logic [SLOTS-1:0] silent_q;
  logic cw_silent;
  logic cw_bad;

  // Partner pilots at the equalizer input
  logic pilots_q;
  logic pilots_return;

  // Receive path and link
  link_limit_t hdr_run_q;
  link_limit_t hdr_limit;
  logic hdr_lost;
  logic data_ok;
  link_run_t cw_run_q;
  logic tx_hold_q;

  // Blocks in which every codeword failed
  logic blk_released_q;
  logic blk_good_q;
  link_limit_t fail_run_q;
  link_limit_t fail_limit;
  logic blocks_failed;

  // Link quality
  logic [ERROR_W-1:0] error_sum_q;
  logic [ERROR_W-1:0] error_step;
  logic [ERROR_W-1:0] error_sum;
  link_quality_t quality_d;
  link_quality_t quality_q;
  logic quality_low_q;

  qph_hdr_receiver u_hdr_receiver (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .eq_valid_i     (eq_valid_i),
      .eq_i           (eq_i),
      .eq_tag_i       (eq_tag_i),
      .locked_i       (locked_i),
      .hdr_valid_o    (hdr_valid),
      .hdr_msg_o      (hdr_msg),
      .hdr_fail_o     (hdr_fail),
      .phs_done_o     (phs_done),
      .phs_corrected_o(phs_corrected)
  );

  assign blk_start = eq_valid_i && eq_tag_i.blk_start;

  // Follow the partner countdown on block starts, refreshed by every good header
  assign psw_count_base = hdr_valid ? hdr_msg.countdown : psw_count_q;
  assign psw_set_base = (hdr_valid && hdr_msg.countdown != '0) ? hdr_msg.next_set : psw_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psw_count_q      <= '0;
      psw_set_q        <= '0;
      partner_state_q  <= LS_S1_ONLY;
      partner_rx_up_q  <= 1'b0;
      partner_tx_set_q <= '0;
    end else begin
      psw_set_q <= psw_set_base;
      if (!locked_i) begin
        psw_count_q <= '0;
      end else if (blk_start && psw_count_base != '0) begin
        psw_count_q <= psw_count_base - 1'b1;
      end else begin
        psw_count_q <= psw_count_base;
      end
      if (hdr_valid) begin
        partner_state_q <= hdr_msg.state;
      end

      // Drop the partner's report when the own receive path goes down. A header
      // from before the fall can predate the partner's loss of this end's
      // blocks, so the link waits for a report received after the fall.
      if (rx_fall) begin
        partner_rx_up_q <= 1'b0;
      end else if (hdr_valid) begin
        partner_rx_up_q <= hdr_msg.rx_up;
      end
      if (locked_i && blk_start && psw_count_base == countdown_t'(1)) begin
        partner_tx_set_q <= psw_set_base;
      end else if (hdr_valid) begin
        partner_tx_set_q <= hdr_msg.tx_set;
      end
    end
  end

  // Find silent codewords by their count of symbols at 2 or more in magnitude
  assign data_sym = eq_valid_i && eq_tag_i.kind == SB_DATA;
  assign loud = eq_i >= LOUD_LEVEL || eq_i <= -LOUD_LEVEL;
  assign slot = SLOT_W'(eq_tag_i.sb_index * CW_PER_SB) + SLOT_W'(eq_tag_i.cw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_valid_q <= 1'b0;
      sym_first_q <= 1'b0;
      sym_last_q  <= 1'b0;
      sym_loud_q  <= 1'b0;
      sym_slot_q  <= '0;
    end else begin
      sym_valid_q <= data_sym;
      sym_first_q <= eq_tag_i.cw_sym == '0;
      sym_last_q  <= eq_tag_i.cw_sym == cw_sym_t'(CW_SYMS - 1);
      sym_loud_q  <= loud;
      sym_slot_q  <= slot;
    end
  end

  always_comb begin
    loud_count_d = loud_count_q;
    if (sym_first_q) begin
      loud_count_d = LOUD_W'(sym_loud_q);
    end else if (loud_count_q < LOUD_MIN) begin
      loud_count_d = loud_count_q + LOUD_W'(sym_loud_q);
    end
  end

  // A silent codeword holds the receive path down until the decoder has released it,
  // because the decoder passes an all-zero codeword as valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loud_count_q <= '0;
      silent_q     <= '0;
    end else begin
      if (sym_valid_q) begin
        loud_count_q <= loud_count_d;
      end
      if (!locked_i) begin
        silent_q <= '0;
      end else begin
        if (cw_valid_i) begin
          silent_q[cw_num_lsb_i] <= 1'b0;
        end
        if (sym_valid_q && sym_last_q) begin
          silent_q[sym_slot_q] <= loud_count_d < LOUD_MIN;
        end
      end
    end
  end

  assign cw_silent = silent_q[cw_num_lsb_i];
  assign cw_bad = cw_fail_i || cw_silent;

  // Catch the partner's pilots coming back after a silent header sub-block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilots_q <= 1'b0;
    end else begin
      pilots_q <= pilots_i;
    end
  end

  assign pilots_return = pilots_i && !pilots_q;

  // Count header failures in a row once a good header has been seen since the start
  assign hdr_limit = (hdr_fail_limit_i == '0) ? link_limit_t'(1) : hdr_fail_limit_i;
  assign hdr_lost = hdr_run_q >= hdr_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_run_q <= '0;
    end else if (restart || hdr_valid) begin
      hdr_run_q <= '0;
    end else if (hdr_fail && seen_start_q && hdr_run_q != '1) begin
      hdr_run_q <= hdr_run_q + 1'b1;
    end
  end

  // Bring the receive path up after a run of good codewords from a partner in
  // Data. A failed codeword breaks only a run that is still counting, so a
  // receive path that is up stays up and the client side ends the frame that
  // the codeword cuts.
  assign data_ok = state == LS_DATA && locked_i && partner_state_q == LS_DATA && !hdr_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_run_q <= '0;
    end else if (!data_ok || (cw_valid_i && cw_bad)) begin
      cw_run_q <= '0;
    end else if (cw_valid_i && cw_run_q != '1) begin
      cw_run_q <= cw_run_q + 1'b1;
    end
  end

  assign rx_up_d = data_ok && pcs_ready_i && fail_run_q < fail_limit && silent_q == '0 &&
      (rx_up_q || cw_run_q >= link_up_run_i);
  assign rx_fall = rx_up_q && !rx_up_d;

  // Hold the link down after a tx reset until a good partner header reports
  // its receive path down. The reset moved the block schedule, and a partner
  // that still reports rx_up has not yet lost the old one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_hold_q <= 1'b0;
    end else if (!tx_up_i) begin
      tx_hold_q <= 1'b1;
    end else if (hdr_valid && !hdr_msg.rx_up) begin
      tx_hold_q <= 1'b0;
    end
  end

  // Take the link with the receive path, so that it is never up alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_up_q   <= 1'b0;
      link_up_q <= 1'b0;
    end else begin
      rx_up_q   <= rx_up_d;
      link_up_q <= rx_up_d && partner_rx_up_q && tx_up_i && !tx_hold_q;
    end
  end

  // Count receive blocks with the receive path up in which codewords were
  // released and every one of them failed or was silent. Hold the count during
  // a fallback, which retrains while every codeword may fail and ends on its
  // own timeouts. A run at the limit takes the receive path down, which
  // returns the run to zero.
  assign fail_limit = (fail_blocks_i == '0) ? link_limit_t'(1) : fail_blocks_i;
  assign blocks_failed = rx_up_q && fail_run_q >= fail_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_released_q <= 1'b0;
      blk_good_q     <= 1'b0;
      fail_run_q     <= '0;
    end else if (!rx_up_q || fallback_o) begin
      blk_released_q <= 1'b0;
      blk_good_q     <= 1'b0;
      fail_run_q     <= '0;
    end else if (blk_start) begin
      blk_released_q <= cw_valid_i;
      blk_good_q     <= cw_valid_i && !cw_bad;
      if (blk_good_q) begin
        fail_run_q <= '0;
      end else if (blk_released_q && fail_run_q != '1) begin
        fail_run_q <= fail_run_q + 1'b1;
      end
    end else if (cw_valid_i) begin
      blk_released_q <= 1'b1;
      if (!cw_bad) begin
        blk_good_q <= 1'b1;
      end
    end
  end

  // Start over when block timing is lost or the machine is in S1-only
  assign restart = !locked_i || (auto_start_i && state == LS_S1_ONLY);

  // Note a good header since block timing was found
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_good_q <= 1'b0;
    end else if (!locked_i) begin
      seen_good_q <= 1'b0;
    end else if (hdr_valid) begin
      seen_good_q <= 1'b1;
    end
  end

  // Note a good header since the start and whether the last one was good
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_start_q <= 1'b0;
      hdr_good_q   <= 1'b0;
    end else if (restart) begin
      seen_start_q <= 1'b0;
      hdr_good_q   <= 1'b0;
    end else if (hdr_valid) begin
      seen_start_q <= 1'b1;
      hdr_good_q   <= 1'b1;
    end else if (hdr_fail) begin
      hdr_good_q <= 1'b0;
    end
  end

  // Take a report of an earlier state than the partner's previous one as a partner reset
  assign partner_reset = hdr_valid && prev_valid_q && hdr_msg.state < prev_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_state_q <= LS_S1_ONLY;
    end else if (restart) begin
      prev_valid_q <= 1'b0;
    end else if (hdr_valid) begin
      prev_valid_q <= 1'b1;
      prev_state_q <= hdr_msg.state;
    end
  end

  // Sum corrections and failures of the codewords released in each block
  assign error_step = cw_bad ? FAIL_WEIGHT : ERROR_W'(cw_corrected_i);
  assign error_sum  = (error_sum_q >= ERROR_MAX) ? ERROR_MAX : error_sum_q;
  assign quality_d  = link_quality_t'('1) - link_quality_t'(error_sum >> 4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_sum_q   <= '0;
      quality_q     <= '1;
      quality_low_q <= 1'b0;
    end else begin
      quality_low_q <= 1'b0;
      if (!locked_i) begin
        error_sum_q <= '0;
      end else if (blk_start) begin
        error_sum_q   <= cw_valid_i ? error_step : '0;
        quality_q     <= quality_d;
        quality_low_q <= quality_d < quality_threshold_i;
      end else if (cw_valid_i && error_sum_q < ERROR_MAX) begin
        error_sum_q <= error_sum_q + error_step;
      end
    end
  end

  // Startup machine
  qph_link_fsm u_fsm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .auto_start_i     (auto_start_i),
      .force_data_i     (force_data_i),
      .fallback_enable_i(fallback_enable_i),
      .train_timeout_i  (train_timeout_i),
      .offer_timeout_i  (offer_timeout_i),
      .data_timeout_i   (data_timeout_i),
      .blk_start_i      (blk_start),
      .locked_i         (locked_i),
      .timing_lock_i    (timing_lock_i),
      .lock_lost_i      (lock_lost_i),
      .hdr_good_i       (hdr_good_q),
      .pilots_return_i  (pilots_return),
      .partner_state_i  (partner_state_q),
      .hdr_lost_i       (hdr_lost),
      .blocks_failed_i  (blocks_failed),
      .partner_reset_i  (partner_reset),
      .hdr_valid_i      (hdr_valid),
      .hdr_state_i      (hdr_msg.state),
      .hdr_offer_valid_i(hdr_msg.offer_valid),
      .hdr_offer_set_i  (hdr_msg.offer_set),
      .hdr_offer_taps_i (hdr_msg.offer_taps),
      .partner_tx_set_i (partner_tx_set_q),
      .psw_pending_i    (psw_pending),
      .psw_set_i        (psw_set_q),
      .link_up_i        (link_up_q),
      .quality_low_i    (quality_low_q),
      .cw_valid_i       (cw_valid_i),
      .cw_failed_i      (cw_valid_i && cw_bad),
      .eq_report_i      (eq_report_i),
      .eq_mode_o        (eq_mode_o),
      .train_restart_o  (train_restart_o),
      .dd_enable_o      (dd_enable_o),
      .dd_hold_o        (dd_hold_o),
      .acq_restart_o    (acq_restart_o),
      .offer_valid_o    (tx_o.offer_valid),
      .offer_set_o      (tx_o.offer_set),
      .offer_taps_o     (tx_o.offer_taps),
      .fallback_req_o   (tx_o.fallback_req),
      .load_valid_o     (tx_o.load_valid),
      .load_seq_o       (tx_o.load_seq),
      .load_set_o       (tx_o.load_set),
      .load_taps_o      (tx_o.load_taps),
      .state_o          (state),
      .fallback_o       (fallback_o),
      .relink_count_o   (relink_count_o),
      .fallback_count_o (fallback_count_o),
      .relink_cause_o   (relink_cause_o)
  );

  assign tx_o.link_quality = quality_q;
  assign tx_o.rx_up = rx_up_q;

  // Count header outcomes and corrections
  // A partner still in S1-only sends no header, so failures and corrections
  // count only after the first good header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q      <= '0;
      good_count_q      <= '0;
      corrected_count_q <= '0;
    end else begin
      if (hdr_fail && seen_good_q) begin
        fail_count_q <= fail_count_q + 1'b1;
      end
      if (hdr_valid) begin
        good_count_q <= good_count_q + 1'b1;
      end
      if (phs_done && seen_good_q) begin
        corrected_count_q <= corrected_count_q + link_count_t'(phs_corrected);
      end
    end
  end

  assign hdr_valid_o = hdr_valid;
  assign hdr_msg_o = hdr_msg;
  assign hdr_fail_o = hdr_fail;
  assign psw_pending = psw_count_q != '0;
  assign psw_pending_o = psw_pending;
  assign psw_next_o = psw_count_q == countdown_t'(1);
  assign psw_set_o = psw_set_q;
  assign phase_valid_o = hdr_valid && hdr_msg.phase65 < PHASE_LIMIT;
  assign phase65_o = hdr_msg.phase65;
  assign partner_state_o = partner_state_q;
  assign partner_rx_up_o = partner_rx_up_q;
  assign partner_tx_set_o = partner_tx_set_q;
  assign state_o = state;
  assign link_quality_o = quality_q;
  assign rx_up_o = rx_up_q;
  assign link_up_o = link_up_q;
  assign hdr_fail_count_o = fail_count_q;
  assign hdr_good_count_o = good_count_q;
  assign hdr_corrected_count_o = corrected_count_q;

  `QPH_ASSERT_KNOWN(a_tag_known, clk_i, rst_ni, eq_valid_i ? eq_tag_i : '0)
  `QPH_ASSERT_KNOWN(a_countdown_known, clk_i, rst_ni, psw_count_q)
  `QPH_ASSERT(a_link_needs_rx_up, clk_i, rst_ni, link_up_q |-> rx_up_q)
  `QPH_ASSERT(a_down_after_tx_reset, clk_i, rst_ni, !tx_up_i |=> !link_up_q)
  `QPH_ASSERT(a_link_needs_partner_rx_up, clk_i, rst_ni, link_up_q |-> $past(partner_rx_up_q))
  `QPH_ASSERT(a_rx_down_at_fail_run, clk_i, rst_ni, blocks_failed |=> !rx_up_q)
  `QPH_ASSERT(a_partner_clear_at_rx_fall, clk_i, rst_ni, rx_fall |=> !partner_rx_up_q)
  `QPH_ASSERT(a_partner_set_by_header, clk_i, rst_ni,
              !partner_rx_up_q ##1 partner_rx_up_q |-> $past(hdr_valid && hdr_msg.rx_up && !rx_fall))
  `QPH_ASSERT(a_rx_up_needs_pcs, clk_i, rst_ni, rx_up_q |-> $past(pcs_ready_i))

endmodule
