// Management event counter

`include "qph_assert.svh"

module qph_mgmt_counter
  import qph_mgmt_pkg::*;
#(
    parameter int unsigned INC_W = 1,
    // 0: value_i is the increment of this cycle
    // 1: value_i is the low part of a running total kept by the unit
    parameter bit FROM_TOTAL = 1'b0
) (
    input  logic               clk_i,
    input  logic               rst_ni,      // counter reset
    input  logic               rst_src_ni,  // reset of the unit that drives value_i
    input  logic   [INC_W-1:0] value_i,
    output count_t             count_o
);

  if (INC_W < 1 || INC_W >= COUNT_W) begin : g_param_check
    $error("qph_mgmt_counter: INC_W must be 1 to 31");
  end

  logic [INC_W-1:0] inc;
  logic [INC_W-1:0] inc_q;
  count_t count_q;

  // Find the increment of a running total from its low bits. The unit and
  // prev_q share a reset, so both restart from zero together.
  if (FROM_TOTAL) begin : g_total
    logic [INC_W-1:0] prev_q;

    always_ff @(posedge clk_i or negedge rst_src_ni) begin
      if (!rst_src_ni) prev_q <= '0;
      else prev_q <= value_i;
    end

    assign inc = value_i - prev_q;
  end else begin : g_event
    logic unused_rst_src;

    assign unused_rst_src = rst_src_ni;
    assign inc = value_i;
  end

  // Register the increment before the sum. The source may be cleared by an
  // asynchronous reset just before an edge, and the sum must still add a
  // settled value. At worst that one cycle is miscounted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q   <= '0;
      count_q <= '0;
    end else begin
      inc_q   <= inc;
      count_q <= count_q + COUNT_W'(inc_q);
    end
  end

  assign count_o = count_q;

  `QPH_ASSERT_KNOWN(a_increment_known, clk_i, rst_ni, inc_q)

endmodule
