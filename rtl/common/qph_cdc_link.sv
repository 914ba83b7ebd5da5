// Reset rendezvous of a crossing

`include "qph_assert.svh"

module qph_cdc_link #(
    parameter int unsigned STAGES = 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  qph_pkg::cdc_state_t peer_state_i,  // peer's state_o, peer clock
    input  qph_pkg::cdc_state_t peer_seen_i,   // peer's seen_o, peer clock
    output qph_pkg::cdc_state_t state_o,
    output qph_pkg::cdc_state_t seen_o,
    output logic                up_o,
    output logic                clr_o
);

  import qph_pkg::*;

  // Gray sequence, so the peer never sees a false READY in a transition
  localparam cdc_state_t ST_RESET = 2'b00;
  localparam cdc_state_t ST_ARMED = 2'b01;
  localparam cdc_state_t ST_READY = 2'b11;

  cdc_state_t state_q;
  cdc_state_t seen;
  cdc_state_t echo;

  // seen: the peer's state; echo: the peer's view of our state. The echo
  // resets to READY so that after a reset only a fresh sample can advance us.
  for (genvar i = 0; i < $bits(cdc_state_t); i++) begin : g_sync
    qph_sync #(
        .STAGES     (STAGES),
        .RESET_VALUE(1'b0)
    ) u_seen (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (peer_state_i[i]),
        .q_o   (seen[i])
    );
    qph_sync #(
        .STAGES     (STAGES),
        .RESET_VALUE(1'b1)
    ) u_echo (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (peer_seen_i[i]),
        .q_o   (echo[i])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= ST_RESET;
    else if (state_q == ST_RESET && echo == ST_RESET) state_q <= ST_ARMED;
    else if (state_q == ST_ARMED && echo == ST_ARMED) state_q <= ST_READY;
  end

  assign state_o = state_q;
  assign seen_o  = seen;
  assign up_o    = state_q == ST_READY && seen == ST_READY && echo == ST_READY;
  assign clr_o   = state_q == ST_ARMED || (state_q == ST_READY && !up_o);

  `QPH_ASSERT(a_state_legal, clk_i, rst_ni, state_q != cdc_state_t'(2'b10))

endmodule
