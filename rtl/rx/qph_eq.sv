// Receive equalizer

module qph_eq
  import qph_pkg::*;
  import qph_eq_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        smp_valid_i,
    input  adc_word_t   smp_i,
    input  rx_tag_t     smp_tag_i,
    input  logic        cfg_valid_i,
    input  eq_cfg_t     cfg_i,
    input  logic        psw_next_i,
    input  set_num_t    psw_set_i,
    input  logic        partner_valid_i,
    input  set_num_t    partner_set_i,
    input  logic        psw_pending_i,
    input  amp_t        pilot_amp_i,
    input  amp_t        hdr_amp_i,
    output logic        eq_valid_o,
    output ffe_out_t    eq_o,
    output rx_tag_t     eq_tag_o,
    output commit_seq_t active_commit_seq_o,
    output logic        armed_o,

    // Adaptation
    input  eq_mode_e          mode_i,
    input  logic              train_restart_i,
    input  qph_acq_pkg::lag_t lag_i,
    input  eq_adapt_cfg_t     adapt_cfg_i,
    output eq_report_t        report_o,
    output logic              pilots_o,
    output logic              est_valid_o,
    output qph_acq_pkg::lag_t est_main_lag_o,
    output eq_adapt_status_t  status_o
);

  `include "qph_assert.svh"

  // Tag stage k belongs to the sample that entered k + 1 cycles ago
  localparam int unsigned TAP_STAGE = NUM_TAPS - 1;
  localparam int unsigned APPLY_STAGE = TAP_STAGE - 1;
  localparam int unsigned FEEDBACK_STAGE = EQ_LAT - 4;

  localparam int unsigned LAST_SYM = SMALL_LEN - 1;
  localparam int unsigned UPD_STAGES = EQ_LAT - TAP_STAGE - 1;
  localparam int unsigned FFE_LOW = FFE_ACC_W - FFE_TAP_W;
  localparam int unsigned FB_LOW = FB_ACC_W - THP_TAP_W;

  logic [EQ_LAT-1:0] valid_q;
  rx_tag_t tag_q[EQ_LAT];
  ffe_set_t fixed_ffe;
  main_delay_t fixed_delay;
  thp_set_t fixed_fb;
  ffe_set_t ffe_taps;
  main_delay_t main_delay;
  thp_set_t fb_taps;
  ffe_out_t z;

  // Adaptation control
  logic restart_q;
  bank_sel_e sel;
  bank_sel_e sel_q;
  lag_value_t delay;
  lag_value_t delay_q;
  pos_ctl_t pos_ctl;
  pos_ctl_t pos_ctl_q;
  logic kill;
  logic clear_live;
  logic copy_to_train;
  logic copy_to_live;
  logic offer_live;
  logic offer_train;
  thp_set_t offer_taps;
  gear_num_t gear;
  logic training;
  logic training_shown;
  logic [REG_W-1:0] err_power;
  logic pilots;
  logic s2_window;
  upd_ctl_t upd_ctl;
  upd_ctl_t upd_q[UPD_STAGES];

  // Banks and updates
  ffe_bank_t live_ffe;
  fb_bank_t live_fb;
  ffe_bank_t train_ffe;
  fb_bank_t train_fb;
  ffe_set_t live_ffe_taps;
  thp_set_t live_fb_taps;
  ffe_set_t train_ffe_taps;
  thp_set_t train_fb_taps;
  logic pilot_active;
  logic pilot_negative;
  adc_word_t [NUM_TAPS-1:0] est_window;
  logic measure;
  logic [2*ERR_W-1:0] square;
  logic ffe_update;
  logic fb_update;
  logic to_train_bank;
  logic [NUM_TAPS-1:0] ffe_mask;
  ffe_delta_t [NUM_TAPS-1:0] ffe_delta;
  fb_delta_t [NUM_TAPS-1:0] fb_delta;
  est_regs_t est_taps;
  lag_value_t est_main_lag;

  // Delay the tags with the samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[EQ_LAT-2:0], smp_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= smp_tag_i;
    for (int k = 1; k < EQ_LAT; k++) begin
      tag_q[k] <= tag_q[k-1];
    end
  end

  qph_eq_coef #(
      .CW_PER_SB(CW_PER_SB)
  ) u_coef (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_valid_i        (cfg_valid_i),
      .cfg_i              (cfg_i),
      .psw_next_i         (psw_next_i),
      .psw_set_i          (psw_set_i),
      .partner_valid_i    (partner_valid_i),
      .partner_set_i      (partner_set_i),
      .psw_pending_i      (psw_pending_i),
      .sym_valid_i        (valid_q[APPLY_STAGE]),
      .blk_start_i        (tag_q[APPLY_STAGE].blk_start),
      .ffe_taps_o         (fixed_ffe),
      .main_delay_o       (fixed_delay),
      .fb_taps_o          (fixed_fb),
      .active_commit_seq_o(active_commit_seq_o),
      .armed_o            (armed_o)
  );

  // Decide the coefficients and the updates of the position in its decision cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= train_restart_i;
    end
  end

  // Note whether the partner sent the last header sub-block
  qph_eq_presence u_presence (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .smp_valid_i(smp_valid_i),
      .smp_i      (smp_i),
      .smp_tag_i  (smp_tag_i),
      .pilots_o   (pilots)
  );

  assign pilots_o = pilots;

  qph_eq_train u_train (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mode_i         (mode_i),
      .restart_i      (restart_q),
      .pilots_i       (pilots),
      .psw_next_i     (psw_next_i),
      .cfg_i          (adapt_cfg_i),
      .lag_i          (lag_value_t'(lag_i)),
      .sym_valid_i    (valid_q[APPLY_STAGE]),
      .blk_start_i    (tag_q[APPLY_STAGE].blk_start),
      .kind_i         (tag_q[APPLY_STAGE].kind),
      .sym_i          (tag_q[APPLY_STAGE].sym),
      .measure_i      (measure),
      .square_i       (square),
      .train_fb_i     (mode_i == EQ_MODE_FALLBACK ? train_fb : live_fb),
      .sel_o          (sel),
      .delay_o        (delay),
      .ctl_o          (pos_ctl),
      .kill_o         (kill),
      .clear_live_o   (clear_live),
      .copy_to_train_o(copy_to_train),
      .copy_to_live_o (copy_to_live),
      .offer_live_o   (offer_live),
      .offer_train_o  (offer_train),
      .offer_taps_o   (offer_taps),
      .report_o       (report_o),
      .gear_o         (gear),
      .training_o     (training),
      .err_power_o    (err_power)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= SEL_FIXED;
      delay_q <= '0;
      pos_ctl_q <= '0;
    end else begin
      sel_q <= sel;
      delay_q <= delay;
      pos_ctl_q <= pos_ctl;
    end
  end

  // Take the filter taps from the top bits of the banks
  always_comb begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      live_ffe_taps[i]  = live_ffe[i][FFE_ACC_W-1:FFE_LOW];
      live_fb_taps[i]   = live_fb[i][FB_ACC_W-1:FB_LOW];
      train_ffe_taps[i] = train_ffe[i][FFE_ACC_W-1:FFE_LOW];
      train_fb_taps[i]  = train_fb[i][FB_ACC_W-1:FB_LOW];
    end
  end

  // Select the set of the position now at the tap window. The feedback filter
  // reads its taps three positions later, which the specification states.
  always_comb begin
    case (sel_q)
      SEL_LIVE: begin
        ffe_taps = live_ffe_taps;
        main_delay = delay_q;
        fb_taps = live_fb_taps;
      end
      SEL_TRAIN: begin
        ffe_taps = train_ffe_taps;
        main_delay = delay_q;
        fb_taps = train_fb_taps;
      end
      default: begin
        ffe_taps = fixed_ffe;
        main_delay = fixed_delay;
        fb_taps = fixed_fb;
      end
    endcase
  end

  // Find the S2 positions whose window holds only pilot and guard samples
  assign s2_window = valid_q[TAP_STAGE] && tag_q[TAP_STAGE].kind == SB_S2
      && tag_q[TAP_STAGE].sym + sym_index_t'(main_delay) >= sym_index_t'(GUARD_LEN + NUM_TAPS - 1)
      && tag_q[TAP_STAGE].sym + sym_index_t'(main_delay) <= sym_index_t'(LAST_SYM);

  assign upd_ctl = '{
          train: pos_ctl_q.train && s2_window,
          track: pos_ctl_q.track && valid_q[TAP_STAGE] && tag_q[TAP_STAGE].kind == SB_DATA,
          measure: s2_window,
          fb_on: pos_ctl_q.fb_on,
          to_train_bank: pos_ctl_q.to_train_bank,
          anchor: pos_ctl_q.anchor,
          delay: lag_value_t'(main_delay),
          ffe_shift: pos_ctl_q.ffe_shift,
          fb_shift: pos_ctl_q.fb_shift
      };

  // Carry the update control to the output, dropping updates on a bank event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < UPD_STAGES; k++) begin
        upd_q[k] <= '0;
      end
    end else begin
      upd_q[0] <= upd_ctl;
      for (int k = 1; k < UPD_STAGES; k++) begin
        upd_q[k] <= upd_q[k-1];
      end
      if (kill) begin
        for (int k = 0; k < UPD_STAGES; k++) begin
          upd_q[k].train <= 1'b0;
          upd_q[k].track <= 1'b0;
        end
      end
    end
  end

  qph_eq_ffe u_ffe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .smp_valid_i (smp_valid_i),
      .smp_i       (smp_i),
      .taps_i      (ffe_taps),
      .main_delay_i(main_delay),
      .z_o         (z)
  );

  qph_eq_fbf u_fbf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sym_valid_i  (valid_q[FEEDBACK_STAGE]),
      .kind_i       (tag_q[FEEDBACK_STAGE].kind),
      .small_index_i(tag_q[FEEDBACK_STAGE].small_index),
      .sym_i        (tag_q[FEEDBACK_STAGE].sym),
      .pilot_amp_i  (pilot_amp_i),
      .hdr_amp_i    (hdr_amp_i),
      .taps_i       (fb_taps),
      .z_i          (z),
      .out_o        (eq_o)
  );

  assign eq_valid_o = valid_q[EQ_LAT-1];
  assign eq_tag_o   = tag_q[EQ_LAT-1];

  // Adapt on the output
  qph_eq_pilot u_pilot (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sym_valid_i  (eq_valid_o),
      .kind_i       (eq_tag_o.kind),
      .small_index_i(eq_tag_o.small_index),
      .sym_i        (eq_tag_o.sym),
      .active_o     (pilot_active),
      .negative_o   (pilot_negative)
  );

  qph_eq_lms u_lms (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .smp_valid_i     (smp_valid_i),
      .smp_i           (smp_i),
      .y_valid_i       (eq_valid_o),
      .y_i             (eq_o),
      .ctl_i           (upd_q[UPD_STAGES-1]),
      .pilot_active_i  (pilot_active),
      .pilot_negative_i(pilot_negative),
      .pilot_amp_i     (pilot_amp_i),
      .kill_i          (kill),
      .est_window_o    (est_window),
      .measure_o       (measure),
      .square_o        (square),
      .ffe_update_o    (ffe_update),
      .fb_update_o     (fb_update),
      .to_train_bank_o (to_train_bank),
      .ffe_mask_o      (ffe_mask),
      .ffe_delta_o     (ffe_delta),
      .fb_delta_o      (fb_delta)
  );

  // Keep the live and the training bank
  qph_eq_bank u_live (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_live),
      .load_i      (copy_to_live),
      .load_ffe_i  (train_ffe),
      .load_fb_i   (train_fb),
      .offer_i     (offer_live),
      .offer_taps_i(offer_taps),
      .ffe_update_i(ffe_update && !to_train_bank && !kill),
      .ffe_mask_i  (ffe_mask),
      .ffe_delta_i (ffe_delta),
      .fb_update_i (fb_update && !to_train_bank && !kill),
      .fb_delta_i  (fb_delta),
      .ffe_o       (live_ffe),
      .fb_o        (live_fb)
  );

  qph_eq_bank u_training (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .load_i      (copy_to_train || copy_to_live),
      .load_ffe_i  (live_ffe),
      .load_fb_i   (live_fb),
      .offer_i     (offer_train),
      .offer_taps_i(offer_taps),
      .ffe_update_i(ffe_update && to_train_bank && !kill),
      .ffe_mask_i  (ffe_mask),
      .ffe_delta_i (ffe_delta),
      .fb_update_i (fb_update && to_train_bank && !kill),
      .fb_delta_i  (fb_delta),
      .ffe_o       (train_ffe),
      .fb_o        (train_fb)
  );

  // Estimate the channel
  qph_eq_est u_est (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sym_valid_i     (eq_valid_o),
      .tag_i           (eq_tag_o),
      .pilots_i        (pilots),
      .pilot_negative_i(pilot_negative),
      .window_i        (est_window),
      .shift_i         (adapt_cfg_i.est_shift),
      .valid_o         (est_valid_o),
      .main_lag_o      (est_main_lag),
      .taps_o          (est_taps)
  );

  assign est_main_lag_o = qph_acq_pkg::lag_t'(est_main_lag);

  // Report the state for the registers
  assign training_shown = training && (mode_i == EQ_MODE_TRAIN || mode_i == EQ_MODE_FALLBACK);

  assign status_o = '{
          offer_taps: report_o.offer_taps,
          est_taps: est_taps,
          live_fb: mode_i == EQ_MODE_FIXED ? fixed_fb : live_fb_taps,
          live_ffe: mode_i == EQ_MODE_FIXED ? fixed_ffe : live_ffe_taps,
          err_power: err_power,
          lag: lag_value_t'(lag_i),
          est_main_lag: est_main_lag,
          est_valid: est_valid_o,
          training: training_shown,
          offer_valid: report_o.offer_valid,
          converged: report_o.converged,
          gear: gear,
          mode: mode_i
      };

  `QPH_ASSERT_KNOWN(a_smp_valid_known, clk_i, rst_ni, smp_valid_i)
  `QPH_ASSERT(a_smp_known, clk_i, rst_ni, !smp_valid_i || !$isunknown({smp_i, smp_tag_i}))
  `QPH_ASSERT(a_eq_known, clk_i, rst_ni, !eq_valid_o || !$isunknown({eq_o, eq_tag_o}))

endmodule
