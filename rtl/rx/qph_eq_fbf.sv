// Feedback filter for small sub-blocks

module qph_eq_fbf
  import qph_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            sym_valid_i,
    input  sb_kind_e        kind_i,
    input  logic     [ 3:0] small_index_i,
    input  logic     [12:0] sym_i,
    input  amp_t            pilot_amp_i,
    input  amp_t            hdr_amp_i,
    input  thp_set_t        taps_i,
    input  ffe_out_t        z_i,
    output ffe_out_t        out_o
);

  `include "qph_assert.svh"

  localparam int unsigned ACTIVE_FIRST = GUARD_LEN;
  localparam int unsigned ACTIVE_LAST = GUARD_LEN + PILOT_LEN - 1;
  localparam int unsigned SYM_W = AMP_W + 1;
  localparam int unsigned PROD_W = THP_TAP_W + SYM_W;
  localparam int unsigned ACC_W = PROD_W + $clog2(NUM_TAPS) + 1;
  localparam int unsigned SHIFT = THP_TAP_F + DAC_F - FFE_OUT_F;
  localparam int unsigned DIFF_W = ACC_W - SHIFT + 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  localparam acc_t ROUND = acc_t'(1) <<< (SHIFT - 1);

  logic in_small;
  logic is_active;
  logic s1_restart;
  logic s2_restart;
  logic [S1_LFSR_LEN-1:0] s1_state;
  logic [S1_LFSR_LEN-1:0] s1_q;
  logic [S2_LFSR_LEN-1:0] s2_state;
  logic [S2_LFSR_LEN-1:0] s2_q;
  logic pilot_bit;

  amp_t amp_q;
  logic small_q;
  logic header_q;
  logic pilot_q;
  logic small_f_q;
  logic header_f_q;
  logic pilot_f_q;

  prod_t next_prod_q[NUM_TAPS];
  prod_t prod_q[1:NUM_TAPS-1];
  logic neg_q;
  acc_t term[1:NUM_TAPS-1];
  acc_t part_q[1:NUM_TAPS-2];
  acc_t sum_pos_q;
  acc_t sum_neg_q;

  ffe_out_t out_pos;
  ffe_out_t out_neg;
  ffe_out_t decided;
  logic neg_d;
  ffe_out_t out_q;

  function automatic logic [S1_LFSR_LEN-1:0] s1_step(logic [S1_LFSR_LEN-1:0] r);
    return {r[S1_LFSR_LEN-S1_LFSR_TAP] ^ r[0], r[S1_LFSR_LEN-1:1]};
  endfunction

  function automatic logic [S2_LFSR_LEN-1:0] s2_step(logic [S2_LFSR_LEN-1:0] r);
    return {r[S2_LFSR_LEN-S2_LFSR_TAP] ^ r[0], r[S2_LFSR_LEN-1:1]};
  endfunction

  function automatic ffe_out_t saturate(diff_t value);
    if (value[DIFF_W-1:FFE_OUT_W-1] == '0 || value[DIFF_W-1:FFE_OUT_W-1] == '1) begin
      return value[FFE_OUT_W-1:0];
    end else if (value[DIFF_W-1]) begin
      return {1'b1, {(FFE_OUT_W - 1) {1'b0}}};
    end else begin
      return {1'b0, {(FFE_OUT_W - 1) {1'b1}}};
    end
  endfunction

  // Classify the symbol
  assign in_small = sym_valid_i && kind_i != SB_DATA;
  assign is_active  = in_small && sym_i >= sym_index_t'(ACTIVE_FIRST) && sym_i <= sym_index_t'(ACTIVE_LAST);
  assign s1_restart = sym_i == sym_index_t'(ACTIVE_FIRST);
  assign s2_restart = s1_restart && small_index_i == '0;

  // Run the pilot generators, whose registers hold r[0] in the top bit
  assign s1_state = s1_restart ? S1_LFSR_SEED : s1_q;
  assign s2_state = s2_restart ? S2_LFSR_SEED : s2_q;

  always_comb begin
    pilot_bit = 1'b0;
    if (is_active && kind_i == SB_S1) begin
      pilot_bit = s1_state[S1_LFSR_LEN-1];
    end else if (is_active && kind_i == SB_S2) begin
      pilot_bit = s2_state[S2_LFSR_LEN-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= S1_LFSR_SEED;
      s2_q <= S2_LFSR_SEED;
    end else begin
      if (is_active && kind_i == SB_S1) begin
        s1_q <= s1_step(s1_state);
      end
      if (is_active && kind_i == SB_S2) begin
        s2_q <= s2_step(s2_state);
      end
    end
  end

  // Pick the amplitude of the symbol sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_q <= '0;
      small_q <= 1'b0;
      header_q <= 1'b0;
      pilot_q <= 1'b0;
      small_f_q <= 1'b0;
      header_f_q <= 1'b0;
      pilot_f_q <= 1'b0;
    end else begin
      if (!is_active) begin
        amp_q <= '0;
      end else if (kind_i == SB_PHS) begin
        amp_q <= hdr_amp_i;
      end else begin
        amp_q <= pilot_amp_i;
      end
      small_q <= in_small;
      header_q <= is_active && kind_i == SB_PHS;
      pilot_q <= pilot_bit;
      small_f_q <= small_q;
      header_f_q <= header_q;
      pilot_f_q <= pilot_q;
    end
  end

  // Multiply every tap by the magnitude of the symbol one step ahead of the decision
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      next_prod_q[i] <= taps_i[i] * $signed({1'b0, amp_q});
    end
    for (int i = 1; i < NUM_TAPS; i++) begin
      prod_q[i] <= next_prod_q[i];
    end
  end

  // Apply the sign of the symbol just decided, as ones' complement with the carry added below
  always_comb begin
    for (int i = 1; i < NUM_TAPS; i++) begin
      term[i] = acc_t'(prod_q[i]) ^ {ACC_W{neg_q}};
    end
  end

  // Accumulate taps 2 to 16 in a transposed chain, part_q[i] waiting for tap i
  always_ff @(posedge clk_i) begin
    part_q[NUM_TAPS-2] <= ROUND + term[NUM_TAPS-1] + acc_t'(neg_q);
    for (int i = 2; i < NUM_TAPS - 1; i++) begin
      part_q[i-1] <= part_q[i] + term[i] + acc_t'(neg_q);
    end
  end

  // Form both candidates of the first tap. Only b1 is inside the one-cycle decision
  // loop, so its sum is done a cycle early and the decision just selects.
  always_ff @(posedge clk_i) begin
    sum_pos_q <= part_q[1] + term[1] + acc_t'(neg_q) + acc_t'(next_prod_q[0]);
    sum_neg_q <= part_q[1] + term[1] + acc_t'(neg_q) - acc_t'(next_prod_q[0]);
  end

  // Subtract, then select by the previous decision
  assign out_pos = saturate(diff_t'(z_i) - diff_t'(sum_pos_q >>> SHIFT));
  assign out_neg = saturate(diff_t'(z_i) - diff_t'(sum_neg_q >>> SHIFT));
  assign decided = neg_q ? out_neg : out_pos;
  assign neg_d   = header_f_q ? decided[FFE_OUT_W-1] : pilot_f_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      neg_q <= 1'b0;
    end else begin
      neg_q <= neg_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= small_f_q ? decided : z_i;
  end

  assign out_o = out_q;

  `QPH_ASSERT_KNOWN(a_amp_known, clk_i, rst_ni, amp_q)
  `QPH_ASSERT_NEVER(a_small_sym_range, clk_i, rst_ni, in_small && sym_i >= sym_index_t'(SMALL_LEN))

endmodule
