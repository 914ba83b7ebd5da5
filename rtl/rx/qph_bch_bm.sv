// Inversionless Berlekamp-Massey for the binary BCH code

`include "qph_assert.svh"

module qph_bch_bm
  import qph_pkg::*;
  import qph_bch_dec_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         start_i,
    input  bch_odd_syn_t syndrome_i,
    output logic         done_o,
    output bch_poly_t    lambda_o,
    output bch_len_t     length_o
);

  localparam int unsigned QUEUE_LEN = 2 * BCH_T - 2;
  localparam int unsigned ITER_W = $clog2(BCH_T);

  typedef enum logic [1:0] {
    PH_PRODUCT,
    PH_DELTA,
    PH_UPDATE
  } phase_e;

  typedef gf_t [QUEUE_LEN-1:0] queue_t;

  function automatic int unsigned odd_part(int unsigned value);
    int unsigned rest = value;
    while (rest[0] == 1'b0) rest = rest >> 1;
    return rest;
  endfunction

  function automatic int unsigned two_exponent(int unsigned value);
    int unsigned rest = value;
    int unsigned exponent = 0;
    while (rest[0] == 1'b0) begin
      rest = rest >> 1;
      exponent++;
    end
    return exponent;
  endfunction

  logic                   busy_q;
  logic                   done_q;
  phase_e                 phase_q;
  logic      [ITER_W-1:0] iter_q;
  bch_len_t               len_q;
  logic                   jump;

  bch_poly_t              window_q;
  queue_t                 queue_q;
  queue_t                 queue_load;
  bch_poly_t              lambda_q;
  bch_poly_t              shifted_q;
  bch_poly_t              product_q;
  gf_t                    gamma_q;
  gf_t                    delta_q;
  gf_t                    delta_d;
  bch_poly_t              mul_out;

  // Queue S_2 to S_55, the even ones by squaring
  for (genvar m = 0; m < QUEUE_LEN; m++) begin : g_queue_load
    localparam int unsigned INDEX = m + 2;
    localparam int unsigned ODD = odd_part(INDEX);
    localparam int unsigned SHIFT = two_exponent(INDEX);

    if (SHIFT == 0) begin : g_odd
      assign queue_load[m] = syndrome_i[(ODD-1)/2];
    end else begin : g_even
      localparam gf_basis_t FROBENIUS = gf_frobenius_basis(SHIFT);
      assign queue_load[m] = gf_apply(syndrome_i[(ODD-1)/2], FROBENIUS);
    end
  end

  // Share one multiplier per coefficient over the three phases
  for (genvar i = 0; i <= BCH_T; i++) begin : g_mul
    gf_t operand_a;
    gf_t operand_b;

    always_comb begin
      case (phase_q)
        PH_PRODUCT: begin
          operand_a = lambda_q[i];
          operand_b = window_q[i];
        end
        PH_DELTA: begin
          operand_a = lambda_q[i];
          operand_b = gamma_q;
        end
        default: begin
          operand_a = shifted_q[i];
          operand_b = delta_q;
        end
      endcase
    end

    assign mul_out[i] = gf_mul(operand_a, operand_b);
  end

  // Sum the discrepancy terms
  always_comb begin
    delta_d = '0;
    for (int i = 0; i <= BCH_T; i++) delta_d ^= product_q[i];
  end

  assign jump = (delta_q != '0) && (BCH_LEN_W'(iter_q) >= len_q);

  // Run products, discrepancy and update in turn
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      window_q    <= '0;
      window_q[0] <= syndrome_i[0];
      queue_q     <= queue_load;
      lambda_q    <= bch_poly_t'(1);
      shifted_q   <= bch_poly_t'(1) << GF_M;
      gamma_q     <= gf_t'(1);
    end else if (busy_q) begin
      case (phase_q)
        PH_PRODUCT: product_q <= mul_out;
        PH_DELTA: begin
          delta_q   <= delta_d;
          product_q <= mul_out;
        end
        default: begin
          lambda_q <= product_q ^ mul_out;
          if (jump) begin
            shifted_q <= lambda_q << (2 * GF_M);
            gamma_q   <= delta_q;
          end else begin
            shifted_q <= shifted_q << (2 * GF_M);
          end
          window_q <= {window_q[BCH_T-2:0], queue_q[0], queue_q[1]};
          queue_q  <= queue_q >> (2 * GF_M);
        end
      endcase
    end
  end

  // Step the phase, iteration and register length
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      phase_q <= PH_PRODUCT;
      iter_q  <= '0;
      len_q   <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        phase_q <= PH_PRODUCT;
        iter_q  <= '0;
        len_q   <= '0;
      end else if (busy_q) begin
        case (phase_q)
          PH_PRODUCT: phase_q <= PH_DELTA;
          PH_DELTA:   phase_q <= PH_UPDATE;
          default: begin
            phase_q <= PH_PRODUCT;
            iter_q  <= iter_q + 1'b1;
            if (jump) len_q <= {iter_q, 1'b1} - len_q;
            if (iter_q == ITER_W'(BCH_T - 1)) begin
              busy_q <= 1'b0;
              done_q <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign done_o   = done_q;
  assign lambda_o = lambda_q;
  assign length_o = len_q;

  `QPH_ASSERT_NEVER(a_start_while_busy, clk_i, rst_ni, start_i && busy_q)
  `QPH_ASSERT_NEVER(a_phase_legal, clk_i, rst_ni, phase_q == phase_e'(2'd3))
  `QPH_ASSERT(a_lambda_constant_term, clk_i, rst_ni, !done_q || lambda_q[0] != '0)

endmodule
