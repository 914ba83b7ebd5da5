// Reset check of the AXI4-Stream top

module tb_axis_top_check (
    input  bit enable_i,
    output int errors_o,
    output bit done_o
);
  import qph_pkg::*;
  import qph_axis_pkg::*;

  localparam int INSTANCES = 2;
  localparam int RUN_TX_CYCLES = 36000;
  localparam int RESET_TX_CYCLES = 20;
  localparam int RESET_CLIENT_CYCLES = 40;
  localparam int SETTLE_CYCLES = 6;

  // Clocks, resets and shared inputs
  logic clk_tx = 1'b0;
  logic clk_client = 1'b0;
  logic rst_tx_n = 1'b1;
  logic rst_rx_n = 1'b1;
  logic rst_client_n = 1'b1;
  logic rst_mgmt_n = 1'b1;
  logic [ADC_W-1:0] adc = '0;
  logic [AXIS_DATA_W-1:0] s_tdata = '0;
  logic [AXIS_LANES-1:0] s_tkeep = '0;
  logic s_tlast = 1'b0;
  logic s_tuser = 1'b0;
  logic s_tvalid = 1'b0;
  logic m_tready = 1'b1;

  // Outputs of each instance
  logic [DAC_W-1:0] dac[INSTANCES];
  logic [GAIN_W-1:0] gain[INSTANCES];
  logic [FREQ_W-1:0] freq[INSTANCES];
  logic mdio_out[INSTANCES];
  logic mdio_oe[INSTANCES];
  logic s_tready[INSTANCES];
  logic [AXIS_DATA_W-1:0] m_tdata[INSTANCES];
  logic [AXIS_LANES-1:0] m_tkeep[INSTANCES];
  logic m_tlast[INSTANCES];
  logic m_tuser[INSTANCES];
  logic m_tvalid[INSTANCES];
  logic [3:0] status[INSTANCES];

  bit running;
  longint tx_cycles;
  longint client_cycles;
  longint client_out_of_reset;
  longint dac_active;
  bit beat_taken;

  for (genvar i = 0; i < INSTANCES; i++) begin : g_top
    qph_axis_top #(
        .CW_PER_SB(1)
    ) u_top (
        .clk_tx_i        (clk_tx),
        .clk_rx_i        (clk_tx),
        .clk_client_i    (clk_client),
        .rst_tx_n_i      (rst_tx_n),
        .rst_rx_n_i      (rst_rx_n),
        .rst_client_n_i  (rst_client_n),
        .rst_mgmt_n_i    (rst_mgmt_n),
        .dac_o           (dac[i]),
        .adc_i           (adc),
        .pga_gain_o      (gain[i]),
        .pll_freq_o      (freq[i]),
        .mdc_i           (1'b0),
        .mdio_i          (1'b1),
        .mdio_o          (mdio_out[i]),
        .mdio_oe_o       (mdio_oe[i]),
        .phy_addr_i      (5'd1),
        .s_axis_tdata_i  (s_tdata),
        .s_axis_tkeep_i  (s_tkeep),
        .s_axis_tlast_i  (s_tlast),
        .s_axis_tuser_i  (s_tuser),
        .s_axis_tvalid_i (s_tvalid),
        .s_axis_tready_o (s_tready[i]),
        .m_axis_tdata_o  (m_tdata[i]),
        .m_axis_tkeep_o  (m_tkeep[i]),
        .m_axis_tlast_o  (m_tlast[i]),
        .m_axis_tuser_o  (m_tuser[i]),
        .m_axis_tvalid_o (m_tvalid[i]),
        .m_axis_tready_i (m_tready),
        .tx_packet_dry_o (status[i][0]),
        .rx_packet_cut_o (status[i][1]),
        .rx_packet_drop_o(status[i][2]),
        .rx_frame_empty_o(status[i][3])
    );
  end

  function automatic void fail(string msg);
    errors_o++;
    if (errors_o <= 20) $display("[top] error: %s", msg);
  endfunction

  // Run the two instances from reset
  initial begin
    errors_o = 0;
    done_o   = 1'b0;
    wait (enable_i);

    // Assert the resets with a falling edge before the first clock edge, then
    // hold assertions off for six client edges. The client reset arrives on
    // the fourth, and registers it clears show their initial values until the
    // edge after.
    #1ns;
    rst_tx_n = 1'b0;
    rst_rx_n = 1'b0;
    rst_client_n = 1'b0;
    rst_mgmt_n = 1'b0;
    $assertoff;
    #1ns;
    fork
      forever #(1538ps) clk_tx = ~clk_tx;
      forever #(4ns) clk_client = ~clk_client;
    join_none
    running = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk_client);
    $asserton;
    repeat (RESET_TX_CYCLES) @(posedge clk_tx);
    $display("[top] releasing the management, tx and rx resets");
    rst_mgmt_n = 1'b1;
    rst_tx_n   = 1'b1;
    rst_rx_n   = 1'b1;
    repeat (RESET_CLIENT_CYCLES) @(posedge clk_client);
    $display("[top] releasing the client reset");
    rst_client_n = 1'b1;

    // Offer one beat and hold it, since no partner brings the link up
    repeat (20) @(negedge clk_client);
    s_tdata  = 64'h0123_4567_89AB_CDEF;
    s_tkeep  = 8'h0F;
    s_tlast  = 1'b1;
    s_tvalid = 1'b1;

    while (tx_cycles < RUN_TX_CYCLES) begin
      repeat (6000) @(posedge clk_tx);
      $display("[top] %0d tx cycles, %0d with a nonzero DAC word", tx_cycles, dac_active);
    end
    if (dac_active == 0) fail("the DAC word stayed zero for a whole block after reset");
    if (beat_taken) fail("the sink took a beat while the link was down");
    done_o = 1'b1;
  end

  // Compare the line and management outputs, which must not depend on the initial state
  always @(posedge clk_tx) begin
    if (running) begin
      tx_cycles++;
      adc <= ADC_W'(dac[0]);
      if (tx_cycles > SETTLE_CYCLES) begin
        for (int i = 1; i < INSTANCES; i++) begin
          if (dac[i] != dac[0] || gain[i] != gain[0] || freq[i] != freq[0]
              || mdio_out[i] != mdio_out[0] || mdio_oe[i] != mdio_oe[0]) begin
            fail($sformatf(
                 "tx cycle %0d: line or management outputs differ between instances", tx_cycles));
          end
        end
        for (int i = 0; i < INSTANCES; i++) begin
          if (!rst_tx_n && dac[i] != '0) fail($sformatf("DAC word %0d in tx reset", dac[i]));
          if (mdio_oe[i]) fail("MDIO driven with no frame on the bus");
        end
        if (rst_tx_n && dac[0] != '0) dac_active++;
      end
    end
  end

  // Compare the client outputs and check their reset values
  always @(posedge clk_client) begin
    if (running) begin
      client_cycles++;
      if (rst_client_n) client_out_of_reset++;
      if (client_cycles > SETTLE_CYCLES) begin
        for (int i = 1; i < INSTANCES; i++) begin
          if (s_tready[i] != s_tready[0] || m_tvalid[i] != m_tvalid[0] || m_tdata[i] != m_tdata[0]
              || m_tkeep[i] != m_tkeep[0] || m_tlast[i] != m_tlast[0] || m_tuser[i] != m_tuser[0]
              || status[i] != status[0]) begin
            fail($sformatf(
                 "client cycle %0d: client outputs differ between instances", client_cycles));
          end
        end
        for (int i = 0; i < INSTANCES; i++) begin
          if (!rst_client_n && s_tready[i]) fail("tready high in client reset");
          if (s_tready[i]) fail("tready high while the link is down");
          if (m_tvalid[i]) fail("packet delivered from an idle line");
          if (status[i] != '0) fail($sformatf("status pulses 0x%0x with no traffic", status[i]));
          if ({m_tdata[i], m_tkeep[i], m_tlast[i], m_tuser[i]} != '0) begin
            fail("source payload not cleared by reset");
          end
        end
      end
      if (s_tvalid && s_tready[0]) beat_taken = 1'b1;
    end
  end

endmodule
