// Equalizer LMS datapath

module qph_eq_lms
  import qph_pkg::*;
  import qph_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Samples as they enter the equalizer
    input logic      smp_valid_i,
    input adc_word_t smp_i,

    // Output of the position, UPD_LAT - 4 cycles after its decision cycle
    input logic     y_valid_i,
    input ffe_out_t y_i,
    input upd_ctl_t ctl_i,
    input logic     pilot_active_i,
    input logic     pilot_negative_i,
    input amp_t     pilot_amp_i,

    // Drop every update in flight
    input logic kill_i,

    // Samples around the position for the channel estimate
    output adc_word_t [NUM_TAPS-1:0] est_window_o,

    // Error power
    output logic               measure_o,
    output logic [2*ERR_W-1:0] square_o,

    // Updates, applied to a bank at the next clock edge
    output logic                      ffe_update_o,
    output logic                      fb_update_o,
    output logic                      to_train_bank_o,
    output logic       [NUM_TAPS-1:0] ffe_mask_o,
    output ffe_delta_t [NUM_TAPS-1:0] ffe_delta_o,
    output fb_delta_t  [NUM_TAPS-1:0] fb_delta_o
);

  `include "qph_assert.svh"

  // The history reaches the oldest regressor sample, taken 22 cycles after its
  // position entered with the main-tap delay at 0
  localparam int unsigned REG_OFFSET = 21;
  localparam int unsigned EST_OFFSET = 24;
  localparam int unsigned HISTORY_LEN = REG_OFFSET + NUM_TAPS;
  localparam int unsigned INDEX_W = $clog2(HISTORY_LEN);
  localparam int unsigned TARGET_SHIFT = FFE_OUT_F - DAC_F;
  localparam int unsigned FFE_PROD_W = ERR_W + ADC_W;
  localparam int unsigned FB_PROD_W = ERR_W + AMP_W + 1;
  localparam int unsigned DEC_W = FFE_OUT_F + 1;

  typedef logic signed [FFE_PROD_W-1:0] ffe_prod_t;
  typedef logic signed [FB_PROD_W-1:0] fb_prod_t;

  adc_word_t history_q[HISTORY_LEN];
  logic signed [AMP_W+1:0] target_sym;
  err_t error;

  // Stage 1
  logic valid1_q;
  upd_ctl_t ctl1_q;
  err_t error1_q;
  logic [NUM_TAPS:0] pilot_active_q;
  logic [NUM_TAPS:0] pilot_negative_q;

  // Stage 2
  logic valid2_q;
  upd_ctl_t ctl2_q;
  shift_t ffe_shift2_q;
  shift_t fb_shift2_q;
  ffe_prod_t ffe_prod_q[NUM_TAPS];
  fb_prod_t fb_prod_q;
  logic [NUM_TAPS-1:0] fb_active2_q;
  logic [NUM_TAPS-1:0] fb_negative2_q;
  logic measure2_q;
  logic [2*ERR_W-1:0] square_q;

  // Stage 3
  logic valid3_q;
  upd_ctl_t ctl3_q;
  shift_t fb_shift3_q;
  ffe_delta_t ffe_delta3_q[NUM_TAPS];
  fb_delta_t fb_term_q[NUM_TAPS];

  // Stage 4
  logic valid4_q;
  upd_ctl_t ctl4_q;
  ffe_delta_t ffe_delta4_q[NUM_TAPS];
  fb_delta_t fb_delta4_q[NUM_TAPS];

  function automatic ffe_delta_t round_ffe(ffe_prod_t value, shift_t shift);
    ffe_delta_t wide;
    wide = ffe_delta_t'(value);
    if (shift == '0) begin
      return wide;
    end
    return (wide + (ffe_delta_t'(1) <<< (shift - 1'b1))) >>> shift;
  endfunction

  function automatic fb_delta_t round_fb(fb_delta_t value, shift_t shift);
    if (shift == '0) begin
      return value;
    end
    return (value + (fb_delta_t'(1) <<< (shift - 1'b1))) >>> shift;
  endfunction

  // Keep the samples for the regressors, a zero for every cycle without one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < HISTORY_LEN; j++) begin
        history_q[j] <= '0;
      end
    end else begin
      history_q[0] <= smp_valid_i ? smp_i : '0;
      for (int j = 1; j < HISTORY_LEN; j++) begin
        history_q[j] <= history_q[j-1];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_TAPS; k++) begin
      est_window_o[k] = history_q[EST_OFFSET-k];
    end
  end

  // Form the error against the pilot or the nearest odd integer
  assign target_sym = !pilot_active_i ? '0 : pilot_negative_i ? -$signed(
      {2'b00, pilot_amp_i}
  ) : $signed(
      {2'b00, pilot_amp_i}
  );

  always_comb begin
    if (ctl_i.track) begin
      error = err_t'($signed({1'b0, y_i[DEC_W-1:0]})) - err_t'(1 << FFE_OUT_F);
    end else begin
      error = err_t'(y_i) - (err_t'(target_sym) <<< TARGET_SHIFT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      pilot_active_q <= '0;
      pilot_negative_q <= '0;
    end else begin
      valid1_q <= y_valid_i && !kill_i;
      pilot_active_q <= {pilot_active_q[NUM_TAPS-1:0], pilot_active_i};
      pilot_negative_q <= {pilot_negative_q[NUM_TAPS-1:0], pilot_negative_i};
    end
  end

  always_ff @(posedge clk_i) begin
    ctl1_q   <= ctl_i;
    error1_q <= error;
  end

  // Multiply the error by the regressors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q   <= 1'b0;
      measure2_q <= 1'b0;
    end else begin
      valid2_q   <= valid1_q && !kill_i;
      measure2_q <= valid1_q && ctl1_q.measure;
    end
  end

  always_ff @(posedge clk_i) begin
    ctl2_q <= ctl1_q;
    ffe_shift2_q <= ctl1_q.ffe_shift;
    fb_shift2_q <= ctl1_q.fb_shift;
    for (int i = 0; i < NUM_TAPS; i++) begin
      ffe_prod_q[i] <= error1_q * history_q[INDEX_W'(REG_OFFSET+i)-INDEX_W'(ctl1_q.delay)];
    end
    fb_prod_q <= error1_q * $signed({1'b0, pilot_amp_i});
    fb_active2_q <= pilot_active_q[NUM_TAPS:1];
    fb_negative2_q <= pilot_negative_q[NUM_TAPS:1];
    square_q <= unsigned'((2 * ERR_W)'(error1_q) * (2 * ERR_W)'(error1_q));
  end

  // Round the tap steps, with the sign of the pilot applied before rounding and
  // the FFE step negated after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ctl3_q <= ctl2_q;
    fb_shift3_q <= fb_shift2_q;
    for (int i = 0; i < NUM_TAPS; i++) begin
      ffe_delta3_q[i] <= round_ffe(ffe_prod_q[i], ffe_shift2_q);
      if (!fb_active2_q[i]) begin
        fb_term_q[i] <= '0;
      end else if (fb_negative2_q[i]) begin
        fb_term_q[i] <= -fb_delta_t'(fb_prod_q);
      end else begin
        fb_term_q[i] <= fb_delta_t'(fb_prod_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ctl4_q <= ctl3_q;
    for (int i = 0; i < NUM_TAPS; i++) begin
      ffe_delta4_q[i] <= -ffe_delta3_q[i];
      fb_delta4_q[i]  <= round_fb(fb_term_q[i], fb_shift3_q);
    end
  end

  // Hand the steps to the bank, all but the anchor when tracking
  assign ffe_update_o = valid4_q && (ctl4_q.train || ctl4_q.track);
  assign fb_update_o = valid4_q && ctl4_q.train && ctl4_q.fb_on;
  assign to_train_bank_o = ctl4_q.train && ctl4_q.to_train_bank;

  always_comb begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      ffe_mask_o[i]  = !(ctl4_q.track && ctl4_q.anchor == lag_value_t'(i));
      ffe_delta_o[i] = ffe_delta4_q[i];
      fb_delta_o[i]  = fb_delta4_q[i];
    end
  end

  assign measure_o = measure2_q;
  assign square_o  = square_q;

  `QPH_ASSERT_NEVER(a_train_and_track, clk_i, rst_ni, valid1_q && ctl1_q.train && ctl1_q.track)
  `QPH_ASSERT_KNOWN(a_update_known, clk_i, rst_ni, {ffe_update_o, fb_update_o})

endmodule
