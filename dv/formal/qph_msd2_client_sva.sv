// Concurrent checks of the elastic buffer reader qph_msd2_client

`include "qph_assert.svh"

module qph_msd2_client_sva
  import qph_pkg::*;
  import qph_msd2_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              stop_i,
    input logic              rd_flushed_i,
    input logic              pop,
    input ebuf_entry_t       rd_data_i,
    input logic              running,
    input logic              cur_valid_q,
    input logic        [7:0] gmii_rxd_o,
    input logic              gmii_rx_dv_o,
    input logic              gmii_rx_er_o
);

  // Keep the good frame bytes taken and not yet sent, oldest first
  // A good byte sent must be one of them, and the bytes ahead of it are
  // dropped, as the reader hides them after a start or marks them next to a
  // lost entry. Bytes that are never sent leave the ring once it is full.
  localparam int unsigned RING = 64;
  localparam int unsigned INDEX_W = $clog2(RING);

  typedef logic [INDEX_W-1:0] index_t;

  logic   [7:0] ring_q [RING];
  index_t       head_q;
  index_t       tail_q;
  logic         good;
  logic         found;
  index_t       match;

  assign good = gmii_rx_dv_o && !gmii_rx_er_o;

  always_comb begin
    found = 1'b0;
    match = head_q;
    for (int step = 0; step < RING; step++) begin
      if (!found && index_t'(head_q + index_t'(step)) != tail_q) begin
        if (ring_q[index_t'(head_q+index_t'(step))] == gmii_rxd_o) begin
          found = 1'b1;
          match = index_t'(head_q + index_t'(step));
        end
      end else begin
        break;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else if (rd_flushed_i || stop_i) begin
      head_q <= tail_q;
    end else begin
      index_t tail, head;
      tail = tail_q;
      head = good && found ? match + 1'b1 : head_q;
      if (pop) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (rd_data_i.word.lane[lane].en && !rd_data_i.word.lane[lane].er) begin
            ring_q[tail] <= rd_data_i.word.lane[lane].data;
            tail = tail + 1'b1;
            if (tail == head) head = head + 1'b1;
          end
        end
      end
      tail_q <= tail;
      head_q <= head;
    end
  end

  // Frame data only from entries taken, in order, and never from an empty
  // window
  `QPH_ASSERT(a_client_order, clk_i, rst_ni, good |-> found)
  `QPH_ASSERT(a_client_underflow, clk_i, rst_ni,
              running && !cur_valid_q |=> !gmii_rx_dv_o || gmii_rx_er_o)

endmodule

bind qph_msd2_client qph_msd2_client_sva u_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .stop_i      (stop_i),
    .rd_flushed_i(rd_flushed_i),
    .pop         (pop),
    .rd_data_i   (rd_data_i),
    .running     (running),
    .cur_valid_q (cur_valid_q),
    .gmii_rxd_o  (gmii_rxd_o),
    .gmii_rx_dv_o(gmii_rx_dv_o),
    .gmii_rx_er_o(gmii_rx_er_o)
);
