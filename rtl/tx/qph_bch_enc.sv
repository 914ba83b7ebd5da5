// Level-1 BCH encoder, four bits a step

`include "qph_assert.svh"

module qph_bch_enc
  import qph_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic               first_i,
    input  logic               parity_i,
    input  logic [L1_BITS-1:0] msg_i,
    output logic [L1_BITS-1:0] parity_o
);

  localparam logic [BCH_PARITY-1:0] GEN_LOW = BCH_GEN[BCH_PARITY-1:0];

  logic [BCH_PARITY-1:0] rem_q;
  logic [BCH_PARITY-1:0] rem_d;

  // Divide by g(x) or shift the remainder out
  always_comb begin
    logic feedback;
    feedback = 1'b0;
    rem_d = first_i ? '0 : rem_q;
    if (parity_i) begin
      rem_d = rem_q << L1_BITS;
    end else begin
      for (int step = 0; step < L1_BITS; step++) begin
        feedback = msg_i[step] ^ rem_d[BCH_PARITY-1];
        rem_d = {rem_d[BCH_PARITY-2:0], 1'b0} ^ ({BCH_PARITY{feedback}} & GEN_LOW);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q <= '0;
    end else if (valid_i) begin
      rem_q <= rem_d;
    end
  end

  // Highest degree leaves first
  for (genvar i = 0; i < L1_BITS; i++) begin : g_parity
    assign parity_o[i] = rem_q[BCH_PARITY-1-i];
  end

  `QPH_ASSERT_NEVER(a_first_parity, clk_i, rst_ni, valid_i && first_i && parity_i)
  `QPH_ASSERT_KNOWN(a_msg_known, clk_i, rst_ni, valid_i && !parity_i ? msg_i : '0)

endmodule
