// Two instances of one block size, A and B

module tb_top_pair #(
    parameter int unsigned CW_PER_SB = 1,
    parameter logic [31:0] PHY_ID_A = 32'h0,
    parameter logic [31:0] PHY_ID_B = 32'h0
) (
    input  logic        enable_i,
    input  logic        clk_tx_i        [2],
    input  logic        clk_client_i    [2],
    input  logic        rst_tx_n_i      [2],
    input  logic        rst_rx_n_i      [2],
    input  logic        rst_client_n_i  [2],
    input  logic        rst_mgmt_n_i    [2],
    output logic [ 8:0] dac_o           [2],
    input  logic [ 8:0] adc_i           [2],
    output logic [ 7:0] pga_gain_o      [2],
    output logic [23:0] pll_freq_o      [2],
    input  logic        mdc_i           [2],
    input  logic        mdio_i          [2],
    output logic        mdio_o          [2],
    output logic        mdio_oe_o       [2],
`ifndef QPH_VARIANT_B
    input  logic [ 7:0] gmii_txd_i      [2],
    input  logic        gmii_tx_en_i    [2],
    input  logic        gmii_tx_er_i    [2],
    output logic [ 7:0] gmii_rxd_o      [2],
    output logic        gmii_rx_dv_o    [2],
    output logic        gmii_rx_er_o    [2],
`endif
    // QPH_STREAM_B is set in tb_top.sv, which bench.f lists ahead of this file
`ifdef QPH_STREAM_B
    input  logic [63:0] s_axis_tdata_i  [2],
    input  logic [ 7:0] s_axis_tkeep_i  [2],
    input  logic        s_axis_tlast_i  [2],
    input  logic        s_axis_tuser_i  [2],
    input  logic        s_axis_tvalid_i [2],
    output logic        s_axis_tready_o [2],
    output logic [63:0] m_axis_tdata_o  [2],
    output logic [ 7:0] m_axis_tkeep_o  [2],
    output logic        m_axis_tlast_o  [2],
    output logic        m_axis_tuser_o  [2],
    output logic        m_axis_tvalid_o [2],
    input  logic        m_axis_tready_i [2],
    output logic        tx_packet_dry_o [2],
    output logic        rx_packet_cut_o [2],
    output logic        rx_packet_drop_o[2],
    output logic        rx_frame_empty_o[2],
`endif
    input  logic [ 4:0] phy_addr_i      [2]
);

  // Resets of the pair that is not selected stay low
  logic rst_tx_n[2];
  logic rst_rx_n[2];
  logic rst_client_n[2];
  logic rst_mgmt_n[2];

  for (genvar i = 0; i < 2; i++) begin : g_gate
    assign rst_tx_n[i] = enable_i & rst_tx_n_i[i];
    assign rst_rx_n[i] = enable_i & rst_rx_n_i[i];
    assign rst_client_n[i] = enable_i & rst_client_n_i[i];
    assign rst_mgmt_n[i] = enable_i & rst_mgmt_n_i[i];
  end

  // Instance A of the short pair can be the synthesized netlist of the top,
  // which was built with PHY_ID_A
`ifdef QPH_GATE_A
  localparam bit GATE_A = CW_PER_SB == 1;
`else
  localparam bit GATE_A = 1'b0;
`endif

`ifdef QPH_VARIANT_MIXED
  // The mixed pair has stream ports at B only, and the ports of the other variant stay idle
  localparam int FIRST_STREAM = 1;

  assign gmii_rxd_o[1] = '0;
  assign gmii_rx_dv_o[1] = 1'b0;
  assign gmii_rx_er_o[1] = 1'b0;
  assign s_axis_tready_o[0] = 1'b0;
  assign m_axis_tdata_o[0] = '0;
  assign m_axis_tkeep_o[0] = '0;
  assign m_axis_tlast_o[0] = 1'b0;
  assign m_axis_tuser_o[0] = 1'b0;
  assign m_axis_tvalid_o[0] = 1'b0;
  assign tx_packet_dry_o[0] = 1'b0;
  assign rx_packet_cut_o[0] = 1'b0;
  assign rx_packet_drop_o[0] = 1'b0;
  assign rx_frame_empty_o[0] = 1'b0;
`elsif QPH_VARIANT_B
  localparam int FIRST_STREAM = 0;
`endif

  // Each receiver runs on the partner's transmit clock
