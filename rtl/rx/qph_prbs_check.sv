// Payload PRBS checker

`include "qph_assert.svh"

module qph_prbs_check
  import qph_pkg::*;
  import qph_stats_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Merged payload bits of one point, first in bit 0
    input logic                       chunk_valid_i,
    input logic [L1_BITS+L2_BITS-1:0] chunk_bits_i,
    input logic                       chunk_long_i,

    // Checked bits and errors of each cycle
    output prbs_step_t bits_o,
    output prbs_step_t errors_o,
    output logic       locked_o
);

  localparam int unsigned POINT_BITS = L1_BITS + L2_BITS;
  localparam int unsigned FILL_W = $clog2(PRBS_LEN + 1);

  prbs_hist_t hist_q;
  prbs_hist_t hist_d;
  logic [FILL_W-1:0] fill_q;
  logic [POINT_BITS-1:0] predict;
  logic [POINT_BITS-1:0] mask;
  logic [POINT_BITS-1:0] mismatch_q;
  prbs_step_t bits_q;
  prbs_step_t errors_q;
  prbs_step_t bits_delay_q;
  logic [FILL_W-1:0] fill_next;
  logic check;

  // Predict each bit from the bits received before it
  always_comb begin
    for (int i = 0; i < POINT_BITS; i++) begin
      predict[i] = hist_q[PRBS_TAP-1-i] ^ hist_q[PRBS_LEN-1-i];
    end
  end

  assign mask  = chunk_long_i ? {POINT_BITS{1'b1}} : POINT_BITS'({L2_BITS{1'b1}});
  assign check = enable_i && chunk_valid_i && fill_q == FILL_W'(PRBS_LEN);

  // Shift the received bits in, newest at index 0
  always_comb begin
    hist_d = hist_q;
    if (chunk_long_i) begin
      hist_d = {hist_q[PRBS_LEN-1-POINT_BITS:0], 7'(0)};
      for (int i = 0; i < POINT_BITS; i++) hist_d[POINT_BITS-1-i] = chunk_bits_i[i];
    end else begin
      hist_d = {hist_q[PRBS_LEN-1-L2_BITS:0], 3'(0)};
      for (int i = 0; i < L2_BITS; i++) hist_d[L2_BITS-1-i] = chunk_bits_i[i];
    end
  end

  assign fill_next = fill_q + FILL_W'(chunk_long_i ? POINT_BITS : L2_BITS) >= FILL_W'(PRBS_LEN) ?
      FILL_W'(PRBS_LEN) : fill_q + FILL_W'(chunk_long_i ? POINT_BITS : L2_BITS);

  // Fill the history before checking, and refill after a disable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
      fill_q <= '0;
    end else if (!enable_i) begin
      fill_q <= '0;
    end else if (chunk_valid_i) begin
      hist_q <= hist_d;
      if (fill_q != FILL_W'(PRBS_LEN)) fill_q <= fill_next;
    end
  end

  // Register the mismatches, then count them, and delay the bit count to match
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_q <= '0;
      bits_q     <= '0;
    end else begin
      mismatch_q <= check ? (chunk_bits_i ^ predict) & mask : '0;
      bits_q     <= check ? prbs_step_t'(chunk_long_i ? POINT_BITS : L2_BITS) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errors_q     <= '0;
      bits_delay_q <= '0;
    end else begin
      errors_q     <= prbs_step_t'($countones(mismatch_q));
      bits_delay_q <= bits_q;
    end
  end

  assign bits_o   = bits_delay_q;
  assign errors_o = errors_q;
  assign locked_o = fill_q == FILL_W'(PRBS_LEN);

  `QPH_ASSERT(a_unlock_on_disable, clk_i, rst_ni, !enable_i |=> fill_q == '0)
  `QPH_ASSERT_NEVER(a_errors_bound, clk_i, rst_ni, errors_q > bits_delay_q)

endmodule
