// Link-quality monitor

`include "qph_assert.svh"

module qph_link_quality
  import qph_pkg::*;
  import qph_stats_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL
) (
    input logic clk_i,
    input logic rst_ni,

    // Decoder output, flags on the first point of a codeword
    input logic                                 dec_valid_i,
    input logic                                 dec_first_i,
    input logic                                 dec_fail_i,
    input logic                                 dec_ignore_i,
    input logic [qph_msd2_pkg::FIX_COUNT_W-1:0] dec_count_i,
    input logic                                 dec_blk_first_i,

    output quality_t quality_o
);

  // Scale the block sum so that the figure reads per codeword of a sub-block
  localparam int unsigned Shift = 2 + $clog2(CW_PER_SB);
  localparam int unsigned Best = 2 ** QUALITY_W - 1;

  typedef logic [QUALITY_SUM_W-1:0] sum_t;

  logic first;
  logic close;
  sum_t weight;
  logic [QUALITY_SUM_W:0] sum_add;
  sum_t sum_next;
  sum_t sum_q;
  logic started_q;
  logic ignored_q;
  logic close_q;
  sum_t closed_sum_q;
  logic closed_ignored_q;
  sum_t scaled;
  quality_t quality_q;

  if (CW_PER_SB != 2 ** $clog2(CW_PER_SB)) begin : g_param_check
    $error("qph_link_quality: CW_PER_SB must be a power of two");
  end

  assign first = dec_valid_i && dec_first_i;
  assign close = first && dec_blk_first_i;
  assign weight = dec_fail_i ? sum_t'(QUALITY_FAIL_WEIGHT) : sum_t'(dec_count_i);

  // Saturate the sum, which only a block without a first codeword can fill
  assign sum_add = {1'b0, sum_q} + {1'b0, weight};
  assign sum_next = sum_add[QUALITY_SUM_W] ? '1 : sum_add[QUALITY_SUM_W-1:0];

  // Sum the weights of the codewords of one block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q            <= '0;
      started_q        <= 1'b0;
      ignored_q        <= 1'b0;
      close_q          <= 1'b0;
      closed_sum_q     <= '0;
      closed_ignored_q <= 1'b0;
    end else begin
      close_q <= close && started_q;
      if (close) begin
        started_q        <= 1'b1;
        closed_sum_q     <= sum_q;
        closed_ignored_q <= ignored_q;
        sum_q            <= weight;
        ignored_q        <= dec_ignore_i;
      end else if (first) begin
        sum_q     <= sum_next;
        ignored_q <= ignored_q || dec_ignore_i;
      end
    end
  end

  // Turn the sum of a closed block into the figure
  assign scaled = closed_sum_q >> Shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quality_q <= '0;
    end else if (close_q) begin
      if (closed_ignored_q) quality_q <= '0;
      else if (scaled >= sum_t'(Best)) quality_q <= '0;
      else quality_q <= quality_t'(sum_t'(Best) - scaled);
    end
  end

  assign quality_o = quality_q;

  `QPH_ASSERT(a_quality_on_close, clk_i, rst_ni, !close_q |=> $stable(quality_q))
  `QPH_ASSERT_KNOWN(a_quality_known, clk_i, rst_ni, quality_q)

endmodule
