// Proof harness of the startup machine qph_link_fsm

module link_fsm_prove
  import qph_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         auto_start,
    input logic         force_data,
    input logic         fallback_enable,
    input link_blocks_t train_timeout,
    input link_blocks_t offer_timeout,
    input link_blocks_t data_timeout,
    input logic         blk_start,
    input logic         locked,
    input logic         timing_lock,
    input logic         lock_lost,
    input logic         hdr_good,
    input logic         pilots_return,
    input link_state_e  partner_state,
    input logic         hdr_lost,
    input logic         blocks_failed,
    input logic         partner_reset,
    input logic         hdr_valid,
    input link_state_e  hdr_state,
    input logic         hdr_offer_valid,
    input thp_set_num_t hdr_offer_set,
    input thp_set_t     hdr_offer_taps,
    input thp_set_num_t partner_tx_set,
    input logic         psw_pending,
    input thp_set_num_t psw_set,
    input logic         link_up,
    input logic         quality_low,
    input logic         cw_valid,
    input logic         cw_failed,
    input eq_report_t   eq_report
);

  eq_mode_e eq_mode;
  logic train_restart, dd_enable, dd_hold, acq_restart;
  logic         offer_valid;
  thp_set_num_t offer_set;
  thp_set_t     offer_taps;
  logic fallback_req, load_valid;
  thp_set_num_t load_seq, load_set;
  thp_set_t    load_taps;
  link_state_e state;
  logic        fallback;
  link_events_t relink_count, fallback_count;
  relink_cause_e relink_cause;

  qph_link_fsm dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .auto_start_i     (auto_start),
      .force_data_i     (force_data),
      .fallback_enable_i(fallback_enable),
      .train_timeout_i  (train_timeout),
      .offer_timeout_i  (offer_timeout),
      .data_timeout_i   (data_timeout),
      .blk_start_i      (blk_start),
      .locked_i         (locked),
      .timing_lock_i    (timing_lock),
      .lock_lost_i      (lock_lost),
      .hdr_good_i       (hdr_good),
      .pilots_return_i  (pilots_return),
      .partner_state_i  (partner_state),
      .hdr_lost_i       (hdr_lost),
      .blocks_failed_i  (blocks_failed),
      .partner_reset_i  (partner_reset),
      .hdr_valid_i      (hdr_valid),
      .hdr_state_i      (hdr_state),
      .hdr_offer_valid_i(hdr_offer_valid),
      .hdr_offer_set_i  (hdr_offer_set),
      .hdr_offer_taps_i (hdr_offer_taps),
      .partner_tx_set_i (partner_tx_set),
      .psw_pending_i    (psw_pending),
      .psw_set_i        (psw_set),
      .link_up_i        (link_up),
      .quality_low_i    (quality_low),
      .cw_valid_i       (cw_valid),
      .cw_failed_i      (cw_failed),
      .eq_report_i      (eq_report),
      .eq_mode_o        (eq_mode),
      .train_restart_o  (train_restart),
      .dd_enable_o      (dd_enable),
      .dd_hold_o        (dd_hold),
      .acq_restart_o    (acq_restart),
      .offer_valid_o    (offer_valid),
      .offer_set_o      (offer_set),
      .offer_taps_o     (offer_taps),
      .fallback_req_o   (fallback_req),
      .load_valid_o     (load_valid),
      .load_seq_o       (load_seq),
      .load_set_o       (load_set),
      .load_taps_o      (load_taps),
      .state_o          (state),
      .fallback_o       (fallback),
      .relink_count_o   (relink_count),
      .fallback_count_o (fallback_count),
      .relink_cause_o   (relink_cause)
  );

  // Keep the state and the inputs of the cycle before
  logic        init_q = 1'b1;
  logic        run_q;
  link_state_e state_q;
  logic auto_q, auto_before_q, force_q;
  logic locked_q, lock_q, lock_before_q, hdr_good_q, converged_q, offered_q;
  link_events_t relink_count_q;
  thp_set_num_t load_seq_q;

  always @(posedge clk) begin
    init_q         <= 1'b0;
    run_q          <= rst_n;
    state_q        <= state;
    auto_q         <= auto_start;
    auto_before_q  <= auto_q;
    force_q        <= force_data;
    locked_q       <= locked;
    lock_q         <= timing_lock;
    lock_before_q  <= lock_q;
    hdr_good_q     <= hdr_good;
    converged_q    <= eq_report.converged;
    offered_q      <= eq_report.offer_valid;
    relink_count_q <= relink_count;
    load_seq_q     <= load_seq;
  end

  // Decide whether the step from the cycle before is one of the table
  logic restart, relinked, loaded, stay, step, legal;

  assign restart  = auto_q && !auto_before_q;
  assign relinked = relink_count != relink_count_q;
  assign loaded   = load_seq != load_seq_q;
  assign stay     = state == state_q && !relinked;

  always_comb begin
    case (state_q)
      LS_S1_ONLY: step = state == LS_TRAIN && locked_q;
      LS_TRAIN:
      step = state == LS_OFFER && converged_q && offered_q && lock_q && lock_before_q && hdr_good_q;
      LS_OFFER: step = state == LS_DATA && loaded;
      default: step = 1'b0;
    endcase
  end

  always_comb begin
    if (!auto_q) begin
      legal = state == (force_q && locked_q ? LS_DATA : LS_S1_ONLY);
    end else if (restart) begin
      legal = state == LS_S1_ONLY && !relinked;
    end else begin
      legal = stay || step && !relinked
            || relinked && state_q != LS_S1_ONLY && state == LS_S1_ONLY
            || relinked && (state_q == LS_OFFER || state_q == LS_DATA) && state == LS_TRAIN;
    end
  end

  // Properties
  always @* begin
    if (init_q) assume (!rst_n);
    if (!init_q && rst_n && run_q) begin
      // only the steps of the table, at most one a cycle
      assert (legal);

      // S1-only only after a relink or a restart, Data only from Offer
      if (state == LS_S1_ONLY && state_q != LS_S1_ONLY) assert (!auto_q || restart || relinked);
      if (state == LS_DATA && state_q != LS_DATA) assert (!auto_q || state_q == LS_OFFER);
      assert (state inside {LS_S1_ONLY, LS_TRAIN, LS_OFFER, LS_DATA});

      // hold the decision-directed path only where it is enabled
      if (dd_hold) assert (dd_enable && state == LS_DATA);

      // reach Data on its own, a relink to Train and one to S1-only
      cover (auto_q && state == LS_DATA && state_q == LS_OFFER);
      cover (relinked && state == LS_TRAIN);
      cover (relinked && state == LS_S1_ONLY && state_q == LS_DATA);
    end
  end

endmodule