`ifndef QPH_VARIANT_B
  if (GATE_A) begin : g_gate_a
    qph_gmii_top_netlist u_a (
        .clk_tx_i      (clk_tx_i[0]),
        .clk_rx_i      (clk_tx_i[1]),
        .clk_client_i  (clk_client_i[0]),
        .rst_tx_n_i    (rst_tx_n[0]),
        .rst_rx_n_i    (rst_rx_n[0]),
        .rst_client_n_i(rst_client_n[0]),
        .rst_mgmt_n_i  (rst_mgmt_n[0]),
        .dac_o         (dac_o[0]),
        .adc_i         (adc_i[0]),
        .pga_gain_o    (pga_gain_o[0]),
        .pll_freq_o    (pll_freq_o[0]),
        .mdc_i         (mdc_i[0]),
        .mdio_i        (mdio_i[0]),
        .mdio_o        (mdio_o[0]),
        .mdio_oe_o     (mdio_oe_o[0]),
        .phy_addr_i    (phy_addr_i[0]),
        .gmii_txd_i    (gmii_txd_i[0]),
        .gmii_tx_en_i  (gmii_tx_en_i[0]),
        .gmii_tx_er_i  (gmii_tx_er_i[0]),
        .gmii_rxd_o    (gmii_rxd_o[0]),
        .gmii_rx_dv_o  (gmii_rx_dv_o[0]),
        .gmii_rx_er_o  (gmii_rx_er_o[0])
    );
  end else begin : g_rtl_a
    qph_gmii_top #(
        .CW_PER_SB(CW_PER_SB),
        .PHY_ID   (PHY_ID_A)
    ) u_a (
        .clk_tx_i      (clk_tx_i[0]),
        .clk_rx_i      (clk_tx_i[1]),
        .clk_client_i  (clk_client_i[0]),
        .rst_tx_n_i    (rst_tx_n[0]),
        .rst_rx_n_i    (rst_rx_n[0]),
        .rst_client_n_i(rst_client_n[0]),
        .rst_mgmt_n_i  (rst_mgmt_n[0]),
        .dac_o         (dac_o[0]),
        .adc_i         (adc_i[0]),
        .pga_gain_o    (pga_gain_o[0]),
        .pll_freq_o    (pll_freq_o[0]),
        .mdc_i         (mdc_i[0]),
        .mdio_i        (mdio_i[0]),
        .mdio_o        (mdio_o[0]),
        .mdio_oe_o     (mdio_oe_o[0]),
        .phy_addr_i    (phy_addr_i[0]),
        .gmii_txd_i    (gmii_txd_i[0]),
        .gmii_tx_en_i  (gmii_tx_en_i[0]),
        .gmii_tx_er_i  (gmii_tx_er_i[0]),
        .gmii_rxd_o    (gmii_rxd_o[0]),
        .gmii_rx_dv_o  (gmii_rx_dv_o[0]),
        .gmii_rx_er_o  (gmii_rx_er_o[0])
    );
  end
`endif

