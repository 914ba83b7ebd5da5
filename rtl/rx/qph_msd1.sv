// Level-1 detector

module qph_msd1
  import qph_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       eq_valid_i,
    input  ffe_out_t                   eq_i,
    input  rx_tag_t                    eq_tag_i,
    output logic                       hb_valid_o,
    output logic         [L1_BITS-1:0] hb_bits_o,
    output logic                       hb_first_o,
    output logic                       hb_last_o,
    output cw_tag_t                    hb_tag_o,
    output cw_slot_t                   hb_slot_o,
    output logic                       hb_cut_o,
    input  logic                       l2_rd_en_i,
    input  cw_slot_t                   l2_rd_slot_i,
    input  point_index_t               l2_rd_point_i,
    output l2_point_t                  l2_rd_data_o
);

  `include "qph_assert.svh"

  localparam int unsigned SHIFT = FFE_OUT_F - L2_COORD_F;
  localparam int unsigned INDEX_LSB = L2_COORD_F + 1;
  localparam int unsigned INDEX_MSB = L2_COORD_F + 2;
  localparam int unsigned NUM_SLOTS = 3;
  localparam point_index_t LAST_POINT = point_index_t'(CW_POINTS - 1);

  logic is_data;
  logic restart;
  logic [SSCR_LFSR_LEN-1:0] scr_state;
  logic [SSCR_LFSR_LEN-1:0] scr_q;
  logic negate;
  l2_coord_t reduced;

  logic sym_valid_q;
  logic tag_valid_q;
  l2_coord_t sym_q;
  cw_sym_t cw_sym_q;
  cw_index_t cw_q;
  sb_index_t sb_index_q;

  point_index_t point;
  logic second;
  logic have_first_q;
  l2_coord_t first_q;
  point_index_t first_point_q;
  logic pair_ok;
  logic emit;
  logic in_step;
  logic cut;
  logic live_q;
  logic open_q;
  cw_sym_t next_sym_q;
  cw_index_t open_cw_q;
  sb_index_t open_sb_q;
  logic in_order;
  cw_index_t prev_cw_q;
  sb_index_t prev_sb_q;
  point_index_t last_point_q;
  cw_slot_t next_slot_q;
  cw_slot_t cur_slot_q;
  cw_slot_t slot;

  logic hb_valid_q;
  logic hb_cut_q;
  logic [L1_BITS-1:0] hb_bits_q;
  logic hb_first_q;
  logic hb_last_q;
  cw_tag_t hb_tag_q;
  cw_slot_t hb_slot_q;
  point_index_t hb_point_q;
  l2_point_t hb_point_data_q;

  function automatic logic [SSCR_LFSR_LEN-1:0] scr_step(logic [SSCR_LFSR_LEN-1:0] r);
    return {r[SSCR_LFSR_LEN-SSCR_LFSR_TAP] ^ r[0], r[SSCR_LFSR_LEN-1:1]};
  endfunction

  function automatic logic [L1_BITS/2-1:0] gray_pair(l2_coord_t q);
    return {q[INDEX_MSB] ^ q[INDEX_LSB], q[INDEX_MSB]};
  endfunction

  // Run the symbol scrambler, whose register holds r[0] in the top bit
  assign is_data = eq_valid_i && eq_tag_i.kind == SB_DATA;
  assign restart = eq_tag_i.sb_index == '0 && eq_tag_i.cw == '0 && eq_tag_i.cw_sym == '0;
  assign scr_state = restart ? SSCR_LFSR_SEED : scr_q;
  assign negate = scr_state[SSCR_LFSR_LEN-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scr_q <= SSCR_LFSR_SEED;
    end else if (is_data) begin
      scr_q <= scr_step(scr_state);
    end
  end

  // Descramble, round and reduce modulo 32, negating as ~z + 1
  assign reduced = L2_COORD_W'(((negate ? ~eq_i : eq_i) + (negate ? FFE_OUT_W'(3) : FFE_OUT_W'(2)))
      >>> SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_valid_q <= 1'b0;
      tag_valid_q <= 1'b0;
    end else begin
      sym_valid_q <= is_data;
      tag_valid_q <= eq_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sym_q <= reduced;
    cw_sym_q <= eq_tag_i.cw_sym;
    cw_q <= eq_tag_i.cw;
    sb_index_q <= eq_tag_i.sb_index;
  end

  // Pair the coordinates
  assign point = cw_sym_q[CW_SYM_INDEX_W-1:1];
  assign second = cw_sym_q[0];
  assign pair_ok = sym_valid_q && second && have_first_q && first_point_q == point;
  assign emit = pair_ok && (point == '0 || open_q) && !cut;

  // Keep a first coordinate only for the symbol right behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_first_q <= 1'b0;
    end else begin
      have_first_q <= sym_valid_q && !second && !cut;
    end
  end

  // Find a break in block timing
  // An open codeword must get its next symbol in every cycle, and any fall of
  // the tag valid ends the stream, because the codewords after it are missing.
  assign in_step = sym_valid_q && cw_sym_q == next_sym_q && cw_q == open_cw_q
      && sb_index_q == open_sb_q;
  assign cut = (open_q && !in_step) || (live_q && !tag_valid_q)
      || (live_q && pair_ok && point == '0 && !in_order);

  // Check that a new codeword follows the previous one, so that a jump of the
  // tag between codewords is a break as well
  always_comb begin
    if (prev_cw_q != cw_index_t'(CW_PER_SB - 1)) begin
      in_order = cw_q == prev_cw_q + 1'b1 && sb_index_q == prev_sb_q;
    end else begin
      in_order = cw_q == '0
          && sb_index_q == (prev_sb_q == sb_index_t'(NUM_SUBBLOCKS - 1) ? '0 : prev_sb_q + 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_sym_q <= '0;
      open_cw_q  <= '0;
      open_sb_q  <= '0;
    end else if (sym_valid_q) begin
      next_sym_q <= cw_sym_q + 1'b1;
      open_cw_q  <= cw_q;
      open_sb_q  <= sb_index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sym_valid_q && !second) begin
      first_q <= sym_q;
      first_point_q <= point;
    end
  end

  // Follow codewords from their first point and give each the next slot
  // A cut codeword gives its slot back, so slots advance exactly as in the decoder.
  assign slot = (point == '0) ? next_slot_q : cur_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      live_q <= 1'b0;
      last_point_q <= '0;
      prev_cw_q <= '0;
      prev_sb_q <= '0;
      next_slot_q <= '0;
      cur_slot_q <= '0;
    end else if (cut) begin
      open_q <= 1'b0;
      live_q <= 1'b0;
      if (open_q) next_slot_q <= cur_slot_q;
    end else if (emit) begin
      open_q <= point != LAST_POINT;
      live_q <= 1'b1;
      last_point_q <= point;
      if (point == '0) begin
        prev_cw_q   <= cw_q;
        prev_sb_q   <= sb_index_q;
        cur_slot_q  <= next_slot_q;
        next_slot_q <= (next_slot_q == cw_slot_t'(NUM_SLOTS - 1)) ? '0 : next_slot_q + 1'b1;
      end
    end
  end

  // Slice level 1 and register the decoder stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hb_valid_q <= 1'b0;
      hb_cut_q   <= 1'b0;
    end else begin
      hb_valid_q <= emit;
      hb_cut_q   <= cut;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      hb_bits_q <= {gray_pair(sym_q), gray_pair(first_q)};
      hb_first_q <= point == '0;
      hb_last_q <= point == LAST_POINT;
      hb_tag_q.blk_first <= sb_index_q == '0 && cw_q == '0;
      hb_tag_q.cw_num <= cw_num_t'(sb_index_q) * cw_num_t'(CW_PER_SB) + cw_num_t'(cw_q);
      hb_slot_q <= slot;
      hb_point_q <= point;
      hb_point_data_q <= '{c1: sym_q, c0: first_q};
    end
  end

  assign hb_valid_o = hb_valid_q;
  assign hb_bits_o  = hb_bits_q;
  assign hb_first_o = hb_first_q;
  assign hb_last_o  = hb_last_q;
  assign hb_tag_o   = hb_tag_q;
  assign hb_slot_o  = hb_slot_q;
  assign hb_cut_o   = hb_cut_q;

  qph_msd1_l2buf u_l2buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     (hb_valid_q),
      .wr_slot_i      (hb_slot_q),
      .wr_point_i     (hb_point_q),
      .wr_point_data_i(hb_point_data_q),
      .rd_en_i        (l2_rd_en_i),
      .rd_slot_i      (l2_rd_slot_i),
      .rd_point_i     (l2_rd_point_i),
      .rd_data_o      (l2_rd_data_o)
  );

  `QPH_ASSERT_KNOWN(a_eq_valid_known, clk_i, rst_ni, eq_valid_i)
  `QPH_ASSERT(a_eq_known, clk_i, rst_ni, !eq_valid_i || !$isunknown({eq_i, eq_tag_i}))
  `QPH_ASSERT(a_cw_sym_range, clk_i, rst_ni, !is_data || eq_tag_i.cw_sym < cw_sym_t'(CW_SYMS))
  `QPH_ASSERT(a_cw_range, clk_i, rst_ni, !is_data || int'(eq_tag_i.cw) < CW_PER_SB)
  `QPH_ASSERT(a_point_order, clk_i, rst_ni, !emit || point == '0 || point == last_point_q + 1'b1)
  `QPH_ASSERT(a_pair_in_codeword, clk_i, rst_ni,
              !(sym_valid_q && second && open_q && !cut) || pair_ok)
  `QPH_ASSERT(a_hb_known, clk_i, rst_ni, !hb_valid_o || !$isunknown
              ({hb_bits_o, hb_first_o, hb_last_o, hb_tag_o, hb_slot_o}))
  `QPH_ASSERT_NEVER(a_cut_alone, clk_i, rst_ni, hb_cut_o && hb_valid_o)
  `QPH_ASSERT(a_cut_once, clk_i, rst_ni, hb_cut_o |=> !hb_cut_o)
  `QPH_COVER(c_codeword_done, clk_i, rst_ni, hb_valid_o && hb_last_o)
  `QPH_COVER(c_codeword_cut, clk_i, rst_ni, cut && open_q)

endmodule
