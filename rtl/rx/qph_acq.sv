// Receive acquisition

`include "qph_assert.svh"

module qph_acq
  import qph_pkg::*;
  import qph_acq_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  adc_word_t   adc_i,
    input  logic        restart_i,
    input  thresh_t     thresh_i,
    input  lag_t        main_lag_i,
    input  miss_limit_t s1_miss_limit_i,
    input  logic        agc_enable_i,
    input  gain_t       gain_i,
    input  agc_target_t agc_target_i,
    output logic        smp_valid_o,
    output adc_word_t   smp_o,
    output rx_tag_t     smp_tag_o,
    output gain_t       pga_gain_o,
    output logic        coarse_freq_valid_o,
    output freq_word_t  coarse_freq_o,
    output logic        locked_o,
    output logic        s1_hit_o,
    output logic        s1_miss_o,
    output logic        s1_lost_o,
    output corr_t       peak_o,
    output phase_t      coarse_phase_o
);

  localparam int unsigned BLOCK_LEN = block_len(CW_PER_SB);

  // Search window of the confirming S1, about 250 ppm of a block plus margin
  localparam int unsigned CONFIRM_WINDOW = (BLOCK_LEN >> 12) + 8;
  localparam int unsigned OFFSET_W = $clog2(CONFIRM_WINDOW + 1) + 1;
  localparam int unsigned DELTA_W = OFFSET_W + PHASE_F + 1;

  // Frequency word per 1/32 sample of peak spacing, with 8 fractional bits
  localparam int unsigned FREQ_SCALE_F = 8;
  localparam longint unsigned FREQ_SCALE =
      ((64'd1 << (32 - PHASE_F + FREQ_SCALE_F + 1)) / 64'(BLOCK_LEN) + 1) >> 1;
  localparam int unsigned FREQ_SCALE_W = $clog2(FREQ_SCALE + 1) + 1;
  localparam int unsigned PRODUCT_W = DELTA_W + FREQ_SCALE_W;
  localparam int unsigned FREQ_SUM_W = PRODUCT_W - FREQ_SCALE_F;

  typedef enum logic [1:0] {
    ST_SEARCH  = 2'd0,
    ST_CONFIRM = 2'd1,
    ST_TRACK   = 2'd2
  } state_e;

  typedef enum logic [1:0] {
    USE_NONE    = 2'd0,
    USE_REF     = 2'd1,
    USE_CONFIRM = 2'd2,
    USE_TRACK   = 2'd3
  } use_e;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [FREQ_SUM_W-1:0] freq_sum_t;

  localparam freq_sum_t FREQ_MAX = freq_sum_t'(2 ** (FREQ_W - 1) - 1);
  localparam freq_sum_t FREQ_MIN = -freq_sum_t'(2 ** (FREQ_W - 1));

  logic peak;
  adc_word_t peak_smp;
  corr_t peak_corr;
  corr_t peak_corr_early;
  corr_t peak_corr_late;
  energy_t peak_energy;

  state_e state_q;
  state_e state_d;
  logic valid_q;
  logic valid_d;
  logic locked_q;
  logic wrapped_q;
  logic wrapped_d;
  logic [MISS_W-1:0] miss_count_q;
  logic [MISS_W-1:0] miss_count_d;
  offset_t offset_q;
  logic load;
  logic hit;
  logic miss;
  logic lost;
  use_e use_kind;

  rx_tag_t tag;
  pos_t pos_next;
  pos_t expected;
  logic at_expected;
  logic in_window;
  logic past_window;

  logic phase_valid;
  logic [1:0] phase_kind;
  phase_t phase;
  phase_t phase_ref_q;
  phase_t phase_status_q;

  logic delta_valid_q;
  delta_t delta_q;
  logic product_valid_q;
  product_t product_q;
  freq_sum_t freq_sum;
  logic coarse_valid_q;
  freq_word_t coarse_q;

  adc_word_t smp_q;
  logic hit_q;
  logic miss_q;
  logic lost_q;
  corr_t peak_status_q;

  qph_acq_corr u_corr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .adc_i       (adc_i),
      .thresh_i    (thresh_i),
      .peak_o      (peak),
      .smp_o       (peak_smp),
      .corr_o      (peak_corr),
      .corr_early_o(peak_corr_early),
      .corr_late_o (peak_corr_late),
      .energy_o    (peak_energy)
  );

  qph_acq_tag #(
      .CW_PER_SB(CW_PER_SB)
  ) u_tag (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (load),
      .lag_i     (main_lag_i),
      .tag_o     (tag),
      .pos_next_o(pos_next)
  );

  // Locate the sample about to leave against the expected S1 peak
  assign expected = POS_W'(S1_LAST_SYM) + POS_W'(main_lag_i);
  assign at_expected = pos_next == expected;
  assign in_window = pos_next >= expected - POS_W'(CONFIRM_WINDOW) &&
      pos_next <= expected + POS_W'(CONFIRM_WINDOW);
  assign past_window = pos_next == expected + POS_W'(CONFIRM_WINDOW + 1);

  // Search, confirm one block later, then check every block
  always_comb begin
    state_d      = state_q;
    valid_d      = valid_q;
    wrapped_d    = wrapped_q || pos_next == '0;
    miss_count_d = miss_count_q;
    load         = 1'b0;
    hit          = 1'b0;
    miss         = 1'b0;
    lost         = 1'b0;
    use_kind     = USE_NONE;
    if (restart_i) begin
      state_d      = ST_SEARCH;
      valid_d      = 1'b0;
      miss_count_d = '0;
    end else begin
      case (state_q)
        ST_SEARCH: begin
          if (peak) begin
            state_d   = ST_CONFIRM;
            valid_d   = 1'b1;
            wrapped_d = 1'b0;
            load      = 1'b1;
            use_kind  = USE_REF;
          end
        end
        ST_CONFIRM: begin
          if (wrapped_q && in_window && peak) begin
            state_d      = ST_TRACK;
            miss_count_d = '0;
            load         = 1'b1;
            hit          = 1'b1;
            use_kind     = USE_CONFIRM;
          end else if (wrapped_q && past_window) begin
            state_d = ST_SEARCH;
            valid_d = 1'b0;
          end
        end
        ST_TRACK: begin
          if (at_expected && peak) begin
            miss_count_d = '0;
            hit          = 1'b1;
            use_kind     = USE_TRACK;
          end else if (at_expected) begin
            miss = 1'b1;
            if (32'(miss_count_q) + 1 >= 32'(s1_miss_limit_i)) begin
              lost         = 1'b1;
              state_d      = ST_SEARCH;
              valid_d      = 1'b0;
              miss_count_d = '0;
            end else begin
              miss_count_d = miss_count_q + 1'b1;
            end
          end
        end
        default: begin
          state_d = ST_SEARCH;
          valid_d = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_SEARCH;
      valid_q      <= 1'b0;
      wrapped_q    <= 1'b0;
      miss_count_q <= '0;
      hit_q        <= 1'b0;
      miss_q       <= 1'b0;
      lost_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      valid_q      <= valid_d;
      wrapped_q    <= wrapped_d;
      miss_count_q <= miss_count_d;
      hit_q        <= hit;
      miss_q       <= miss;
      lost_q       <= lost;
    end
  end

  // Keep the offset of the confirming peak and the peak status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q      <= '0;
      peak_status_q <= '0;
    end else begin
      if (use_kind == USE_CONFIRM) offset_q <= offset_t'(pos_next - expected);
      if (use_kind != USE_NONE) peak_status_q <= peak_corr;
    end
  end

  always_ff @(posedge clk_i) begin
    smp_q <= peak_smp;
  end

  qph_acq_phase #(
      .KIND_W(2)
  ) u_phase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (use_kind != USE_NONE),
      .kind_i      (use_kind),
      .corr_i      (peak_corr),
      .corr_early_i(peak_corr_early),
      .corr_late_i (peak_corr_late),
      .valid_o     (phase_valid),
      .kind_o      (phase_kind),
      .phase_o     (phase)
  );

  // Keep the reference phase and the latest phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_ref_q    <= '0;
      phase_status_q <= '0;
    end else if (phase_valid) begin
      phase_status_q <= phase;
      if (phase_kind == USE_REF) phase_ref_q <= phase;
    end
  end

  // Turn the spacing of the two peaks into a frequency word, then lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_valid_q   <= 1'b0;
      product_valid_q <= 1'b0;
      coarse_valid_q  <= 1'b0;
      locked_q        <= 1'b0;
      coarse_q        <= '0;
    end else if (restart_i || lost) begin
      delta_valid_q   <= 1'b0;
      product_valid_q <= 1'b0;
      coarse_valid_q  <= 1'b0;
      locked_q        <= 1'b0;
    end else begin
      delta_valid_q   <= phase_valid && phase_kind == USE_CONFIRM && state_q == ST_TRACK;
      product_valid_q <= delta_valid_q;
      coarse_valid_q  <= product_valid_q;
      if (product_valid_q) begin
        locked_q <= 1'b1;
        if (freq_sum > FREQ_MAX) coarse_q <= freq_word_t'(FREQ_MAX);
        else if (freq_sum < FREQ_MIN) coarse_q <= freq_word_t'(FREQ_MIN);
        else coarse_q <= freq_word_t'(freq_sum);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    delta_q   <= (DELTA_W'(offset_q) <<< PHASE_F) + DELTA_W'(phase) - DELTA_W'(phase_ref_q);
    product_q <= PRODUCT_W'(delta_q) * PRODUCT_W'(FREQ_SCALE);
  end

  assign freq_sum = -(freq_sum_t'(product_q >>> FREQ_SCALE_F));

  qph_acq_agc u_agc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(agc_enable_i),
      .gain_i  (gain_i),
      .target_i(agc_target_i),
      .update_i(hit),
      .energy_i(peak_energy),
      .gain_o  (pga_gain_o)
  );

  assign smp_valid_o         = valid_q;
  assign smp_o               = smp_q;
  assign smp_tag_o           = tag;
  assign coarse_freq_valid_o = coarse_valid_q;
  assign coarse_freq_o       = coarse_q;
  assign locked_o            = locked_q;
  assign s1_hit_o            = hit_q;
  assign s1_miss_o           = miss_q;
  assign s1_lost_o           = lost_q;
  assign peak_o              = peak_status_q;
  assign coarse_phase_o      = phase_status_q;

  // Keep the latest confirming peak inside the block
  localparam int unsigned LATEST_PEAK = S1_LAST_SYM + 2 ** LAG_W - 1 + CONFIRM_WINDOW;
  if (CONFIRM_WINDOW > S1_LAST_SYM || LATEST_PEAK + 1 >= BLOCK_LEN) begin : g_window_check
    $error("qph_acq: confirm window does not fit the block");
  end

  `QPH_ASSERT_KNOWN(a_valid_known, clk_i, rst_ni, {smp_valid_o, locked_o, coarse_freq_valid_o})
  `QPH_ASSERT_KNOWN(a_events_known, clk_i, rst_ni, {s1_hit_o, s1_miss_o, s1_lost_o})
  `QPH_ASSERT_NEVER(a_locked_without_timing, clk_i, rst_ni, locked_o && !smp_valid_o)
  `QPH_ASSERT(a_coarse_at_lock, clk_i, rst_ni, !coarse_freq_valid_o || !$past(locked_o))
  `QPH_ASSERT(a_lock_with_coarse, clk_i, rst_ni, !locked_o || $past(locked_o)
              || coarse_freq_valid_o)
  `QPH_ASSERT_NEVER(a_lost_while_locked, clk_i, rst_ni, s1_lost_o && (locked_o || smp_valid_o))
  `QPH_ASSERT_NEVER(a_hit_and_miss, clk_i, rst_ni, s1_hit_o && s1_miss_o)

endmodule
