// Pilot-aided timing error detector

`include "qph_assert.svh"

module qph_timing_ted
  import qph_pkg::*;
  import qph_acq_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      smp_valid_i,
    input  adc_word_t smp_i,
    input  rx_tag_t   smp_tag_i,
    input  lag_t      lag_i,
    output logic      ted_valid_o,
    output ted_t      ted_o,
    output logic      ted_s2_o
);

  localparam int unsigned SYM_W = $bits(smp_tag_i.sym);
  localparam int unsigned SMALL_W = $bits(smp_tag_i.small_index);
  localparam int unsigned ERROR_W = CORR_W + 1;
  localparam int unsigned REM_W = ERROR_W + 1;
  localparam int unsigned QUOT_W = TED_W - 1;
  localparam int unsigned STEP_COUNT_W = $clog2(QUOT_W + 1);
  localparam int unsigned SQUARE_CORR_W = 2 * CORR_W;
  localparam s2_starts_t S2_STARTS = s2_starts();

  // A pilot counts only if h(m)^2 reaches a quarter of 128 times its window
  // energy, because an S2 slot carries only noise while the partner sends S1
  // alone. Noise passes this with a probability near 1e-8.
  localparam int unsigned PRESENCE_SHIFT = $clog2(PILOT_LEN) - 2;

  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [ERROR_W-1:0] magnitude_t;
  typedef logic [SQUARE_CORR_W-1:0] square_corr_t;
  typedef logic [REM_W-1:0] rem_t;
  typedef logic [QUOT_W-1:0] quot_t;
  typedef logic [QUOT_W-2:0] partial_t;

  // Input stage and two earlier samples
  logic valid_q;
  adc_word_t smp_q;
  sb_kind_e kind_q;
  logic [SMALL_W-1:0] small_q;
  logic [SYM_W-1:0] sym_q;
  logic prev_valid_q;
  logic [SYM_W-1:0] prev_sym_q;
  sb_kind_e prev_kind_q;
  logic [SMALL_W-1:0] prev_small_q;
  logic prev_cont_q;
  adc_word_t prev1_q;
  adc_word_t prev2_q;

  // Accumulation
  logic contiguous;
  logic pilot;
  logic first;
  logic window;
  logic last;
  logic [SYM_W-1:0] first_sym;
  logic [SYM_W-1:0] last_sym;
  lfsr25_t lfsr_q;
  lfsr25_t lfsr_now;
  logic s2_q;
  logic s2_now;
  logic negative;
  corr_t early_q;
  corr_t main_q;
  corr_t late_q;
  energy_t energy_q;
  logic clean_q;
  logic done_q;
  logic judged_q;
  logic present_q;

  // Division
  logic start;
  logic [ERROR_W-1:0] error_wide;
  magnitude_t magnitude;
  logic busy_q;
  logic [STEP_COUNT_W-1:0] steps_q;
  rem_t rem_q;
  rem_t den_q;
  partial_t quot_q;
  logic negative_q;
  logic saturate_q;
  logic take;
  logic out_valid_q;
  ted_t ted_q;
  logic ted_s2_q;

  // Truncate the product through an unsigned type. A signed size cast would
  // read (-256)^2 = 2^16 as negative and sign-extend it into the energy.
  function automatic energy_t square(adc_word_t sample);
    logic signed [SQUARE_W:0] wide;
    wide = (SQUARE_W + 1)'(sample);
    return ENERGY_W'(square_t'(wide * wide));
  endfunction

  function automatic square_corr_t square_corr(corr_t value);
    logic signed [SQUARE_CORR_W-1:0] wide;
    wide = SQUARE_CORR_W'(value);
    return square_corr_t'(wide * wide);
  endfunction

  function automatic corr_t signed_sample(adc_word_t sample, logic neg);
    corr_t wide;
    wide = CORR_W'(sample);
    return neg ? -wide : wide;
  endfunction

  // Register the input and keep two earlier samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_cont_q  <= 1'b0;
    end else begin
      valid_q      <= smp_valid_i;
      prev_valid_q <= valid_q;
      prev_cont_q  <= contiguous;
    end
  end

  always_ff @(posedge clk_i) begin
    smp_q        <= smp_i;
    kind_q       <= smp_tag_i.kind;
    small_q      <= smp_tag_i.small_index;
    sym_q        <= smp_tag_i.sym;
    prev_sym_q   <= sym_q;
    prev_kind_q  <= kind_q;
    prev_small_q <= small_q;
    prev1_q      <= smp_q;
    prev2_q      <= prev1_q;
  end

  // Pilot symbol i meets lag m + 1 in the sample tagged 17 + m + i
  assign contiguous = valid_q && prev_valid_q && sym_q == prev_sym_q + 1'b1 &&
      kind_q == prev_kind_q && small_q == prev_small_q;
  assign pilot = valid_q && (kind_q == SB_S1 || kind_q == SB_S2);
  assign first_sym = SYM_W'(PILOT_FIRST + 1) + SYM_W'(lag_i);
  assign last_sym = SYM_W'(S1_LAST_SYM + 1) + SYM_W'(lag_i);
  assign first = pilot && sym_q == first_sym;
  assign window = pilot && sym_q >= first_sym && sym_q <= last_sym;
  assign last = pilot && sym_q == last_sym;

  // Restart the pilot generator at the first symbol of each pilot
  assign s2_now = first ? kind_q == SB_S2 : s2_q;
  always_comb begin
    lfsr_now = lfsr_q;
    if (first) lfsr_now = kind_q == SB_S2 ? S2_STARTS[small_q] : S1_LFSR_SEED;
  end
  assign negative = lfsr_now[S1_LFSR_LEN-1];

  always_ff @(posedge clk_i) begin
    if (window) begin
      s2_q   <= s2_now;
      lfsr_q <= s2_now ? lfsr25_step(lfsr_now, S2_LFSR_TAP) : lfsr25_step(lfsr_now, S1_LFSR_TAP);
    end
  end

  // Correlate at lags m - 1, m and m + 1, and sum the energy at lag m
  always_ff @(posedge clk_i) begin
    if (first) begin
      late_q   <= signed_sample(smp_q, negative);
      main_q   <= signed_sample(prev1_q, negative);
      early_q  <= signed_sample(prev2_q, negative);
      energy_q <= square(prev1_q);
    end else if (window) begin
      late_q   <= late_q + signed_sample(smp_q, negative);
      main_q   <= main_q + signed_sample(prev1_q, negative);
      early_q  <= early_q + signed_sample(prev2_q, negative);
      energy_q <= energy_q + square(prev1_q);
    end
  end

  // Accept a pilot only if its samples arrived without a gap or a jump
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q  <= 1'b0;
      done_q   <= 1'b0;
      judged_q <= 1'b0;
    end else begin
      if (first) clean_q <= contiguous && prev_cont_q;
      else if (window) clean_q <= clean_q && contiguous;
      done_q   <= last;
      judged_q <= done_q && clean_q && main_q > 0;
    end
  end

  // Check that a pilot was sent
  always_ff @(posedge clk_i) begin
    present_q <= square_corr(main_q) >= SQUARE_CORR_W'(energy_q) << PRESENCE_SHIFT;
  end

  // Divide h(m - 1) - h(m + 1) by h(m), one quotient bit a cycle
  assign error_wide = ERROR_W'(early_q) - ERROR_W'(late_q);
  assign magnitude = error_wide[ERROR_W-1] ? -error_wide : error_wide;
  assign start = judged_q && present_q && !busy_q;
  assign take = rem_q >= den_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      steps_q     <= '0;
      out_valid_q <= 1'b0;
      ted_q       <= '0;
      ted_s2_q    <= 1'b0;
    end else begin
      out_valid_q <= 1'b0;
      if (start) begin
        busy_q   <= 1'b1;
        steps_q  <= STEP_COUNT_W'(QUOT_W);
        ted_s2_q <= s2_q;
      end else if (busy_q) begin
        steps_q <= steps_q - 1'b1;
        if (steps_q == STEP_COUNT_W'(1)) begin
          busy_q      <= 1'b0;
          out_valid_q <= 1'b1;
          if (saturate_q) ted_q <= negative_q ? -ted_t'(quot_t'('1)) : ted_t'(quot_t'('1));
          else ted_q <= negative_q ? -ted_t'({quot_q, take}) : ted_t'({quot_q, take});
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      rem_q      <= REM_W'(magnitude);
      den_q      <= REM_W'(main_q);
      quot_q     <= '0;
      negative_q <= error_wide[ERROR_W-1];
      saturate_q <= REM_W'(magnitude) >= REM_W'(main_q) << 1;
    end else if (busy_q) begin
      rem_q  <= (take ? rem_q - den_q : rem_q) << 1;
      quot_q <= {quot_q[QUOT_W-3:0], take};
    end
  end

  assign ted_valid_o = out_valid_q;
  assign ted_o       = ted_q;
  assign ted_s2_o    = ted_s2_q;

  `QPH_ASSERT_NEVER(a_pilot_while_busy, clk_i, rst_ni, judged_q && busy_q)
  `QPH_ASSERT_NEVER(a_ted_range, clk_i, rst_ni, ted_valid_o && ted_o == ted_t'(1 << (TED_W - 1)))

endmodule
