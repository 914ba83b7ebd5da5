// Receive test counters

`include "qph_assert.svh"

module qph_stats_rx
  import qph_mgmt_pkg::*;
  import qph_stats_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,       // rx datapath reset
    input logic rst_stats_ni, // management reset in this clock domain

    input prbs_step_t prbs_bits_i,
    input prbs_step_t prbs_errors_i,
    input logic       prbs_locked_i,
    input quality_t   link_quality_i,

    output rx_quality_t quality_o
);

  quality_t link_quality_q;
  logic prbs_locked_q;

  qph_mgmt_counter #(
      .INC_W(PRBS_STEP_W)
  ) u_prbs_errors (
      .clk_i     (clk_i),
      .rst_ni    (rst_stats_ni),
      .rst_src_ni(rst_ni),
      .value_i   (prbs_errors_i),
      .count_o   (quality_o.prbs_errors)
  );

  qph_mgmt_counter #(
      .INC_W(PRBS_STEP_W)
  ) u_prbs_bits (
      .clk_i     (clk_i),
      .rst_ni    (rst_stats_ni),
      .rst_src_ni(rst_ni),
      .value_i   (prbs_bits_i),
      .count_o   (quality_o.prbs_bits)
  );

  // Register the figures, which the rx reset clears asynchronously
  always_ff @(posedge clk_i or negedge rst_stats_ni) begin
    if (!rst_stats_ni) begin
      link_quality_q <= '0;
      prbs_locked_q  <= 1'b0;
    end else begin
      link_quality_q <= link_quality_i;
      prbs_locked_q  <= prbs_locked_i;
    end
  end

  assign quality_o.link_quality = link_quality_q;
  assign quality_o.prbs_locked  = prbs_locked_q;

  `QPH_ASSERT_NEVER(a_errors_bound, clk_i, rst_ni, prbs_errors_i > prbs_bits_i)

endmodule
