// Partner pilot detector

module qph_eq_presence
  import qph_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             smp_valid_i,
    input  adc_word_t        smp_i,
    input  sb_kind_e         kind_i,
    input  logic      [12:0] sym_i,
    output logic             pilots_o
);

  `include "qph_assert.svh"

  localparam int unsigned SUM_W = ADC_W + $clog2(PILOT_LEN);
  localparam int unsigned SCALED_W = SUM_W + 2;
  localparam int unsigned FIRST_SYM = GUARD_LEN;
  localparam int unsigned LAST_SYM = GUARD_LEN + PILOT_LEN - 1;

  typedef logic [SUM_W-1:0] sum_t;

  logic counted;
  logic first;
  logic last;
  logic [ADC_W-1:0] magnitude;
  sum_t sum_d;
  sum_t sum_q;
  logic whole_q;
  sum_t reference_q;
  logic reference_valid_q;
  logic loud;
  logic pilots_q;

  // Take the active symbols of S1 and of every header sub-block
  assign counted = smp_valid_i && (kind_i == SB_S1 || kind_i == SB_PHS) &&
      sym_i >= 13'(FIRST_SYM) && sym_i <= 13'(LAST_SYM);
  assign first = sym_i == 13'(FIRST_SYM);
  assign last = sym_i == 13'(LAST_SYM);
  assign magnitude = smp_i[ADC_W-1] ? ADC_W'(-smp_i) : ADC_W'(smp_i);
  assign sum_d = (first ? '0 : sum_q) + SUM_W'(magnitude);

  // A header sub-block is loud at a quarter of the S1 magnitude sum
  assign loud = {sum_d, 2'b00} >= SCALED_W'(reference_q) && reference_valid_q && whole_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      whole_q <= 1'b0;
      reference_q <= '0;
      reference_valid_q <= 1'b0;
      pilots_q <= 1'b0;
    end else begin
      if (counted) begin
        sum_q <= sum_d;
      end

      // Note a window taken from its first symbol without a missing sample
      if (!smp_valid_i) begin
        whole_q <= 1'b0;
      end else if (counted && first) begin
        whole_q <= 1'b1;
      end

      if (counted && last && kind_i == SB_S1 && whole_q) begin
        reference_q <= sum_d;
        reference_valid_q <= 1'b1;
      end
      if (counted && last && kind_i == SB_PHS) begin
        pilots_q <= loud;
      end
    end
  end

  assign pilots_o = pilots_q;

  `QPH_ASSERT_KNOWN(a_pilots_known, clk_i, rst_ni, pilots_q)

endmodule
