// Client domain counters and statistics

`include "qph_assert.svh"

module qph_stats_client
  import qph_mgmt_pkg::*;
  import qph_stats_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,       // client datapath reset, shared with the units
    input logic rst_stats_ni, // management reset in this clock domain

    // Client bytes at the core
    input logic tx_en_i,
    input logic tx_er_i,
    input logic rx_dv_i,
    input logic rx_er_i,

    // Events of the PCS transmit writer and the stream adapters
    input drop_count_t  frame_drop_i,
    input logic         frame_cut_i,
    input axis_status_t axis_status_i,

    // Running totals of the elastic buffer reader
    input count_t idle_insert_count_i,
    input count_t idle_delete_count_i,
    input count_t ebuf_bad_frame_count_i,

    output client_snap_t    snap_o,
    output client_traffic_t traffic_o
);

  localparam int unsigned TOTAL_W = 2;
  localparam int unsigned EVENTS = 11;
  localparam int unsigned DROPPED = 7;

  logic                live_q;
  logic                tx_en_q;
  logic                tx_bad_q;
  logic                rx_dv_q;
  logic                rx_bad_q;
  logic   [EVENTS-1:0] event_inc;
  count_t [EVENTS-1:0] counts;

  // Count the counter view of the units
  qph_mgmt_counter #(
      .INC_W(DROP_W)
  ) u_frame_drop (
      .clk_i     (clk_i),
      .rst_ni    (rst_stats_ni),
      .rst_src_ni(rst_ni),
      .value_i   (frame_drop_i),
      .count_o   (snap_o.frame_drop)
  );

  qph_mgmt_counter u_frame_cut (
      .clk_i     (clk_i),
      .rst_ni    (rst_stats_ni),
      .rst_src_ni(rst_ni),
      .value_i   (frame_cut_i),
      .count_o   (snap_o.frame_cut)
  );

  qph_mgmt_counter #(
      .INC_W     (TOTAL_W),
      .FROM_TOTAL(1'b1)
  ) u_idle_insert (
      .clk_i     (clk_i),
      .rst_ni    (rst_stats_ni),
      .rst_src_ni(rst_ni),
      .value_i   (idle_insert_count_i[TOTAL_W-1:0]),
      .count_o   (snap_o.idle_insert)
  );

  qph_mgmt_counter #(
      .INC_W     (TOTAL_W),
      .FROM_TOTAL(1'b1)
  ) u_idle_delete (
      .clk_i     (clk_i),
      .rst_ni    (rst_stats_ni),
      .rst_src_ni(rst_ni),
      .value_i   (idle_delete_count_i[TOTAL_W-1:0]),
      .count_o   (snap_o.idle_delete)
  );

  qph_mgmt_counter #(
      .INC_W     (TOTAL_W),
      .FROM_TOTAL(1'b1)
  ) u_ebuf_bad_frame (
      .clk_i     (clk_i),
      .rst_ni    (rst_stats_ni),
      .rst_src_ni(rst_ni),
      .value_i   (ebuf_bad_frame_count_i[TOTAL_W-1:0]),
      .count_o   (snap_o.ebuf_bad_frame)
  );

  // Track frames on both byte streams, and count nothing in reset
  // A run that is already open when the reset ends is taken as counted, as a
  // frame and as a bad frame, because its first byte came before the reset or
  // while the domain was in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= 1'b0;
      tx_en_q  <= 1'b1;
      tx_bad_q <= 1'b1;
      rx_dv_q  <= 1'b1;
      rx_bad_q <= 1'b1;
    end else begin
      live_q   <= 1'b1;
      tx_en_q  <= tx_en_i;
      tx_bad_q <= tx_en_i && ((live_q && tx_er_i) || (tx_en_q && tx_bad_q));
      rx_dv_q  <= rx_dv_i;
      rx_bad_q <= rx_dv_i && ((live_q && rx_er_i) || (rx_dv_q && rx_bad_q));
    end
  end

  // Statistics in map order, last one at index 0, with the dropped frames
  // counted apart because a flush drops several at once
  assign event_inc = {
    live_q && tx_en_i && !tx_en_q,
    live_q && tx_en_i,
    live_q && tx_en_i && tx_er_i && !(tx_en_q && tx_bad_q),
    live_q,
    live_q && rx_dv_i && !rx_dv_q,
    live_q && rx_dv_i,
    live_q && rx_dv_i && rx_er_i && !(rx_dv_q && rx_bad_q),
    live_q && axis_status_i.rx_packet_drop,
    live_q && axis_status_i.tx_packet_dry,
    live_q && axis_status_i.rx_packet_cut,
    live_q && axis_status_i.rx_frame_empty
  };

  for (genvar i = 0; i < EVENTS; i++) begin : g_count
    if (i == DROPPED) begin : g_dropped
      qph_mgmt_counter #(
          .INC_W(DROP_W)
      ) u_count (
          .clk_i     (clk_i),
          .rst_ni    (rst_stats_ni),
          .rst_src_ni(rst_ni),
          .value_i   (event_inc[i] ? frame_drop_i : '0),
          .count_o   (counts[i])
      );
    end else begin : g_event
      qph_mgmt_counter u_count (
          .clk_i     (clk_i),
          .rst_ni    (rst_stats_ni),
          .rst_src_ni(rst_ni),
          .value_i   (event_inc[i]),
          .count_o   (counts[i])
      );
    end
  end

  assign traffic_o = client_traffic_t'(counts);

  `QPH_ASSERT_KNOWN(a_events_known, clk_i, rst_stats_ni, {frame_drop_i, frame_cut_i})
  `QPH_ASSERT_KNOWN(a_bytes_known, clk_i, rst_ni, {tx_en_i, rx_dv_i})
  `QPH_ASSERT_NEVER(
      a_one_rx_pulse, clk_i, rst_ni, $countones
      ({axis_status_i.rx_packet_cut, axis_status_i.rx_packet_drop, axis_status_i.rx_frame_empty})
      > 1)

endmodule
