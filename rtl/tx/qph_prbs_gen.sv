// Payload PRBS generator

`include "qph_assert.svh"

module qph_prbs_gen
  import qph_pkg::*;
  import qph_stats_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Payload from the PCS
    input logic [L1_BITS+L2_BITS-1:0] pcs_bits_i,

    // Payload to the encoder
    output logic [L1_BITS+L2_BITS-1:0] pay_bits_o,
    input  logic                       pay_take_i,
    input  logic                       pay_take7_i,
    input  logic                       pay_blk_first_i
);

  localparam int unsigned POINT_BITS = L1_BITS + L2_BITS;

  prbs_hist_t hist_q;
  prbs_hist_t hist_d;
  logic active_q;
  logic active;
  logic [POINT_BITS-1:0] prbs_bits;

  // Switch modes only at the first point of a block
  assign active = pay_take_i && pay_blk_first_i ? enable_i : active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= active;
  end

  // Show the next seven bits, first in bit 0. hist_q[k] is the bit sent k + 1
  // bits ago, so every bit of the group depends only on the history.
  always_comb begin
    for (int i = 0; i < POINT_BITS; i++) begin
      prbs_bits[i] = hist_q[PRBS_TAP-1-i] ^ hist_q[PRBS_LEN-1-i];
    end
  end

  // Step the history by the bits taken
  always_comb begin
    hist_d = hist_q;
    if (pay_take_i && active) begin
      if (pay_take7_i) begin
        hist_d = {hist_q[PRBS_LEN-1-POINT_BITS:0], 7'(0)};
        for (int i = 0; i < POINT_BITS; i++) hist_d[POINT_BITS-1-i] = prbs_bits[i];
      end else begin
        hist_d = {hist_q[PRBS_LEN-1-L2_BITS:0], 3'(0)};
        for (int i = 0; i < L2_BITS; i++) hist_d[L2_BITS-1-i] = prbs_bits[i];
      end
    end
  end

  // Start from all ones, which the register never leaves for all zeros
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hist_q <= '1;
    else hist_q <= hist_d;
  end

  assign pay_bits_o = active ? prbs_bits : pcs_bits_i;

  `QPH_ASSERT_NEVER(a_hist_zero, clk_i, rst_ni, hist_q == '0)
  `QPH_ASSERT(a_take7_with_take, clk_i, rst_ni, pay_take7_i |-> pay_take_i)

endmodule