`ifdef QPH_STREAM_B
  for (genvar i = FIRST_STREAM; i < 2; i++) begin : g_axis
    if (GATE_A && i == 0) begin : g_gate
      qph_axis_top_netlist u_a (
          .clk_tx_i        (clk_tx_i[0]),
          .clk_rx_i        (clk_tx_i[1]),
          .clk_client_i    (clk_client_i[0]),
          .rst_tx_n_i      (rst_tx_n[0]),
          .rst_rx_n_i      (rst_rx_n[0]),
          .rst_client_n_i  (rst_client_n[0]),
          .rst_mgmt_n_i    (rst_mgmt_n[0]),
          .dac_o           (dac_o[0]),
          .adc_i           (adc_i[0]),
          .pga_gain_o      (pga_gain_o[0]),
          .pll_freq_o      (pll_freq_o[0]),
          .mdc_i           (mdc_i[0]),
          .mdio_i          (mdio_i[0]),
          .mdio_o          (mdio_o[0]),
          .mdio_oe_o       (mdio_oe_o[0]),
          .phy_addr_i      (phy_addr_i[0]),
          .s_axis_tdata_i  (s_axis_tdata_i[0]),
          .s_axis_tkeep_i  (s_axis_tkeep_i[0]),
          .s_axis_tlast_i  (s_axis_tlast_i[0]),
          .s_axis_tuser_i  (s_axis_tuser_i[0]),
          .s_axis_tvalid_i (s_axis_tvalid_i[0]),
          .s_axis_tready_o (s_axis_tready_o[0]),
          .m_axis_tdata_o  (m_axis_tdata_o[0]),
          .m_axis_tkeep_o  (m_axis_tkeep_o[0]),
          .m_axis_tlast_o  (m_axis_tlast_o[0]),
          .m_axis_tuser_o  (m_axis_tuser_o[0]),
          .m_axis_tvalid_o (m_axis_tvalid_o[0]),
          .m_axis_tready_i (m_axis_tready_i[0]),
          .tx_packet_dry_o (tx_packet_dry_o[0]),
          .rx_packet_cut_o (rx_packet_cut_o[0]),
          .rx_packet_drop_o(rx_packet_drop_o[0]),
          .rx_frame_empty_o(rx_frame_empty_o[0])
      );
    end else begin : g_rtl
      qph_axis_top #(
          .CW_PER_SB(CW_PER_SB),
          .PHY_ID   (i == 0 ? PHY_ID_A : PHY_ID_B)
      ) u_top (
          .clk_tx_i        (clk_tx_i[i]),
          .clk_rx_i        (clk_tx_i[1-i]),
          .clk_client_i    (clk_client_i[i]),
          .rst_tx_n_i      (rst_tx_n[i]),
          .rst_rx_n_i      (rst_rx_n[i]),
          .rst_client_n_i  (rst_client_n[i]),
          .rst_mgmt_n_i    (rst_mgmt_n[i]),
          .dac_o           (dac_o[i]),
          .adc_i           (adc_i[i]),
          .pga_gain_o      (pga_gain_o[i]),
          .pll_freq_o      (pll_freq_o[i]),
          .mdc_i           (mdc_i[i]),
          .mdio_i          (mdio_i[i]),
          .mdio_o          (mdio_o[i]),
          .mdio_oe_o       (mdio_oe_o[i]),
          .phy_addr_i      (phy_addr_i[i]),
          .s_axis_tdata_i  (s_axis_tdata_i[i]),
          .s_axis_tkeep_i  (s_axis_tkeep_i[i]),
          .s_axis_tlast_i  (s_axis_tlast_i[i]),
          .s_axis_tuser_i  (s_axis_tuser_i[i]),
          .s_axis_tvalid_i (s_axis_tvalid_i[i]),
          .s_axis_tready_o (s_axis_tready_o[i]),
          .m_axis_tdata_o  (m_axis_tdata_o[i]),
          .m_axis_tkeep_o  (m_axis_tkeep_o[i]),
          .m_axis_tlast_o  (m_axis_tlast_o[i]),
          .m_axis_tuser_o  (m_axis_tuser_o[i]),
          .m_axis_tvalid_o (m_axis_tvalid_o[i]),
          .m_axis_tready_i (m_axis_tready_i[i]),
          .tx_packet_dry_o (tx_packet_dry_o[i]),
          .rx_packet_cut_o (rx_packet_cut_o[i]),
          .rx_packet_drop_o(rx_packet_drop_o[i]),
          .rx_frame_empty_o(rx_frame_empty_o[i])
      );
    end
  end
`endif

`ifndef QPH_STREAM_B
  qph_gmii_top #(
      .CW_PER_SB(CW_PER_SB),
      .PHY_ID   (PHY_ID_B)
  ) u_b (
      .clk_tx_i      (clk_tx_i[1]),
      .clk_rx_i      (clk_tx_i[0]),
      .clk_client_i  (clk_client_i[1]),
      .rst_tx_n_i    (rst_tx_n[1]),
      .rst_rx_n_i    (rst_rx_n[1]),
      .rst_client_n_i(rst_client_n[1]),
      .rst_mgmt_n_i  (rst_mgmt_n[1]),
      .dac_o         (dac_o[1]),
      .adc_i         (adc_i[1]),
      .pga_gain_o    (pga_gain_o[1]),
      .pll_freq_o    (pll_freq_o[1]),
      .mdc_i         (mdc_i[1]),
      .mdio_i        (mdio_i[1]),
      .mdio_o        (mdio_o[1]),
      .mdio_oe_o     (mdio_oe_o[1]),
      .phy_addr_i    (phy_addr_i[1]),
      .gmii_txd_i    (gmii_txd_i[1]),
      .gmii_tx_en_i  (gmii_tx_en_i[1]),
      .gmii_tx_er_i  (gmii_tx_er_i[1]),
      .gmii_rxd_o    (gmii_rxd_o[1]),
      .gmii_rx_dv_o  (gmii_rx_dv_o[1]),
      .gmii_rx_er_o  (gmii_rx_er_o[1])
  );
`endif

endmodule
