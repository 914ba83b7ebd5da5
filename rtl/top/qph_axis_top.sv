// Transceiver with AXI4-Stream client ports

`include "qph_assert.svh"

module qph_axis_top
  import qph_pkg::*;
  import qph_axis_pkg::*;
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

    // AXI4-Stream sink, packets to the line
    input  logic [AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [ AXIS_LANES-1:0] s_axis_tkeep_i,
    input  logic                   s_axis_tlast_i,
    input  logic                   s_axis_tuser_i,
    input  logic                   s_axis_tvalid_i,
    output logic                   s_axis_tready_o,

    // AXI4-Stream source, packets from the line
    output logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic [ AXIS_LANES-1:0] m_axis_tkeep_o,
    output logic                   m_axis_tlast_o,
    output logic                   m_axis_tuser_o,
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,

    // Client status pulses
    output logic tx_packet_dry_o,
    output logic rx_packet_cut_o,
    output logic rx_packet_drop_o,
    output logic rx_frame_empty_o
);

  logic                              rst_adapter_n;
  logic                              rst_port_n;
  logic                              unused_client_rst_n;
  logic                              tx_ready;
  logic                              tx_port_up;
  logic                              line_ready;
  qph_stats_pkg::axis_status_t       axis_status;
  logic                        [7:0] gmii_txd;
  logic                              gmii_tx_en;
  logic                              gmii_tx_er;
  logic                        [7:0] gmii_rxd;
  logic                              gmii_rx_dv;
  logic                              gmii_rx_er;

  // Hold both stream ports from the moment rst_client_n_i falls
  // The client reset of the core takes four edges to arrive, and a stream
  // partner that shares rst_client_n_i treats the ports as reset at once.
  qph_reset_sync u_rst_port (
      .clk_i   (clk_client_i),
      .rst_ni  (rst_client_n_i),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_port_n)
  );

  // Reset the adapters from rst_client_n_i alone, four edges late as in the core
  // The software reset leaves them running, so that a frame which the core ends
  // with an error byte leaves m_axis with tlast and tuser instead of being cut.
  qph_reset_sync #(
      .STAGES     (4),
      .SYNC_ASSERT(1'b1)
  ) u_rst_adapter (
      .clk_i   (clk_client_i),
      .rst_ni  (rst_client_n_i),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_adapter_n)
  );

  // Drop line ready two client edges after rst_tx_n_i falls, ahead of the core
  // The fall is synchronized as well, because tready and the adapter's push feed
  // flops that the tx reset does not clear. The adapter buffers the beats taken
  // at those two edges.
  qph_reset_sync #(
      .SYNC_ASSERT(1'b1)
  ) u_rst_tx_port (
      .clk_i   (clk_client_i),
      .rst_ni  (rst_tx_n_i),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (tx_port_up)
  );

  assign line_ready = tx_ready && tx_port_up;

  // Take no beat from the second client edge after rst_tx_n_i falls
  `QPH_ASSERT(a_tx_reset_hold, clk_client_i, 1'b1,
              !rst_tx_n_i [* 3] |-> !s_axis_tready_o)

  // Packets to bytes
  qph_axis_tx_adapter u_tx_adapter (
      .clk_i          (clk_client_i),
      .rst_ni         (rst_adapter_n),
      .port_rst_ni    (rst_port_n),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .line_ready_i   (line_ready),
      .gmii_txd_o     (gmii_txd),
      .gmii_tx_en_o   (gmii_tx_en),
      .gmii_tx_er_o   (gmii_tx_er),
      .packet_dry_o   (tx_packet_dry_o)
  );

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
      .gmii_txd_i       (gmii_txd),
      .gmii_tx_en_i     (gmii_tx_en),
      .gmii_tx_er_i     (gmii_tx_er),
      .gmii_rxd_o       (gmii_rxd),
      .gmii_rx_dv_o     (gmii_rx_dv),
      .gmii_rx_er_o     (gmii_rx_er),
      .client_rst_n_o   (unused_client_rst_n),
      .client_tx_ready_o(tx_ready),
      .axis_status_i    (axis_status)
  );

  // Bytes to packets
  qph_axis_rx_adapter u_rx_adapter (
      .clk_i          (clk_client_i),
      .rst_ni         (rst_adapter_n),
      .port_rst_ni    (rst_port_n),
      .gmii_rxd_i     (gmii_rxd),
      .gmii_rx_dv_i   (gmii_rx_dv),
      .gmii_rx_er_i   (gmii_rx_er),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .packet_cut_o   (rx_packet_cut_o),
      .packet_drop_o  (rx_packet_drop_o),
      .frame_empty_o  (rx_frame_empty_o)
  );

  // Count the status pulses in management
  assign axis_status = '{
          tx_packet_dry: tx_packet_dry_o,
          rx_packet_cut: rx_packet_cut_o,
          rx_packet_drop: rx_packet_drop_o,
          rx_frame_empty: rx_frame_empty_o
      };

endmodule
