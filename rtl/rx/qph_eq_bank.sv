// Adaptive coefficient bank

module qph_eq_bank
  import qph_pkg::*;
  import qph_eq_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      load_i,
    input  ffe_bank_t                 load_ffe_i,
    input  fb_bank_t                  load_fb_i,
    input  logic                      offer_i,
    input  thp_set_t                  offer_taps_i,
    input  logic                      ffe_update_i,
    input  logic       [NUM_TAPS-1:0] ffe_mask_i,
    input  ffe_delta_t [NUM_TAPS-1:0] ffe_delta_i,
    input  logic                      fb_update_i,
    input  fb_delta_t  [NUM_TAPS-1:0] fb_delta_i,
    output ffe_bank_t                 ffe_o,
    output fb_bank_t                  fb_o
);

  `include "qph_assert.svh"

  localparam int unsigned FFE_SUM_W = FFE_DELTA_W + 1;
  localparam int unsigned FB_SUM_W = FB_DELTA_W + 1;
  localparam int unsigned FB_LOW = FB_ACC_W - THP_TAP_W;

  typedef logic signed [FFE_SUM_W-1:0] ffe_sum_t;
  typedef logic signed [FB_SUM_W-1:0] fb_sum_t;

  ffe_bank_t ffe_q;
  fb_bank_t  fb_q;
  ffe_bank_t ffe_next;
  fb_bank_t  fb_next;

  function automatic ffe_acc_t sat_ffe(ffe_sum_t value);
    if (value > ffe_sum_t'({1'b0, {(FFE_ACC_W - 1) {1'b1}}})) begin
      return {1'b0, {(FFE_ACC_W - 1) {1'b1}}};
    end else if (value < ffe_sum_t'(signed'({1'b1, {(FFE_ACC_W - 1) {1'b0}}}))) begin
      return {1'b1, {(FFE_ACC_W - 1) {1'b0}}};
    end
    return value[FFE_ACC_W-1:0];
  endfunction

  function automatic fb_acc_t sat_fb(fb_sum_t value);
    if (value > fb_sum_t'({1'b0, {(FB_ACC_W - 1) {1'b1}}})) begin
      return {1'b0, {(FB_ACC_W - 1) {1'b1}}};
    end else if (value < fb_sum_t'(signed'({1'b1, {(FB_ACC_W - 1) {1'b0}}}))) begin
      return {1'b1, {(FB_ACC_W - 1) {1'b0}}};
    end
    return value[FB_ACC_W-1:0];
  endfunction

  // Add the updates with saturation
  always_comb begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      ffe_next[i] = sat_ffe(ffe_sum_t'(ffe_q[i]) + ffe_sum_t'(ffe_delta_i[i]));
      fb_next[i]  = sat_fb(fb_sum_t'(fb_q[i]) + fb_sum_t'(fb_delta_i[i]));
    end
  end

  // Clear, load, take the offer or update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ffe_q <= '0;
      fb_q  <= '0;
    end else if (clear_i) begin
      ffe_q <= '0;
      fb_q  <= '0;
    end else if (load_i) begin
      ffe_q <= load_ffe_i;
      fb_q  <= load_fb_i;
    end else begin
      for (int i = 0; i < NUM_TAPS; i++) begin
        if (ffe_update_i && ffe_mask_i[i]) begin
          ffe_q[i] <= ffe_next[i];
        end
        if (offer_i) begin
          fb_q[i] <= {offer_taps_i[i], {FB_LOW{1'b0}}};
        end else if (fb_update_i) begin
          fb_q[i] <= fb_next[i];
        end
      end
    end
  end

  assign ffe_o = ffe_q;
  assign fb_o  = fb_q;

  `QPH_ASSERT_NEVER(a_clear_and_load, clk_i, rst_ni, clear_i && load_i)
  `QPH_ASSERT_NEVER(a_offer_and_update, clk_i, rst_ni, offer_i && (ffe_update_i || fb_update_i))

endmodule
