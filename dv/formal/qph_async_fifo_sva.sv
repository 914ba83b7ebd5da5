// Concurrent checks of qph_async_fifo, bound into every instance

`include "qph_assert.svh"

module qph_async_fifo_sva #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned STAGES = 2
) (
    input logic             clk_wr_i,
    input logic             rst_wr_ni,
    input logic             clk_rd_i,
    input logic             rst_rd_ni,
    input logic             wr_en,
    input logic             wr_clr,
    input logic             wr_ready_o,
    input logic [WIDTH-1:0] wr_data_i,
    input logic             rd_en,
    input logic             rd_clr,
    input logic             rd_up,
    input logic             rd_valid_o,
    input logic [WIDTH-1:0] rd_data_o
);

  // Keep the words written, numbered on each side from its last clear
  // The reader clears before it reads and the writer clears only once the
  // reader is known to be down, so both number the words of a session alike.
  localparam int unsigned COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;

  logic   [WIDTH-1:0] written_q  [2**COUNT_W];
  count_t             wr_count_q;
  count_t             rd_count_q;
  count_t             held;

  always @(posedge clk_wr_i) begin
    if (wr_clr) begin
      wr_count_q <= '0;
    end else if (wr_en) begin
      written_q[wr_count_q] <= wr_data_i;
      wr_count_q <= wr_count_q + 1'b1;
    end
  end

  always @(posedge clk_rd_i) begin
    if (rd_clr) rd_count_q <= '0;
    else if (rd_en) rd_count_q <= rd_count_q + 1'b1;
  end

  assign held = wr_count_q - rd_count_q;

  // Count the edges of each side while the other side is in reset
  logic [2:0] wr_edges_q, rd_edges_q;

  always @(posedge clk_wr_i or posedge rst_rd_ni) begin
    if (rst_rd_ni) wr_edges_q <= '0;
    else if (wr_edges_q != '1) wr_edges_q <= wr_edges_q + 1'b1;
  end

  always @(posedge clk_rd_i or posedge rst_wr_ni) begin
    if (rst_wr_ni) rd_edges_q <= '0;
    else if (rd_edges_q != '1) rd_edges_q <= rd_edges_q + 1'b1;
  end

  // Every word read once, in order and unchanged, none while empty or full
  // A word written after the reader went down is lost with the flush, so the
  // fill counts only while the reader is up.
  `QPH_ASSERT(a_fifo_in_order, clk_rd_i, rst_rd_ni,
              rd_en |-> held != 0 && rd_data_o == written_q[rd_count_q])
  `QPH_ASSERT(a_fifo_not_full, clk_wr_i, rst_wr_ni, wr_en && rd_up |-> held < COUNT_W'(DEPTH))

  // Neither side takes a word once it has seen the other side's reset
  `QPH_ASSERT(a_fifo_wr_peer_reset, clk_wr_i, rst_wr_ni, wr_edges_q > 3'(STAGES) |-> !wr_ready_o)
  `QPH_ASSERT(a_fifo_rd_peer_reset, clk_rd_i, rst_rd_ni, rd_edges_q > 3'(STAGES) |-> !rd_valid_o)
  `QPH_ASSERT_NEVER(a_fifo_wr_in_reset, clk_wr_i, 1'b1, !rst_wr_ni && wr_ready_o)
  `QPH_ASSERT_NEVER(a_fifo_rd_in_reset, clk_rd_i, 1'b1, !rst_rd_ni && rd_valid_o)

endmodule

bind qph_async_fifo qph_async_fifo_sva #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_sva (
    .clk_wr_i  (clk_wr_i),
    .rst_wr_ni (rst_wr_ni),
    .clk_rd_i  (clk_rd_i),
    .rst_rd_ni (rst_rd_ni),
    .wr_en     (wr_en),
    .wr_clr    (wr_clr),
    .wr_ready_o(wr_ready_o),
    .wr_data_i (wr_data_i),
    .rd_en     (rd_en),
    .rd_clr    (rd_clr),
    .rd_up     (rd_up),
    .rd_valid_o(rd_valid_o),
    .rd_data_o (rd_data_o)
);
