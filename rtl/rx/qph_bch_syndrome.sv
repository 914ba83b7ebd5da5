// Odd syndromes of the level-1 BCH code, one point a step

`include "qph_assert.svh"

module qph_bch_syndrome
  import qph_pkg::*;
  import qph_bch_dec_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic                       first_i,
    input  logic                       last_i,
    input  logic         [L1_BITS-1:0] bits_i,
    output logic                       done_o,
    output bch_odd_syn_t               syndrome_o
);

  logic done_q;

  // Horner step over the four bits of a point, element j holds S_(2j+1)
  for (genvar j = 0; j < BCH_T; j++) begin : g_odd
    localparam int unsigned POWER = 2 * j + 1;
    localparam gf_basis_t STEP_BASIS = gf_scale_basis(L1_BITS * POWER);
    localparam bch_lane_t WEIGHTS = gf_point_weights(POWER);

    gf_t acc_q;
    gf_t acc_d;

    always_comb begin
      acc_d = first_i ? '0 : gf_apply(acc_q, STEP_BASIS);
      for (int b = 0; b < L1_BITS; b++) begin
        if (bits_i[b]) acc_d ^= WEIGHTS[b];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i) acc_q <= acc_d;
    end

    assign syndrome_o[j] = acc_q;
  end

  // Flag the closed codeword for one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_i && last_i;
    end
  end

  assign done_o = done_q;

  `QPH_ASSERT_KNOWN(a_bits_known, clk_i, rst_ni, valid_i ? bits_i : '0)
  `QPH_ASSERT_NEVER(a_first_and_last, clk_i, rst_ni, valid_i && first_i && last_i)

endmodule
