// AXI4-Stream client definitions

package qph_axis_pkg;

  // Stream width
  localparam int unsigned AXIS_LANES = 8;
  localparam int unsigned AXIS_DATA_W = 8 * AXIS_LANES;
  localparam int unsigned AXIS_LANE_W = $clog2(AXIS_LANES);
  localparam int unsigned AXIS_COUNT_W = $clog2(AXIS_LANES + 1);

  typedef logic [AXIS_LANES-1:0] axis_keep_t;
  typedef logic [AXIS_LANE_W-1:0] axis_lane_t;
  typedef logic [AXIS_COUNT_W-1:0] axis_count_t;

  // One stream beat, lane 0 in data bits 7:0
  typedef struct packed {
    logic [AXIS_DATA_W-1:0] data;
    axis_keep_t             keep;
    logic                   last;
    logic                   user;
  } axis_beat_t;

  // Idle bytes that the transmit adapter keeps between two frames
  localparam int unsigned TX_GAP_BYTES = 12;
  localparam int unsigned TX_GAP_W = $clog2(TX_GAP_BYTES + 1);

  typedef logic [TX_GAP_W-1:0] tx_gap_t;

  // Transmit byte path
  typedef enum logic [1:0] {
    TX_IDLE     = 2'd0,
    TX_PREAMBLE = 2'd1,
    TX_DATA     = 2'd2
  } tx_state_e;

  // Receive frame parser
  typedef enum logic [1:0] {
    RX_SKIP     = 2'd0,
    RX_IDLE     = 2'd1,
    RX_PREAMBLE = 2'd2,
    RX_DATA     = 2'd3
  } rx_state_e;

  // Keep mask of the first count lanes
  function automatic axis_keep_t keep_mask(axis_count_t count);
    logic [AXIS_LANES:0] bound;
    bound = (AXIS_LANES + 1)'(1) << count;
    return axis_keep_t'(bound - 1'b1);
  endfunction

  // Keep is legal when it is not empty and runs contiguously from lane 0
  function automatic logic keep_legal(axis_keep_t keep);
    return keep[0] && ((keep & (keep + 1'b1)) == '0);
  endfunction

endpackage
