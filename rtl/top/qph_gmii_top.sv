// Transceiver with GMII client port

module qph_gmii_top
  import qph_pkg::*;
#(
    parameter int unsigned CW_PER_SB = CW_PER_SB_FULL,
    parameter logic [31:0] PHY_ID    = '0
) (
    input logic clk_tx_i,
    input logic clk_rx_i,
    input logic clk_client_i,
    input logic rst_tx_n_i,
    input logic rst_rx_n_i,
    input logic rst_client_n_i,
    input logic rst_mgmt_n_i,

    // Line
    output logic [ DAC_W-1:0] dac_o,
    input  logic [ ADC_W-1:0] adc_i,
    output logic [GAIN_W-1:0] pga_gain_o,
    output logic [FREQ_W-1:0] pll_freq_o,

    // Management
    input  logic       mdc_i,
    input  logic       mdio_i,
    output logic       mdio_o,
    output logic       mdio_oe_o,
    input  logic [4:0] phy_addr_i,

    // GMII
    input  logic [7:0] gmii_txd_i,
    input  logic       gmii_tx_en_i,
    input  logic       gmii_tx_er_i,
    output logic [7:0] gmii_rxd_o,
    output logic       gmii_rx_dv_o,
    output logic       gmii_rx_er_o
);

  // A GMII client has no readiness input and no adapter status
  logic unused_client_rst_n;
  logic unused_client_tx_ready;

  qph_core #(
      .CW_PER_SB(CW_PER_SB),
      .PHY_ID   (PHY_ID)
  ) u_core (
      .clk_tx_i         (clk_tx_i),
      .clk_rx_i         (clk_rx_i),
      .clk_client_i     (clk_client_i),
      .rst_tx_n_i       (rst_tx_n_i),
      .rst_rx_n_i       (rst_rx_n_i),
      .rst_client_n_i   (rst_client_n_i),
      .rst_mgmt_n_i     (rst_mgmt_n_i),
      .dac_o            (dac_o),
      .adc_i            (adc_i),
      .pga_gain_o       (pga_gain_o),
      .pll_freq_o       (pll_freq_o),
      .mdc_i            (mdc_i),
      .mdio_i           (mdio_i),
      .mdio_o           (mdio_o),
      .mdio_oe_o        (mdio_oe_o),
      .phy_addr_i       (phy_addr_i),
      .gmii_txd_i       (gmii_txd_i),
      .gmii_tx_en_i     (gmii_tx_en_i),
      .gmii_tx_er_i     (gmii_tx_er_i),
      .gmii_rxd_o       (gmii_rxd_o),
      .gmii_rx_dv_o     (gmii_rx_dv_o),
      .gmii_rx_er_o     (gmii_rx_er_o),
      .client_rst_n_o   (unused_client_rst_n),
      .client_tx_ready_o(unused_client_tx_ready),
      .axis_status_i    ('0)
  );

endmodule
