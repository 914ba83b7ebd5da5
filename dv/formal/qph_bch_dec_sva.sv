// Concurrent checks of the codeword slots of qph_bch_dec

`include "qph_assert.svh"

module qph_bch_dec_sva
  import qph_bch_dec_pkg::*;
#(
    parameter int unsigned SLOT_IDX_W = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  accept,
    input logic                  accept_last,
    input logic                  out_busy_q,
    input logic                  out_end,
    input logic [SLOT_IDX_W-1:0] write_slot_q,
    input logic [SLOT_IDX_W-1:0] read_slot_q,
    input logic                  dec_first_o
);

  // Latency from the last input point, one cycle ahead of accept_last, to the
  // first output point
  localparam int unsigned LATENCY_MAX = 700;

  // Mark the slots that hold a codeword waiting for output
  logic [BCH_BUF_SLOTS-1:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      for (int slot = 0; slot < BCH_BUF_SLOTS; slot++) begin
        if (accept_last && write_slot_q == SLOT_IDX_W'(slot)) waiting_q[slot] <= 1'b1;
        else if (out_end && read_slot_q == SLOT_IDX_W'(slot)) waiting_q[slot] <= 1'b0;
      end
    end
  end

  // Time every codeword in flight from its last input point
  // At most three wait, so a ring of four timestamps is enough.
  logic [31:0] cycle_q;
  logic [31:0] last_q    [4];
  logic [ 1:0] head_q;
  logic [ 1:0] tail_q;
  logic        in_flight;
  logic [31:0] age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (dec_first_o && in_flight) head_q <= head_q + 1'b1;
      if (accept_last) begin
        last_q[tail_q] <= cycle_q - 1'b1;
        tail_q <= tail_q + 1'b1;
      end
    end
  end

  assign in_flight = head_q != tail_q;
  assign age = cycle_q - last_q[head_q];

  // No slot written while its codeword waits, output only from a waiting
  // slot, and every codeword out within the latency budget
  `QPH_ASSERT_NEVER(a_slot_reused, clk_i, rst_ni, accept && waiting_q[write_slot_q])
  `QPH_ASSERT(a_slot_read, clk_i, rst_ni, out_busy_q |-> waiting_q[read_slot_q])
  `QPH_ASSERT(a_codeword_out, clk_i, rst_ni, in_flight |-> age <= 32'(LATENCY_MAX))
  `QPH_ASSERT(a_codeword_expected, clk_i, rst_ni, dec_first_o |-> in_flight)

endmodule

bind qph_bch_dec qph_bch_dec_sva #(
    .SLOT_IDX_W(SLOT_IDX_W)
) u_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .accept      (accept),
    .accept_last (accept_last),
    .out_busy_q  (out_busy_q),
    .out_end     (out_end),
    .write_slot_q(write_slot_q),
    .read_slot_q (read_slot_q),
    .dec_first_o (dec_first_o)
);
