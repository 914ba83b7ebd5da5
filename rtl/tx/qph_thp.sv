// Tomlinson-Harashima precoder

`include "qph_assert.svh"

module qph_thp
  import qph_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      sym_valid_i,
    input  pam_sym_t  sym_i,
    input  tx_req_t   sym_req_i,
    input  thp_set_t  taps_next_i,
    input  scale_t    scale_i,
    output logic      dac_valid_o,
    output dac_word_t dac_o,
    output tx_req_t   dac_req_o,
    output thp_set_t  taps_active_o
);

  localparam int unsigned PROD_W = THP_TAP_W + THP_X_W;
  localparam int unsigned ACC_W = PROD_W + $clog2(NUM_TAPS);
  localparam int unsigned LOOP_W = THP_X_W + THP_TAP_F;
  localparam int unsigned SCALED_W = THP_X_W + SCALE_W;
  localparam int unsigned ROUND_W = SCALED_W - SCALE_F;

  // 2^10 for the rounding, less one for the negated floor
  localparam logic [THP_X_F+THP_TAP_F-1:0] LOOP_BIAS = (1 << (THP_TAP_F - 1)) - 1;
  localparam logic signed [SCALED_W-1:0] SCALE_HALF = 1 << (SCALE_F - 1);
  localparam logic signed [ROUND_W-1:0] DAC_MAX = (1 << (DAC_W - 1)) - 1;
  localparam logic signed [ROUND_W-1:0] DAC_MIN = -(1 << (DAC_W - 1));

  // Cycles from the input to the loop output, the product and the saturated word
  localparam int unsigned LOOP_LAT = 2;
  localparam int unsigned SAT_LAT = 4;
  localparam int unsigned DAC_DELAY = THP_LAT - SAT_LAT + 1;

  if (THP_LAT < SAT_LAT) begin : g_lat_check
    $error("THP_LAT is shorter than the precoder pipeline");
  end

  logic                            load_taps;
  logic                            clear_state;
  logic        [SSCR_LFSR_LEN-1:0] scr_cur;
  logic        [SSCR_LFSR_LEN-1:0] scr_q;
  logic                            flip;
  pam_sym_t                        v_q;
  thp_set_t                        taps_q;
  logic signed [      THP_TAP_W:0] neg_b1_q;
  thp_x_t                          x_q;
  thp_x_t                          x_new;
  logic        [       LOOP_W-1:0] loop_sum;
  logic signed [       PROD_W-1:0] tap_prod    [1:NUM_TAPS-1];
  logic signed [        ACC_W-1:0] acc_d       [1:NUM_TAPS-1];
  logic signed [        ACC_W-1:0] acc_q       [1:NUM_TAPS-1];
  thp_x_t                          xo_q;
  logic signed [     SCALED_W-1:0] scaled_q;
  logic signed [      ROUND_W-1:0] rounded;
  dac_word_t                       dac_pipe_q  [   DAC_DELAY];
  logic                            valid_pipe_q[     THP_LAT];
  tx_req_t                         req_pipe_q  [     THP_LAT];

  // Switch taps and clear the filter as the symbol enters
  assign load_taps = sym_valid_i && sym_req_i.blk_first && sym_req_i.tap_switch;
  assign clear_state = sym_valid_i && (sym_req_i.sb_first || sym_req_i.blk_first);

  // Scramble the sign
  assign scr_cur = sym_req_i.blk_first ? SSCR_LFSR_SEED : scr_q;
  assign flip = scr_cur[SSCR_LFSR_LEN-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scr_q <= SSCR_LFSR_SEED;
    end else if (sym_valid_i) begin
      scr_q <= {scr_cur[SSCR_LFSR_LEN-SSCR_LFSR_TAP] ^ scr_cur[0], scr_cur[SSCR_LFSR_LEN-1:1]};
    end
  end

  always_ff @(posedge clk_i) begin
    v_q <= flip ? -sym_i : sym_i;
  end

  // Hold the active set with its negated first tap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_q   <= '0;
      neg_b1_q <= '0;
    end else if (load_taps) begin
      taps_q   <= taps_next_i;
      neg_b1_q <= -(THP_TAP_W + 1)'(taps_next_i[0]);
    end
  end

  assign taps_active_o = taps_q;

  // Close the loop on the first tap
  // Bits above the 9-bit wrap never reach X, so the loop adds in LOOP_W bits. The chain holds
  // the negated sum of taps 2 to 16, which turns 16V - F into a plain floor and X into a slice.
  assign loop_sum = LOOP_W'(neg_b1_q) * LOOP_W'(x_q) + LOOP_W'(acc_q[1]) + {v_q, LOOP_BIAS};
  assign x_new = loop_sum[LOOP_W-1:THP_TAP_F];

  // Advance the partial sums with the previous output
  always_comb begin
    for (int tap = 1; tap < NUM_TAPS; tap++) begin
      tap_prod[tap] = PROD_W'(taps_q[tap]) * PROD_W'(x_q);
    end
    for (int tap = 1; tap < NUM_TAPS - 1; tap++) begin
      acc_d[tap] = acc_q[tap+1] - ACC_W'(tap_prod[tap]);
    end
    acc_d[NUM_TAPS-1] = -ACC_W'(tap_prod[NUM_TAPS-1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q   <= '0;
      acc_q <= '{default: '0};
    end else if (clear_state) begin
      x_q   <= '0;
      acc_q <= '{default: '0};
    end else if (valid_pipe_q[0]) begin
      x_q   <= x_new;
      acc_q <= acc_d;
    end
  end

  // Scale the output and round half up
  always_ff @(posedge clk_i) begin
    xo_q     <= x_new;
    scaled_q <= SCALED_W'(xo_q) * SCALED_W'($signed({1'b0, scale_i})) + SCALE_HALF;
  end

  assign rounded = ROUND_W'(scaled_q >>> SCALE_F);

  // Saturate to the DAC word and delay
  always_ff @(posedge clk_i) begin
    if (rounded > DAC_MAX) begin
      dac_pipe_q[0] <= DAC_MAX[DAC_W-1:0];
    end else if (rounded < DAC_MIN) begin
      dac_pipe_q[0] <= DAC_MIN[DAC_W-1:0];
    end else begin
      dac_pipe_q[0] <= rounded[DAC_W-1:0];
    end
    for (int stage = 1; stage < DAC_DELAY; stage++) begin
      dac_pipe_q[stage] <= dac_pipe_q[stage-1];
    end
  end

  // Delay the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '{default: 1'b0};
    end else begin
      valid_pipe_q[0] <= sym_valid_i;
      for (int stage = 1; stage < THP_LAT; stage++) begin
        valid_pipe_q[stage] <= valid_pipe_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    req_pipe_q[0] <= sym_req_i;
    for (int stage = 1; stage < THP_LAT; stage++) begin
      req_pipe_q[stage] <= req_pipe_q[stage-1];
    end
  end

  assign dac_valid_o = valid_pipe_q[THP_LAT-1];
  assign dac_req_o = req_pipe_q[THP_LAT-1];
  assign dac_o = dac_pipe_q[DAC_DELAY-1];

  // Latency, inputs and tap switch
  `QPH_ASSERT(a_latency, clk_i, rst_ni, sym_valid_i |-> ##THP_LAT dac_valid_o)
  `QPH_ASSERT(a_latency_idle, clk_i, rst_ni, !sym_valid_i |-> ##THP_LAT !dac_valid_o)
  `QPH_ASSERT(a_req_passed, clk_i, rst_ni, dac_valid_o |-> dac_req_o == $past(sym_req_i, THP_LAT))
  `QPH_ASSERT(a_sym_odd, clk_i, rst_ni, sym_valid_i |-> sym_i[0])
  `QPH_ASSERT(a_taps_hold, clk_i, rst_ni, !load_taps |=> $stable(taps_q))
  `QPH_ASSERT(a_taps_next_stable, clk_i, rst_ni, load_taps |-> $stable(taps_next_i))
  `QPH_ASSERT_KNOWN(a_sym_known, clk_i, rst_ni, sym_valid_i ? sym_i : '0)
  `QPH_ASSERT_KNOWN(a_dac_known, clk_i, rst_ni, dac_valid_o ? dac_o : '0)

`ifndef SYNTHESIS
  localparam int unsigned OUT_AGE = THP_LAT - LOOP_LAT;

  thp_x_t hist_q       [1:NUM_TAPS];
  thp_x_t x_out_q      [   OUT_AGE];
  scale_t scale_out_q  [   OUT_AGE];
  longint feedback_sum;
  longint tail_sum;
  longint pre_wrap;
  logic   loop_ok;
  logic   chain_ok;
  logic   scale_ok;

  // Keep the output history for a direct-form check of the loop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '{default: '0};
    end else if (clear_state) begin
      hist_q <= '{default: '0};
    end else if (valid_pipe_q[0]) begin
      hist_q[1] <= x_new;
      for (int tap = 2; tap <= NUM_TAPS; tap++) begin
        hist_q[tap] <= hist_q[tap-1];
      end
    end
  end

  // Recompute 16V - F with the exact sum
  always_comb begin
    tail_sum = 0;
    for (int tap = 2; tap <= NUM_TAPS; tap++) begin
      tail_sum += longint'(taps_q[tap-1]) * longint'(hist_q[tap]);
    end
    feedback_sum = tail_sum + longint'(taps_q[0]) * longint'(hist_q[1]);
    pre_wrap = (longint'(v_q) <<< THP_X_F)
             - ((feedback_sum + (longint'(1) <<< (THP_TAP_F - 1))) >>> THP_TAP_F);
  end

  // X must be the pre-wrap value modulo 512, inside the modulo range
  assign loop_ok = (pre_wrap - longint'(x_new)) % (longint'(1) <<< THP_X_W) == 0
                 && longint'(x_new) >= -(longint'(1) <<< (THP_X_W - 1))
                 && longint'(x_new) < (longint'(1) <<< (THP_X_W - 1));
  assign chain_ok = longint'(acc_q[1]) == -tail_sum;

  // Track the loop output and scale of the word at the DAC port
  always_ff @(posedge clk_i) begin
    x_out_q[0] <= xo_q;
    scale_out_q[0] <= scale_i;
    for (int stage = 1; stage < OUT_AGE; stage++) begin
      x_out_q[stage] <= x_out_q[stage-1];
      scale_out_q[stage] <= scale_out_q[stage-1];
    end
  end

  // Scale, round half up and saturate in plain integers
  always_comb begin
    longint value;
    value = longint'(x_out_q[OUT_AGE-1]) * longint'(scale_out_q[OUT_AGE-1]);
    value = (value + (longint'(1) <<< (SCALE_F - 1))) >>> SCALE_F;
    if (value > longint'(DAC_MAX)) value = longint'(DAC_MAX);
    if (value < longint'(DAC_MIN)) value = longint'(DAC_MIN);
    scale_ok = longint'(dac_o) == value;
  end

  `QPH_ASSERT(a_loop_exact, clk_i, rst_ni, valid_pipe_q[0] |-> loop_ok)
  `QPH_ASSERT(a_chain_exact, clk_i, rst_ni, valid_pipe_q[0] |-> chain_ok)
  `QPH_ASSERT(a_scale, clk_i, rst_ni, dac_valid_o |-> scale_ok)
  `QPH_ASSERT(
      a_unit_scale, clk_i, rst_ni,
      dac_valid_o && scale_out_q[OUT_AGE-1] == DATA_SCALE_UNIT |-> dac_o == x_out_q[OUT_AGE-1])
`endif

endmodule
