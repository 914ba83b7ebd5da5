// MLCC encoder

`include "qph_assert.svh"

module qph_mlcc_enc
  import qph_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           req_valid_i,
    input  tx_req_t                        req_i,
    input  logic     [L1_BITS+L2_BITS-1:0] pay_bits_i,
    output logic                           pay_take_o,
    output logic                           pay_take7_o,
    output logic                           pay_blk_first_o,
    output logic                           pay_sb_first_o,
    output logic                           sym_valid_o,
    output pam_sym_t                       sym_o,
    output tx_req_t                        sym_req_o
);

  localparam int unsigned POINT_BITS = L1_BITS + L2_BITS;
  localparam int unsigned SYM_W = $bits(req_i.cw_sym);
  localparam int unsigned CW_W = $bits(req_i.cw);
  localparam logic [SYM_W-1:0] PARITY_SYM = SYM_W'(2 * INFO_POINTS);
  localparam logic [SYM_W-1:0] LAST_SYM = SYM_W'(CW_SYMS - 1);
  localparam logic [SYM_W-1:0] LAST_POINT_SYM = SYM_W'(CW_SYMS - 2);

  // Cycles from a request to the registered point
  localparam int unsigned MAP_LAT = 2;
  localparam int unsigned SYM_DELAY = ENC_LAT - MAP_LAT;

  if (ENC_LAT <= MAP_LAT) begin : g_lat_check
    $error("ENC_LAT is shorter than the encoder pipeline");
  end

  // Gray pair to a level-1 coordinate
  function automatic pam_sym_t level1_coord(logic g1, logic g0);
    logic [1:0] index;
    index = {g1, g1 ^ g0};
    return pam_sym_t'(2 * int'(index) - 3);
  endfunction

  // Lattice index to a level-2 coordinate
  function automatic pam_sym_t level2_coord(logic [1:0] index);
    return pam_sym_t'(8 * int'(index) - 12);
  endfunction

  logic                      point_start;
  logic                      info_point;
  logic                      point_valid_q;
  logic                      point_first_q;
  logic                      point_info_q;
  logic     [POINT_BITS-1:0] bits_q;
  logic     [   L1_BITS-1:0] parity_bits;
  logic     [   L1_BITS-1:0] level1;
  logic     [   L2_BITS-1:0] level2;
  logic     [           1:0] level2_x;
  logic     [           1:0] level2_y;
  pam_sym_t                  coord_d       [        2];
  pam_sym_t                  coord_q       [        2];
  logic                      valid_pipe_q  [  ENC_LAT];
  tx_req_t                   req_pipe_q    [  ENC_LAT];
  pam_sym_t                  sym_pipe_q    [SYM_DELAY];

  // Take the bits of a point with its first coordinate
  assign point_start = req_valid_i && !req_i.cw_sym[0];
  assign info_point = req_i.cw_sym < PARITY_SYM;
  assign pay_take_o = point_start;
  assign pay_take7_o = point_start && info_point;
  assign pay_blk_first_o = point_start && req_i.blk_first;
  assign pay_sb_first_o = point_start && req_i.sb_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_q <= 1'b0;
      point_first_q <= 1'b0;
      point_info_q  <= 1'b0;
    end else begin
      point_valid_q <= point_start;
      if (point_start) begin
        point_first_q <= req_i.cw_sym == '0;
        point_info_q  <= info_point;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_start) begin
      bits_q <= pay_bits_i;
    end
  end

  // Encode level 1
  qph_bch_enc u_bch_enc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (point_valid_q),
      .first_i (point_first_q),
      .parity_i(!point_info_q),
      .msg_i   (bits_q[L1_BITS-1:0]),
      .parity_o(parity_bits)
  );

  // Split the levels
  assign level1 = point_info_q ? bits_q[L1_BITS-1:0] : parity_bits;
  assign level2 = point_info_q ? bits_q[POINT_BITS-1:L1_BITS] : bits_q[L2_BITS-1:0];

  // Map to the checkerboard index pair
  assign level2_x = {level2[0], level2[0] ^ level2[1]};
  assign level2_y = {level2[2], level2_x[0]};

  // Add the coset point
  assign coord_d[0] = level1_coord(level1[0], level1[1]) + level2_coord(level2_x);
  assign coord_d[1] = level1_coord(level1[2], level1[3]) + level2_coord(level2_y);

  always_ff @(posedge clk_i) begin
    if (point_valid_q) begin
      coord_q <= coord_d;
    end
  end

  // Delay the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '{default: 1'b0};
    end else begin
      valid_pipe_q[0] <= req_valid_i;
      for (int stage = 1; stage < ENC_LAT; stage++) begin
        valid_pipe_q[stage] <= valid_pipe_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    req_pipe_q[0] <= req_i;
    for (int stage = 1; stage < ENC_LAT; stage++) begin
      req_pipe_q[stage] <= req_pipe_q[stage-1];
    end
  end

  // Interleave the coordinates
  always_ff @(posedge clk_i) begin
    sym_pipe_q[0] <= req_pipe_q[MAP_LAT-1].cw_sym[0] ? coord_q[1] : coord_q[0];
    for (int stage = 1; stage < SYM_DELAY; stage++) begin
      sym_pipe_q[stage] <= sym_pipe_q[stage-1];
    end
  end

  assign sym_valid_o = valid_pipe_q[ENC_LAT-1];
  assign sym_req_o = req_pipe_q[ENC_LAT-1];
  assign sym_o = sym_pipe_q[SYM_DELAY-1];

  // Request protocol and latency
  `QPH_ASSERT(a_latency, clk_i, rst_ni, req_valid_i |-> ##ENC_LAT sym_valid_o)
  `QPH_ASSERT(a_latency_idle, clk_i, rst_ni, !req_valid_i |-> ##ENC_LAT !sym_valid_o)
  `QPH_ASSERT(a_req_passed, clk_i, rst_ni, sym_valid_o |-> sym_req_o == $past(req_i, ENC_LAT))
  `QPH_ASSERT(a_cw_sym_range, clk_i, rst_ni, req_valid_i |-> req_i.cw_sym <= LAST_SYM)
  `QPH_ASSERT(a_cw_start, clk_i, rst_ni, req_valid_i && req_i.cw_sym != '0 |-> $past(req_valid_i))
  `QPH_ASSERT(a_first_flags, clk_i, rst_ni,
              req_valid_i && (req_i.blk_first || req_i.sb_first) |-> req_i.cw_sym == '0)
  `QPH_ASSERT_KNOWN(a_bits_known, clk_i, rst_ni, point_start ? pay_bits_i : '0)
  `QPH_ASSERT_KNOWN(a_req_known, clk_i, rst_ni, req_valid_i ? req_i : '0)
  `QPH_ASSERT_KNOWN(a_sym_known, clk_i, rst_ni, sym_valid_o ? sym_o : '0)

`ifndef SYNTHESIS
  localparam int unsigned TAKEN_W = $clog2(CW_PAYLOAD_BITS + 1);
  localparam logic [TAKEN_W-1:0] CW_BITS = TAKEN_W'(CW_PAYLOAD_BITS);

  logic [  SYM_W-1:0] cw_sym_prev_q;
  logic [   CW_W-1:0] cw_prev_q;
  logic               cw_next;
  logic [TAKEN_W-1:0] taken_q;
  logic [TAKEN_W-1:0] taken_d;

  // Check that a request follows its predecessor
  always_ff @(posedge clk_i) begin
    cw_sym_prev_q <= req_i.cw_sym;
    cw_prev_q <= req_i.cw;
  end

  assign cw_next = req_valid_i && req_i.cw_sym == cw_sym_prev_q + 1'b1 && req_i.cw == cw_prev_q;

  // Count the payload bits of each codeword
  assign taken_d = (req_i.cw_sym == '0 ? '0 : taken_q)
                 + (pay_take7_o ? TAKEN_W'(POINT_BITS) : TAKEN_W'(L2_BITS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (point_start) begin
      taken_q <= taken_d;
    end
  end

  `QPH_ASSERT(a_cw_continue, clk_i, rst_ni, req_valid_i && req_i.cw_sym != LAST_SYM |=> cw_next)
  `QPH_ASSERT(a_cw_bits, clk_i, rst_ni,
              point_start && req_i.cw_sym == LAST_POINT_SYM |-> taken_d == CW_BITS)
`endif

endmodule
