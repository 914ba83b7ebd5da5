// Partner pilot detector

module qph_eq_presence
  import qph_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      smp_valid_i,
    input  adc_word_t smp_i,
    input  rx_tag_t   smp_tag_i,
    output logic      pilots_o
);

  `include "qph_assert.svh"

  localparam int unsigned SUM_W = ADC_W + $clog2(PILOT_LEN);
  localparam int unsigned SCALED_W = SUM_W + 2;
  localparam int unsigned FIRST_SYM = GUARD_LEN;
  localparam int unsigned LAST_SYM = GUARD_LEN + PILOT_LEN - 1;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [SCALED_W-1:0] scaled_t;
  typedef logic [ADC_W-1:0] magnitude_t;
  typedef logic [$bits(smp_tag_i.sym)-1:0] sym_t;

  logic counted;
  logic first;
  logic last;
  magnitude_t magnitude;
  sum_t sum_d;
  sum_t sum_q;
  logic whole_q;
  sum_t reference_q;
  logic reference_valid_q;
  logic loud;
  logic phs_loud_q;
  logic s2_loud_q;
  logic pilots_q;

  // Take the active symbols of every small sub-block
  assign counted = smp_valid_i && smp_tag_i.kind != SB_DATA &&
      smp_tag_i.sym >= sym_t'(FIRST_SYM) && smp_tag_i.sym <= sym_t'(LAST_SYM);
  assign first = smp_tag_i.sym == sym_t'(FIRST_SYM);
  assign last = smp_tag_i.sym == sym_t'(LAST_SYM);
  assign magnitude = smp_i[ADC_W-1] ? magnitude_t'(-smp_i) : magnitude_t'(smp_i);
  assign sum_d = (first ? '0 : sum_q) + SUM_W'(magnitude);

  // A header or S2 sub-block is loud at a quarter of the S1 magnitude sum
  assign loud = {sum_d, 2'b00} >= scaled_t'(reference_q) && reference_valid_q && whole_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      whole_q <= 1'b0;
      reference_q <= '0;
      reference_valid_q <= 1'b0;
      phs_loud_q <= 1'b0;
      s2_loud_q <= 1'b0;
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

      if (counted && last && smp_tag_i.kind == SB_S1 && whole_q) begin
        reference_q <= sum_d;
        reference_valid_q <= 1'b1;
      end
      // Trust a loud S2 sub-block over a quiet header when the header before
      // it was quiet too, because the partner then sends weak headers. A
      // loud header followed by a quiet one is a partner that stopped.
      if (counted && last && smp_tag_i.kind == SB_PHS) begin
        pilots_q   <= loud || (s2_loud_q && !phs_loud_q);
        phs_loud_q <= loud;
      end
      if (counted && last && smp_tag_i.kind == SB_S2) begin
        s2_loud_q <= loud;
      end
    end
  end

  assign pilots_o = pilots_q;

  `QPH_ASSERT_KNOWN(a_pilots_known, clk_i, rst_ni, pilots_q)

endmodule
