// Concurrent checks of qph_cdc_handshake, bound into every instance

`include "qph_assert.svh"

module qph_cdc_handshake_sva #(
    parameter int unsigned             WIDTH       = 32,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0,
    parameter int unsigned             STAGES      = 2
) (
    input logic             clk_src_i,
    input logic             rst_src_ni,
    input logic [WIDTH-1:0] src_data_i,
    input logic             src_busy_o,
    input logic             go,
    input logic             src_clr,
    input logic             clk_dst_i,
    input logic             rst_dst_ni,
    input logic [WIDTH-1:0] dst_data_o,
    input logic             load,
    input logic [WIDTH-1:0] data_q
);

  // Follow the request in flight with a toggle on each side
  // A source clear or a destination reset drops the request. The source
  // clears only once the destination is known to be down.
  logic sent_q, done_q, flight;
  logic [WIDTH-1:0] sent_word_q, shown_q;

  always @(posedge clk_src_i) begin
    if (src_clr) begin
      sent_q <= done_q;
    end else if (go) begin
      sent_q      <= !sent_q;
      sent_word_q <= src_data_i;
    end
  end

  always @(posedge clk_dst_i or negedge rst_dst_ni) begin
    if (!rst_dst_ni) begin
      done_q  <= sent_q;
      shown_q <= RESET_VALUE;
    end else if (load) begin
      done_q  <= sent_q;
      shown_q <= sent_word_q;
    end
  end

  assign flight = sent_q != done_q;

  // Owe the destination the current word after a reset of either side, paid
  // only by a transfer that started after the reset
  logic owed_q, resent_q;
  logic [3:0] since_q;

  always @(posedge clk_dst_i or negedge rst_dst_ni or negedge rst_src_ni) begin
    if (!rst_dst_ni || !rst_src_ni) owed_q <= 1'b1;
    else if (load && resent_q) owed_q <= 1'b0;
  end

  always @(posedge clk_src_i or negedge rst_src_ni or negedge rst_dst_ni) begin
    if (!rst_src_ni || !rst_dst_ni) resent_q <= 1'b0;
    else if (go) resent_q <= owed_q;
    else if (src_clr) resent_q <= 1'b0;
  end

  always @(posedge clk_src_i or negedge rst_dst_ni) begin
    if (!rst_dst_ni) since_q <= '0;
    else if (since_q != '1) since_q <= since_q + 1'b1;
  end

  // One load for every transfer, the word sent, shown at the port
  `QPH_ASSERT(a_hs_single, clk_src_i, rst_src_ni, go |-> !flight)
  `QPH_ASSERT(a_hs_once, clk_dst_i, rst_dst_ni, load |-> flight && data_q == sent_word_q)
  `QPH_ASSERT(a_hs_shown, clk_dst_i, rst_dst_ni, dst_data_o == shown_q)

  // Once it has seen a reset, the source stays busy until it has sent again
  `QPH_ASSERT(a_hs_resend, clk_src_i, rst_src_ni, since_q > 4'(STAGES) && owed_q |-> src_busy_o)

endmodule

bind qph_cdc_handshake qph_cdc_handshake_sva #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE),
    .STAGES     (STAGES)
) u_sva (
    .clk_src_i (clk_src_i),
    .rst_src_ni(rst_src_ni),
    .src_data_i(src_data_i),
    .src_busy_o(src_busy_o),
    .go        (go),
    .src_clr   (src_clr),
    .clk_dst_i (clk_dst_i),
    .rst_dst_ni(rst_dst_ni),
    .dst_data_o(dst_data_o),
    .load      (load),
    .data_q    (data_q)
);
