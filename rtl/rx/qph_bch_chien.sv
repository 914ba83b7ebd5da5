// Chien search over the 1976 codeword positions, four a cycle

`include "qph_assert.svh"

module qph_bch_chien
  import qph_pkg::*;
  import qph_bch_dec_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  bch_poly_t                lambda_i,
    input  bch_len_t                 length_i,
    output logic                     valid_o,
    output logic       [L1_BITS-1:0] mask_o,
    output logic                     done_o,
    output logic                     fail_o,
    output bch_count_t               count_o
);

  localparam bch_count_t COUNT_MAX = '1;

  typedef bch_lane_t [BCH_T:0] term_lanes_t;

  logic                      busy_q;
  bch_point_t                group_q;
  logic                      sum_valid_q;
  logic                      sum_last_q;
  logic                      done_q;
  bch_len_t                  len_q;
  bch_count_t                roots_q;
  bch_count_t                roots_d;

  bch_poly_t                 term_q;
  bch_poly_t                 term_start;
  bch_poly_t                 term_step;
  term_lanes_t               term_lanes;
  bch_lane_t                 sum_q;
  bch_lane_t                 sum_d;
  logic        [L1_BITS-1:0] zero;

  // Scale the coefficients to the first position of each group
  for (genvar i = 0; i <= BCH_T; i++) begin : g_term
    localparam gf_basis_t START_BASIS = gf_scale_basis(i * BCH_CHIEN_EXP);
    localparam gf_basis_t STEP_BASIS = gf_scale_basis(i * L1_BITS);

    assign term_start[i] = gf_apply(lambda_i[i], START_BASIS);
    assign term_step[i]  = gf_apply(term_q[i], STEP_BASIS);

    for (genvar j = 0; j < L1_BITS; j++) begin : g_lane
      localparam gf_basis_t LANE_BASIS = gf_scale_basis(i * j);
      assign term_lanes[i][j] = gf_apply(term_q[i], LANE_BASIS);
    end
  end

  // Evaluate lambda at the four positions of the group
  always_comb begin
    sum_d = '0;
    for (int i = 0; i <= BCH_T; i++) sum_d ^= term_lanes[i];
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      term_q <= term_start;
      len_q  <= length_i;
    end else if (busy_q) begin
      term_q <= term_step;
      sum_q  <= sum_d;
    end
  end

  // Flag the roots
  for (genvar j = 0; j < L1_BITS; j++) begin : g_zero
    assign zero[j] = sum_q[j] == '0;
  end

  always_comb begin
    roots_d = roots_q;
    for (int j = 0; j < L1_BITS; j++) begin
      if (zero[j] && roots_d != COUNT_MAX) roots_d = roots_d + 1'b1;
    end
  end

  // Count groups and roots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      group_q     <= '0;
      sum_valid_q <= 1'b0;
      sum_last_q  <= 1'b0;
      done_q      <= 1'b0;
      roots_q     <= '0;
    end else begin
      sum_valid_q <= busy_q;
      sum_last_q  <= busy_q && group_q == BCH_POINT_W'(CW_POINTS - 1);
      done_q      <= sum_valid_q && sum_last_q;
      if (start_i) begin
        busy_q  <= 1'b1;
        group_q <= '0;
        roots_q <= '0;
      end else begin
        if (busy_q) begin
          group_q <= group_q + 1'b1;
          if (group_q == BCH_POINT_W'(CW_POINTS - 1)) busy_q <= 1'b0;
        end
        if (sum_valid_q) roots_q <= roots_d;
      end
    end
  end

  // Fail on a register length above t or any missing root
  assign fail_o  = len_q > BCH_LEN_W'(BCH_T) || BCH_LEN_W'(roots_q) != len_q;
  assign count_o = fail_o ? '0 : roots_q;
  assign valid_o = sum_valid_q;
  assign mask_o  = zero;
  assign done_o  = done_q;

  `QPH_ASSERT_NEVER(a_start_while_busy, clk_i, rst_ni, start_i && (busy_q || sum_valid_q))
  `QPH_ASSERT(a_count_bound, clk_i, rst_ni, !done_q || count_o <= bch_count_t'(BCH_T))

endmodule
