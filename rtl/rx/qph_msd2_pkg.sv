// Level-2 detection and receive PCS definitions

package qph_msd2_pkg;

  import qph_pkg::*;

  localparam int unsigned CNT_W = 32;
  localparam int unsigned POINT_W = 9;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned FIX_COUNT_W = 5;
  localparam int unsigned PHASE_W = 7;
  localparam int unsigned CHUNK_BITS = L1_BITS + L2_BITS;
  localparam int unsigned BLK_BITS = 65;
  localparam int unsigned LANES = 8;

  localparam int unsigned LANE_W = $clog2(LANES);

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [POINT_W-1:0] point_idx_t;
  typedef logic [L1_BITS-1:0] l1_bits_t;
  typedef logic [FIX_COUNT_W-1:0] fix_count_t;
  typedef logic [CHUNK_BITS-1:0] chunk_bits_t;
  typedef logic [LANE_W-1:0] lane_idx_t;
  typedef logic [LANES*8-1:0] lane_bytes_t;
  typedef logic [7:0] octet_t;

  // Sub-block marks that travel with a block: {end, start}
  typedef struct packed {
    logic sb_end;
    logic sb_start;
  } sb_marks_t;

  // Merged payload bits of one point, first stream bit in bit 0
  typedef struct packed {
    chunk_bits_t bits;
    logic        long_chunk;
    logic        fail;
    logic        down;
    logic        blk_start;
    logic        sb_start;
    logic        sb_end;
  } chunk_t;

  // Decoded kind of a 65-bit block
  typedef enum logic [2:0] {
    BC_DATA  = 3'd0,
    BC_IDLE  = 3'd1,
    BC_START = 3'd2,
    BC_TERM  = 3'd3,
    BC_ERROR = 3'd4,
    BC_LOST  = 3'd5
  } blk_class_e;

  // Elastic buffer, fills in entries of eight bytes
  localparam int unsigned EBUF_DEPTH = 64;
  localparam int unsigned FILL_W = $clog2(EBUF_DEPTH + 1);
  localparam int unsigned ADJ_W = 5;
  localparam int signed ADJ_MAX = 2 ** (ADJ_W - 1) - 1;
  localparam int signed ADJ_MIN = -(2 ** (ADJ_W - 1));
  localparam int unsigned PENDING_W = ADJ_W + 3;

  typedef logic [FILL_W-1:0] fill_t;
  typedef logic signed [ADJ_W-1:0] adj_t;
  typedef logic signed [PENDING_W-1:0] pending_t;

  // Write-side fill at the start of the long gap, and the reader start level
  // that lands the first long gap on it
  localparam int unsigned EBUF_SET_FILL = 40;
  localparam int unsigned EBUF_DEADBAND = 1;
  localparam int unsigned EBUF_START_FILL = 26;

  // Buffer entry: the decoded group with the phase generation, the loss mark
  // and the rate command
  typedef struct packed {
    logic         gen;
    logic         lost;
    logic         adj_valid;
    adj_t         adj;
    client_word_t word;
  } ebuf_entry_t;

  localparam gmii_byte_t IDLE_BYTE = '{data: 8'h00, en: 1'b0, er: 1'b0};
  localparam gmii_byte_t FRAME_ERROR_BYTE = '{data: 8'h00, en: 1'b1, er: 1'b1};
  localparam gmii_byte_t FALSE_CARRIER_BYTE = '{data: GMII_FALSE_CARRIER, en: 1'b0, er: 1'b1};

  // Reader mode
  typedef enum logic {
    RD_WAIT = 1'b0,
    RD_RUN  = 1'b1
  } reader_mode_e;

endpackage
