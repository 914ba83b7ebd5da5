// Feed-forward filter

module qph_eq_ffe
  import qph_pkg::*;
  import qph_eq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        smp_valid_i,
    input  adc_word_t   smp_i,
    input  ffe_set_t    taps_i,
    input  main_delay_t main_delay_i,
    output ffe_out_t    z_o
);

  localparam int unsigned LOOKAHEAD = NUM_TAPS - 1;
  localparam int unsigned HISTORY_LEN = NUM_TAPS + LOOKAHEAD;
  localparam int unsigned OFFSET_W = $clog2(HISTORY_LEN);
  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned NUM_GROUPS = NUM_TAPS / GROUP_SIZE;
  localparam int unsigned PROD_W = FFE_TAP_W + ADC_W;
  localparam int unsigned GROUP_W = PROD_W + $clog2(GROUP_SIZE);
  localparam int unsigned SUM_W = PROD_W + $clog2(NUM_TAPS);
  localparam int unsigned SHIFT = FFE_TAP_F - FFE_OUT_F;
  localparam int unsigned SCALED_W = SUM_W - SHIFT;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  localparam sum_t ROUND = sum_t'(1) <<< (SHIFT - 1);

  adc_word_t history_q[HISTORY_LEN];
  logic [OFFSET_W-1:0] offset;
  prod_t prod_q[NUM_TAPS];
  group_t group_q[NUM_GROUPS];
  sum_t sum_q;
  sum_t rounded;
  scaled_t scaled;
  logic overflow;
  ffe_out_t z_d;
  ffe_out_t z_q;

  // Shift in the samples, a zero for every cycle without one. The history reaches 15
  // samples past the newest tap so that the latency does not depend on the main-tap delay.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < HISTORY_LEN; k++) begin
        history_q[k] <= '0;
      end
    end else begin
      history_q[0] <= smp_valid_i ? smp_i : '0;
      for (int k = 1; k < HISTORY_LEN; k++) begin
        history_q[k] <= history_q[k-1];
      end
    end
  end

  // Pick the window of the main-tap delay and multiply
  assign offset = OFFSET_W'(LOOKAHEAD) - OFFSET_W'(main_delay_i);

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      prod_q[i] <= taps_i[i] * history_q[OFFSET_W'(i)+offset];
    end
  end

  // Add the products in groups
  always_ff @(posedge clk_i) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_q[g] <= group_t'(prod_q[GROUP_SIZE*g]) + group_t'(prod_q[GROUP_SIZE*g+1])
          + group_t'(prod_q[GROUP_SIZE*g+2]) + group_t'(prod_q[GROUP_SIZE*g+3]);
    end
  end

  // Add the groups
  always_ff @(posedge clk_i) begin
    sum_q <= (sum_t'(group_q[0]) + sum_t'(group_q[1])) + (sum_t'(group_q[2]) + sum_t'(group_q[3]));
  end

  // Round, scale and saturate
  assign rounded  = sum_q + ROUND;
  assign scaled   = scaled_t'(rounded >>> SHIFT);
  assign overflow = scaled[SCALED_W-1:FFE_OUT_W-1] != '0 && scaled[SCALED_W-1:FFE_OUT_W-1] != '1;

  always_comb begin
    if (!overflow) begin
      z_d = scaled[FFE_OUT_W-1:0];
    end else if (scaled[SCALED_W-1]) begin
      z_d = {1'b1, {(FFE_OUT_W - 1) {1'b0}}};
    end else begin
      z_d = {1'b0, {(FFE_OUT_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk_i) begin
    z_q <= z_d;
  end

  assign z_o = z_q;

endmodule
