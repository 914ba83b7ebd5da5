// S2 pilot symbols from the position tag

module qph_eq_pilot
  import qph_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            sym_valid_i,
    input  sb_kind_e        kind_i,
    input  logic     [ 3:0] small_index_i,
    input  logic     [12:0] sym_i,
    output logic            active_o,
    output logic            negative_o
);

  `include "qph_assert.svh"

  localparam int unsigned ACTIVE_FIRST = GUARD_LEN;
  localparam int unsigned ACTIVE_LAST = GUARD_LEN + PILOT_LEN - 1;

  logic active;
  logic restart;
  logic [S2_LFSR_LEN-1:0] state;
  logic [S2_LFSR_LEN-1:0] state_q;

  function automatic logic [S2_LFSR_LEN-1:0] step(logic [S2_LFSR_LEN-1:0] r);
    return {r[S2_LFSR_LEN-S2_LFSR_TAP] ^ r[0], r[S2_LFSR_LEN-1:1]};
  endfunction

  // Find the active S2 symbols
  assign active = sym_valid_i && kind_i == SB_S2 && sym_i >= sym_index_t'(ACTIVE_FIRST)
      && sym_i <= sym_index_t'(ACTIVE_LAST);
  assign restart = sym_i == sym_index_t'(ACTIVE_FIRST) && small_index_i == '0;

  // Run the generator, which holds r[0] in its top bit
  assign state = restart ? S2_LFSR_SEED : state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S2_LFSR_SEED;
    end else if (active) begin
      state_q <= step(state);
    end
  end

  assign active_o   = active;
  assign negative_o = active && state[S2_LFSR_LEN-1];

  `QPH_ASSERT_KNOWN(a_active_known, clk_i, rst_ni, active)

endmodule
