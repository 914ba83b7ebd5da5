// Two-port RAM, read of the address being written returns old data

`include "qph_assert.svh"

module qph_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i
);

  if (DEPTH < 2) begin : g_param_check
    $error("qph_ram_1r1w: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) rd_data_o <= mem_q[rd_addr_i];
  end

  `QPH_ASSERT_NEVER(rd_addr_range, clk_i, 1'b1, rd_en_i && 32'(rd_addr_i) >= DEPTH)
  `QPH_ASSERT_NEVER(wr_addr_range, clk_i, 1'b1, wr_en_i && 32'(wr_addr_i) >= DEPTH)

endmodule
