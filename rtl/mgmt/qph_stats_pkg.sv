// Statistics and payload test definitions

package qph_stats_pkg;

  import qph_mgmt_pkg::count_t;

  // Payload PRBS31, s[n] = s[n-28] XOR s[n-31]
  localparam int unsigned PRBS_LEN = 31;
  localparam int unsigned PRBS_TAP = 28;
  localparam int unsigned PRBS_STEP_W = 3;

  typedef logic [PRBS_LEN-1:0] prbs_hist_t;
  typedef logic [PRBS_STEP_W-1:0] prbs_step_t;

  // Link-quality figure and the weight of a failed codeword in it
  localparam int unsigned QUALITY_W = 8;
  localparam int unsigned QUALITY_FAIL_WEIGHT = 29;
  localparam int unsigned QUALITY_SUM_W = 14;

  typedef logic [QUALITY_W-1:0] quality_t;

  // Status pulses of the AXI4-Stream adapters
  typedef struct packed {
    logic tx_packet_dry;
    logic rx_packet_cut;
    logic rx_packet_drop;
    logic rx_frame_empty;
  } axis_status_t;

  // Client domain counters in map order
  typedef struct packed {
    count_t tx_frames;
    count_t tx_bytes;
    count_t tx_bad_frames;
    count_t tx_dropped;
    count_t rx_frames;
    count_t rx_bytes;
    count_t rx_bad_frames;
    count_t rx_dropped;
    count_t tx_packet_dry;
    count_t rx_packet_cut;
    count_t rx_frame_empty;
  } client_traffic_t;

  // rx domain counters and figures
  typedef struct packed {
    count_t   prbs_errors;
    count_t   prbs_bits;
    quality_t link_quality;
    logic     prbs_locked;
  } rx_quality_t;

  // Values latched by a snapshot command
  typedef struct packed {
    client_traffic_t client;
    count_t          cw_corrected;
    count_t          cw_fail;
    rx_quality_t     rx;
  } stats_snap_t;

  // Test controls
  typedef struct packed {
    logic prbs_tx;
    logic prbs_rx;
  } prbs_ctrl_t;

endpackage
