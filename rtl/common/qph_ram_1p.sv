// Single-port RAM, one access per cycle, read data one cycle after the request

`include "qph_assert.svh"

module qph_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  if (DEPTH < 2) begin : g_param_check
    $error("qph_ram_1p: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) mem_q[addr_i] <= wdata_i;
      else rdata_o <= mem_q[addr_i];
    end
  end

  `QPH_ASSERT_NEVER(addr_range, clk_i, 1'b1, en_i && 32'(addr_i) >= DEPTH)

endmodule
