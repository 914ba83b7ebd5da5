// Decision-directed timing error detector

`include "qph_assert.svh"

module qph_timing_dd
  import qph_pkg::*;
  import qph_acq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           ffe_valid_i,
    input  ffe_out_t                       ffe_i,
    input  rx_tag_t                        ffe_tag_i,
    input  logic                           enable_i,
    input  logic     [TIM_DD_LENGTH_W-1:0] length_i,
    input  logic     [    TIM_SHIFT_W-1:0] shift_i,
    output logic                           dd_valid_o,
    output ted_t                           dd_o
);

  localparam int unsigned SYM_W = $bits(ffe_tag_i.sym);
  localparam int unsigned SB_W = $bits(ffe_tag_i.sb_index);
  localparam int unsigned DECISION_W = FFE_OUT_W - FFE_OUT_F;
  localparam int unsigned PRODUCT_W = FFE_OUT_W + DECISION_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned MAX_LENGTH = 2 ** TIM_DD_LENGTH_W - 1;
  localparam int unsigned SUM_W = TERM_W + MAX_LENGTH + 1;
  localparam int unsigned PAIRS_W = MAX_LENGTH + 1;
  localparam int unsigned MIN_LENGTH = 4;
  localparam int TED_LIMIT = 2 ** (TED_W - 1) - 1;

  typedef logic signed [DECISION_W-1:0] decision_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [PAIRS_W-1:0] pairs_t;

  localparam sum_t SUM_LIMIT = sum_t'(TED_LIMIT);

  // Input stage and the output before it
  logic valid_q;
  logic enable_q;
  ffe_out_t z_q;
  logic data_q;
  logic [SB_W-1:0] sb_q;
  logic [SYM_W-1:0] sym_q;
  logic prev_valid_q;
  ffe_out_t prev_z_q;
  logic prev_data_q;
  logic [SB_W-1:0] prev_sb_q;
  logic [SYM_W-1:0] prev_sym_q;

  logic pair;
  decision_t decision;
  decision_t prev_decision;

  // Products, pair sum and output
  logic pair_q;
  logic clear_q;
  product_t late_q;
  product_t early_q;
  term_t term;
  logic [TIM_DD_LENGTH_W-1:0] length;
  pairs_t last_pair;
  sum_t sum_q;
  pairs_t pairs_q;
  logic done_q;
  sum_t done_sum_q;
  logic [TIM_SHIFT_W-1:0] shift_q;
  sum_t shifted;
  logic out_valid_q;
  ted_t out_q;

  // Nearest odd integer of the expanded lattice
  function automatic decision_t slice(ffe_out_t value);
    return {value[FFE_OUT_W-1:FFE_OUT_F+1], 1'b1};
  endfunction

  // Register the input and keep the output before it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      enable_q     <= 1'b0;
      prev_valid_q <= 1'b0;
    end else begin
      valid_q      <= ffe_valid_i;
      enable_q     <= enable_i;
      prev_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    z_q         <= ffe_i;
    data_q      <= ffe_tag_i.kind == SB_DATA;
    sb_q        <= ffe_tag_i.sb_index;
    sym_q       <= ffe_tag_i.sym;
    prev_z_q    <= z_q;
    prev_data_q <= data_q;
    prev_sb_q   <= sb_q;
    prev_sym_q  <= sym_q;
  end

  // Use two consecutive data symbols of one sub-block
  assign pair = enable_q && valid_q && prev_valid_q && data_q && prev_data_q &&
      sb_q == prev_sb_q && sym_q == prev_sym_q + 1'b1;
  assign decision = slice(z_q);
  assign prev_decision = slice(prev_z_q);

  // Form z[n-1] v[n] and z[n] v[n-1]
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q  <= 1'b0;
      clear_q <= 1'b1;
    end else begin
      pair_q  <= pair;
      clear_q <= !enable_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair) begin
      early_q <= PRODUCT_W'(prev_z_q) * PRODUCT_W'(decision);
      late_q  <= PRODUCT_W'(z_q) * PRODUCT_W'(prev_decision);
    end
  end

  // Sum 2^length pairs
  assign term = TERM_W'(early_q) - TERM_W'(late_q);
  assign length = length_i < TIM_DD_LENGTH_W'(MIN_LENGTH) ? TIM_DD_LENGTH_W'(MIN_LENGTH) : length_i;
  assign last_pair = (pairs_t'(1) << length) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q   <= '0;
      pairs_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (clear_q) begin
        sum_q   <= '0;
        pairs_q <= '0;
      end else if (pair_q) begin
        if (pairs_q == last_pair) begin
          sum_q   <= '0;
          pairs_q <= '0;
          done_q  <= 1'b1;
        end else begin
          sum_q   <= sum_q + SUM_W'(term);
          pairs_q <= pairs_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_q && !clear_q && pairs_q == last_pair) begin
      done_sum_q <= sum_q + SUM_W'(term);
      shift_q    <= shift_i;
    end
  end

  // Scale and limit the sum
  assign shifted = done_sum_q >>> shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      out_valid_q <= done_q;
      if (done_q) begin
        if (shifted > SUM_LIMIT) out_q <= ted_t'(TED_LIMIT);
        else if (shifted < -SUM_LIMIT) out_q <= -ted_t'(TED_LIMIT);
        else out_q <= ted_t'(shifted);
      end
    end
  end

  assign dd_valid_o = out_valid_q;
  assign dd_o       = out_q;

  `QPH_ASSERT_KNOWN(a_dd_valid_known, clk_i, rst_ni, dd_valid_o)
  `QPH_ASSERT_NEVER(a_dd_range, clk_i, rst_ni, dd_valid_o && dd_o == ted_t'(1 << (TED_W - 1)))
  `QPH_ASSERT_NEVER(a_dd_spacing, clk_i, rst_ni, dd_valid_o && $past(dd_valid_o))

endmodule
