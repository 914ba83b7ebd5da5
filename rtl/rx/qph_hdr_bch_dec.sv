// Header codeword decoder

`include "qph_assert.svh"

module qph_hdr_bch_dec (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    start_i,
    input  logic                    bit_valid_i,
    input  logic                    bit_i,
    output logic                    busy_o,
    output logic                    info_valid_o,
    output logic                    info_bit_o,
    output logic                    done_o,
    output logic                    ok_o,
    output qph_pkg::hdr_corrected_t corrected_o
);

  import qph_pkg::*;

  localparam int unsigned CODE_BIT_W = $clog2(HDR_CW_BITS);
  localparam int unsigned BCH_LEN = HDR_CW_BITS - 1;
  localparam logic [HDR_GF_M-1:0] POLY_LOW = HDR_GF_POLY[HDR_GF_M-1:0];

  typedef logic [HDR_GF_M-1:0] hgf_t;

  typedef enum logic [1:0] {
    StIdle,
    StReceive,
    StSetup,
    StSearch
  } dec_state_e;

  // Multiply by alpha
  function automatic hgf_t mul_alpha(hgf_t value);
    return {value[HDR_GF_M-2:0], 1'b0} ^ (value[HDR_GF_M-1] ? POLY_LOW : '0);
  endfunction

  // Multiply two field elements
  function automatic hgf_t gf_mul(hgf_t a, hgf_t b);
    hgf_t product;
    product = '0;
    for (int i = HDR_GF_M - 1; i >= 0; i--) begin
      product = mul_alpha(product) ^ (b[i] ? a : '0);
    end
    return product;
  endfunction

  dec_state_e state_q;
  logic [CODE_BIT_W-1:0] count_q;
  hgf_t syn1_q;
  hgf_t syn3_q;
  logic parity_q;
  logic [HDR_INFO_BITS-1:0] info_q;
  hgf_t term1_q;
  hgf_t term2_q;
  logic [1:0] degree_q;
  logic bad_syndrome_q;
  logic [1:0] roots_q;
  logic done_q;
  logic ok_q;
  qph_pkg::hdr_corrected_t corrected_q;

  logic take_bit;
  logic last_bit;
  logic [CODE_BIT_W-1:0] bit_index;
  hgf_t syn1_base;
  hgf_t syn3_base;
  logic parity_base;
  hgf_t syn1_sq;
  hgf_t sigma2;
  logic root;
  logic last_step;
  logic [1:0] roots_final;
  logic ok_final;

  // Accept a code bit, restarting on the first one
  assign take_bit = bit_valid_i && (start_i || state_q == StReceive);
  assign bit_index = start_i ? '0 : count_q;
  assign last_bit = take_bit && bit_index == CODE_BIT_W'(HDR_CW_BITS - 1);
  assign syn1_base = start_i ? '0 : syn1_q;
  assign syn3_base = start_i ? '0 : syn3_q;
  assign parity_base = start_i ? 1'b0 : parity_q;

  // Prepare the scaled locator terms from the syndromes
  assign syn1_sq = gf_mul(syn1_q, syn1_q);
  assign sigma2 = syn3_q ^ gf_mul(syn1_sq, syn1_q);

  // Test one position per cycle, highest degree first
  assign root = syn1_q != '0 && (syn1_q ^ term1_q ^ term2_q) == '0;
  assign last_step = count_q == CODE_BIT_W'(BCH_LEN - 1);
  assign roots_final = (root && roots_q != 2'd3) ? roots_q + 1'b1 : roots_q;
  assign ok_final = !bad_syndrome_q && roots_final == degree_q && !(parity_q && degree_q == 2'd2);

  // Receive, set up, then search
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      count_q        <= '0;
      syn1_q         <= '0;
      syn3_q         <= '0;
      parity_q       <= 1'b0;
      info_q         <= '0;
      term1_q        <= '0;
      term2_q        <= '0;
      degree_q       <= '0;
      bad_syndrome_q <= 1'b0;
      roots_q        <= '0;
      done_q         <= 1'b0;
      ok_q           <= 1'b0;
      corrected_q    <= '0;
    end else begin
      done_q <= 1'b0;
      if (take_bit) begin
        count_q  <= bit_index + 1'b1;
        parity_q <= parity_base ^ bit_i;
        if (bit_index < CODE_BIT_W'(BCH_LEN)) begin
          syn1_q <= mul_alpha(syn1_base) ^ {{(HDR_GF_M - 1) {1'b0}}, bit_i};
          syn3_q <= mul_alpha(mul_alpha(mul_alpha(syn3_base))) ^ {{(HDR_GF_M - 1) {1'b0}}, bit_i};
        end
        if (bit_index < CODE_BIT_W'(HDR_INFO_BITS)) begin
          info_q <= {bit_i, info_q[HDR_INFO_BITS-1:1]};
        end
        state_q <= last_bit ? StSetup : StReceive;
      end else if (clear_i) begin
        state_q <= StIdle;
      end else if (state_q == StSetup) begin
        term1_q        <= mul_alpha(syn1_sq);
        term2_q        <= mul_alpha(mul_alpha(sigma2));
        bad_syndrome_q <= syn1_q == '0 && syn3_q != '0;
        degree_q       <= (syn1_q == '0) ? 2'd0 : (sigma2 == '0) ? 2'd1 : 2'd2;
        roots_q        <= '0;
        count_q        <= '0;
        state_q        <= StSearch;
      end else if (state_q == StSearch) begin
        term1_q <= mul_alpha(term1_q);
        term2_q <= mul_alpha(mul_alpha(term2_q));
        roots_q <= roots_final;
        count_q <= count_q + 1'b1;
        if (count_q < CODE_BIT_W'(HDR_INFO_BITS)) begin
          info_q <= {1'b0, info_q[HDR_INFO_BITS-1:1]};
        end
        if (last_step) begin
          state_q     <= StIdle;
          done_q      <= 1'b1;
          ok_q        <= ok_final;
          corrected_q <= degree_q + {1'b0, parity_q != degree_q[0]};
        end
      end
    end
  end

  assign busy_o = state_q != StIdle;
  assign info_valid_o = state_q == StSearch && count_q < CODE_BIT_W'(HDR_INFO_BITS);
  assign info_bit_o = info_q[0] ^ root;
  assign done_o = done_q;
  assign ok_o = ok_q;
  assign corrected_o = corrected_q;

  `QPH_ASSERT_NEVER(a_bit_while_searching, clk_i, rst_ni,
                    bit_valid_i && !start_i && (state_q == StSetup || state_q == StSearch))
  `QPH_ASSERT_NEVER(a_bit_while_cleared, clk_i, rst_ni, clear_i && bit_valid_i && !start_i)
  `QPH_ASSERT_NEVER(a_too_many_corrections, clk_i, rst_ni, done_q && ok_q && corrected_q == 2'd3)
  `QPH_ASSERT_KNOWN(a_info_known, clk_i, rst_ni, info_valid_o ? info_bit_o : 1'b0)

endmodule
