// Proof harness of the precoder output range of qph_thp

module thp_prove
  import qph_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     sym_valid,
    input pam_sym_t sym,
    input tx_req_t  sym_req,
    input thp_set_t taps_next
);

  logic init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  logic      dac_valid;
  dac_word_t dac;
  tx_req_t   dac_req;
  thp_set_t  taps_active;

  // Data symbols leave the precoder at unit scale
  qph_thp dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .sym_valid_i  (sym_valid),
      .sym_i        (sym),
      .sym_req_i    (sym_req),
      .taps_next_i  (taps_next),
      .scale_i      (DATA_SCALE_UNIT),
      .dac_valid_o  (dac_valid),
      .dac_o        (dac),
      .dac_req_o    (dac_req),
      .taps_active_o(taps_active)
  );

  // Delay the loop output to the DAC port
  localparam int unsigned X_AGE = THP_LAT - 1;

  thp_x_t x_q[X_AGE];

  always @(posedge clk) begin
    x_q[0] <= dut.x_new;
    for (int stage = 1; stage < X_AGE; stage++) x_q[stage] <= x_q[stage-1];
  end

  // Properties
  always @* begin
    if (init_q) assume (!rst_n);
    if (sym_valid) assume (sym[0]);
    if (!init_q && rst_n && dac_valid) begin
      // the word sent is the loop output, which its 9 bits keep inside
      // [-16, 16) in units of 1/16 symbol
      assert (dac == x_q[X_AGE-1]);

      // a word at each end of the range after a tap switch
      cover (taps_active[0] != '0 && dac == dac_word_t'(-(1 <<< (THP_X_W - 1))));
      cover (taps_active[0] != '0 && dac == dac_word_t'((1 <<< (THP_X_W - 1)) - 1));
    end
  end

endmodule
