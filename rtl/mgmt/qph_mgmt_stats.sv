// Statistics snapshot and payload test registers

`include "qph_assert.svh"

module qph_mgmt_stats
  import qph_mgmt_pkg::*;
  import qph_regs_pkg::*;
  import qph_stats_pkg::*;
(
    // Registers, clk_tx_i domain
    input  logic      clk_tx_i,
    input  logic      rst_mgmt_ni,
    input  ext_req_t  req_i,
    output reg_word_t rdata_o,
    output logic      prbs_tx_enable_o,

    // Decoder counters from the rx snapshot
    input count_t cw_corrected_i,
    input count_t cw_fail_i,

    // rx domain
    input  logic        clk_rx_i,
    input  logic        rst_rx_ni,
    input  logic        rst_rx_stats_ni,
    output logic        prbs_rx_enable_o,
    input  rx_quality_t rx_quality_i,

    // Client domain
    input logic            clk_client_i,
    input logic            rst_client_stats_ni,
    input client_traffic_t client_traffic_i
);

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam ext_addr_t LAST_STAT = EXT_STAT_TX_FRAMES_LO + ext_addr_t'(2 * ENTRIES - 1);

  typedef logic [INDEX_W-1:0] index_t;

  client_traffic_t client;
  rx_quality_t rx;
  count_t [ENTRIES-1:0] live;
  count_t [ENTRIES-1:0] bank_q;
  snapshot_seq_t seq_q;
  prbs_ctrl_t ctrl_q;

  logic stat_hit;
  index_t index;
  count_t entry;
  reg_word_t rdata;
  reg_word_t data_q;

  logic unused_busy_client;
  logic unused_busy_rx;
  logic unused_updated_client;
  logic unused_updated_rx;

  // Bring the client and rx statistics to the register clock
  qph_cdc_handshake #(
      .WIDTH($bits(client_traffic_t))
  ) u_client_cdc (
      .clk_src_i    (clk_client_i),
      .rst_src_ni   (rst_client_stats_ni),
      .src_data_i   (client_traffic_i),
      .src_send_i   (1'b0),
      .src_busy_o   (unused_busy_client),
      .clk_dst_i    (clk_tx_i),
      .rst_dst_ni   (rst_mgmt_ni),
      .dst_data_o   (client),
      .dst_updated_o(unused_updated_client)
  );

  qph_cdc_handshake #(
      .WIDTH($bits(rx_quality_t))
  ) u_rx_cdc (
      .clk_src_i    (clk_rx_i),
      .rst_src_ni   (rst_rx_stats_ni),
      .src_data_i   (rx_quality_i),
      .src_send_i   (1'b0),
      .src_busy_o   (unused_busy_rx),
      .clk_dst_i    (clk_tx_i),
      .rst_dst_ni   (rst_mgmt_ni),
      .dst_data_o   (rx),
      .dst_updated_o(unused_updated_rx)
  );

  qph_sync u_prbs_rx_sync (
      .clk_i (clk_rx_i),
      .rst_ni(rst_rx_ni),
      .d_i   (ctrl_q.prbs_rx),
      .q_o   (prbs_rx_enable_o)
  );

  // Live values in map order
  assign live = {
    count_t'(rx.link_quality),
    rx.prbs_bits,
    rx.prbs_errors,
    cw_fail_i,
    cw_corrected_i,
    client.rx_frame_empty,
    client.rx_packet_cut,
    client.tx_packet_dry,
    client.rx_dropped,
    client.rx_bad_frames,
    client.rx_bytes,
    client.rx_frames,
    client.tx_dropped,
    client.tx_bad_frames,
    client.tx_bytes,
    client.tx_frames
  };

  // Latch every value on a snapshot command, and hold the test controls
  always_ff @(posedge clk_tx_i or negedge rst_mgmt_ni) begin
    if (!rst_mgmt_ni) begin
      bank_q <= '0;
      seq_q  <= '0;
      ctrl_q <= '0;
    end else if (req_i.wr) begin
      if (req_i.addr == EXT_STATS_CONTROL && req_i.wdata[0]) begin
        bank_q <= live;
        seq_q  <= seq_q + 1'b1;
      end
      if (req_i.addr == EXT_PRBS_CONTROL) begin
        ctrl_q.prbs_tx <= req_i.wdata[0];
        ctrl_q.prbs_rx <= req_i.wdata[1];
      end
    end
  end

  // Decode reads
  assign stat_hit = req_i.addr >= EXT_STAT_TX_FRAMES_LO && req_i.addr <= LAST_STAT;
  assign index = req_i.addr[INDEX_W:1];
  assign entry = bank_q[index];

  always_comb begin
    rdata = '0;
    if (stat_hit) begin
      rdata = req_i.addr[0] ? entry[COUNT_W-1:REG_WORD_W] : entry[REG_WORD_W-1:0];
    end else if (req_i.addr == EXT_STATS_CONTROL) begin
      rdata[15:8] = seq_q;
    end else if (req_i.addr == EXT_PRBS_CONTROL) begin
      rdata[0] = ctrl_q.prbs_tx;
      rdata[1] = ctrl_q.prbs_rx;
      rdata[8] = rx.prbs_locked;
    end
  end

  // Answer one cycle after the request, as the other register blocks do
  always_ff @(posedge clk_tx_i or negedge rst_mgmt_ni) begin
    if (!rst_mgmt_ni) begin
      data_q <= '0;
    end else if (req_i.rd) begin
      data_q <= rdata;
    end
  end

  assign rdata_o = data_q;
  assign prbs_tx_enable_o = ctrl_q.prbs_tx;

  `QPH_ASSERT_NEVER(a_access_both, clk_tx_i, rst_mgmt_ni, req_i.rd && req_i.wr)
  `QPH_ASSERT_KNOWN(a_ctrl_known, clk_tx_i, rst_mgmt_ni, ctrl_q)

endmodule
