// Gate-level reset of the GMII top from unknown state

`timescale 1ps / 1ps

module tb_gate_reset_gmii;

  localparam int unsigned TX_HALF_PERIOD = 1538;
  localparam int unsigned RX_HALF_PERIOD = 1560;
  localparam int unsigned CLIENT_HALF_PERIOD = 4000;
  localparam int unsigned CLOCK_START = 2;
  localparam int unsigned RESET_CYCLES = 40;
  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned RUN_CYCLES = 4000;
  localparam int unsigned DAC_W = 9;
  localparam int unsigned GAIN_W = 8;
  localparam int unsigned FREQ_W = 24;
  localparam int unsigned DATA_W = DAC_W + GAIN_W + FREQ_W + 1 + 8;

  logic clk_tx;
  logic clk_rx;
  logic clk_client;
  logic rst_n;
  int unsigned control_unknown;
  int unsigned data_unknown;
  int unsigned samples;
  time data_unknown_time;

  logic [DAC_W-1:0] dac;
  logic [GAIN_W-1:0] pga_gain;
  logic [FREQ_W-1:0] pll_freq;
  logic mdio;
  logic mdio_oe;
  logic [7:0] gmii_rxd;
  logic gmii_rx_dv;
  logic gmii_rx_er;
  logic [2:0] control;
  logic [DATA_W-1:0] data;

  qph_gmii_top u_dut (
      .clk_tx_i      (clk_tx),
      .clk_rx_i      (clk_rx),
      .clk_client_i  (clk_client),
      .rst_tx_n_i    (rst_n),
      .rst_rx_n_i    (rst_n),
      .rst_client_n_i(rst_n),
      .rst_mgmt_n_i  (rst_n),
      .dac_o         (dac),
      .adc_i         ('0),
      .pga_gain_o    (pga_gain),
      .pll_freq_o    (pll_freq),
      .mdc_i         (1'b0),
      .mdio_i        (1'b1),
      .mdio_o        (mdio),
      .mdio_oe_o     (mdio_oe),
      .phy_addr_i    (5'd1),
      .gmii_txd_i    ('0),
      .gmii_tx_en_i  (1'b0),
      .gmii_tx_er_i  (1'b0),
      .gmii_rxd_o    (gmii_rxd),
      .gmii_rx_dv_o  (gmii_rx_dv),
      .gmii_rx_er_o  (gmii_rx_er)
  );

  // Run the clocks from unknown state, with unrelated periods
  initial begin
    clk_tx = 1'bx;
    clk_rx = 1'bx;
    clk_client = 1'bx;
    #(CLOCK_START);
    clk_tx = 1'b0;
    clk_rx = 1'b0;
    clk_client = 1'b0;
    fork
      forever #(TX_HALF_PERIOD) clk_tx = ~clk_tx;
      forever #(RX_HALF_PERIOD) clk_rx = ~clk_rx;
      forever #(CLIENT_HALF_PERIOD) clk_client = ~clk_client;
    join_none
  end

  // Gather the outputs to check
  assign control = {mdio_oe, gmii_rx_dv, gmii_rx_er};
  assign data = {dac, pga_gain, pll_freq, mdio, gmii_rxd};

  // Unknown bits are found with a reduction XOR, because Icarus 13 can return
  // true from $isunknown of a concatenation whose bits are all known
  task automatic check_outputs();
    samples = samples + 1;
    if ((^control) === 1'bx) begin
      if (control_unknown == 0) begin
        $display("gate: control output unknown at %0t ps: mdio_oe %b rx_dv %b rx_er %b", $time,
                 mdio_oe, gmii_rx_dv, gmii_rx_er);
      end
      control_unknown = control_unknown + 1;
    end
    if ((^data) === 1'bx) begin
      data_unknown = data_unknown + 1;
      data_unknown_time = $time;
    end
    if (samples % 1000 == 0) begin
      $display("gate: %0d samples, %0d with a control output unknown", samples, control_unknown);
      $fflush();
    end
  endtask

  // Hold every reset from the start, release them together and watch the outputs
  initial begin
    rst_n = 1'b0;
    control_unknown = 0;
    data_unknown = 0;
    data_unknown_time = 0;
    samples = 0;
    $display("gate: resets asserted for %0d client cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk_client);
    rst_n = 1'b1;
    $display("gate: resets released at %0t ps", $time);
    $fflush();
    repeat (SETTLE_CYCLES) @(posedge clk_client);

    // Sample 1 ps after each falling rx edge. The cells have no delays and
    // every clock edge falls on an even picosecond, so no flop moves then.
    repeat (RUN_CYCLES) begin
      @(negedge clk_rx);
      #1;
      check_outputs();
    end

    $display("gate: %0d samples, control outputs unknown in %0d, data outputs unknown in %0d",
             samples, control_unknown, data_unknown);
    if (data_unknown > 0) begin
      $display("gate: data outputs last unknown at %0t ps", data_unknown_time);
    end
    $display("gate: dac %h pga_gain %h pll_freq %h mdio %b gmii_rxd %h", dac, pga_gain, pll_freq,
             mdio, gmii_rxd);
    if (control_unknown == 0 && samples == RUN_CYCLES) $display("gate: PASS");
    else $display("gate: FAIL");
    $finish;
  end

endmodule
