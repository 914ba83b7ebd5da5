// Behavioural model of the fakeregfile_64x64 register file macro

`include "qph_assert.svh"

module fakeregfile_64x64 #(
    localparam int unsigned WORDS  = 64,
    localparam int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = 6
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem_q[WORDS];

  // Write the bits set in the mask
  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read the word as it was before this edge, holding the output between reads
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_q[raddr_in];
  end

  `QPH_ASSERT_KNOWN(a_read_known, rclk, 1'b1, ren_in ? raddr_in : '0)
  `QPH_ASSERT_KNOWN(a_write_known, wclk, 1'b1, wen_in ? {waddr_in, wmask_in} : '0)

endmodule
