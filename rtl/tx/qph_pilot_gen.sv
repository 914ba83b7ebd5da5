// Pilot sequence generators

`include "qph_assert.svh"

module qph_pilot_gen (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic s1_restart_i,
    input  logic s1_step_i,
    input  logic s2_restart_i,
    input  logic s2_step_i,
    output logic s1_bit_o,
    output logic s2_bit_o
);

  import qph_pkg::*;

  // The register holds r[0] in bit 0, so the seed goes in bit-reversed
  localparam logic [S1_LFSR_LEN-1:0] S1_LOAD = {<<{S1_LFSR_SEED}};
  localparam logic [S2_LFSR_LEN-1:0] S2_LOAD = {<<{S2_LFSR_SEED}};

  logic [S1_LFSR_LEN-1:0] s1_q;
  logic [S2_LFSR_LEN-1:0] s2_q;

  // Step or restart the S1 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= S1_LOAD;
    end else if (s1_restart_i) begin
      s1_q <= S1_LOAD;
    end else if (s1_step_i) begin
      s1_q <= {s1_q[S1_LFSR_LEN-2:0], s1_q[S1_LFSR_TAP-1] ^ s1_q[S1_LFSR_LEN-1]};
    end
  end

  // Step or restart the S2 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= S2_LOAD;
    end else if (s2_restart_i) begin
      s2_q <= S2_LOAD;
    end else if (s2_step_i) begin
      s2_q <= {s2_q[S2_LFSR_LEN-2:0], s2_q[S2_LFSR_TAP-1] ^ s2_q[S2_LFSR_LEN-1]};
    end
  end

  assign s1_bit_o = s1_q[0];
  assign s2_bit_o = s2_q[0];

  `QPH_ASSERT_NEVER(a_s1_not_stuck, clk_i, rst_ni, s1_q == '0)
  `QPH_ASSERT_NEVER(a_s2_not_stuck, clk_i, rst_ni, s2_q == '0)

endmodule
