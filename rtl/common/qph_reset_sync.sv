// Reset synchronizer: asynchronous or synchronous assertion, synchronous release

`include "qph_assert.svh"

module qph_reset_sync #(
    parameter int unsigned STAGES      = 2,
    // 0: rst_ni asserts the output at once; 1: both edges of rst_ni pass the flops
    parameter bit          SYNC_ASSERT = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,    // asynchronous, active low
    input  logic arst_ni,   // asynchronous, asserts rst_no at once in either mode
    input  logic sw_rst_i,  // synchronous to clk_i, active high
    output logic rst_no
);

  if (STAGES < 2) begin : g_param_check
    $error("qph_reset_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] sync_q;

  logic clear_n;

  if (SYNC_ASSERT) begin : g_sync_assert
    assign clear_n = arst_ni;

    always_ff @(posedge clk_i or negedge clear_n) begin
      if (!clear_n) sync_q <= '0;
      else if (sw_rst_i) sync_q <= '0;
      else sync_q <= {sync_q[STAGES-2:0], rst_ni};
    end
  end else begin : g_async_assert
    assign clear_n = rst_ni && arst_ni;

    always_ff @(posedge clk_i or negedge clear_n) begin
      if (!clear_n) sync_q <= '0;
      else if (sw_rst_i) sync_q <= '0;
      else sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

endmodule
