// Gate-level reset of the AXI4-Stream top from unknown state

`timescale 1ps / 1ps

module tb_gate_reset_axis;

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
  localparam int unsigned AXIS_LANES = 8;
  localparam int unsigned AXIS_DATA_W = 8 * AXIS_LANES;
  localparam int unsigned CONTROL_W = 9;
  localparam int unsigned LINE_W = DAC_W + GAIN_W + FREQ_W + 1;
  localparam int unsigned STREAM_W = AXIS_DATA_W + AXIS_LANES;

  logic clk_tx;
  logic clk_rx;
  logic clk_client;
  logic rst_n;
  int unsigned control_unknown;
  int unsigned stream_unknown;
  int unsigned stream_valid;
  int unsigned line_unknown;
  int unsigned samples;
  time line_unknown_time;

  logic [DAC_W-1:0] dac;
  logic [GAIN_W-1:0] pga_gain;
  logic [FREQ_W-1:0] pll_freq;
  logic mdio;
  logic mdio_oe;
  logic s_axis_tready;
  logic [AXIS_DATA_W-1:0] m_axis_tdata;
  logic [AXIS_LANES-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic m_axis_tuser;
  logic m_axis_tvalid;
  logic tx_packet_dry;
  logic rx_packet_cut;
  logic rx_packet_drop;
  logic rx_frame_empty;
  logic [CONTROL_W-1:0] control;
  logic [STREAM_W-1:0] stream;
  logic [LINE_W-1:0] line;

  // The sink offers nothing and the source is always ready
  qph_axis_top u_dut (
      .clk_tx_i        (clk_tx),
      .clk_rx_i        (clk_rx),
      .clk_client_i    (clk_client),
      .rst_tx_n_i      (rst_n),
      .rst_rx_n_i      (rst_n),
      .rst_client_n_i  (rst_n),
      .rst_mgmt_n_i    (rst_n),
      .dac_o           (dac),
      .adc_i           ('0),
      .pga_gain_o      (pga_gain),
      .pll_freq_o      (pll_freq),
      .mdc_i           (1'b0),
      .mdio_i          (1'b1),
      .mdio_o          (mdio),
      .mdio_oe_o       (mdio_oe),
      .phy_addr_i      (5'd1),
      .s_axis_tdata_i  ('0),
      .s_axis_tkeep_i  ('0),
      .s_axis_tlast_i  (1'b0),
      .s_axis_tuser_i  (1'b0),
      .s_axis_tvalid_i (1'b0),
      .s_axis_tready_o (s_axis_tready),
      .m_axis_tdata_o  (m_axis_tdata),
      .m_axis_tkeep_o  (m_axis_tkeep),
      .m_axis_tlast_o  (m_axis_tlast),
      .m_axis_tuser_o  (m_axis_tuser),
      .m_axis_tvalid_o (m_axis_tvalid),
      .m_axis_tready_i (1'b1),
      .tx_packet_dry_o (tx_packet_dry),
      .rx_packet_cut_o (rx_packet_cut),
      .rx_packet_drop_o(rx_packet_drop),
      .rx_frame_empty_o(rx_frame_empty)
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
  assign control = {
    s_axis_tready,
    m_axis_tvalid,
    m_axis_tlast,
    m_axis_tuser,
    mdio_oe,
    tx_packet_dry,
    rx_packet_cut,
    rx_packet_drop,
    rx_frame_empty
  };
  assign stream = {m_axis_tdata, m_axis_tkeep};
  assign line = {dac, pga_gain, pll_freq, mdio};

  // Unknown bits are found with a reduction XOR, because Icarus 13 can return
  // true from $isunknown of a concatenation whose bits are all known
  task automatic check_outputs();
    samples = samples + 1;
    if ((^control) === 1'bx) begin
      if (control_unknown == 0) begin
        $display("gate: control output unknown at %0t ps: s_tready %b m_tvalid %b m_tlast %b",
                 $time, s_axis_tready, m_axis_tvalid, m_axis_tlast);
        $display("gate:   m_tuser %b mdio_oe %b tx_dry %b rx_cut %b rx_drop %b rx_empty %b",
                 m_axis_tuser, mdio_oe, tx_packet_dry, rx_packet_cut, rx_packet_drop,
                 rx_frame_empty);
      end
      control_unknown = control_unknown + 1;
    end

    // Check the stream data only while it is offered
    if (m_axis_tvalid === 1'b1) begin
      stream_valid = stream_valid + 1;
      if ((^stream) === 1'bx) begin
        if (stream_unknown == 0) begin
          $display("gate: m_axis data unknown with tvalid at %0t ps: tdata %h tkeep %b", $time,
                   m_axis_tdata, m_axis_tkeep);
        end
        stream_unknown = stream_unknown + 1;
      end
    end

    if ((^line) === 1'bx) begin
      line_unknown = line_unknown + 1;
      line_unknown_time = $time;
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
    stream_unknown = 0;
    stream_valid = 0;
    line_unknown = 0;
    line_unknown_time = 0;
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

    $display("gate: %0d samples, control outputs unknown in %0d, line outputs unknown in %0d",
             samples, control_unknown, line_unknown);
    $display("gate: m_axis_tvalid high in %0d samples, data unknown in %0d", stream_valid,
             stream_unknown);
    if (line_unknown > 0) begin
      $display("gate: line outputs last unknown at %0t ps", line_unknown_time);
    end
    $display("gate: dac %h pga_gain %h pll_freq %h mdio %b", dac, pga_gain, pll_freq, mdio);
    if (control_unknown == 0 && stream_unknown == 0 && samples == RUN_CYCLES)
      $display("gate: PASS");
    else $display("gate: FAIL");
    $finish;
  end

endmodule
