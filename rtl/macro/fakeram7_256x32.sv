// Behavioural model of the fakeram7_256x32 memory macro

`include "qph_assert.svh"

module fakeram7_256x32 #(
    localparam int unsigned WORDS  = 256,
    localparam int unsigned BITS   = 32,
    localparam int unsigned ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem_q[WORDS];

  // Write or read one word, holding the output between reads
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem_q[addr_in] <= wd_in;
      else rd_out <= mem_q[addr_in];
    end
  end

  `QPH_ASSERT_KNOWN(a_access_known, clk, 1'b1, ce_in ? {we_in, addr_in} : '0)

endmodule
