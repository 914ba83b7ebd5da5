// Receive position counter

`include "qph_assert.svh"

module qph_acq_tag
  import qph_pkg::*;
  import qph_acq_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    load_i,
    input  lag_t    lag_i,
    output rx_tag_t tag_o,
    output pos_t    pos_next_o
);

  localparam int unsigned BLOCK_LEN = block_len(CW_PER_SB);
  localparam int unsigned DATA_LEN = data_sb_len(CW_PER_SB);
  localparam int unsigned SYM_W = $bits(tag_o.sym);
  localparam int unsigned SB_W = $bits(tag_o.sb_index);
  localparam int unsigned SMALL_W = $bits(tag_o.small_index);
  localparam int unsigned CW_SYM_W = $bits(tag_o.cw_sym);

  rx_tag_t tag_q;
  rx_tag_t tag_next;
  rx_tag_t tag_load;
  pos_t pos_q;
  pos_t pos_next;
  logic [SB_W-1:0] sb_next;

  // Tag of the sample that carries the main cursor of the last S1 symbol
  always_comb begin
    tag_load      = '0;
    tag_load.kind = SB_S1;
    tag_load.sym  = SYM_W'(S1_LAST_SYM) + SYM_W'(lag_i);
  end

  // Step through the block schedule
  assign sb_next = tag_q.sb_index == SB_W'(NUM_SUBBLOCKS - 1) ? '0 : tag_q.sb_index + 1'b1;

  always_comb begin
    tag_next = tag_q;
    tag_next.blk_start = 1'b0;
    if (tag_q.kind != SB_DATA) begin
      if (tag_q.sym == SYM_W'(SMALL_LEN - 1)) begin
        tag_next.kind        = SB_DATA;
        tag_next.small_index = '0;
        tag_next.sym         = '0;
        tag_next.cw          = '0;
        tag_next.cw_sym      = '0;
      end else begin
        tag_next.sym = tag_q.sym + 1'b1;
      end
    end else if (tag_q.sym == SYM_W'(DATA_LEN - 1)) begin
      tag_next.sb_index = sb_next;
      tag_next.sym      = '0;
      tag_next.cw       = '0;
      tag_next.cw_sym   = '0;
      if (sb_next == '0) begin
        tag_next.blk_start   = 1'b1;
        tag_next.kind        = SB_S1;
        tag_next.small_index = '0;
      end else if (sb_next[0]) begin
        tag_next.kind        = SB_PHS;
        tag_next.small_index = SMALL_W'(sb_next >> 1);
      end else begin
        tag_next.kind        = SB_S2;
        tag_next.small_index = SMALL_W'((sb_next >> 1) - 1'b1);
      end
    end else begin
      tag_next.sym = tag_q.sym + 1'b1;
      if (tag_q.cw_sym == CW_SYM_W'(CW_SYMS - 1)) begin
        tag_next.cw     = tag_q.cw + 1'b1;
        tag_next.cw_sym = '0;
      end else begin
        tag_next.cw_sym = tag_q.cw_sym + 1'b1;
      end
    end
  end

  assign pos_next = pos_q == POS_W'(BLOCK_LEN - 1) ? '0 : pos_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q           <= '0;
      tag_q.blk_start <= 1'b1;
      pos_q           <= '0;
    end else if (load_i) begin
      tag_q <= tag_load;
      pos_q <= POS_W'(tag_load.sym);
    end else begin
      tag_q <= tag_next;
      pos_q <= pos_next;
    end
  end

  assign tag_o      = tag_q;
  assign pos_next_o = pos_next;

  if (BLOCK_LEN >= 2 ** POS_W || DATA_LEN >= 2 ** SYM_W) begin : g_width_check
    $error("qph_acq_tag: CW_PER_SB too large for the position fields");
  end

  `QPH_ASSERT_NEVER(a_small_sym_range, clk_i, rst_ni,
                    tag_q.kind != SB_DATA && tag_q.sym >= SYM_W'(SMALL_LEN))
  `QPH_ASSERT_NEVER(a_data_sym_range, clk_i, rst_ni,
                    tag_q.kind == SB_DATA && tag_q.sym >= SYM_W'(DATA_LEN))
  `QPH_ASSERT_NEVER(a_cw_range, clk_i, rst_ni,
                    32'(tag_q.cw) >= CW_PER_SB || tag_q.cw_sym >= CW_SYM_W'(CW_SYMS))
  `QPH_ASSERT(a_blk_start_place, clk_i, rst_ni, tag_q.blk_start == (pos_q == '0))
  `QPH_ASSERT(a_sb_step, clk_i, rst_ni, tag_q.sb_index == $past(tag_q.sb_index)
              || tag_q.sym == '0 || $past(load_i))
  `QPH_ASSERT(a_kind_place, clk_i, rst_ni,
              (tag_q.kind == SB_S1) == (tag_q.sb_index == '0 && tag_q.kind != SB_DATA))

endmodule
