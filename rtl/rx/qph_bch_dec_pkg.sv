// Level-1 BCH decoder types and GF(2^11) arithmetic

package qph_bch_dec_pkg;
  import qph_pkg::*;

  localparam int unsigned GF_ORDER = (1 << GF_M) - 1;

  // Decoder geometry
  localparam int unsigned BCH_LEN_W = $clog2(2 * BCH_T);
  localparam int unsigned BCH_CNT_W = $clog2(BCH_T + 1);
  localparam int unsigned BCH_SLOT_W = 2;
  localparam int unsigned BCH_POINT_W = $clog2(CW_POINTS);
  localparam int unsigned BCH_WORD_BITS = 2 * L1_BITS;
  localparam int unsigned BCH_CW_WORDS = BCH_N / BCH_WORD_BITS;
  localparam int unsigned BCH_BUF_SLOTS = 3;
  localparam int unsigned BCH_BUF_DEPTH = BCH_BUF_SLOTS * BCH_CW_WORDS;
  localparam int unsigned BCH_BUF_AW = $clog2(BCH_BUF_DEPTH);
  localparam int unsigned BCH_LATENCY_MAX = 700;

  // Stream position p sits at degree BCH_N-1-p, so its locator inverse is
  // alpha^(p + BCH_CHIEN_EXP)
  localparam int unsigned BCH_CHIEN_EXP = BCH_N_FULL - BCH_N + 1;

  typedef gf_t [BCH_T-1:0] bch_odd_syn_t;
  typedef gf_t [BCH_T:0] bch_poly_t;
  typedef gf_t [L1_BITS-1:0] bch_lane_t;
  typedef logic [BCH_LEN_W-1:0] bch_len_t;
  typedef logic [BCH_CNT_W-1:0] bch_count_t;
  typedef logic [BCH_POINT_W-1:0] bch_point_t;
  typedef logic [BCH_BUF_AW-1:0] bch_addr_t;

  // Images of 1, alpha, ..., alpha^10 under a GF(2)-linear map
  typedef gf_t [GF_M-1:0] gf_basis_t;

  typedef struct packed {
    cw_tag_t               tag;
    logic [BCH_SLOT_W-1:0] slot;
  } bch_meta_t;

  function automatic gf_t gf_times_alpha(gf_t value);
    return {value[GF_M-2:0], 1'b0} ^ (value[GF_M-1] ? GF_POLY[GF_M-1:0] : '0);
  endfunction

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t product = '0;
    gf_t term = a;
    for (int i = 0; i < GF_M; i++) begin
      if (b[i]) product ^= term;
      term = gf_times_alpha(term);
    end
    return product;
  endfunction

  // Power of alpha for an elaboration-time exponent
  function automatic gf_t gf_alpha_pow(int unsigned exponent);
    gf_t result = gf_t'(1);
    gf_t base = gf_t'(2);
    int unsigned rest = exponent % GF_ORDER;
    while (rest != 0) begin
      if (rest[0]) result = gf_mul(result, base);
      base = gf_mul(base, base);
      rest = rest >> 1;
    end
    return result;
  endfunction

  // Multiplication by alpha^exponent
  function automatic gf_basis_t gf_scale_basis(int unsigned exponent);
    gf_basis_t basis;
    for (int unsigned i = 0; i < GF_M; i++) basis[i] = gf_alpha_pow(exponent + i);
    return basis;
  endfunction

  // Raising to the power 2^exponent (Frobenius map)
  function automatic gf_basis_t gf_frobenius_basis(int unsigned exponent);
    gf_basis_t basis;
    for (int unsigned i = 0; i < GF_M; i++) basis[i] = gf_alpha_pow(i << exponent);
    return basis;
  endfunction

  // Constant linear map, an XOR network in hardware
  function automatic gf_t gf_apply(gf_t value, gf_basis_t basis);
    gf_t result = '0;
    for (int i = 0; i < GF_M; i++) begin
      if (value[i]) result ^= basis[i];
    end
    return result;
  endfunction

  // Weights of the bits of a point in a Horner step for S_power, bit 0 first
  function automatic bch_lane_t gf_point_weights(int unsigned power);
    bch_lane_t weights;
    for (int unsigned b = 0; b < L1_BITS; b++) begin
      weights[b] = gf_alpha_pow((L1_BITS - 1 - b) * power);
    end
    return weights;
  endfunction

endpackage
